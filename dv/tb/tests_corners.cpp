#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdio>
#include <fstream>
#include <memory>
#include <string>
#include <vector>

#include "top_tests.h"

using namespace tb;

namespace {

constexpr uint32_t kFullRate = 10000;
constexpr uint32_t kSlowRate = 50;
constexpr uint64_t kCyclesPerSymbol = kClockKhz / kFullRate;

// modes
struct Mode {
  std::string name;
  unsigned profile = 0;
  pg::Profile coefficients;
  LoopSettings loop;
  pg::CpmSettings signal;
};

Mode load_mode(const std::string &name, unsigned profile) {
  Mode mode;
  mode.name = name;
  mode.profile = profile;
  mode.coefficients = read_profile_file(cases_dir + "/profile_" + name + ".txt");
  mode.loop = read_loop_file(cases_dir + "/loop_" + name + ".txt");
  if (name == "2rc_h14" || name == "3rc_h12") {
    mode.signal.bits_per_symbol = 2;
    mode.signal.pulse = pg::FrequencyPulse::rc;
    mode.signal.h = name == "2rc_h14" ? 0.25 : 0.5;
    mode.signal.length = name == "2rc_h14" ? 2 : 3;
  }
  return mode;
}

pg::Config mode_config(const Mode &mode, uint32_t symrate, uint32_t sps) {
  return gmsk_config(mode.loop, mode.profile, symrate, sps);
}

std::shared_ptr<ModulatorSource> mode_source(const Mode &mode, double es_n0_db, double freq_offset, uint64_t stream) {
  pg::Xoshiro256 draw(stimulus_seed(stream));
  pg::CpmSettings settings = mode.signal;
  settings.timing_offset = draw.uniform();
  settings.phase_offset = 6.283185307 * draw.uniform();
  settings.freq_offset = freq_offset;
  settings.noise = true;
  settings.es_n0_db = es_n0_db;
  settings.seed = draw.next();
  return std::make_shared<ModulatorSource>(settings);
}

// stimulus wrappers
class ReplaySource : public SampleSource {
 public:
  explicit ReplaySource(std::vector<pg::Cplx> samples) : samples_(std::move(samples)) {}
  pg::Cplx next() override {
    if (position_ < samples_.size()) return samples_[position_++];
    ++overrun_;
    return {};
  }
  size_t left() const { return samples_.size() - position_; }
  uint64_t overrun() const { return overrun_; }

 private:
  std::vector<pg::Cplx> samples_;
  size_t position_ = 0;
  uint64_t overrun_ = 0;
};

// One modulator per timing segment. All of them are stepped for every sample so that their data
// and noise stay aligned, and the output moves to the next one at each step.
class TimingStepSource : public SampleSource {
 public:
  TimingStepSource(const pg::CpmSettings &settings, double step, std::vector<uint64_t> step_samples)
      : step_samples_(std::move(step_samples)) {
    for (size_t k = 0; k <= step_samples_.size(); ++k) {
      pg::CpmSettings shifted = settings;
      shifted.timing_offset += double(k) * step;
      segments_.push_back(std::make_unique<pg::CpmModulator>(shifted));
    }
  }
  pg::Cplx next() override {
    size_t chosen = 0;
    while (chosen < step_samples_.size() && index_ >= step_samples_[chosen]) ++chosen;
    pg::IqSample output{};
    for (size_t k = 0; k < segments_.size(); ++k) {
      const pg::IqSample sample = segments_[k]->next();
      if (k == chosen) output = sample;
    }
    ++index_;
    return {output.i, output.q};
  }
  const std::vector<int> &symbols() const { return segments_.front()->symbols(); }

 private:
  std::vector<uint64_t> step_samples_;
  std::vector<std::unique_ptr<pg::CpmModulator>> segments_;
  uint64_t index_ = 0;
};

// solo runs
std::vector<OutputBeat> beats_of(const std::vector<OutputBeat> &all, unsigned channel) {
  std::vector<OutputBeat> selected;
  for (const OutputBeat &beat : all)
    if (beat.id == channel) selected.push_back(beat);
  return selected;
}

// what the solo run of one neighbour and its comparison need from the shared run
struct Neighbour {
  unsigned channel = 0;
  pg::Config config;
  uint64_t seed = 0;
  std::vector<pg::Cplx> input;
  std::vector<OutputBeat> beats;
};

struct SharedRun {
  uint64_t cycles = 0;
  std::vector<std::pair<unsigned, pg::Profile>> profiles;
  std::vector<Neighbour> neighbours;
};

// Solo seeds are drawn in channel order from the shared bench, so every part replays the same solo runs.
SharedRun shared_run(Bench &bench, const std::vector<unsigned> &channels, const std::vector<pg::Config> &configs,
                     const std::vector<unsigned> &profiles) {
  SharedRun run;
  run.cycles = bench.cycle();
  for (unsigned slot : profiles) run.profiles.push_back({slot, bench.profile(slot)});
  for (size_t k = 0; k < channels.size(); ++k) {
    Neighbour neighbour;
    neighbour.channel = channels[k];
    neighbour.config = configs[k];
    neighbour.seed = bench.random()();
    neighbour.input = bench.channel(channels[k]).log;
    neighbour.beats = beats_of(bench.beat_record(), channels[k]);
    run.neighbours.push_back(std::move(neighbour));
  }
  return run;
}

// The channel's accepted input is replayed at its own rate into a fresh instance with every other
// channel disabled, and the whole output stream is returned.
std::vector<OutputBeat> solo_run(Bench &shared, const Neighbour &neighbour,
                                 const std::vector<std::pair<unsigned, pg::Profile>> &profiles, uint64_t budget) {
  const unsigned channel = neighbour.channel;
  const std::vector<pg::Cplx> &input = neighbour.input;
  Bench solo(coherent_build, neighbour.seed, budget);
  for (const auto &profile : profiles) solo.load_profile(profile.first, profile.second);
  solo.record_beats(true);
  auto replay = std::make_shared<ReplaySource>(input);
  start_channel(solo, channel, neighbour.config, replay);
  while (replay->left() > 0) solo.tick();
  solo.pause(channel);
  check_all(solo, 300000);

  char text[200];
  if (solo.sent(channel) != input.size() || replay->overrun()) {
    std::snprintf(text, sizeof text, "solo run of channel %u sent %" PRIu64 " of %zu samples", channel,
                  solo.sent(channel), input.size());
    shared.error(text);
  }
  if (solo.error_count()) {
    std::snprintf(text, sizeof text, "solo run of channel %u: %u scoreboard errors", channel, solo.error_count());
    shared.error(text);
  }
  return beats_of(solo.beat_record(), channel);
}

void compare_streams(Bench &bench, unsigned channel, const std::vector<OutputBeat> &shared,
                     const std::vector<OutputBeat> &solo) {
  char text[240];
  size_t wrong = 0;
  for (size_t k = 0; k < std::min(shared.size(), solo.size()); ++k) {
    const OutputBeat &a = shared[k], &b = solo[k];
    if (a.data == b.data && a.id == b.id && a.user == b.user) continue;
    if (++wrong <= 3) {
      std::snprintf(text, sizeof text,
                    "channel %u beat %zu: shared run 0x%08x tid %u tuser 0x%010" PRIx64 ", solo run 0x%08x tid %u "
                    "tuser 0x%010" PRIx64,
                    channel, k, a.data, a.id, a.user, b.data, b.id, b.user);
      bench.error(text);
    }
  }
  if (shared.size() != solo.size()) {
    std::snprintf(text, sizeof text, "channel %u: %zu beats in the shared run, %zu in its solo run", channel,
                  shared.size(), solo.size());
    bench.error(text);
  }
  if (shared.empty()) bench.error("channel " + std::to_string(channel) + " sent no beat");
  std::snprintf(text, sizeof text, "channel %u: %zu beats, %zu differ from its solo run", channel, shared.size(), wrong);
  bench.note(text);
}

void solo_comparisons(Bench &bench, const SharedRun &run, const std::vector<unsigned> &items) {
  const uint64_t budget = 2 * run.cycles + 400000;
  for (unsigned k : items) {
    const Neighbour &neighbour = run.neighbours[k];
    const std::vector<OutputBeat> solo = solo_run(bench, neighbour, run.profiles, budget);
    compare_streams(bench, neighbour.channel, neighbour.beats, solo);
  }
}

void compare_with_solo(Bench &bench, const std::vector<unsigned> &channels, const std::vector<pg::Config> &configs,
                       const std::vector<unsigned> &profiles) {
  std::vector<unsigned> items;
  for (unsigned k = 0; k < channels.size(); ++k) items.push_back(k);
  solo_comparisons(bench, shared_run(bench, channels, configs, profiles), items);
}

// shared-run file
const char kSharedRunTag[8] = {'P', 'G', 'S', 'H', 'A', 'R', 'E', '1'};
constexpr uint64_t kSharedRunEnd = 0x454E444F46525553ull;
constexpr uint64_t kSharedRunLimit = uint64_t(1) << 28;

class SharedRunWriter {
 public:
  explicit SharedRunWriter(const std::string &path) : out_(path, std::ios::binary | std::ios::trunc) {}
  void put(uint64_t value) { out_.write(reinterpret_cast<const char *>(&value), sizeof value); }
  void put(const std::string &text) {
    put(text.size());
    out_.write(text.data(), std::streamsize(text.size()));
  }
  void put_raw(const void *data, size_t bytes) { out_.write(static_cast<const char *>(data), std::streamsize(bytes)); }
  bool close() {
    out_.close();
    return bool(out_);
  }

