#include "top_bench.h"

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdlib>
#include <cstdio>
#include <fstream>
#include <sstream>

#include "Vpg_cpm_demod.h"
#include "verilated.h"

namespace tb {

pg::Cplx NoiseSource::next() {
  std::uniform_int_distribution<int> value(-amplitude_, amplitude_);
  return {value(random_), value(random_)};
}

pg::Cplx ModulatorSource::next() {
  const pg::IqSample sample = modulator_.next();
  return {sample.i, sample.q};
}

uint32_t LoopSettings::number(const std::string &key) const {
  auto found = values.find(key);
  if (found == values.end()) throw TestFailure("loop file has no key " + key);
  return uint32_t(std::stoul(found->second, nullptr, 0));
}

LoopSettings read_loop_file(const std::string &path) {
  std::ifstream in(path);
  if (!in) throw TestFailure("cannot open " + path);
  LoopSettings settings;
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string key, value;
    if (!(fields >> key >> value)) throw TestFailure("unparsed line in " + path + ": " + line);
    settings.values[key] = value;
  }
  return settings;
}

pg::Profile read_profile_file(const std::string &path) {
  std::ifstream in(path);
  if (!in) throw TestFailure("cannot open " + path);
  pg::Profile profile;
  std::string line;
  unsigned count = 0;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string offset, data;
    if (!(fields >> offset >> data)) throw TestFailure("unparsed line in " + path + ": " + line);
    profile.write(uint32_t(std::stoul(offset, nullptr, 16)), uint32_t(std::stoul(data, nullptr, 16)));
    ++count;
  }
  if (count == 0) throw TestFailure("empty profile " + path);
  const std::string problem = profile.check();
  if (!problem.empty()) throw TestFailure("bad profile " + path + ": " + problem);
  return profile;
}

Bench::Bench(bool coherent, uint64_t seed, uint64_t cycle_budget, bool assertions)
    : coherent_(coherent), random_(seed), cycle_budget_(cycle_budget), stall_random_(seed ^ 0x5354414C4C) {
  context_ = std::make_unique<VerilatedContext>();
  const std::string seed_arg = "+verilator+seed+" + std::to_string(seed % 1000000 + 1);
  const char *args[] = {"tb_top", "+verilator+rand+reset+2", seed_arg.c_str()};
  context_->commandArgs(3, args);
  context_->fatalOnError(false);
  context_->assertOn(assertions);
  top_ = std::make_unique<Vpg_cpm_demod>(context_.get());
  top_->clk = 0;
  top_->rst_n = 1;
  top_->s_axis_tvalid = 0;
  top_->m_axis_tready = 0;
  top_->apb_psel = 0;
  top_->apb_penable = 0;
  top_->apb_pwrite = 0;
  top_->apb_paddr = 0;
  top_->apb_pwdata = 0;
  top_->eval();
  reset(8);
}

Bench::~Bench() {
  if (top_) top_->final();
}

void Bench::error(const std::string &message) {
  ++errors_;
  if (++printed_ <= 200) std::printf("  error @%" PRIu64 ": %s\n", cycle_, message.c_str());
}

void Bench::note(const std::string &message) { std::printf("  %s\n", message.c_str()); }

void Bench::hold_ready(const std::string &reason) {
  set_ready_probability(1.0);
  note("TREADY held high: " + reason);
}

bool Bench::irq() const { return top_->irq; }

void Bench::generate_samples() {
  for (unsigned c = 0; c < kChannels; ++c) {
    Stream &stream = streams_[c];
    if (!stream.source || stream.paused) continue;
    if (stream.flood) {
      if (pending_.size() < 2) {
        pending_.emplace_back(c, stream.source->next());
        ++stream.generated;
      }
      continue;
    }
    if (stream.rate_ksps == 0) continue;
    std::uniform_real_distribution<double> jitter(0.5, 1.5);
    stream.accumulator += double(stream.rate_ksps) * jitter(random_);
    if (stream.accumulator >= double(kClockKhz)) {
      stream.accumulator -= double(kClockKhz);
      pending_.emplace_back(c, stream.source->next());
      ++stream.generated;
    }
  }
}

void Bench::drive_source() {
  if (!source_valid_ && !pending_.empty()) {
    source_valid_ = true;
    source_id_ = pending_.front().first;
    source_sample_ = pending_.front().second;
    pending_.pop_front();
  }
  top_->s_axis_tvalid = source_valid_;
  top_->s_axis_tid = source_id_;
  top_->s_axis_tdata = (uint32_t(uint16_t(source_sample_.q)) << 16) | uint16_t(source_sample_.i);
}

