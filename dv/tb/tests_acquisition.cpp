#include <algorithm>
#include <array>
#include <cinttypes>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "../tests/acquisition/acquisition.h"
#include "top_tests.h"

namespace tb {
namespace {

constexpr uint64_t kSymbolCycles = kClockKhz / 10000;
constexpr uint32_t kSymbolRate = 10000;
constexpr uint32_t kSps = 0x4000;

// lock definition of the acquisition target
constexpr int64_t kLockJob = 4000;
constexpr uint64_t kRunSymbols = 6000;
constexpr double kLockBer = 1e-2;

struct Setup {
  Gmsk gmsk;
  pg::Config config;
  uint32_t window = 0;
};

Setup setup(Bench &bench) {
  Setup s;
  s.gmsk = load_gmsk();
  bench.load_profile(0, s.gmsk.profile);
  s.config = gmsk_config(s.gmsk.loop, 0, kSymbolRate, kSps);
  s.window = s.config.lock_window();
  return s;
}

std::vector<std::shared_ptr<CarrierSource>> start_neighbours(Bench &bench, const pg::Config &config,
                                                             const std::vector<unsigned> &channels, uint64_t seed) {
  std::vector<std::shared_ptr<CarrierSource>> sources;
  for (unsigned c : channels) {
    sources.push_back(carrier(seed + c, 12.0, 0.002));
    start_channel(bench, c, config, sources.back());
  }
  return sources;
}

uint32_t read(Bench &bench, unsigned channel, uint32_t offset) {
  return bench.apb_read(channel_base(channel) + offset);
}

unsigned lock_state(Bench &bench, unsigned channel) { return (read(bench, channel, kRegStatus) >> 4) & 3; }

// the last job that can have raised an event, or -1 without one
int64_t event_job(const EventWatch &watch, unsigned channel, uint32_t bits, uint32_t after_job = 0) {
  const int64_t job = watch.first(channel, bits, after_job);
  return job < 0 ? -1 : job - 1;
}

// Four channels fed noise only never reach tracking, and re-seed no more often than every W + 9 jobs
// even with a false-lock threshold of zero, which re-seeds at every timing-good window. Each takes a
// quarter of the noise jobs, which shortens the simulation fourfold against a single noise channel.
constexpr uint32_t kNoiseOnlyJobs = 200000;
constexpr uint32_t kSymbolLimit = 128000;
constexpr uint32_t kInputLimit = 512000;

void test_noise_only(Bench &bench) {
  const Setup s = setup(bench);
  const std::vector<unsigned> neighbours = {0, 1, 2};
  const std::vector<unsigned> noisy = {3, 4, 5, 6};
  const std::vector<uint64_t> noise_seeds = {701, 711, 721, 731};
  start_neighbours(bench, s.config, neighbours, 700);
  EventWatch watch(bench, kEventLock | kEventLoss | kEventFalseLock);
  pg::Config eager = s.config;
  eager.reg[pg::REG_FALSE_HIGH] = 0;
  eager.reg[pg::REG_FALSE_LOW] = 0;
  for (size_t k = 0; k < noisy.size(); ++k)
    start_channel(bench, noisy[k], eager, std::make_shared<NoiseSource>(noise_seeds[k], 12000));

  // admitted load
  char text[200];
  uint64_t symbol_load = 0, input_load = 0;
  for (unsigned c = 0; c < kChannels; ++c) {
    const uint32_t active = read(bench, c, kRegActiveCtrl);
    if (!(active & 1)) continue;
    const uint32_t symrate = read(bench, c, kRegActiveSymrate) & 0xFFFF;
    const uint32_t sps = read(bench, c, kRegActiveSps) & 0xFFFF;
    symbol_load += symrate;
    input_load += uint64_t(symrate) * sps / 4096;
  }
  std::snprintf(text, sizeof text, "admitted load: %" PRIu64 " ksym/s of %u, %" PRIu64 " kS/s of %u", symbol_load,
                kSymbolLimit, input_load, kInputLimit);
  bench.note(text);
  if (symbol_load != 7 * uint64_t(kSymbolRate)) bench.error("not every channel was admitted");
  if (symbol_load > kSymbolLimit || input_load > kInputLimit) bench.error("admitted load beyond the admission limits");

  const uint32_t share = kNoiseOnlyJobs / uint32_t(noisy.size());
  std::vector<bool> tracking(noisy.size(), false);
  std::vector<uint32_t> jobs(noisy.size(), 0);
  uint32_t fewest = 0;
  while (fewest < share) {
    watch.run(1000 * kSymbolCycles);
    fewest = ~0u;
    for (size_t k = 0; k < noisy.size(); ++k) {
      if (lock_state(bench, noisy[k]) == 2) tracking[k] = true;
      jobs[k] = read(bench, noisy[k], kRegJobCount);
      fewest = std::min(fewest, jobs[k]);
    }
  }
  std::vector<uint32_t> locks, reseeds;
  for (unsigned c : noisy) {
    locks.push_back(read(bench, c, kRegLockCount));
    reseeds.push_back(read(bench, c, kRegFalseCount));
  }
  check_all(bench, 400000);

  uint64_t total = 0;
  for (size_t k = 0; k < noisy.size(); ++k) {
    const unsigned c = noisy[k];
    total += jobs[k];
    std::snprintf(text, sizeof text, "noise channel %u seed %" PRIu64 ": %u jobs, LOCK_COUNT %u, FALSE_COUNT %u, %u lock events",
                  c, noise_seeds[k], jobs[k], locks[k], reseeds[k], watch.count(c, kEventLock));
    bench.note(text);
    const std::string name = "noise channel " + std::to_string(c);
    if (tracking[k]) bench.error(name + " seen in tracking");
    if (locks[k] != 0 || watch.count(c, kEventLock) != 0) bench.error(name + " reported lock");
    if (reseeds[k] > jobs[k] / (s.window + 9) + 1) bench.error(name + ": more re-seeds than one every W + 9 jobs");
    if (reseeds[k] == 0) bench.error(name + ": no re-seed on noise with a false-lock threshold of zero");

    // serviced job counts lag the re-seeding job by one to three jobs
    int64_t previous = -1, closest = -1;
    for (const ChannelEvent &event : watch.events()) {
      if (event.channel != c || !(event.bits & kEventFalseLock)) continue;
      const int64_t spacing = int64_t(event.job) - previous;
      if (previous >= 0 && (closest < 0 || spacing < closest)) closest = spacing;
      if (previous >= 0 && spacing < int64_t(s.window) + 9 - 2) {
        std::snprintf(text, sizeof text, "%s: re-seeds by jobs %" PRId64 " and %u, closer than W + 9", name.c_str(),
                      previous, event.job);
        bench.error(text);
      }
      previous = event.job;
    }
    std::snprintf(text, sizeof text, "noise channel %u: closest re-seeds %" PRId64 " jobs apart as serviced, W + 9 is %u",
                  c, closest, s.window + 9);
    bench.note(text);
  }
  std::snprintf(text, sizeof text, "%" PRIu64 " noise jobs on %zu channels", total, noisy.size());
  bench.note(text);
  if (total < kNoiseOnlyJobs) bench.error("fewer than 200,000 noise jobs in all");
}

// Quaternary 3RC channels with the loop file's settings, fed noise of several levels, never reach
// tracking. A stay in tracking shorter than the STATUS read interval of 1,000 symbols still shows in
// the lock event and in LOCK_COUNT.
constexpr unsigned kNoiseChannels = 12;
constexpr uint32_t kNoiseSymbols = 200000;
constexpr unsigned kRc3Profile = 2;

void test_noise_only_3rc(Bench &bench) {
  const pg::Profile profile = read_profile_file(cases_dir + "/profile_3rc_h12.txt");
  const LoopSettings loop = read_loop_file(cases_dir + "/loop_3rc_h12.txt");
  bench.load_profile(kRc3Profile, profile);
  const pg::Config config = gmsk_config(loop, kRc3Profile, kSymbolRate, kSps);
  char text[320];
  std::snprintf(text, sizeof text,
                "3RC loop file settings: CTRL 0x%08x, LOCK_WINDOW %u, FREQ_THRESHOLD 0x%08x, TIMING_THRESHOLD %u, "
                "PHASE_THRESHOLD 0x%08x, FALSE_HIGH %d, FALSE_LOW %d, LOCK_WINDOW bits 17:16 %u, RESEED_JUMP 0x%x",
                config.reg[pg::REG_CTRL], config.reg[pg::REG_LOCK_WINDOW], config.reg[pg::REG_FREQ_THRESHOLD],
                config.reg[pg::REG_TIMING_THRESHOLD], config.reg[pg::REG_PHASE_THRESHOLD],
                config.false_high(), config.false_low(), config.reseed_windows(), config.reg[pg::REG_RESEED_JUMP]);
  bench.note(text);

  // each part runs its own noise for its share of the symbols
  const uint64_t seed_base = 3300 + 100 * part_index;
  const uint32_t symbols = part_index ? kNoiseSymbols / part_count : kNoiseSymbols;

  // uniform noise from a quarter to three times the modulator amplitude of 8192
  EventWatch watch(bench, kEventLock | kEventLoss | kEventFalseLock);
  std::vector<int> amplitudes;
  for (unsigned c = 0; c < kNoiseChannels; ++c) {
    amplitudes.push_back(2048 + int(c) * 2048);
    start_channel(bench, c, config, std::make_shared<NoiseSource>(seed_base + c, amplitudes.back()));
  }
  std::snprintf(text, sizeof text, "%u symbols a channel, noise seeds %" PRIu64 " to %" PRIu64, symbols, seed_base,
                seed_base + kNoiseChannels - 1);
  bench.note(text);

  std::vector<std::array<unsigned, 4>> polls(kNoiseChannels, std::array<unsigned, 4>{});
  std::vector<uint32_t> jobs(kNoiseChannels, 0);
  std::vector<int64_t> first_tracking(kNoiseChannels, -1);
  uint32_t fewest = 0;
  while (fewest < symbols) {
    watch.run(1000 * kSymbolCycles);
    fewest = ~0u;
    for (unsigned c = 0; c < kNoiseChannels; ++c) {
      const unsigned state = lock_state(bench, c);
      const uint32_t now = read(bench, c, kRegJobCount);
      ++polls[c][state];
      if (state == 2 && first_tracking[c] < 0) first_tracking[c] = now;

      // a channel at full rate issues about 1,000 jobs between reads
      if (now < jobs[c] + 900) {
        std::snprintf(text, sizeof text, "channel %u issued %u jobs in 1,000 symbols", c, now - jobs[c]);
        bench.error(text);
      }
      jobs[c] = now;
      fewest = std::min(fewest, now);
    }
  }
  for (unsigned c = 0; c < kNoiseChannels; ++c) bench.pause(c);
  check_all(bench, 400000);
  std::vector<uint32_t> locks, losses, reseeds;
  for (unsigned c = 0; c < kNoiseChannels; ++c) {
    locks.push_back(read(bench, c, kRegLockCount));
    losses.push_back(read(bench, c, kRegLossCount));
    reseeds.push_back(read(bench, c, kRegFalseCount));
  }

  uint64_t total = 0;
  unsigned reported = 0;
  for (unsigned c = 0; c < kNoiseChannels; ++c) {
    total += jobs[c];
    const unsigned lock_events = watch.count(c, kEventLock);
    const int64_t first_lock = event_job(watch, c, kEventLock);
    std::snprintf(text, sizeof text,
                  "channel %2u, noise amplitude %5d: %u jobs, STATUS reads in states 0/3/1/2: %u/%u/%u/%u, "
                  "first read in tracking at job %" PRId64 ", first lock event by job %" PRId64
                  ", LOCK_COUNT %u, LOSS_COUNT %u, FALSE_COUNT %u",
                  c, amplitudes[c], jobs[c], polls[c][0], polls[c][3], polls[c][1], polls[c][2], first_tracking[c],
                  first_lock, locks[c], losses[c], reseeds[c]);
    bench.note(text);
    reported += polls[c][2] != 0 || locks[c] != 0 || lock_events != 0;
  }
  std::snprintf(text, sizeof text, "%" PRIu64 " jobs on noise in all, %u of %u channels reported tracking", total,
                reported, kNoiseChannels);
  bench.note(text);
  if (total < 200000) bench.error("fewer than 200,000 jobs on noise");
  if (reported) bench.error("a noise channel reported tracking");
}

// a frequency step in tracking, and a phase step in the coherent build, is reported as a loss within
// (B + 1) W + 9 jobs, with the loss run B of the loop file, and the channel locks again with right
// decisions, while the noncoherent build takes up a phase step without a loss
//
// At the step a tracking neighbour takes a commit of a crossed false-lock band with a re-seed run of
// R = 3, so every timing-good window from the commit on shows false lock. Its re-seed from tracking
// must come after R windows and within (R + 1) W + 9 jobs of the commit.
constexpr unsigned kNeighbours[] = {1, 2, 3};
constexpr uint32_t kFalseLockRun = 3;

void test_step(Bench &bench, bool frequency) {
  const Setup s = setup(bench);
  const unsigned subject = 0;
  const bool expect_loss = frequency || coherent_build;
  start_neighbours(bench, s.config, {std::begin(kNeighbours), std::end(kNeighbours)}, 720);
  auto source = carrier(4301, 10.0, 0.25);
  EventWatch watch(bench, kEventLock | kEventLoss | kEventFalseLock);
  start_channel(bench, subject, s.config, source);

  char text[240];
  const unsigned run = loss_run_length(s.config);
  std::snprintf(text, sizeof text, "checks that the step is reported as a loss within (B + 1) W + 9 jobs (B = %u, W = %u) "
                "and the channel locks again", run, s.window);
  bench.note(expect_loss ? text : "checks that the noncoherent build takes up the phase step without a loss");
  if (!watch.run_until(subject, kEventLock, 0, 8000 * kSymbolCycles)) {
    bench.error("channel 0 did not lock within 8000 symbols before the step");
    check_all(bench, 400000);
    return;
  }
  watch.run(2 * s.window * kSymbolCycles);
  if (lock_state(bench, subject) != 2) bench.error("channel 0 left tracking before the step");

  // crossed band on the first neighbour in tracking
  pg::Config banded = s.config;
  banded.reg[pg::REG_FALSE_HIGH] = 0x80000000u;
  banded.reg[pg::REG_FALSE_LOW] = 0x7FFFFFFFu;
  banded.reg[pg::REG_LOCK_WINDOW] = (banded.reg[pg::REG_LOCK_WINDOW] & ~(3u << 16)) | (kFalseLockRun << 16);
  unsigned neighbour = 0;
  for (unsigned c : kNeighbours)
    if (!neighbour && lock_state(bench, c) == 2) neighbour = c;
  CommitResult band_commit;
  if (neighbour) band_commit = bench.commit(neighbour, banded);
  if (!neighbour || !band_commit.applied) bench.error("no neighbour in tracking took the band commit");

  // the first job that can see the step is at or after sample / 4 - 2
  const uint64_t sample = source->produced();
  if (frequency)
    source->add_frequency_step(sample, 0.1 / 4.0);
  else
    source->add_phase_step(sample, CarrierSource::kPi / 2.0);
  const int64_t step_job = int64_t(sample / 4) - 2;
  const uint32_t bound = (run + 1) * s.window + 9;
  const bool lost = watch.run_until(subject, kEventLoss, uint32_t(step_job), (bound + 100) * kSymbolCycles);
  const int64_t loss_job = event_job(watch, subject, kEventLoss, uint32_t(step_job));
  std::snprintf(text, sizeof text, "%s step at job %" PRId64 ", loss reported by job %" PRId64 " (limit %" PRId64 ")",
                frequency ? "frequency" : "phase", step_job, loss_job, step_job + bound);
  bench.note(text);

  const bool again = lost && watch.run_until(subject, kEventLock, uint32_t(loss_job + 1), 8000 * kSymbolCycles);
  const int64_t relock = again ? event_job(watch, subject, kEventLock, uint32_t(loss_job + 1)) : -1;
  watch.run(3000 * kSymbolCycles);
  const uint32_t losses = read(bench, subject, kRegLossCount);
  const unsigned state = lock_state(bench, subject);
  check_all(bench, 400000);

  // the first re-seed after the band commit, serviced with the loss event of tracking
  const uint32_t band_job = band_commit.commit_job;
  const int64_t reseed_job = neighbour ? event_job(watch, neighbour, kEventFalseLock, band_job) : -1;
  const int64_t first_loss = neighbour ? event_job(watch, neighbour, kEventLoss, band_job) : -1;
  const int64_t earliest = int64_t(band_job) + int64_t(kFalseLockRun * s.window);
  const int64_t latest = int64_t(band_job) + int64_t((kFalseLockRun + 1) * s.window + 9);
  std::snprintf(text, sizeof text,
                "neighbour %u: band commit at job %u with R = %u, false lock reported by job %" PRId64
                " (limits %" PRId64 " to %" PRId64 "), first loss event by job %" PRId64,
                neighbour, band_job, kFalseLockRun, reseed_job, earliest, latest, first_loss);
  bench.note(text);
  if (reseed_job < 0 || reseed_job > latest) bench.error("false lock in tracking not reported within (R + 1) W + 9 jobs");
  if (reseed_job >= 0 && reseed_job < earliest) bench.error("false lock in tracking reported before R windows");
  if (first_loss != reseed_job) bench.error("the neighbour's first loss event after the band commit is not its re-seed");

  const int64_t from = expect_loss ? relock : step_job;
  const DecisionErrors after = decision_errors(bench, subject, *source, size_t(std::max<int64_t>(from, 0)));
  std::snprintf(text, sizeof text,
                "locked again by job %" PRId64 ", LOSS_COUNT %u, state %u at the end, BER from job %" PRId64
                " %.2e (%u of %zu, lag %d)",
                relock, losses, state, from, after.ber, after.errors, after.compared, after.lag);
  bench.note(text);
  if (state != 2) bench.error("channel 0 not in tracking at the end");
  if (!expect_loss) {
    if (lost || losses != 0) bench.error("phase step reported as a loss in the noncoherent build");
    if (after.compared < 2000 || after.ber >= kLockBer) bench.error("BER after the phase step not below 1e-2");
    return;
  }
  if (!lost || loss_job > step_job + int64_t(bound)) bench.error("loss of lock not reported within (B + 1) W + 9 jobs");
  if (lost && losses == 0) bench.error("loss event seen but LOSS_COUNT is zero");
  if (lost && !again) bench.error("channel 0 did not lock again within 8000 symbols");
  if (again && (after.compared < 2000 || after.ber >= kLockBer)) bench.error("BER after the new lock not below 1e-2");
}

// at half the symbol rate, inside the FDD pull-in range, every run reaches lock by the lock definition,
// and at the whole symbol rate no run reports lock within 20,000 symbols
void test_pull_in(Bench &bench) {
  const Setup s = setup(bench);
  constexpr unsigned kRuns = 4;
  constexpr uint64_t kOutsideSymbols = 20000;
  std::vector<std::shared_ptr<CarrierSource>> sources;
  std::vector<EventWatch::Limit> limits;
  EventWatch watch(bench, kEventLock | kEventLoss);
  for (unsigned c = 0; c < 2 * kRuns; ++c) {
    const bool inside = c < kRuns;
    sources.push_back(carrier(inside ? 4101 + c : 4201 + c - kRuns, 10.0, inside ? 0.5 : 1.0));
    start_channel(bench, c, s.config, sources.back());
    limits.push_back({c, sources.back().get(), 4 * (inside ? kRunSymbols : kOutsideSymbols)});
  }
  const auto neighbours = start_neighbours(bench, s.config, {8, 9, 10}, 740);
  for (unsigned k = 0; k < neighbours.size(); ++k) limits.push_back({8 + k, neighbours[k].get(), 4 * kOutsideSymbols});
  watch.run_samples(limits);
  check_all(bench, 400000);

  char text[240];
  for (unsigned c = 0; c < 2 * kRuns; ++c) {
    const bool inside = c < kRuns;
    const int64_t lock = event_job(watch, c, kEventLock);
    const uint32_t locks = read(bench, c, kRegLockCount);
    const unsigned state = lock_state(bench, c);
    const DecisionErrors after = decision_errors(bench, c, *sources[c], size_t(std::max<int64_t>(lock, 0)));
    std::snprintf(text, sizeof text,
                  "channel %u, offset of %.1f times the symbol rate: first lock by job %" PRId64
                  ", LOCK_COUNT %u, state %u at the end, BER after lock %.2e (%u of %zu)",
                  c, inside ? 0.5 : 1.0, lock, locks, state, after.ber, after.errors, after.compared);
    bench.note(text);
    if (inside) {
      if (lock < 0 || lock > kLockJob) bench.error("no lock by job 4000 at half the symbol rate");
      if (state != 2) bench.error("not in tracking at the end at half the symbol rate");
      if (after.compared < 1000 || after.ber >= kLockBer) bench.error("BER after lock not below 1e-2");
    } else if (locks != 0 || lock >= 0) {
      bench.error("lock reported at the whole symbol rate");
    }
  }
}

// one of four simulations of the acquisition target, with ten seeded runs of 6,000 symbols and two
// neighbours, all at 10 Msym/s
void target_part(Bench &bench, unsigned part) {
  const Setup s = setup(bench);
  const std::string build = coherent_build ? "coherent" : "noncoherent";
  constexpr unsigned kRuns = 10;
  std::vector<std::shared_ptr<CarrierSource>> sources;
  std::vector<EventWatch::Limit> limits;
  EventWatch watch(bench, kEventLock | kEventLoss);
  for (unsigned c = 0; c < kRuns; ++c) {
    sources.push_back(carrier(4001 + kRuns * part + c, 10.0, 0.25));
    start_channel(bench, c, s.config, sources.back());
    limits.push_back({c, sources.back().get(), 4 * kRunSymbols});
  }
  const auto neighbours = start_neighbours(bench, s.config, {10, 11}, 4100 + 2 * part);
  for (unsigned k = 0; k < neighbours.size(); ++k) limits.push_back({10 + k, neighbours[k].get(), 4 * kRunSymbols});
  watch.run_samples(limits);
  check_all(bench, 400000);

  for (unsigned c = 0; c < kRuns; ++c) {
    const uint64_t seed = 4001 + kRuns * part + c;
    const int64_t lock = event_job(watch, c, kEventLock);
    const unsigned state = lock_state(bench, c);
    const DecisionErrors after = decision_errors(bench, c, *sources[c], size_t(std::max<int64_t>(lock, 0)));
    std::string reason;
    if (bench.channel(c).wrong_words)
      reason = "decisions differ from the bit-true model";
    else if (lock < 0)
      reason = "no lock";
    else if (lock > kLockJob)
      reason = "first lock after job 4000";
    else if (state != 2)
      reason = "not in tracking at the end";
    else if (after.ber >= kLockBer)
      reason = "BER after lock not below 1e-2";
    char text[240];
    std::snprintf(text, sizeof text,
                  "run %s seed %" PRIu64 ": %s first lock by job %" PRId64 ", state %u at the end, %u losses, BER after "
                  "lock %.2e (%u of %zu, lag %d)%s%s",
                  build.c_str(), seed, reason.empty() ? "PASS" : "MISS", lock, state, watch.count(c, kEventLoss),
                  after.ber, after.errors, after.compared, after.lag, reason.empty() ? "" : ", ", reason.c_str());
    std::printf("%s\n", text);
  }
}

const TestRegistration noise_only_test("noise_only", 13500000, test_noise_only);
const TestRegistration noise_only_3rc_test("noise_only_3rc", 60 * kNoiseSymbols + 2000000, test_noise_only_3rc, 4);
const TestRegistration phase_step_test("phase_step", 2500000, [](Bench &b) { test_step(b, false); });
const TestRegistration frequency_step_test("frequency_step", 2500000, [](Bench &b) { test_step(b, true); });
const TestRegistration pull_in_test("pull_in", 1800000, test_pull_in);
const TestRegistration target_1_test("target_acquisition_1", 1000000, [](Bench &b) { target_part(b, 0); });
const TestRegistration target_2_test("target_acquisition_2", 1000000, [](Bench &b) { target_part(b, 1); });
const TestRegistration target_3_test("target_acquisition_3", 1000000, [](Bench &b) { target_part(b, 2); });
const TestRegistration target_4_test("target_acquisition_4", 1000000, [](Bench &b) { target_part(b, 3); });

}  // namespace
}  // namespace tb