 private:
  std::ofstream out_;
};

class SharedRunReader {
 public:
  explicit SharedRunReader(const std::string &path) : path_(path), in_(path, std::ios::binary) {}
  bool opened() const { return bool(in_); }
  uint64_t take() {
    uint64_t value = 0;
    take_raw(&value, sizeof value);
    return value;
  }
  uint64_t take_count() {
    const uint64_t count = take();
    if (count > kSharedRunLimit) throw TestFailure("shared-run file " + path_ + " is corrupt");
    return count;
  }
  std::string take_text() {
    std::string text(take_count(), '\0');
    take_raw(&text[0], text.size());
    return text;
  }
  void take_raw(void *data, size_t bytes) {
    if (!in_.read(static_cast<char *>(data), std::streamsize(bytes)))
      throw TestFailure("shared-run file " + path_ + " is short");
  }
  bool at_end() { return in_.peek() == std::char_traits<char>::eof(); }

 private:
  std::string path_;
  std::ifstream in_;
};

std::string shared_run_owner(const std::string &test) {
  return std::string(coherent_build ? "coherent." : "noncoherent.") + test + " seed " + std::to_string(test_seed);
}

// The file is written under another name and renamed, so a part that finds it finds it whole.
void write_shared_run(Bench &bench, const std::string &test, const SharedRun &run) {
  if (shared_run_file.empty()) throw TestFailure("part 1 of " + test + " needs --shared-run");
  const std::string partial = shared_run_file + ".partial";
  SharedRunWriter out(partial);
  out.put_raw(kSharedRunTag, sizeof kSharedRunTag);
  out.put(shared_run_owner(test));
  out.put(run.cycles);
  out.put(run.profiles.size());
  for (const auto &profile : run.profiles) {
    out.put(profile.first);
    out.put_raw(profile.second.words.data(), sizeof profile.second.words);
  }
  out.put(run.neighbours.size());
  for (const Neighbour &neighbour : run.neighbours) {
    out.put(neighbour.channel);
    out.put_raw(neighbour.config.reg.data(), sizeof neighbour.config.reg);
    out.put(neighbour.seed);
    out.put(neighbour.input.size());
    for (const pg::Cplx &sample : neighbour.input) {
      out.put(uint64_t(sample.i));
      out.put(uint64_t(sample.q));
    }
    out.put(neighbour.beats.size());
    for (const OutputBeat &beat : neighbour.beats) {
      out.put(beat.cycle);
      out.put(beat.id);
      out.put(beat.data);
      out.put(beat.user);
    }
  }
  out.put(kSharedRunEnd);
  if (!out.close() || std::rename(partial.c_str(), shared_run_file.c_str()) != 0)
    throw TestFailure("cannot write shared-run file " + shared_run_file);
  char text[200];
  std::snprintf(text, sizeof text, "shared run of %" PRIu64 " cycles written for %zu solo runs", run.cycles,
                run.neighbours.size());
  bench.note(text);
}

SharedRun read_shared_run(const std::string &test, const std::vector<unsigned> &channels) {
  if (shared_run_file.empty()) throw TestFailure("part " + std::to_string(part_index) + " of " + test +
                                                 " needs --shared-run");
  SharedRunReader in(shared_run_file);
  if (!in.opened()) throw TestFailure("shared-run file " + shared_run_file + " is missing");
  char tag[sizeof kSharedRunTag];
  in.take_raw(tag, sizeof tag);
  if (!std::equal(tag, tag + sizeof tag, kSharedRunTag))
    throw TestFailure("shared-run file " + shared_run_file + " is not a shared-run file");
  const std::string owner = in.take_text();
  if (owner != shared_run_owner(test))
    throw TestFailure("shared-run file " + shared_run_file + " was written for " + owner + ", not " +
                      shared_run_owner(test));
  SharedRun run;
  run.cycles = in.take();
  run.profiles.resize(in.take_count());
  for (auto &profile : run.profiles) {
    profile.first = unsigned(in.take());
    in.take_raw(profile.second.words.data(), sizeof profile.second.words);
  }
  run.neighbours.resize(in.take_count());
  if (run.neighbours.size() != channels.size())
    throw TestFailure("shared-run file " + shared_run_file + " holds another set of neighbours");
  for (size_t k = 0; k < channels.size(); ++k) {
    Neighbour &neighbour = run.neighbours[k];
    neighbour.channel = unsigned(in.take());
    if (neighbour.channel != channels[k])
      throw TestFailure("shared-run file " + shared_run_file + " holds another set of neighbours");
    in.take_raw(neighbour.config.reg.data(), sizeof neighbour.config.reg);
    neighbour.seed = in.take();
    neighbour.input.resize(in.take_count());
    for (pg::Cplx &sample : neighbour.input) {
      sample.i = int64_t(in.take());
      sample.q = int64_t(in.take());
    }
    neighbour.beats.resize(in.take_count());
    for (OutputBeat &beat : neighbour.beats) {
      beat.cycle = in.take();
      beat.id = unsigned(in.take());
      beat.data = uint32_t(in.take());
      beat.user = in.take();
    }
  }
  if (in.take() != kSharedRunEnd || !in.at_end())
    throw TestFailure("shared-run file " + shared_run_file + " is corrupt");
  return run;
}

// lag allowances in jobs
constexpr int64_t kStagingJobs = 2;
constexpr int64_t kWaitJobs = 3;
constexpr int64_t kFlightJobs = 3;

struct LagCheck {
  std::vector<unsigned> channels;
  std::array<int64_t, kChannels> worst_jobs{};
  std::array<int64_t, kChannels> worst_symbols{};
  std::array<unsigned, kChannels> measured{};
  unsigned samples = 0;