void Bench::tick() {
  drive_source();
  std::bernoulli_distribution ready(ready_probability_);
  bool ready_now = ready(random_);
  if (ready_stalls_) {
    // stalls of up to 300 cycles every 20,000 cycles on average stay far below the output reserve
    if (stall_left_ == 0 && std::uniform_int_distribution<int>(0, 19999)(stall_random_) == 0)
      stall_left_ = std::uniform_int_distribution<uint64_t>(20, 300)(stall_random_);
    if (stall_left_) {
      --stall_left_;
      ready_now = false;
    }
  }
  if (ready_pattern_) ready_now = ready_pattern_(cycle_);
  top_->m_axis_tready = ready_now;
  top_->eval();

  // handshakes seen before the edge
  const bool sample_fire = top_->s_axis_tvalid && top_->s_axis_tready;
  const bool beat_fire = top_->m_axis_tvalid && top_->m_axis_tready;
  const unsigned beat_id = top_->m_axis_tid;
  const uint32_t beat_data = top_->m_axis_tdata;
  const uint64_t beat_user = top_->m_axis_tuser;
  apb_done_ = top_->apb_psel && top_->apb_penable && top_->apb_pready;
  apb_rdata_ = top_->apb_prdata;
  apb_error_ = top_->apb_pslverr;

  if (held_valid_) {
    if (!top_->m_axis_tvalid)
      error("m_axis_tvalid dropped before the beat transferred");
    else if (top_->m_axis_tdata != held_data_ || top_->m_axis_tid != held_id_ || top_->m_axis_tuser != held_user_)
      error("m_axis payload changed while stalled");
  }
  held_valid_ = top_->m_axis_tvalid && !top_->m_axis_tready && !in_reset_;
  held_data_ = beat_data;
  held_id_ = beat_id;
  held_user_ = beat_user;
  if (top_->m_axis_tvalid && !top_->m_axis_tready) ++stall_cycles_;

  if (in_reset_) {
    if (top_->s_axis_tready) error("s_axis_tready high in reset");
    if (top_->m_axis_tvalid) error("m_axis_tvalid high in reset");
    if (beat_fire) error("m_axis beat transferred in reset");
    if (top_->apb_pready && top_->apb_psel) error("apb_pready high in reset");
  } else {
    // TREADY is high from the third cycle after release until the next reset
    const uint64_t since = cycle_ - reset_release_cycle_;
    if (bool(top_->s_axis_tready) != (since >= 2))
      error(std::string("s_axis_tready ") + (top_->s_axis_tready ? "high" : "low") + " " + std::to_string(since) +
            " cycles after reset");
    if (since < 8) {
      if (tready_low_after_reset_ < 0 && top_->s_axis_tready) tready_low_after_reset_ = int(since);
      if (pready_low_after_reset_ < 0 && top_->apb_pready) pready_low_after_reset_ = int(since);
    }
  }

  top_->clk = 1;
  top_->eval();
  top_->clk = 0;
  top_->eval();
  ++cycle_;

  if (context_->gotError()) throw TestFailure("simulation error (assertion) at cycle " + std::to_string(cycle_));
  if (context_->gotFinish()) throw TestFailure("simulation finished unexpectedly at cycle " + std::to_string(cycle_));

  if (sample_fire) {
    source_valid_ = false;
    on_sample(source_id_, source_sample_);
    last_progress_ = cycle_;
  }
  if (beat_fire && !in_reset_) {
    ++out_beats_;
    if (record_beats_) beat_record_.push_back({cycle_, beat_id, beat_data, beat_user});
    on_beat(beat_id, beat_data, beat_user);
    last_progress_ = cycle_;
  }
  if (apb_done_) last_progress_ = cycle_;
  generate_samples();

  if (cycle_ - last_progress_ > watchdog_limit_)
    throw TestFailure("watchdog: no progress for " + std::to_string(watchdog_limit_) + " cycles");
  if (cycle_ > cycle_budget_) throw TestFailure("cycle budget of " + std::to_string(cycle_budget_) + " exceeded");
}

void Bench::run(uint64_t cycles) {
  for (uint64_t k = 0; k < cycles; ++k) tick();
}

