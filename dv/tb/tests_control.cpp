#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "top_tests.h"

using namespace tb;

namespace {

constexpr uint32_t kEventApplied = 1u << 0;
constexpr uint32_t kEventResults = (1u << 2) | (1u << 3) | (1u << 4) | (1u << 7);
constexpr uint32_t kStatusPending = 1u << 1;
constexpr uint32_t kRegIrqChannels = 0x014;
constexpr uint32_t kCounters[4] = {kRegSlipCount, kRegLockCount, kRegLossCount, kRegFalseCount};

// modulated samples kept so that a model can run ahead of the design
class LookaheadSource : public SampleSource {
 public:
  explicit LookaheadSource(std::shared_ptr<ModulatorSource> source) : source_(std::move(source)) {}
  pg::Cplx next() override { return peek(served_++); }
  size_t served() const { return served_; }
  pg::Cplx peek(size_t index) {
    while (samples_.size() <= index) samples_.push_back(source_->next());
    return samples_[index];
  }

 private:
  std::shared_ptr<ModulatorSource> source_;
  std::vector<pg::Cplx> samples_;
  size_t served_ = 0;
};

uint32_t read_channel(Bench &bench, unsigned channel, uint32_t offset) {
  return bench.apb_read(channel_base(channel) + offset);
}

void start_full_load(Bench &bench, const Gmsk &gmsk, unsigned channels, uint64_t seed) {
  bench.load_profile(0, gmsk.profile);
  for (unsigned c = 0; c < channels; ++c)
    start_channel(bench, c, gmsk_config(gmsk.loop, 0, 10000, 0x4000), modulator(0x4000, 14.0, seed + c));
}

// Stall m_axis until a full-rate channel gets at most half its jobs, which happens only once the
// output reserve holds back grants. Jobs never stop completely, because a grant needs one entry more
// than the jobs in flight.
bool stall_to_reserve(Bench &bench, unsigned probe) {
  bench.set_ready_probability(0.0);
  bench.run(3000);
  uint32_t last = read_channel(bench, probe, kRegJobCount);
  std::string counts = std::to_string(last);
  for (unsigned poll = 0; poll < 12; ++poll) {
    bench.run(600);
    const uint32_t now = read_channel(bench, probe, kRegJobCount);
    counts += " " + std::to_string(now);
    if (now - last <= 5) return true;
    last = now;
  }
  bench.note("JOB_COUNT of channel " + std::to_string(probe) + " every 600 cycles of the stall: " + counts);
  return false;
}

// decisions the model makes in a channel's first context up to a job
uint64_t decisions_at_job(Bench &bench, unsigned c, uint64_t jobs) {
  Channel &channel = bench.channel(c);
  const Context &context = channel.contexts.front();
  pg::ChannelModel model = *context.model;
  for (size_t k = context.start + model.samples_pushed(); k < channel.log.size(); ++k)
    model.push(int16_t(channel.log[k].i), int16_t(channel.log[k].q));
  while (model.jobs() < jobs && model.step()) {
  }
  if (model.jobs() != jobs) bench.error("model cannot reach job " + std::to_string(jobs));
  return model.decisions().size();
}

void report(Bench &bench) {
  char text[96];
  std::snprintf(text, sizeof text, "%" PRIu64 " beats, %" PRIu64 " stalled cycles", bench.out_beats(),
                bench.stall_cycles());
  bench.note(text);
}

// output queue filled to its reserve by long stalls, every word against the model
void test_reserve_fill(Bench &bench) {
  const Gmsk gmsk = load_gmsk();
  start_full_load(bench, gmsk, 12, 700);
  bench.set_ready_probability(1.0);
  bench.run(20000);
  for (unsigned round = 0; round < 3; ++round) {
    if (!stall_to_reserve(bench, round)) bench.error("jobs did not stop in the stall, the reserve was not reached");
    bench.set_ready_probability(1.0);
    bench.run(20000);
  }
  check_all(bench, 300000);
  report(bench);
}

// a commit's flush racing the grants at the reserve while the sink takes single beats in one slot phase
void test_reserve_race(Bench &bench) {
  const Gmsk gmsk = load_gmsk();
  start_full_load(bench, gmsk, 12, 720);
  bench.set_ready_probability(1.0);
  bench.run(20000);

  // the second configuration starts a new context at the same input rate
  const pg::Config first = gmsk_config(gmsk.loop, 0, 10000, 0x4000);
  const pg::Config second = gmsk_config(gmsk.loop, 0, 8000, 0x5000);
  // a beat every 140 to 180 cycles matches what twelve channels make, so the queue stays at its reserve
  std::uniform_int_distribution<uint64_t> gap(35, 45);
  unsigned reached = 0;
  for (unsigned round = 0; round < 16; ++round) {
    const unsigned phase = round % 4;
    const unsigned lead = (round / 4 + round) % 4;
    const unsigned target = 2 + round % 8;
    const bool disable = round % 2;
    if (disable) bench.pause(target);
    reached += stall_to_reserve(bench, target == 2 ? 3 : 2);

    uint64_t next = bench.cycle() + 4 * gap(bench.random());
    std::mt19937_64 &random = bench.random();
    bench.set_ready_pattern([&next, &random, &gap, phase](uint64_t cycle) {
      if (cycle < next || cycle % 4 != phase) return false;
      next = cycle + 4 * gap(random);
      return true;
    });
    bench.run(lead);
    pg::Config change = bench.channel(target).active.symrate() == 10000 ? second : first;
    if (disable) {
      change = bench.channel(target).active;
      change.reg[pg::REG_CTRL] &= ~1u;
    }
    if (!bench.commit(target, change).applied) bench.error("commit of channel " + std::to_string(target) + " refused");

    // three more commits on other channels, each starting a new context, at the reserve
    for (unsigned extra = 1; extra < 4; ++extra) {
      const unsigned other = 2 + (target - 2 + extra) % 8;
      const pg::Config toggle = bench.channel(other).active.symrate() == 10000 ? second : first;
      bench.run((lead + extra) % 4);
      if (!bench.commit(other, toggle).applied) bench.error("commit of channel " + std::to_string(other) + " refused");
    }
    bench.run(400);
    bench.set_ready_pattern(nullptr);
    bench.set_ready_probability(1.0);
    bench.run(3000);
    if (disable) {
      change.reg[pg::REG_CTRL] |= 1u;
      if (!bench.commit(target, change).applied) bench.error("enable of channel " + std::to_string(target) + " refused");
      bench.resume(target);
    }
    bench.run(12000);
  }
  char text[96];
  std::snprintf(text, sizeof text, "reserve reached in %u of 16 rounds", reached);
  bench.note(text);
  if (reached < 16) bench.error("the output reserve was not reached in every round");
  check_all(bench, 300000);
  report(bench);
}

// soft reset written in the admission of a disabling commit, or while it waits at the reserve with its partial word
void test_reset_during_flush(Bench &bench) {
  const Gmsk gmsk = load_gmsk();
  start_full_load(bench, gmsk, 12, 760);
  bench.set_ready_probability(1.0);
  bench.run(20000);
  unsigned flushed = 0, waited = 0;
  for (unsigned round = 0; round < 8; ++round) {
    const unsigned target = 2 + round;
    bench.pause(target);
    if (!stall_to_reserve(bench, target == 2 ? 3 : 2)) bench.error("output reserve not reached");
    pg::Config off = bench.channel(target).active;
    off.reg[pg::REG_CTRL] &= ~1u;
    bench.record_beats(true);
    const size_t first_beat = bench.beat_record().size();
    bench.begin_commit(target, off);
    const uint32_t jobs = bench.pending_commit(target).jobs_at_command;
    bench.run(round % 6);
    bench.apb_write(channel_base(target) + kRegCmd, 2);
    const uint64_t reset_cycle = bench.last_access_cycle();
    bench.run(200);
    waited += bool(read_channel(bench, target, kRegStatus) & kStatusPending);
    const uint64_t decided = decisions_at_job(bench, target, jobs);
    const bool partial = decided % 32 != 0;

    bench.set_ready_probability(0.9);
    const CommitResult result = bench.finish_commit(target);
    if (!result.applied) bench.error("disable of channel " + std::to_string(target) + " not applied");
    uint64_t done_cycle = 0;
    for (unsigned poll = 0; poll < 20000 && !done_cycle; ++poll) {
      const uint32_t status = read_channel(bench, target, kRegStatus);
      if (!(status & 4) && (status & 8)) done_cycle = bench.last_access_cycle();
    }
    if (!done_cycle) throw TestFailure("soft reset of channel " + std::to_string(target) + " never completed");
    bench.run(200);
    const uint64_t received = bench.channel(target).contexts.front().matched;
    bench.restart_context(target, bench.sent(target));

    uint64_t flush_cycle = 0;
    for (size_t k = first_beat; k < bench.beat_record().size(); ++k) {
      const OutputBeat &beat = bench.beat_record()[k];
      if ((beat.id & 15) == target && (beat.user & 63) < 32) flush_cycle = beat.cycle;
    }
    bench.record_beats(false);
    char text[200];
    std::snprintf(text, sizeof text,
                  "channel %u: CMD.reset at cycle %" PRIu64 ", partial word at %" PRIu64 ", reset done read at %" PRIu64
                  ", %" PRIu64 " of %" PRIu64 " decisions sent",
                  target, reset_cycle, flush_cycle, done_cycle, received, decided);
    bench.note(text);
    if (received != decided) bench.error("decisions of the commit's flush lost by the soft reset");
    if (partial && !flush_cycle) bench.error("no partial word sent before the soft reset");
    flushed += partial && flush_cycle;
    bench.set_ready_probability(1.0);
    bench.run(6000);
  }
  bench.note(std::to_string(waited) + " of 8 commits still waiting 200 cycles after CMD.reset");
  if (flushed < 6) bench.error("fewer than six rounds had a partial word to flush");
  check_all(bench, 300000);
  report(bench);
}

// back-to-back SYMRATE and SPS writes from every cycle after CMD.commit
void test_shadow_admission(Bench &bench) {
  const Gmsk gmsk = load_gmsk();
  bench.load_profile(0, gmsk.profile);
  for (unsigned c = 0; c < 3; ++c)
    start_channel(bench, c, gmsk_config(gmsk.loop, 0, 10000, 0x4000), modulator(0x4000, 14.0, 800 + c));
  const unsigned target = 5;
  start_channel(bench, target, gmsk_config(gmsk.loop, 0, 10000, 0x4000), modulator(0x4000, 14.0, 805));

  // the target's contexts change with the timing of each write, so only its registers are checked
  bench.uncheck(target);
  bench.run(20000);
  const uint32_t base = channel_base(target);
  const uint32_t rates[4] = {9000, 9500, 8000, 10000};
  const uint32_t steps[4] = {0x4000, 0x4400, 0x4800, 0x4200};
  unsigned held = 0, pending_after_all = 0;
  for (unsigned round = 0; round < 48; ++round) {
    const unsigned offset = round / 2 % 12;
    const bool interleaved = round / 24;
    // without samples the channel has no job in flight, so its admission starts right after the command
    const bool idle = round % 2;
    if (idle) bench.pause(target);
    const uint32_t before_rate = read_channel(bench, target, kRegActiveSymrate);
    const uint32_t before_sps = read_channel(bench, target, kRegActiveSps);
    uint32_t rate[2], sps[2];
    for (unsigned k = 0; k < 2; ++k) {
      rate[k] = rates[(round + 2 * k + 1) % 4];
      sps[k] = steps[(round + k + 1) % 4];
    }
    bench.apb_write(base + 4 * pg::REG_SYMRATE, before_rate == rates[round % 4] ? rates[(round + 3) % 4] : rates[round % 4]);
    bench.apb_write(base + 4 * pg::REG_SPS, before_sps);
    const uint32_t shadow_rate = bench.apb_read(base + 4 * pg::REG_SYMRATE);

    bench.apb_write(base + kRegCmd, 1);
    bench.run(offset);
    unsigned included = 0;
    const uint32_t addresses[4] = {base + 4 * pg::REG_SYMRATE, base + 4 * pg::REG_SPS, base + 4 * pg::REG_SYMRATE,
                                   base + 4 * pg::REG_SPS};
    const uint32_t values[4] = {rate[0], sps[0], rate[1], sps[1]};
    for (unsigned w = 0; w < 4; ++w) {
      bench.apb_write(addresses[w], values[w], false, 6);
      held += bench.last_apb_waits() > 1;
      if (interleaved && (read_channel(bench, target, kRegStatus) & kStatusPending)) included = w + 1;
    }
    if (!interleaved && (read_channel(bench, target, kRegStatus) & kStatusPending)) included = 4;
    pending_after_all += included == 4;
    for (unsigned poll = 0; read_channel(bench, target, kRegStatus) & kStatusPending; ++poll)
      if (poll > 20000) throw TestFailure("commit never completed");
    const uint32_t event = read_channel(bench, target, kRegEvent);
    bench.apb_write(base + kRegEvent, 3);
    const uint32_t active_rate = read_channel(bench, target, kRegActiveSymrate);
    const uint32_t active_sps = read_channel(bench, target, kRegActiveSps);

    // the active pair must be the shadow after some prefix of the writes, and at least the included ones
    const uint32_t prefix_rate[5] = {shadow_rate, rate[0], rate[0], rate[1], rate[1]};
    const uint32_t prefix_sps[5] = {before_sps, before_sps, sps[0], sps[0], sps[1]};
    bool consistent = false;
    for (unsigned p = included; p < 5; ++p) consistent |= prefix_rate[p] == active_rate && prefix_sps[p] == active_sps;
    if (!(event & kEventApplied) || !consistent) {
      char text[200];
      std::snprintf(text, sizeof text,
                    "round %u (writes from %u cycles after CMD.commit%s): EVENT 0x%x, active SYMRATE %u SPS 0x%x, "
                    "expected the shadow after at least %u of the writes",
                    round, offset, interleaved ? ", each followed by STATUS" : "", event, active_rate, active_sps,
                    included);
      bench.error(text);
    }
    if (idle) bench.resume(target);
    bench.run(3000);
  }
  char text[96];
  std::snprintf(text, sizeof text, "%u writes held by admission, %u rounds with every write before the apply", held,
                pending_after_all);
  bench.note(text);
  if (held == 0) bench.error("no shadow write met an admission");
  check_all(bench, 300000);
}

// CMD.reset while the job to which the model gives a slip, lock, loss or false lock is in flight
void test_reset_in_flight(Bench &bench) {
  const Gmsk gmsk = load_gmsk();
  bench.load_profile(0, gmsk.profile);
  start_channel(bench, 0, gmsk_config(gmsk.loop, 0, 10000, 0x4000), modulator(0x4000, 14.0, 820));

  // short windows at scaled thresholds give a result every 32 jobs, and at 2.5 Msym/s one job is in flight
  const unsigned target = 3;
  pg::Config config = gmsk_config(gmsk.loop, 0, 2500, 0x4000);
  config.reg[pg::REG_LOCK_WINDOW] = 32;
  for (unsigned r : {pg::REG_FREQ_THRESHOLD, pg::REG_TIMING_THRESHOLD, pg::REG_PHASE_THRESHOLD}) {
    const uint32_t value = config.reg[r];
    if (value != 0x80000000u && value != 0xFFFFFFFFu) config.reg[r] = uint32_t(int32_t(value) / 8);
  }
  auto source = std::make_shared<LookaheadSource>(modulator(0x4010, 12.0, 823));
  bench.apb_write(kRegIrqEnable, kEventResults);
  start_channel(bench, target, config, source);
  const uint32_t base = channel_base(target);

  unsigned aimed = 0;
  std::array<uint64_t, 4> kinds{};
  for (unsigned round = 0; round < 16; ++round) {
    const uint64_t start = bench.channel(target).contexts.back().start;
    pg::ChannelModel ahead(coherent_build, config, gmsk.profile);
    for (size_t k = 0; k < 12000; ++k) {
      const pg::Cplx sample = source->peek(start + k);
      ahead.push(int16_t(sample.i), int16_t(sample.q));
    }
    int64_t event_job = -1;
    std::array<uint64_t, 4> counts{};
    while (event_job < 0 && ahead.samples_pushed() - ahead.samples_consumed() > 40 && ahead.step()) {
      const std::array<uint64_t, 4> now = {ahead.slips(), ahead.locks(), ahead.losses(), ahead.false_locks()};
      if (now != counts && ahead.jobs() > 8 + round) {
        event_job = int64_t(ahead.jobs()) - 1;
        for (unsigned k = 0; k < 4; ++k) kinds[k] += now[k] != counts[k];
      }
      counts = now;
    }
    const bool predicted = event_job >= 0;
    if (event_job < 0) {
      bench.note("model predicts no counted result in the lookahead of round " + std::to_string(round));
      event_job = int64_t(ahead.jobs()) / 2;
    }

    // wait for the grant of the job, then read the counters and write CMD.reset while it is in flight
    const uint64_t target_count = uint64_t(event_job) + 1;
    uint32_t jobs = read_channel(bench, target, kRegJobCount);
    while (jobs + 2 < target_count) {
      bench.run(200);
      jobs = read_channel(bench, target, kRegJobCount);
    }
    while (jobs < target_count) jobs = read_channel(bench, target, kRegJobCount);

    // A slip is counted early in its job, so the counters are read from 24 cycles after the grant and
    // the command still comes before the write-back. The input is held so that no sample meets the reset.
    bench.pause(target);
    bench.run(24 + 4 * (round % 6));
    std::array<uint32_t, 4> before{};
    for (unsigned k = 0; k < 4; ++k) before[k] = read_channel(bench, target, kCounters[k]);
    bench.apb_write(base + kRegEvent, 0xFF);
    const bool in_flight = jobs == target_count;
    aimed += in_flight && predicted;
    bench.soft_reset_live(target);
    bench.resume(target);

    std::array<uint32_t, 4> after{};
    for (unsigned k = 0; k < 4; ++k) after[k] = read_channel(bench, target, kCounters[k]);
    const uint32_t event = read_channel(bench, target, kRegEvent);
    const uint32_t irq_channels = bench.apb_read(kRegIrqChannels);
    if (after != before || (event & kEventResults) || (irq_channels >> target & 1)) {
      char text[240];
      std::snprintf(text, sizeof text,
                    "round %u, CMD.reset with job %" PRId64 " %s: SLIP/LOCK/LOSS/FALSE %u/%u/%u/%u before, "
                    "%u/%u/%u/%u after, EVENT 0x%x, IRQ_CHANNELS 0x%x",
                    round, event_job, in_flight ? "in flight" : "missed", before[0], before[1], before[2], before[3],
                    after[0], after[1], after[2], after[3], event, irq_channels);
      bench.error(text);
    }
    bench.apb_write(base + kRegEvent, 0xFF);
  }
  char text[160];
  std::snprintf(text, sizeof text, "%u of 16 resets with the result job in flight (slips %" PRIu64 ", locks %" PRIu64
                ", losses %" PRIu64 ", false locks %" PRIu64 ")", aimed, kinds[0], kinds[1], kinds[2], kinds[3]);
  bench.note(text);
  if (aimed < 10) bench.error("fewer than 10 resets met a result job in flight");
  check_all(bench, 300000);
}

// a second CMD.commit swept over the cycles around the apply of an idle channel's commit
void test_commit_at_apply(Bench &bench) {
  const Gmsk gmsk = load_gmsk();
  bench.load_profile(0, gmsk.profile);
  start_channel(bench, 0, gmsk_config(gmsk.loop, 0, 10000, 0x4000), modulator(0x4000, 14.0, 840));
  const unsigned target = 6;
  const pg::Config config = gmsk_config(gmsk.loop, 0, 10000, 0x4000);
  start_channel(bench, target, config, modulator(0x4000, 14.0, 846));
  bench.run(10000);

  // with no sample and no job in flight the apply cycle is fixed for each slot phase
  bench.pause(target);
  bench.run(2000);
  const uint32_t base = channel_base(target);
  const uint32_t jobs = read_channel(bench, target, kRegJobCount);
  const uint32_t gain = config.reg[pg::REG_GAIN_TIMING_TRK];

  // pending seen at a sample cycle, relative to the first command
  struct Window {
    int64_t last_pending = -1000;
    int64_t first_clear = 1000;
  };
  auto run_commits = [&](unsigned phase, int second, unsigned delay, unsigned step) {
    bench.apb_write(base + 4 * pg::REG_GAIN_TIMING_TRK, gain ^ (step & 1));
    while ((bench.cycle() + 1) % 4 != phase) bench.run(1);
    bench.apb_write(base + kRegCmd, 1);
    const int64_t command = int64_t(bench.last_access_cycle());
    if (second >= 3) {
      bench.run(unsigned(second - 3));
      bench.apb_write(base + kRegCmd, 1);
      if (int64_t(bench.last_access_cycle()) - command != second) bench.error("second command off its cycle");
    }
    bench.run(delay);
    Window window;
    for (unsigned poll = 0;; ++poll) {
      const bool pending = read_channel(bench, target, kRegStatus) & kStatusPending;
      const int64_t at = int64_t(bench.last_access_cycle()) - command;
      if (pending) window.last_pending = at;
      if (!pending) {
        window.first_clear = at;
        break;
      }
      if (poll > 1000) throw TestFailure("commit never completed");
    }
    const uint32_t event = read_channel(bench, target, kRegEvent);
    bench.apb_write(base + kRegEvent, 3);
    if (!(event & kEventApplied)) bench.error("commit not applied");
    if (read_channel(bench, target, kRegCommitJob) != jobs) bench.error("COMMIT_JOB moved on an idle channel");
    bench.run(40);
    return window;
  };

  unsigned step = 0;
  for (unsigned phase = 0; phase < 4; ++phase) {
    Window single;
    for (unsigned delay = 0; delay < 3; ++delay) {
      const Window window = run_commits(phase, 0, delay, step++);
      single.last_pending = std::max(single.last_pending, window.last_pending);
      single.first_clear = std::min(single.first_clear, window.first_clear);
    }
    if (single.first_clear != single.last_pending + 1) {
      bench.error("apply cycle of an idle commit not fixed in slot phase " + std::to_string(phase));
      continue;
    }
    const int64_t apply = single.last_pending;
    char text[160];
    std::snprintf(text, sizeof text, "slot phase %u: commit pending until %" PRId64 " cycles after the command", phase,
                  apply);
    bench.note(text);

    // a command sampled up to the apply cycle has no effect, one after it starts a second commit
    for (int64_t second = 3; second <= apply + 1; ++second)
      for (unsigned delay = 0; delay < 3; ++delay) {
        const Window window = run_commits(phase, int(second), delay, step++);
        if ((window.last_pending > apply) != (second > apply)) {
          std::snprintf(text, sizeof text,
                        "slot phase %u, second CMD.commit %" PRId64 " cycles after the first: last pending seen %" PRId64
                        " cycles after the first, the first commit applies at %" PRId64,
                        phase, second, window.last_pending, apply);
          bench.error(text);
        }
      }
  }
  bench.apb_write(base + 4 * pg::REG_GAIN_TIMING_TRK, gain);
  if (!bench.commit(target, config).applied) bench.error("final commit refused");
  bench.resume(target);
  bench.run(20000);
  check_all(bench, 300000);
}

// profile headers outside the documented ranges
void test_profile_header(Bench &bench) {
  const Gmsk gmsk = load_gmsk();
  start_full_load(bench, gmsk, 12, 860);
  bench.run(5000);
  const uint32_t headers[6] = {0x00000008, 0x0000000B, 0x00000001, 0x00000045, 0x0000007E, 0x0000007C};
  const unsigned target = 12;
  for (uint32_t header : headers) {
    pg::Profile bad = gmsk.profile;
    bad.words[0] = (gmsk.profile.words[0] & ~0x7Fu) | header;
    bench.load_profile(1, bad);

    // alone, with the window below 16 ahead of it, and ahead of the symbol load
    pg::Config config = gmsk_config(gmsk.loop, 1, 5000, 0x4000);
    CommitResult result = bench.commit(target, config);
    if (result.applied || result.reason != 8) bench.error("bad header not refused with reason 8");
    pg::Config narrow = config;
    narrow.reg[pg::REG_LOCK_WINDOW] = 8;
    result = bench.commit(target, narrow);
    if (result.applied || result.reason != 7) bench.error("window reason not reported ahead of the header");
    pg::Config loaded = gmsk_config(gmsk.loop, 1, 10000, 0x4000);
    result = bench.commit(target, loaded);
    if (result.applied || result.reason != 8) bench.error("header reason not reported ahead of the symbol load");
    if ((read_channel(bench, target, kRegStatus) >> 8 & 15) != 8) bench.error("STATUS reason field not 8");
    if (read_channel(bench, target, kRegActiveCtrl) != bench.channel(target).active.reg[pg::REG_CTRL])
      bench.error("refused commit changed ACTIVE_CTRL");

    // a running channel moved onto the profile keeps its configuration and sends no partial word
    pg::Config running = gmsk_config(gmsk.loop, 0, 5000, 0x4000);
    const unsigned neighbour = 13;
    if (!bench.channel(neighbour).active.enable())
      start_channel(bench, neighbour, running, modulator(0x4000, 14.0, 873));
    bench.run(3000);
    pg::Config moved = running;
    moved.reg[pg::REG_CTRL] = (moved.reg[pg::REG_CTRL] & ~6u) | (1u << 1);
    result = bench.commit(neighbour, moved);
    if (result.applied || result.reason != 8) bench.error("move onto a bad header not refused with reason 8");
    if (read_channel(bench, neighbour, kRegActiveCtrl) != running.reg[pg::REG_CTRL])
      bench.error("refused move changed ACTIVE_CTRL");

    // a disabling configuration is not range checked
    pg::Config off = config;
    off.reg[pg::REG_CTRL] &= ~1u;
    if (!bench.commit(target, off).applied) bench.error("disabled configuration on a bad header refused");
    bench.run(3000);
  }

  // the same profile with a header in range is taken
  bench.load_profile(1, gmsk.profile);
  pg::Config moved = gmsk_config(gmsk.loop, 1, 5000, 0x4000);
  if (!bench.commit(13, moved).applied) bench.error("move onto a good header refused");
  bench.run(30000);
  check_all(bench, 300000);
}

// A kept-unread context is placed by the bench from the decisions of the context before it. The
// context before this one ends at a job below 36 with no decision, so it is closed and the next
// one placed here from that job.
void close_undecided_context(Bench &bench, unsigned c, uint64_t jobs) {
  Channel &channel = bench.channel(c);
  if (jobs == 0 || channel.contexts.size() != 2 || channel.contexts.back().placed)
    throw TestFailure("channel " + std::to_string(c) + " has no unplaced context after the commit");
  Context &old = channel.contexts.front();
  pg::ChannelModel &model = *old.model;
  for (; old.start + old.fed < channel.log.size(); ++old.fed) {
    const pg::Cplx &sample = channel.log[old.start + old.fed];
    model.push(int16_t(sample.i), int16_t(sample.q));
  }
  while (model.jobs() < jobs && model.step()) {
  }
  if (model.jobs() != jobs || !model.decisions().empty() || old.matched != 0) {
    bench.error("closed context not at job " + std::to_string(jobs) + " without decisions");
    return;
  }
  Context &next = channel.contexts.back();
  next.start = old.start + uint64_t(model.sample_end(jobs - 1) + 1);
  next.placed = true;
  channel.slips += model.slips();
  channel.locks += model.locks();
  channel.losses += model.losses();
  channel.false_locks += model.false_locks();
  channel.contexts.pop_front();
}

// a new context replacing one that stopped at job 1, with no other channel enabled
void test_context_replace(Bench &bench) {
  const Gmsk gmsk = load_gmsk();
  bench.load_profile(0, gmsk.profile);
  const unsigned target = 7;
  const pg::Config config = gmsk_config(gmsk.loop, 0, 10000, 0x4000);
  auto source = std::make_shared<LookaheadSource>(modulator(0x4000, 14.0, 880));
  start_channel(bench, target, config, source);
  bench.run(3000);

  // disable and enable with no beat between, so the new context starts empty
  bench.pause(target);
  pg::Config off = config;
  off.reg[pg::REG_CTRL] &= ~1u;
  if (!bench.commit(target, off).applied) bench.error("disable of channel " + std::to_string(target) + " refused");
  if (!bench.commit(target, config).applied) bench.error("enable of channel " + std::to_string(target) + " refused");

  // exactly 20 samples, of which the two full words reach the partition
  const uint64_t start = bench.channel(target).contexts.back().start;
  const size_t served = source->served() + 20;
  bench.resume(target);
  while (source->served() < served) bench.run(1);
  bench.pause(target);
  if (bench.sent(target) != start + 20)
    throw TestFailure("channel " + std::to_string(target) + " took " + std::to_string(bench.sent(target) - start) +
                      " samples, not 20");

  // 600 cycles cover the service bound and the write-back of job 0
  pg::ChannelModel words(coherent_build, config, gmsk.profile);
  for (size_t k = 0; k < 16; ++k) {
    const pg::Cplx &sample = bench.channel(target).log[start + k];
    words.push(int16_t(sample.i), int16_t(sample.q));
  }
  while (words.samples_pushed() - words.samples_consumed() >= 13 && words.step()) {
  }
  if (words.jobs() != 1) bench.error("two words allow " + std::to_string(words.jobs()) + " jobs in the model, not 1");
  bench.run(600);
  const uint32_t jobs = read_channel(bench, target, kRegJobCount);
  if (jobs != words.jobs())
    bench.error("JOB_COUNT " + std::to_string(jobs) + " after 20 samples, model at " +
                std::to_string(words.jobs()) + " jobs");
  bench.final_check(target);

  // a new SPS starts the next context at the unread samples
  pg::Config next = config;
  next.reg[pg::REG_SPS] = 0x4001;
  if (!bench.commit(target, next).applied) bench.error("SPS commit of channel " + std::to_string(target) + " refused");
  close_undecided_context(bench, target, jobs);
  bench.resume(target);
  bench.run(40000);
  check_all(bench, 300000);

  const uint32_t replaced = read_channel(bench, target, kRegJobCount);
  bench.note(std::to_string(replaced) + " jobs in the new context");
  if (replaced < 300) bench.error("new context ran fewer than 300 jobs");
}

const TestRegistration reserve_fill_test("reserve_fill", 2000000, test_reserve_fill);
const TestRegistration reserve_race_test("reserve_race", 3000000, test_reserve_race);
const TestRegistration reset_during_flush_test("reset_during_flush", 2000000, test_reset_during_flush);
const TestRegistration shadow_admission_test("shadow_admission", 2000000, test_shadow_admission);
const TestRegistration reset_in_flight_test("reset_in_flight", 3000000, test_reset_in_flight);
const TestRegistration commit_at_apply_test("commit_at_apply", 2000000, test_commit_at_apply);
const TestRegistration profile_header_test("profile_header", 2000000, test_profile_header);
const TestRegistration context_replace_test("context_replace", 500000, test_context_replace);

}  // namespace