  void sample(Bench &bench) {
    ++samples;
    for (unsigned c : channels) {
      const uint32_t issued = bench.apb_read(channel_base(c) + kRegJobCount);
      const int64_t allowed = int64_t(bench.model_jobs(c));
      Channel &channel = bench.channel(c);
      if (channel.contexts.empty() || !channel.contexts.front().placed) continue;
      const Context &context = channel.contexts.front();
      ++measured[c];
      const int64_t word = 32 / context.model->bps();
      const int64_t decided = std::max<int64_t>(allowed - 36, 0);
      const int64_t job_lag = allowed - int64_t(issued);
      const int64_t symbol_lag = decided - int64_t(context.matched);
      const int64_t job_limit = kStagingJobs + kWaitJobs + allowed / 10000;
      const int64_t symbol_limit = kStagingJobs + kWaitJobs + kFlightJobs + 2 * word - 1 + decided / 10000;
      worst_jobs[c] = std::max(worst_jobs[c], job_lag);
      worst_symbols[c] = std::max(worst_symbols[c], symbol_lag);
      char text[200];
      if (job_lag > job_limit) {
        std::snprintf(text, sizeof text, "channel %u JOB_COUNT %u, input allows %" PRId64 " jobs (limit %" PRId64 " behind)",
                      c, issued, allowed, job_limit);
        bench.error(text);
      }
      if (symbol_lag > symbol_limit) {
        std::snprintf(text, sizeof text,
                      "channel %u: %" PRIu64 " decisions received, input allows %" PRId64 " (limit %" PRId64 " behind)", c,
                      context.matched, decided, symbol_limit);
        bench.error(text);
      }
    }
  }