void Bench::reset(unsigned cycles) {
  top_->rst_n = 0;
  top_->eval();
  in_reset_ = true;
  held_valid_ = false;
  for (auto &channel : channels_) {
    for (auto &context : channel.contexts) context.ended_by_reset = true;
    channel.contexts.clear();
    channel.active = pg::Config();
    channel.expected_drops = 0;
    channel.slips = channel.locks = channel.losses = channel.false_locks = 0;
    channel.counters_known = true;
    channel.disabled_at_job = 0;
  }
  for (unsigned k = 0; k < cycles; ++k) tick();
  top_->rst_n = 1;
  top_->eval();
  in_reset_ = false;
  reset_release_cycle_ = cycle_;
  tready_low_after_reset_ = -1;
  pready_low_after_reset_ = -1;
}

void Bench::reset_with_beat(unsigned cycles, unsigned channel, pg::Cplx sample) {
  for (auto &stream : streams_) stream.paused = true;
  pending_.clear();
  source_valid_ = true;
  source_id_ = channel;
  source_sample_ = sample;
  reset(cycles);
}

uint32_t Bench::apb_read(uint32_t address, bool expect_error) {
  top_->apb_psel = 1;
  top_->apb_penable = 0;
  top_->apb_pwrite = 0;
  top_->apb_paddr = address;
  apb_start_cycle_ = cycle_;
  tick();
  for (unsigned c = 0; c < kChannels; ++c) access_logs_[c] = channels_[c].log.size();
  top_->apb_penable = 1;
  unsigned waits = 0;
  for (;;) {
    tick();
    if (apb_done_) break;
    ++waits;
  }
  const uint32_t data = apb_rdata_;
  const bool failed = apb_error_;
  if (record_timing_) apb_record_.push_back({apb_start_cycle_ + 1, address, false, data});
  top_->apb_psel = 0;
  top_->apb_penable = 0;
  last_apb_waits_ = waits;
  char text[128];
  if (failed != expect_error) {
    std::snprintf(text, sizeof text, "read 0x%04x: pslverr %d, expected %d", address, failed, expect_error);
    error(text);
  }
  if (waits != 1 && !apb_started_in_reset()) {
    std::snprintf(text, sizeof text, "read 0x%04x completed after %u wait states, expected 1", address, waits);
    error(text);
  }
  if (apb_started_in_reset() && cycle_ - 1 - reset_release_cycle_ != 4) {
    std::snprintf(text, sizeof text, "read 0x%04x held through reset done %" PRIu64 " cycles after rst_n rose, not 4",
                  address, cycle_ - 1 - reset_release_cycle_);
    error(text);
  }
  return data;
}

void Bench::apb_write(uint32_t address, uint32_t data, bool expect_error, unsigned max_waits) {
  top_->apb_psel = 1;
  top_->apb_penable = 0;
  top_->apb_pwrite = 1;
  top_->apb_paddr = address;
  top_->apb_pwdata = data;
  apb_start_cycle_ = cycle_;
  tick();
  for (unsigned c = 0; c < kChannels; ++c) access_logs_[c] = channels_[c].log.size();
  top_->apb_penable = 1;
  unsigned waits = 0;
  for (;;) {
    tick();
    if (apb_done_) break;
    ++waits;
  }
  const bool failed = apb_error_;
  if (record_timing_) apb_record_.push_back({apb_start_cycle_ + 1, address, true, data});
  top_->apb_psel = 0;
  top_->apb_penable = 0;
  top_->apb_pwrite = 0;
  last_apb_waits_ = waits;
  char text[128];
  if (failed != expect_error) {
    std::snprintf(text, sizeof text, "write 0x%04x: pslverr %d, expected %d", address, failed, expect_error);
    error(text);
  }
  if ((waits < 1 || waits > max_waits) && !apb_started_in_reset()) {
    std::snprintf(text, sizeof text, "write 0x%04x completed after %u wait states, expected 1 to %u", address, waits,
                  max_waits);
    error(text);
  }
  if (apb_started_in_reset() && cycle_ - 1 - reset_release_cycle_ != 4) {
    std::snprintf(text, sizeof text, "write 0x%04x held through reset done %" PRIu64 " cycles after rst_n rose, not 4",
                  address, cycle_ - 1 - reset_release_cycle_);
    error(text);
  }
}

void Bench::load_profile(unsigned index, const pg::Profile &profile) {
  const uint32_t base = profile_base(index);
  apb_write(base, profile.words[0]);
  for (unsigned w = 1; w <= 40; ++w) apb_write(base + 4 * w, profile.words[w]);
  for (unsigned w = 64; w < 128; ++w) apb_write(base + 4 * w, profile.words[w]);
  profiles_[index] = profile;
  if (apb_read(base + 4 * 17) != profile.words[17]) error("profile read-back mismatch");
}

void Bench::write_shadow(unsigned channel, const pg::Config &config) {
  for (unsigned r = 0; r < pg::CONFIG_REGISTERS; ++r) apb_write(channel_base(channel) + 4 * r, config.reg[r]);
}

void Bench::start_context(unsigned c, const pg::Config &config, bool keep_unread, bool probe) {
  Channel &channel = channels_[c];
  Context context;
  context.model = std::make_unique<pg::ChannelModel>(coherent_, config, profiles_[config.profile()], probe);
  context.model->set_trace(std::getenv("TB_TRACE") != nullptr);
  context.keep_unread = keep_unread;
  context.probed = probe;
  context.placed = !keep_unread;
  context.start = channel.log.size();
  channel.contexts.push_back(std::move(context));
}

CommitResult Bench::commit(unsigned c, const pg::Config &config) {
  begin_commit(c, config);
  return finish_commit(c);
}

void Bench::begin_commit(unsigned c, const pg::Config &config) {
  write_shadow(c, config);

  // the flushed word can arrive before the commit is seen to complete
  Channel &flushing = channels_[c];
  uint32_t symbol_load = 0, input_load = 0;
  for (unsigned other = 0; other < kChannels; ++other)
    if (other != c && channels_[other].active.enable()) {
      symbol_load += channels_[other].active.symrate();
      input_load += channels_[other].active.input_rate();
    }
  const unsigned predicted = config.refusal(symbol_load, input_load, profiles_[config.profile()].words[0]);
  const bool flushes = predicted == 0 && flushing.active.enable() &&
                       (config.starts_context(flushing.active) || !config.enable());
  if (flushes && !flushing.contexts.empty()) flushing.contexts.back().flush_allowed = true;
  apb_write(channel_base(c) + kRegCmd, 1);
  // a grant can still follow the command within one slot, after this read
  const uint32_t jobs_at_command = apb_read(channel_base(c) + kRegJobCount);
  pending_commits_[c] = {config, predicted, jobs_at_command};
}

CommitResult Bench::finish_commit(unsigned c) {
  const pg::Config config = pending_commits_[c].config;
  const unsigned predicted = pending_commits_[c].predicted;
  const uint32_t jobs_at_command = pending_commits_[c].jobs_at_command;
  uint32_t status = 0;
  for (unsigned poll = 0;; ++poll) {
    status = apb_read(channel_base(c) + kRegStatus);
    if (!(status & 2)) break;
    if (poll > 20000) throw TestFailure("commit of channel " + std::to_string(c) + " never completed");
  }
  const uint32_t event = apb_read(channel_base(c) + kRegEvent);
  apb_write(channel_base(c) + kRegEvent, 3);
  CommitResult result;
  result.applied = event & 1;
  const bool refused = event & 2;
  if (result.applied == refused) {
    char text[96];
    std::snprintf(text, sizeof text, "channel %u commit: EVENT 0x%x has neither or both of applied, refused", c, event);
    error(text);
  }
  if (refused) result.reason = (status >> 8) & 15;
  if (refused != (predicted != 0) || result.reason != predicted) {
    char text[128];
    std::snprintf(text, sizeof text, "channel %u commit: %s with reason %u, model predicts reason %u", c,
                  refused ? "refused" : "applied", result.reason, predicted);
    error(text);
  }
  if (refused) return result;
  result.commit_job = apb_read(channel_base(c) + kRegCommitJob);

  Channel &channel = channels_[c];
  const pg::Config before = channel.active;
  channel.active = config;
  const bool new_context = config.starts_context(before);
  if (!new_context && result.commit_job != jobs_at_command && result.commit_job != jobs_at_command + 1) {
    char text[128];
    std::snprintf(text, sizeof text, "channel %u COMMIT_JOB %u, JOB_COUNT at the command %u", c, result.commit_job,
                  jobs_at_command);
    error(text);
  }
  if (before.enable() && !config.enable()) channel.disabled_at_job = result.commit_job;
  if (new_context) {
    if (result.commit_job != 0) error("COMMIT_JOB of a new context is " + std::to_string(result.commit_job));
    start_context(c, config, before.enable(), config.probe_enable());
  } else if (config.enable() && !channel.contexts.empty()) {
    Context &context = channel.contexts.back();
    if (context.model->jobs() > result.commit_job)
      error("model already past COMMIT_JOB " + std::to_string(result.commit_job));
    context.commits.emplace_back(result.commit_job, config);
    context.probed |= config.probe_enable();
  }
  return result;
}