  void report(Bench &bench) const {
    std::string jobs, symbols, counts;
    for (unsigned c : channels) {
      jobs += " " + std::to_string(worst_jobs[c]);
      symbols += " " + std::to_string(worst_symbols[c]);
      counts += " " + std::to_string(measured[c]);
    }
    bench.note("largest lag over " + std::to_string(samples) + " samples, jobs:" + jobs);
    bench.note("largest lag, decisions:" + symbols);
    bench.note("samples with a placed context:" + counts);

    // a channel whose context was never placed would otherwise report no lag
    for (unsigned c : channels)
      if (2 * measured[c] < samples) bench.error("lag of channel " + std::to_string(c) + " measured in fewer than half the samples");
  }
};

void run_sampled(Bench &bench, LagCheck &lag, uint64_t cycles, uint64_t interval = 10000) {
  for (uint64_t done = 0; done < cycles; done += interval) {
    bench.run(std::min(interval, cycles - done));
    lag.sample(bench);
  }
}

std::vector<unsigned> except(unsigned count, unsigned left_out) {
  std::vector<unsigned> channels;
  for (unsigned c = 0; c < count; ++c)
    if (c != left_out) channels.push_back(c);
  return channels;
}

// decisions of each context of a channel, split where the symbol number returns to 0
std::vector<std::vector<uint8_t>> contexts_of(const std::vector<OutputBeat> &beats, const std::vector<unsigned> &bps) {
  std::vector<std::vector<uint8_t>> contexts;
  for (const OutputBeat &beat : beats) {
    const unsigned count = unsigned(beat.user & 63);
    const uint64_t first = beat.user >> 6;
    if (first == 0 || contexts.empty()) contexts.emplace_back();
    const unsigned width = bps[std::min(contexts.size() - 1, bps.size() - 1)];
    for (unsigned k = 0; k < count; ++k) contexts.back().push_back(uint8_t(beat.data >> (k * width) & ((1u << width) - 1)));
  }
  return contexts;
}

enum class Disturbance { reconfigure, flood, noise };

// twelve channels at 10 Msym/s, one of them disturbed, the others against their solo runs
void test_isolation(Bench &bench, Disturbance kind) {
  const Mode gmsk = load_mode("gmsk", 0);
  const Mode quaternary = load_mode("3rc_h12", 2);
  bench.load_profile(gmsk.profile, gmsk.coefficients);
  bench.load_profile(quaternary.profile, quaternary.coefficients);
  bench.record_beats(true);
  bench.set_ready_probability(0.8);

  const unsigned disturbed = 4;
  const pg::Config config = mode_config(gmsk, kFullRate, 0x4000);
  for (unsigned c = 0; c < 12; ++c) {
    std::shared_ptr<SampleSource> source;
    if (c == disturbed && kind == Disturbance::noise)
      source = std::make_shared<NoiseSource>(1100 + c, 8000);
    else
      source = modulator(0x4000, 12.0 + c % 4, 1100 + c);
    start_channel(bench, c, config, source);
  }
  LagCheck lag;
  lag.channels = kind == Disturbance::flood ? except(12, disturbed) : except(12, 12);
  if (kind == Disturbance::flood) bench.uncheck(disturbed);
  run_sampled(bench, lag, 40000);

  char text[200];
  uint32_t jobs_before = 0;
  uint64_t flood_start = 0;
  if (kind == Disturbance::reconfigure) {
    bench.pause(disturbed);
    const pg::Config changed = mode_config(quaternary, kFullRate, 0x4000);
    if (!bench.commit(disturbed, changed).applied) bench.error("change to quaternary 3RC refused");
    bench.set_stream(disturbed, mode_source(quaternary, 14.0, 0.001, 1150), input_rate(changed));
  } else if (kind == Disturbance::flood) {
    jobs_before = bench.apb_read(channel_base(disturbed) + kRegJobCount);
    flood_start = bench.cycle();
    bench.set_flood(disturbed, true);
  }
  run_sampled(bench, lag, 80000);

  // the flooded channel still gets its configured rate
  if (kind == Disturbance::flood) {
    const uint32_t jobs_after = bench.apb_read(channel_base(disturbed) + kRegJobCount);
    const uint64_t cycles = bench.cycle() - flood_start;
    bench.set_flood(disturbed, false);
    bench.pause(disturbed);
    const int64_t owed = int64_t(cycles * kFullRate / kClockKhz);
    const int64_t issued = int64_t(jobs_after) - int64_t(jobs_before);
    const uint32_t drops = bench.apb_read(channel_base(disturbed) + kRegDropCount);
    std::snprintf(text, sizeof text,
                  "flooded channel: %" PRId64 " jobs in %" PRIu64 " cycles (rate owes %" PRId64 "), DROP_COUNT %u", issued,
                  cycles, owed, drops);
    bench.note(text);
    if (issued < owed - kStagingJobs - kWaitJobs - owed / 10000) bench.error("flooded channel fell behind its rate");
    if (drops == 0) bench.error("flood caused no drop");
  }
  check_all(bench, 300000);
  lag.report(bench);

  const std::vector<unsigned> neighbours = except(12, disturbed);
  compare_with_solo(bench, neighbours, std::vector<pg::Config>(neighbours.size(), config),
                    {gmsk.profile, quaternary.profile});
}

// one channel through GMSK, 3RC, 2RC and GMSK while eleven run at 10 Msym/s
void test_mode_change(Bench &bench) {
  const std::vector<Mode> modes = {load_mode("gmsk", 0), load_mode("3rc_h12", 2), load_mode("2rc_h14", 1),
                                   load_mode("gmsk", 0)};
  const unsigned changed = 6;
  const std::vector<unsigned> neighbours = except(12, changed);

  // later parts only make their share of the solo runs
  if (part_index > 1) {
    solo_comparisons(bench, read_shared_run("mode_change", neighbours), part_share(unsigned(neighbours.size()), 2));
    return;
  }

  for (unsigned k = 0; k < 3; ++k) bench.load_profile(modes[k].profile, modes[k].coefficients);
  bench.record_beats(true);
  bench.set_ready_probability(0.8);

  // high Es/N0 and a carrier offset of 1e-3 cycles per symbol, so every error after lock is a fault
  const double es_n0_db = 20.0;
  const double freq_offset = 0.001;
  const double ber_limit = 2e-3;
  const size_t min_compared = 300;

  const pg::Config neighbour = mode_config(modes[0], kFullRate, 0x4000);
  for (unsigned c : except(12, changed))
    start_channel(bench, c, neighbour, modulator(0x4000, 13.0 + c % 3, 1200 + c));

  std::vector<std::shared_ptr<ModulatorSource>> sources;
  std::vector<int64_t> lock_job(modes.size(), -1);
  std::vector<unsigned> bps;
  LagCheck lag;
  lag.channels = except(12, 12);
  for (size_t m = 0; m < modes.size(); ++m) {
    const pg::Config config = mode_config(modes[m], kFullRate, 0x4000);
    sources.push_back(mode_source(modes[m], es_n0_db, freq_offset, 1250 + m));
    bps.push_back(modes[m].coefficients.bps());
    if (m == 0) {
      start_channel(bench, changed, config, sources.back());
    } else {
      bench.pause(changed);
      if (!bench.commit(changed, config).applied) bench.error("commit to " + modes[m].name + " refused");
      bench.set_stream(changed, sources.back(), input_rate(config));
    }

    // six monitor windows per mode, and at least the 4,000 symbols that acquisition may take plus 1,000
    const std::string window_key =
        !coherent_build && modes[m].loop.has("lock_window_nc") ? "lock_window_nc" : "lock_window";
    const uint64_t symbols = std::max<uint64_t>(6 * uint64_t(modes[m].loop.number(window_key)), 5000);
    const uint64_t end = bench.cycle() + symbols * kCyclesPerSymbol;

    // the neighbours stop one window into the last mode, which shortens their solo runs
    const uint64_t neighbours_stop = m + 1 == modes.size() ? bench.cycle() + symbols / 6 * kCyclesPerSymbol : end;
    bool stopped = false;
    while (bench.cycle() < end) {
      if (!stopped && bench.cycle() >= neighbours_stop) {
        for (unsigned c : except(12, changed)) bench.pause(c);
        lag.channels = {changed};
        stopped = true;
      }
      bench.run(3000);
      const uint32_t status = bench.apb_read(channel_base(changed) + kRegStatus);
      if (lock_job[m] < 0 && ((status >> 4) & 3) == 2)
        lock_job[m] = bench.apb_read(channel_base(changed) + kRegJobCount);
      if (bench.cycle() % 30000 < 3000) lag.sample(bench);
    }
  }
  check_all(bench, 300000);
  lag.channels = except(12, 12);
  lag.report(bench);

  const std::vector<std::vector<uint8_t>> decided = contexts_of(beats_of(bench.beat_record(), changed), bps);
  char text[240];
  if (decided.size() != modes.size()) {
    std::snprintf(text, sizeof text, "channel %u: %zu contexts in its output, expected %zu", changed, decided.size(),
                  modes.size());
    bench.error(text);
  }
  for (size_t m = 0; m < std::min(decided.size(), modes.size()); ++m) {
    if (lock_job[m] < 0) {
      bench.error(modes[m].name + " segment never reached tracking");
      continue;
    }
    int lag_symbols = 0;
    size_t compared = 0;
    const unsigned errors = count_errors(decided[m], sources[m]->symbols(), size_t(lock_job[m]), &lag_symbols, &compared);
    const double ber = compared ? double(errors) / double(compared) : 1.0;
    std::snprintf(text, sizeof text, "%s: %zu decisions, tracking from job %" PRId64 ", BER %.2e (%u of %zu, lag %d)",
                  modes[m].name.c_str(), decided[m].size(), lock_job[m], ber, errors, compared, lag_symbols);
    bench.note(text);
    if (compared < min_compared || ber > ber_limit)
      bench.error(modes[m].name + " decisions after lock: BER above " + std::to_string(ber_limit) + " or too few");
  }

  const SharedRun run = shared_run(bench, neighbours, std::vector<pg::Config>(neighbours.size(), neighbour), {0, 1, 2});
  if (part_index == 1)
    write_shared_run(bench, "mode_change", run);
  else
    solo_comparisons(bench, run, part_share(unsigned(neighbours.size())));
}

// grant-to-write-back latency of the build
uint64_t write_back_latency() { return coherent_build ? 88 : 93; }

struct Poll {
  uint64_t cycle;
  uint32_t jobs;
  uint64_t sent;
};

// a 50 ksym/s channel beside eleven at 10 Msym/s, fed in bursts, with JOB_COUNT polled back to back
void test_slow_channel(Bench &bench) {
  const Mode gmsk = load_mode("gmsk", 0);
  bench.load_profile(gmsk.profile, gmsk.coefficients);
  bench.set_ready_probability(0.9);
  const unsigned slow = 13;
  for (unsigned c = 0; c < 11; ++c)
    start_channel(bench, c, mode_config(gmsk, kFullRate, 0x4000), modulator(0x4000, 13.0, 1300 + c));

  const pg::Config config = mode_config(gmsk, kSlowRate, 0x4000);
  if (!bench.commit(slow, config).applied) throw TestFailure("commit of the slow channel refused");
  const uint64_t enabled = bench.cycle();
  auto source = modulator(0x4000, 14.0, 1350);
  bench.set_stream(slow, source, 0);

  // idle until the credit has saturated, then bursts of 96 samples every 300,000 cycles
  const uint32_t base = channel_base(slow);
  const uint64_t burst = 96, period = 300000, bursts = 4;
  std::vector<Poll> polls;
  uint64_t next_burst = bench.cycle() + 50000, target = 0;
  bool flooding = false;
  const uint64_t end = next_burst + bursts * period;
  while (bench.cycle() < end) {
    const uint32_t jobs = bench.apb_read(base + kRegJobCount);
    polls.push_back({bench.cycle(), jobs, bench.sent(slow)});
    if (flooding && bench.sent(slow) >= target) {
      bench.set_flood(slow, false);
      flooding = false;
    }
    if (!flooding && bench.cycle() >= next_burst && next_burst < end) {
      target = bench.sent(slow) + burst;
      next_burst += period;
      bench.set_flood(slow, true);
      flooding = true;
    }
  }
  bench.set_flood(slow, false);
  check_all(bench, 400000);

  // the partial word is flushed by disabling the channel
  const uint32_t total_jobs = bench.apb_read(base + kRegJobCount);
  pg::Config disabled = config;
  disabled.reg[pg::REG_CTRL] &= ~1u;
  if (!bench.commit(slow, disabled).applied) bench.error("disable of the slow channel refused");
  bench.run(2000);
  const size_t decisions = bench.decisions(slow).size();
  char text[240];
  std::snprintf(text, sizeof text, "slow channel: %u jobs, %zu decisions received and checked, %" PRIu64 " samples",
                total_jobs, decisions, bench.sent(slow));
  bench.note(text);
  if (total_jobs < 72 || decisions + 36 != total_jobs) bench.error("slow channel decisions missing or too few");

  // sample ends per job from an own model run on the same input
  pg::ChannelModel model(coherent_build, config, bench.profile(gmsk.profile));
  for (const pg::Cplx &sample : bench.channel(slow).log) model.push(int16_t(sample.i), int16_t(sample.q));
  while (model.jobs() < total_jobs && model.step()) {
  }
  if (model.jobs() != total_jobs) bench.error("model cannot reach JOB_COUNT of the slow channel");

  const auto accepted_by = [&](uint64_t index) -> int64_t {
    for (const Poll &poll : polls)
      if (poll.sent > index) return int64_t(poll.cycle);
    return -1;
  };
  std::vector<int64_t> grant(total_jobs, -1);
  for (const Poll &poll : polls)
    for (uint32_t k = 0; k < std::min(poll.jobs, total_jobs); ++k)
      if (grant[k] < 0) grant[k] = int64_t(poll.cycle);

  const int64_t gain = int64_t((uint64_t(kSlowRate) * 7606) >> 8);
  const int64_t one = int64_t(1) << 24, ceiling = int64_t(4) << 24;
  const int64_t latency = int64_t(write_back_latency());
  int64_t credit = 0, credit_cycle = int64_t(enabled);
  int64_t worst = -1, worst_bound = 0, worst_margin = INT64_MIN, worst_funded = -1, worst_funded_bound = 0;
  unsigned measured = 0, early = 0;
  for (uint32_t k = 0; k < model.jobs() && k < total_jobs; ++k) {
    if (grant[k] < 0) break;
    const int64_t head = k ? model.sample_end(k - 1) + 1 : 0;
    const int64_t arrival = accepted_by(uint64_t(head + 19));
    int64_t backlogged = arrival;
    if (k) backlogged = std::max(backlogged, grant[k - 1]);

    // credit lower bound up to the backlog point
    const auto advance_credit = [&](int64_t cycle) {
      if (cycle > credit_cycle) credit = std::min(ceiling, credit + gain * (cycle - credit_cycle));
      credit_cycle = std::max(credit_cycle, cycle);
    };
    if (arrival >= 0 && backlogged <= grant[k]) {
      advance_credit(backlogged);
      const int64_t wait_credit = credit >= one ? 0 : (one - credit + 4 * gain - 1) / (4 * gain);
      const int64_t wait_spacing = k ? std::max<int64_t>(0, (grant[k - 1] + 32 - backlogged + 3) / 4) : 0;
      int64_t wait_flight = 0;
      for (uint32_t j = 0; j < k; ++j)
        if (grant[j] + latency > backlogged) {
          wait_flight = (grant[j] + latency - backlogged + 3) / 4;
          break;
        }
      const int64_t bound = 4 * (std::max({wait_credit, wait_spacing, wait_flight}) + 15);
      const int64_t wait = grant[k] - backlogged;
      ++measured;
      if (wait - bound > worst_margin) worst_margin = wait - bound;
      if (wait > worst) {
        worst = wait;
        worst_bound = bound;
      }
      if (wait_credit == 0 && wait > worst_funded) {
        worst_funded = wait;
        worst_funded_bound = bound;
      }
      if (wait > bound) {
        std::snprintf(text, sizeof text,
                      "slow channel job %u: granted %" PRId64 " cycles after it was backlogged, bound %" PRId64
                      " (Wc %" PRId64 ", Ws %" PRId64 ", Wf %" PRId64 " slots)",
                      k, wait, bound, wait_credit, wait_spacing, wait_flight);
        bench.error(text);
      }
    } else {
      ++early;
    }
    advance_credit(grant[k]);
    credit = std::max<int64_t>(0, credit - one);
  }
  if (measured == 0) worst_margin = 0;
  std::snprintf(text, sizeof text,
                "slow channel waits: %u jobs measured, %u granted before their 20th sample; longest %" PRId64
                " cycles against a bound of %" PRId64 ", smallest slack %" PRId64 " cycles",
                measured, early, worst, worst_bound, -worst_margin);
  bench.note(text);
  std::snprintf(text, sizeof text, "longest wait with credit at hand: %" PRId64 " cycles against a bound of %" PRId64,
                worst_funded, worst_funded_bound);
  bench.note(text);
  if (measured < 40) bench.error("too few slow-channel jobs measured");
}

// one soft reset as seen in the bench's record of beat and access cycles
struct ResetWindow {
  uint64_t command_cycle = 0;
  uint64_t pending_cycle = 0;
  uint64_t done_cycle = 0;
  uint64_t first = 0;
  uint64_t fewest = 0;
  uint64_t most = 0;
};

// Bounds the samples dropped between a DROP_COUNT read before the CMD write and the next one
// after the reset end, from the accesses recorded from index from_access on. The reset ends in a
// cycle after the last STATUS read that showed it pending and no later than the first that showed
// it done, so beats between those two reads may fall on either side. Overflow drops are ruled out
// rather than modelled, so a window in which they could occur fails the test.
ResetWindow reset_drops(Bench &bench, unsigned channel, size_t from_access) {
  const uint32_t base = channel_base(channel);
  const std::vector<ApbAccess> &accesses = bench.apb_record();
  const std::vector<uint64_t> &arrivals = bench.arrival_cycles();
  size_t k = from_access;
  auto next = [&](const std::string &what, std::function<bool(const ApbAccess &)> match) {
    while (k < accesses.size() && !match(accesses[k])) ++k;
    if (k == accesses.size()) throw TestFailure("channel " + std::to_string(channel) + " reset: no " + what + " recorded");
    return accesses[k++].cycle;
  };
  auto drop_read = [&](const ApbAccess &access) { return !access.write && access.address == base + kRegDropCount; };
  auto beats_before = [&](uint64_t cycle) {
    return uint64_t(std::lower_bound(arrivals.begin(), arrivals.end(), cycle) - arrivals.begin());
  };

  ResetWindow window;
  const uint64_t opened = next("DROP_COUNT read before the CMD write", drop_read);
  window.command_cycle = next("CMD.reset write", [&](const ApbAccess &access) {
    return access.write && access.address == base + kRegCmd && (access.data & 2);
  });
  window.pending_cycle = window.command_cycle;
  window.done_cycle = next("STATUS read with reset_done set", [&](const ApbAccess &access) {
    if (access.write || access.address != base + kRegStatus) return false;
    if (access.data & 8) return true;
    window.pending_cycle = access.cycle;
    return false;
  });
  const uint64_t closed = next("DROP_COUNT read after the reset", drop_read);

  window.first = beats_before(window.command_cycle);
  window.fewest = beats_before(window.pending_cycle + 1) - window.first;
  window.most = beats_before(window.done_cycle) - window.first;
  const uint64_t kept = beats_before(closed) - beats_before(window.done_cycle);
  char text[200];
  if (window.first != beats_before(opened)) {
    std::snprintf(text, sizeof text,
                  "channel %u sent %" PRIu64 " samples between the DROP_COUNT read and CMD.reset, so overflow drops "
                  "cannot be predicted", channel, window.first - beats_before(opened));
    throw TestFailure(text);
  }
  // the partition is empty at the reset end, so its first 256 samples cannot overflow
  if (kept > 256) {
    std::snprintf(text, sizeof text,
                  "channel %u kept %" PRIu64 " samples after the reset before DROP_COUNT was read, so overflow drops "
                  "cannot be ruled out", channel, kept);
    throw TestFailure(text);
  }
  if (!bench.channel(channel).active.enable())
    throw TestFailure("channel " + std::to_string(channel) + " is disabled, so its samples are dropped for another reason");
  return window;
}

// repeated soft reset of one channel among twelve at 10 Msym/s
void test_reset_neighbours(Bench &bench) {
  const Mode gmsk = load_mode("gmsk", 0);
  bench.load_profile(gmsk.profile, gmsk.coefficients);
  bench.record_beats(true);
  bench.set_ready_probability(0.8);
  const unsigned target = 9;
  const pg::Config config = mode_config(gmsk, kFullRate, 0x4000);
  const uint32_t base = channel_base(target);
  bench.record_timing(target);
  for (unsigned c = 0; c < 12; ++c) start_channel(bench, c, config, modulator(0x4000, 13.0, 1400 + c));

  char text[240];
  unsigned hits = 0, exact = 0;
  const unsigned resets = 5;
  std::vector<std::pair<uint64_t, uint64_t>> starts;
  std::vector<std::string> traces;
  for (unsigned round = 0; round < resets; ++round) {
    std::uniform_int_distribution<uint64_t> wait(20000, 35000);
    bench.run(wait(bench.random()));

    // The input is paused across the CMD write so that every sample after it is known to arrive
    // during or after the reset, then flooded so that samples arrive in most cycles around its end.
    bench.pause(target);
    const size_t accesses = bench.apb_record().size();
    const uint32_t drops_before = bench.apb_read(base + kRegDropCount);
    bench.apb_write(base + kRegCmd, 2);
    bench.resume(target);
    bench.set_flood(target, true);
    std::vector<Poll> polls;
    uint32_t status = 0;
    for (unsigned poll = 0;; ++poll) {
      status = bench.apb_read(base + kRegStatus);
      polls.push_back({bench.cycle(), status, bench.sent(target)});
      if (!(status & 4) && (status & 8)) break;
      if (poll > 20000) throw TestFailure("soft reset never completed");
    }
    bench.apb_write(base + 0x0C, config.reg[pg::REG_FREQ_INIT]);
    const uint32_t shadow = bench.apb_read(base + 0x0C);
    bench.set_flood(target, false);
    const uint32_t drops = bench.apb_read(base + kRegDropCount) - drops_before;

    const ResetWindow window = reset_drops(bench, target, accesses);
    const uint64_t first = window.first;
    const uint64_t start = first + drops;
    starts.push_back({first, start});
    std::string trace = "CMD sampled in cycle " + std::to_string(window.command_cycle) +
                        ", reset_done first read in cycle " + std::to_string(window.done_cycle) +
                        ", STATUS reads (cycle:status:samples since)";
    for (const Poll &poll : polls)
      trace += " " + std::to_string(poll.cycle) + ":" + std::to_string(poll.jobs) + ":" + std::to_string(poll.sent - first);
    trace += ", last STATUS read without reset_done in cycle " + std::to_string(window.pending_cycle) +
             ", beats (sample since:cycle)";
    const std::vector<uint64_t> &arrivals = bench.arrival_cycles();
    for (uint64_t k = start - std::min<uint64_t>(3, drops); k < std::min<uint64_t>(start + 3, arrivals.size()); ++k)
      trace += " " + std::to_string(k - first) + ":" + std::to_string(arrivals[k]);
    traces.push_back(trace);
    exact += window.fewest == window.most;
    if (drops < window.fewest || drops > window.most) {
      std::snprintf(text, sizeof text,
                    "reset %u: DROP_COUNT rose by %u, the beat record gives %" PRIu64 " to %" PRIu64 " drops", round,
                    drops, window.fewest, window.most);
      bench.error(text);
      bench.note(trace);
    }
    bench.restart_context(target, start);
    bench.clear_counters(target);
    if (shadow != config.reg[pg::REG_FREQ_INIT]) bench.error("shadow write right after the reset was lost");

    const uint64_t seen_before = polls.size() > 1 ? polls[polls.size() - 2].sent : first;
    const uint64_t seen_done = polls.back().sent;
    hits += seen_done > seen_before;
    std::snprintf(text, sizeof text,
                  "reset %u: %zu STATUS reads, %" PRIu64 " samples dropped, first kept sample %" PRIu64
                  ", samples %" PRIu64 " to %" PRIu64 " arrived in the read that saw it end",
                  round, polls.size(), uint64_t(drops), start - first, seen_before - first, seen_done - first);
    bench.note(text);
  }
  std::snprintf(text, sizeof text, "%u of %u resets had an input beat in the read that saw the reset end", hits, resets);
  bench.note(text);
  std::snprintf(text, sizeof text, "%u of %u resets had no beat between the last pending and first done STATUS reads, "
                "so their drop count was predicted exactly", exact, resets);
  bench.note(text);
  if (exact == 0) bench.error("no reset had its drop count predicted exactly");
  if (hits == 0) bench.error("no input beat arrived at the end of any reset");
  bench.run(30000);
  check_all(bench, 300000);
  if (bench.apb_read(base + kRegEvent) & 0x40) bench.apb_write(base + kRegEvent, 0x40);

  // where a context after a reset differs from the model, find the input start that explains it
  const std::vector<std::vector<uint8_t>> contexts = contexts_of(beats_of(bench.beat_record(), target), {1});
  const std::vector<pg::Cplx> &log = bench.channel(target).log;

  // every reset is followed by at least 20,000 cycles (333 symbols) of input, so each context after
  // one must hold several words, and an empty one would match the model at every shift
  const size_t least_decisions = 200;
  if (contexts.size() != resets + 1) {
    std::snprintf(text, sizeof text, "channel %u: %zu contexts in its output, expected %u", target, contexts.size(),
                  resets + 1);
    bench.error(text);
  }
  for (size_t round = 0; round + 1 < contexts.size(); ++round)
    if (contexts[round + 1].size() < least_decisions) {
      std::snprintf(text, sizeof text, "reset %zu: %zu decisions after it, expected at least %zu", round,
                    contexts[round + 1].size(), least_decisions);
      bench.error(text);
    }
  for (size_t round = 0; round < starts.size() && round + 1 < contexts.size(); ++round) {
    const std::vector<uint8_t> &seen = contexts[round + 1];
    std::string matches;
    bool expected_matches = false;
    for (int64_t shift = -8; shift <= 8; ++shift) {
      const int64_t from = int64_t(starts[round].second) + shift;
      if (from < 0) continue;
      pg::ChannelModel model(coherent_build, config, bench.profile(gmsk.profile));
      size_t fed = size_t(from);
      while (model.decisions().size() < seen.size() && fed < log.size()) {
        model.push(int16_t(log[fed].i), int16_t(log[fed].q));
        ++fed;
        while (model.step()) {
        }
      }
      if (model.decisions().size() < seen.size()) continue;
      if (!std::equal(seen.begin(), seen.end(), model.decisions().begin())) continue;
      matches += " " + std::to_string(shift);
      expected_matches |= shift == 0;
    }
    if (!expected_matches) {
      std::snprintf(text, sizeof text,
                    "reset %zu: %zu decisions after the reset match the model only for input starts shifted by [%s ] samples",
                    round, seen.size(), matches.c_str());
      bench.error(text);
      bench.note(traces[round]);
    }
  }

  const std::vector<unsigned> neighbours = except(12, target);
  compare_with_solo(bench, neighbours, std::vector<pg::Config>(neighbours.size(), config), {0});
}

// errors of decisions [from, to) against the transmitted symbols at their own best lag
unsigned range_errors(const std::vector<uint8_t> &received, const std::vector<int> &sent, size_t from, size_t to,
                      size_t *compared) {
  to = std::min(to, received.size());
  *compared = 0;
  if (from >= to) return 0;
  const std::vector<uint8_t> part(received.begin() + long(from), received.begin() + long(to));
  const size_t offset = std::min(from, sent.size());
  const std::vector<int> reference(sent.begin() + long(offset), sent.end());
  int lag = 0;
  return count_errors(part, reference, 0, &lag, compared);
}

// Timing slips from a sample-rate offset in each direction and from a series of abrupt steps. The carrier
// offset is zero and the frequency loop is off, so that the held FDD estimate plays no part, and the
// tracking timing gain is set to the acquisition gain to keep the ramp error near 0.08 symbols.
void test_timing_slip(Bench &bench) {
  const Mode gmsk = load_mode("gmsk", 0);
  bench.load_profile(gmsk.profile, gmsk.coefficients);
  bench.set_ready_probability(0.9);
  const double es_n0_db = 20.0;
  const double ber_limit = 1e-3;
  const size_t window = 200;
  const uint64_t symbols = 6000;

  // Seven steps of -0.3 symbol move the timing estimate by 2.1 symbols in all, more than its range
  // of two symbols, so they must wrap it at least once whatever point the loop locked to.
  std::vector<size_t> step_symbols;
  for (size_t symbol = 1500; symbol <= 5100; symbol += 600) step_symbols.push_back(symbol);

  struct Case {
    unsigned channel;
    uint32_t sps;
    double rate_ppm;
    double step;
    std::shared_ptr<SampleSource> source;
    const std::vector<int> *sent;
    pg::Config config;
  };
  std::vector<Case> cases = {{2, 0x4000, 1500.0, 0.0, {}, nullptr, {}},
                             {7, 0x5A3C, -1500.0, 0.0, {}, nullptr, {}},
                             {11, 0x4000, 0.0, -0.3, {}, nullptr, {}}};
  for (Case &test : cases) {
    pg::CpmSettings settings = gmsk.signal;
    settings.sps = uint16_t(test.sps);
    settings.rate_offset_ppm = test.rate_ppm;
    settings.timing_offset = test.step != 0.0 ? 0.3 : 0.5;
    settings.phase_offset = 1.0;
    settings.noise = true;
    settings.es_n0_db = es_n0_db;
    settings.seed = 1500 + test.channel;
    if (test.step != 0.0) {
      std::vector<uint64_t> step_samples;
      for (size_t symbol : step_symbols) step_samples.push_back(symbol * test.sps / 4096);
      auto source = std::make_shared<TimingStepSource>(settings, test.step, step_samples);
      test.sent = &source->symbols();
      test.source = source;
    } else {
      auto source = std::make_shared<ModulatorSource>(settings);
      test.sent = &source->symbols();
      test.source = source;
    }
    test.config = mode_config(gmsk, kFullRate, test.sps);
    test.config.reg[pg::REG_GAIN_TIMING_TRK] = test.config.reg[pg::REG_GAIN_TIMING_ACQ];
    test.config.reg[pg::REG_GAIN_FREQ_ACQ] = 0;
    test.config.reg[pg::REG_GAIN_FREQ_TRK] = 0;
    start_channel(bench, test.channel, test.config, test.source);
  }
  bench.run(symbols * kCyclesPerSymbol);
  check_all(bench, 300000);

  char text[240];
  for (const Case &test : cases) {
    const uint32_t base = channel_base(test.channel);
    const uint32_t jobs = bench.apb_read(base + kRegJobCount);
    const uint32_t slips = bench.apb_read(base + kRegSlipCount);

    // slip jobs and lock state from an own model run on the accepted input
    pg::ChannelModel model(coherent_build, test.config, bench.profile(gmsk.profile));
    model.set_trace(true);
    for (const pg::Cplx &sample : bench.channel(test.channel).log) model.push(int16_t(sample.i), int16_t(sample.q));
    while (model.jobs() < jobs && model.step()) {
    }
    std::vector<uint64_t> slip_jobs;
    int64_t locked = -1;
    for (const pg::JobTrace &job : model.trace()) {
      if (job.slip) slip_jobs.push_back(job.job);
      if (locked < 0 && job.lock_state == 2) locked = int64_t(job.job);
    }
    std::snprintf(text, sizeof text,
                  "channel %u (%+.0f ppm, step %+.2f symbols): SLIP_COUNT %u, model %" PRIu64 " slips in %u jobs, "
                  "tracking from job %" PRId64,
                  test.channel, test.rate_ppm, test.step, slips, model.slips(), jobs, locked);
    bench.note(text);
    if (model.jobs() != jobs) bench.error("model cannot reach JOB_COUNT");
    if (slips != model.slips()) bench.error("SLIP_COUNT differs from the model");
    if (test.rate_ppm != 0.0 && model.slips() < 5) bench.error("rate offset gave fewer than 5 slips");
    if (locked < 0) {
      bench.error("channel " + std::to_string(test.channel) + " never reached tracking");
      continue;
    }

    // every decision after lock, with the step channel split at its step, then a window after each slip
    const std::vector<uint8_t> received = bench.decisions(test.channel);
    std::vector<std::pair<size_t, size_t>> ranges;
    size_t from = size_t(locked);
    if (test.step != 0.0)
      for (size_t symbol : step_symbols)
        if (symbol > from) {
          ranges.push_back({from, symbol});
          from = symbol;
        }
    ranges.push_back({from, received.size()});
    size_t errors = 0, counted = 0;
    for (const auto &range : ranges) {
      size_t compared = 0;
      errors += range_errors(received, *test.sent, range.first, range.second, &compared);
      counted += compared;
    }
    std::snprintf(text, sizeof text, "channel %u after lock: %zu errors in %zu decisions", test.channel, errors, counted);
    bench.note(text);
    if (counted < 2000 || double(errors) > ber_limit * double(counted))
      bench.error("BER above " + std::to_string(ber_limit) + " after lock, or too few decisions");

    size_t slip_errors = 0, slip_counted = 0;
    unsigned windows = 0, after_step = 0;
    for (uint64_t job : slip_jobs) {
      if (int64_t(job) < locked || job + window > received.size()) continue;
      size_t compared = 0;
      slip_errors += range_errors(received, *test.sent, size_t(job), size_t(job) + window, &compared);
      slip_counted += compared;
      ++windows;
      after_step += job >= step_symbols.front();
    }
    std::snprintf(text, sizeof text,
                  "channel %u: %u slips after lock (%u after symbol %zu), %zu errors in the %zu decisions right after "
                  "them",
                  test.channel, windows, after_step, step_symbols.front(), slip_errors, slip_counted);
    bench.note(text);
    if (double(slip_errors) > ber_limit * double(slip_counted)) bench.error("BER above the limit right after slips");

    // the windows after slips are only checked where slips happen in tracking
    if (test.rate_ppm != 0.0 && windows < 5) bench.error("fewer than 5 slips in tracking with a full window after them");
    if (test.step != 0.0 && after_step == 0) bench.error("the timing steps gave no slip in tracking");
  }
}

const TestRegistration isolate_reconfigure_test("isolate_reconfigure", 2000000,
                                                [](Bench &b) { test_isolation(b, Disturbance::reconfigure); });
const TestRegistration isolate_flood_test("isolate_flood", 2000000, [](Bench &b) { test_isolation(b, Disturbance::flood); });
const TestRegistration isolate_noise_test("isolate_noise", 2000000, [](Bench &b) { test_isolation(b, Disturbance::noise); });
const TestRegistration mode_change_test("mode_change", 3000000, test_mode_change, 4);
const TestRegistration slow_channel_test("slow_channel", 3000000, test_slow_channel);
const TestRegistration reset_neighbours_test("reset_neighbours", 2000000, test_reset_neighbours);
const TestRegistration timing_slip_test("timing_slip", 2000000, test_timing_slip);

}  // namespace