void Bench::soft_reset(unsigned c) {
  apb_write(channel_base(c) + kRegCmd, 2);
  for (unsigned poll = 0;; ++poll) {
    const uint32_t status = apb_read(channel_base(c) + kRegStatus);
    if (!(status & 4) && (status & 8)) break;
    if (poll > 20000) throw TestFailure("soft reset of channel " + std::to_string(c) + " never completed");
  }
  Channel &channel = channels_[c];
  for (auto &context : channel.contexts) context.ended_by_reset = true;
  channel.counters_known = false;
  channel.disabled_at_job = 0;
  if (channel.active.enable()) start_context(c, channel.active, false, false);
}

// a soft reset issued and polled by the test, whose new context starts at log entry start
void Bench::restart_context(unsigned c, uint64_t start) {
  Channel &channel = channels_[c];
  for (auto &context : channel.contexts) context.ended_by_reset = true;
  channel.counters_known = false;
  channel.disabled_at_job = 0;
  if (!channel.active.enable()) return;
  start_context(c, channel.active, false, false);
  channel.contexts.back().start = start;
}

void Bench::soft_reset_live(unsigned c) {
  apb_write(channel_base(c) + kRegCmd, 2);
  const uint64_t from = access_logs_[c];
  for (unsigned poll = 0;; ++poll) {
    const uint32_t status = apb_read(channel_base(c) + kRegStatus);
    if (!(status & 4) && (status & 8)) break;
    if (poll > 20000) throw TestFailure("soft reset of channel " + std::to_string(c) + " never completed");
  }
  const uint64_t start = access_logs_[c];
  channels_[c].expected_drops += start - from;
  restart_context(c, start);
}

void Bench::clear_counters(unsigned c) {
  apb_write(channel_base(c) + kRegCmd, 4);
  Channel &channel = channels_[c];
  channel.counters_known = true;
  channel.expected_drops = 0;
  channel.slips = channel.locks = channel.losses = channel.false_locks = 0;
  // counts of a context that is still running are restarted from its present job
  if (!channel.contexts.empty() && !channel.contexts.back().ended_by_reset) {
    if (channel.contexts.back().model->jobs() != 0) {
      error("clear_counters is only modelled before the first job of a context");
    }
  }
}

void Bench::set_stream(unsigned c, std::shared_ptr<SampleSource> source, uint64_t rate_ksps) {
  streams_[c].source = std::move(source);
  streams_[c].rate_ksps = rate_ksps;
  streams_[c].paused = false;
  streams_[c].accumulator = 0.0;
}

void Bench::pause(unsigned c) {
  streams_[c].paused = true;
  for (unsigned guard = 0; guard < 100000; ++guard) {
    bool queued = source_valid_ && source_id_ == c;
    for (const auto &entry : pending_) queued |= entry.first == c;
    if (!queued) return;
    tick();
  }
  throw TestFailure("samples of channel " + std::to_string(c) + " never drained from the source");
}

void Bench::stop_all() {
  for (unsigned c = 0; c < kChannels; ++c) streams_[c].paused = true;
  while (source_valid_ || !pending_.empty()) tick();
}

void Bench::record_timing(unsigned c) {
  if (!channels_[c].log.empty())
    throw TestFailure("timing of channel " + std::to_string(c) + " recorded after its first sample");
  record_timing_ = true;
  timed_channel_ = c;
  arrival_cycles_.clear();
  apb_record_.clear();
}

// called after the edge, so the beat transferred in the cycle before
void Bench::on_sample(unsigned c, pg::Cplx sample) {
  channels_[c].log.push_back(sample);
  if (record_timing_ && c == timed_channel_) arrival_cycles_.push_back(cycle_ - 1);
}

void Bench::feed(Channel &channel, Context &context) {
  if (!context.placed) return;
  while (context.start + context.fed < channel.log.size()) {
    const pg::Cplx &sample = channel.log[context.start + context.fed];
    context.model->push(int16_t(sample.i), int16_t(sample.q));
    ++context.fed;
  }
}

void Bench::advance(Context &context, uint64_t target, bool by_decisions) {
  pg::ChannelModel &model = *context.model;
  for (;;) {
    const uint64_t reached = by_decisions ? model.decisions().size() : model.jobs();
    if (reached >= target) break;
    while (!context.commits.empty() && context.commits.front().first <= model.jobs()) {
      model.commit(context.commits.front().second);
      context.commits.pop_front();
    }
    if (!model.step()) break;
  }
}

void Bench::place(Channel &channel, size_t index) {
  Context &context = channel.contexts[index];
  if (context.placed) return;
  if (index == 0) {
    error("context start cannot be placed");
    return;
  }
  Context &previous = channel.contexts[index - 1];
  feed(channel, previous);
  const uint64_t jobs = previous.matched + 36;
  if (previous.matched == 0) {
    error("context ended before its first decision, its length is unknown");
    return;
  }
  advance(previous, jobs, false);
  if (previous.model->jobs() != jobs) {
    error("previous context cannot reach " + std::to_string(jobs) + " jobs");
    return;
  }
  context.start = previous.start + uint64_t(previous.model->sample_end(jobs - 1) + 1);
  context.placed = true;
}

void Bench::close_front(unsigned id) {
  Channel &channel = channels_[id];
  if (channel.contexts.size() < 2) return;
  Context &old = channel.contexts.front();
  if (channel.contexts[1].keep_unread) place(channel, 1);
  if (!old.ended_by_reset && channel.counters_known) {
    feed(channel, old);
    advance(old, old.matched + 36, false);
    channel.slips += old.model->slips();
    channel.locks += old.model->locks();
    channel.losses += old.model->losses();
    channel.false_locks += old.model->false_locks();
  }
  channel.contexts.pop_front();
}

bool Bench::try_beat(Channel &channel, Context &context, unsigned id, const pg::Beat &beat, std::string *why) {
  char text[256];
  const unsigned bps = context.model->bps();
  const unsigned full = 32 / bps;
  if (context.flushed) {
    *why = "context already flushed";
    return false;
  }
  if (!context.placed) {
    *why = "context start unknown";
    return false;
  }
  if (beat.first != context.matched) {
    std::snprintf(text, sizeof text, "first symbol %u, expected %" PRIu64, beat.first, context.matched);
    *why = text;
    return false;
  }
  if (beat.count == 0 || beat.count > full) {
    std::snprintf(text, sizeof text, "count %u", beat.count);
    *why = text;
    return false;
  }
  feed(channel, context);
  advance(context, uint64_t(beat.first) + beat.count, true);
  const auto &decisions = context.model->decisions();
  if (decisions.size() < uint64_t(beat.first) + beat.count) {
    std::snprintf(text, sizeof text, "model has %zu decisions after %" PRIu64 " samples, beat needs %u",
                  decisions.size(), context.fed, beat.first + beat.count);
    *why = text;
    return false;
  }
  uint32_t expected = 0;
  for (unsigned k = 0; k < beat.count; ++k) expected |= uint32_t(decisions[beat.first + k]) << (k * bps);
  const uint32_t mask = beat.count * bps >= 32 ? 0xFFFFFFFFu : ((1u << (beat.count * bps)) - 1);
  // a wrong word is reported and consumed, so later words are still compared at their own symbols
  if ((beat.data & mask) != expected) {
    unsigned first_wrong = 0;
    while (((beat.data ^ expected) >> (first_wrong * bps) & ((1u << bps) - 1)) == 0) ++first_wrong;
    std::snprintf(text, sizeof text, "channel %u beat %" PRIu64 " (first %u): data 0x%08x, expected 0x%08x, first wrong symbol %u",
                  id, context.beats, beat.first, beat.data, expected, beat.first + first_wrong);
    if (++channel.wrong_words <= 3) error(text);
    else ++errors_;
  }
  if (beat.count < full) {
    if (!context.flush_allowed) {
      std::snprintf(text, sizeof text, "channel %u: partial beat of %u symbols (first %u) without a flush", id,
                    beat.count, beat.first);
      error(text);
    }
    if (beat.data & ~mask) {
      std::snprintf(text, sizeof text, "channel %u flushed word has non-zero padding 0x%08x", id, beat.data & ~mask);
      error(text);
    }
    context.flushed = context.flush_allowed;
  }
  for (unsigned k = 0; k < beat.count; ++k) context.received.push_back(decisions[beat.first + k]);
  context.matched += beat.count;
  ++context.beats;
  return true;
}

void Bench::on_beat(unsigned id, uint32_t data, uint64_t user) {
  const pg::Beat beat{data, unsigned(user & 63), uint32_t(user >> 6)};
  Channel &channel = channels_[id & 15];
  ++channel.beats;
  if (!channel.checked) return;
  char text[320];
  if (channel.contexts.empty()) {
    std::snprintf(text, sizeof text, "channel %u: beat (data 0x%08x count %u first %u) from a channel never enabled",
                  id, beat.data, beat.count, beat.first);
    error(text);
    return;
  }
  std::string why;
  if (try_beat(channel, channel.contexts.front(), id, beat, &why)) return;
  if (channel.contexts.size() > 1 && beat.first == 0) {
    std::string next_why;
    close_front(id);
    if (try_beat(channel, channel.contexts.front(), id, beat, &next_why)) return;
    why = "new context: " + next_why;
  }
  std::snprintf(text, sizeof text, "channel %u beat %" PRIu64 " (data 0x%08x count %u first %u): %s", id,
                channel.beats - 1, beat.data, beat.count, beat.first, why.c_str());
  error(text);
}

// a channel is idle when its level is below one job plus a partly filled macro word and its job
// count has not moved for three of its job periods
void Bench::quiesce(uint64_t max_cycles) {
  stop_all();
  const uint64_t limit = cycle_ + max_cycles;
  std::array<uint32_t, kChannels> jobs{};
  std::array<uint64_t, kChannels> since{};
  std::array<bool, kChannels> seen{};
  for (;;) {
    const uint64_t beats_before = out_beats_;
    run(1500);
    bool quiet = out_beats_ == beats_before;
    for (unsigned c = 0; c < kChannels; ++c) {
      if (!channels_[c].active.enable()) continue;
      const uint32_t level = apb_read(channel_base(c) + kRegFifoLevel);
      const uint32_t count = apb_read(channel_base(c) + kRegJobCount);
      if (!seen[c] || count != jobs[c]) since[c] = cycle_;
      seen[c] = true;
      jobs[c] = count;
      const uint64_t period = 3 * kClockKhz / std::max<uint64_t>(channels_[c].active.symrate(), 1);
      if (level >= 13 + 7 || cycle_ - since[c] < std::max<uint64_t>(3000, period)) quiet = false;
    }
    if (quiet) break;
    if (cycle_ > limit) {
      std::string state;
      for (unsigned c = 0; c < kChannels; ++c)
        if (channels_[c].active.enable())
          state += " " + std::to_string(c) + ":" + std::to_string(apb_read(channel_base(c) + kRegFifoLevel)) + "/" +
                   std::to_string(jobs[c]);
      throw TestFailure("channels did not drain within " + std::to_string(max_cycles) +
                        " cycles (channel:FIFO_LEVEL/JOB_COUNT" + state + ")");
    }
  }
  const double saved = ready_probability_;
  const bool saved_stalls = ready_stalls_;
  ready_probability_ = 1.0;
  ready_stalls_ = false;
  stall_left_ = 0;
  run(64);
  ready_probability_ = saved;
  ready_stalls_ = saved_stalls;
}

// jobs the input so far allows, counted on a copy so the scoreboard model stays at the RTL's job
uint64_t Bench::model_jobs(unsigned c) {
  Channel &channel = channels_[c];
  while (channel.contexts.size() > 1) close_front(c);
  if (channel.contexts.empty() || !channel.contexts.front().placed) return 0;
  Context &context = channel.contexts.front();
  feed(channel, context);
  pg::ChannelModel model = *context.model;
  std::deque<std::pair<uint64_t, pg::Config>> commits = context.commits;
  for (;;) {
    if (model.samples_pushed() - model.samples_consumed() < 13) break;
    while (!commits.empty() && commits.front().first <= model.jobs()) {
      model.commit(commits.front().second);
      commits.pop_front();
    }
    if (!model.step()) break;
  }
  return model.jobs();
}

void Bench::final_check(unsigned c) {
  Channel &channel = channels_[c];
  if (!channel.checked) return;
  char text[256];
  while (channel.contexts.size() > 1) close_front(c);
  const uint32_t base = channel_base(c);
  const uint32_t status = apb_read(base + kRegStatus);
  const uint32_t job_count = apb_read(base + kRegJobCount);
  const uint32_t level = apb_read(base + kRegFifoLevel);
  const uint32_t drops = apb_read(base + kRegDropCount);
  const uint32_t slips = apb_read(base + kRegSlipCount);
  const uint32_t locks = apb_read(base + kRegLockCount);
  const uint32_t losses = apb_read(base + kRegLossCount);
  const uint32_t false_locks = apb_read(base + kRegFalseCount);
  if (drops != channel.expected_drops) {
    std::snprintf(text, sizeof text, "channel %u DROP_COUNT %u, expected %" PRIu64, c, drops, channel.expected_drops);
    error(text);
  }
  if (channel.wrong_words) {
    std::snprintf(text, sizeof text, "channel %u: %" PRIu64 " of %" PRIu64 " words wrong", c, channel.wrong_words,
                  channel.beats);
    error(text);
  }
  if (bool(status & 1) != channel.active.enable()) {
    std::snprintf(text, sizeof text, "channel %u STATUS.enable %u, expected %u", c, status & 1, channel.active.enable());
    error(text);
  }
  if (channel.contexts.empty()) return;

  // a disabled channel keeps its job count, lock state, counters and probe, and its flush sent every decision
  const bool disabled = !channel.active.enable();
  Context &context = channel.contexts.front();
  if (!context.placed) return;
  if (disabled && job_count != channel.disabled_at_job) {
    std::snprintf(text, sizeof text, "channel %u JOB_COUNT %u after it was disabled at job %" PRIu64, c, job_count,
                  channel.disabled_at_job);
    error(text);
  }
  if (!disabled && context.flushed) return;
  if (context.ended_by_reset) return;
  feed(channel, context);
  advance(context, job_count, false);
  pg::ChannelModel &model = *context.model;
  if (model.jobs() != job_count) {
    std::snprintf(text, sizeof text, "channel %u JOB_COUNT %u, model at %" PRIu64 " jobs", c, job_count,
                  model.jobs());
    error(text);
    return;
  }
  const uint64_t left = model.samples_pushed() - model.samples_consumed();
  if (!disabled && left >= 13 + 7) {
    std::snprintf(text, sizeof text, "channel %u stopped at job %u with %" PRIu64 " samples unread", c, job_count, left);
    error(text);
  }
  if (!disabled && level != left) {
    std::snprintf(text, sizeof text, "channel %u FIFO_LEVEL %u, expected %" PRIu64, c, level, left);
    error(text);
  }
  const uint64_t decided = model.decisions().size();
  const uint64_t full = 32 / model.bps();
  const uint64_t expected_decisions = disabled ? decided : decided / full * full;
  if (context.matched != expected_decisions) {
    std::snprintf(text, sizeof text, "channel %u: %" PRIu64 " decisions received, model has %" PRIu64 "%s", c,
                  context.matched, expected_decisions, disabled ? " after the flush" : " in full words");
    error(text);
  }
  if (((status >> 4) & 3) != model.lock_state()) {
    std::snprintf(text, sizeof text, "channel %u lock state %u, expected %u", c, (status >> 4) & 3, model.lock_state());
    error(text);
  }
  if (channel.counters_known) {
    const uint64_t expect[4] = {channel.slips + model.slips(), channel.locks + model.locks(),
                                channel.losses + model.losses(), channel.false_locks + model.false_locks()};
    const uint32_t seen[4] = {slips, locks, losses, false_locks};
    const char *names[4] = {"SLIP_COUNT", "LOCK_COUNT", "LOSS_COUNT", "FALSE_COUNT"};
    for (unsigned k = 0; k < 4; ++k)
      if (seen[k] != expect[k]) {
        std::snprintf(text, sizeof text, "channel %u %s %u, expected %" PRIu64, c, names[k], seen[k], expect[k]);
        error(text);
        if (k == 0)
          for (const auto &job : model.trace())
            if (job.slip) {
              std::snprintf(text, sizeof text, "model slip %+d at job %" PRIu64 ", delta(n-3) %" PRId64 ", tau %" PRId64,
                            job.slip, job.job, job.job >= 3 ? model.trace()[job.job - 3].loop.delta : 0, job.tau);
              note(text);
            }
      }
  }
  if (context.probed) {
    const uint64_t low = apb_read(base + kRegProbeSumLow);
    const uint64_t high = apb_read(base + kRegProbeSumHigh);
    const int64_t sum = int64_t(((high << 32) | low) << 16) >> 16;
    if (sum != model.probe_sum() || bool(status & 0x40) != model.probe_running()) {
      std::snprintf(text, sizeof text, "channel %u probe sum %" PRId64 " running %d, expected %" PRId64 " running %d", c,
                    sum, bool(status & 0x40), model.probe_sum(), model.probe_running());
      error(text);
    }
    if (uint32_t(int32_t(uint32_t(high) << 16) >> 16) != uint32_t(high))
      error("PROBE_SUM_HI is not sign-extended");
  }
  if (model.spread_violation()) {
    std::snprintf(text, sizeof text, "channel %u path metric spread above 2^15 in the model", c);
    error(text);
  }
}

std::vector<uint8_t> Bench::decisions(unsigned c) const {
  std::vector<uint8_t> all;
  for (const auto &context : channels_[c].contexts) all.insert(all.end(), context.received.begin(), context.received.end());
  return all;
}

}  // namespace tb
