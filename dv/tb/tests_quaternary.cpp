#include <algorithm>
#include <bitset>
#include <cinttypes>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "../tests/acquisition/acquisition.h"
#include "pg_float_model.h"
#include "top_tests.h"

using namespace tb;

namespace {

const double kPi = 3.14159265358979323846;
const double kWord = 4294967296.0;

struct Mode {
  std::string name;
  unsigned slot;
  double h;
  int length;
};

const Mode kRc2{"2rc_h14", 1, 0.25, 2};
const Mode kRc3{"3rc_h12", 2, 0.5, 3};

struct ModeFiles {
  explicit ModeFiles(const Mode &mode)
      : profile(read_profile_file(cases_dir + "/profile_" + mode.name + ".txt")),
        float_profile(pg::load_float_profile(cases_dir + "/profile_" + mode.name + ".txt")),
        loop(read_loop_file(cases_dir + "/loop_" + mode.name + ".txt")),
        steps(cases_dir + "/loop_" + mode.name + ".txt") {
    const std::string problem = pg::check_float_profile(float_profile);
    if (!problem.empty()) throw TestFailure("profile " + mode.name + ": " + problem);
  }
  pg::Profile profile;
  pg::FloatProfile float_profile;
  LoopSettings loop;
  pg::LoopSettings steps;
};

pg::CpmSettings quaternary(const Mode &mode) {
  pg::CpmSettings settings;
  settings.bits_per_symbol = 2;
  settings.h = mode.h;
  settings.pulse = pg::FrequencyPulse::rc;
  settings.length = mode.length;
  settings.sps = 0x4000;
  return settings;
}

unsigned pulses_in(const pg::Profile &profile) {
  unsigned mask = 0;
  for (unsigned p = 0; p < 4; ++p)
    for (unsigned t = 0; t < 20; ++t)
      if (profile.tap(p, t) != 0) mask |= 1u << p;
  return mask;
}

unsigned lowest(unsigned mask, unsigned count) {
  unsigned kept = 0;
  for (unsigned p = 0; p < 4 && count; ++p)
    if (mask >> p & 1) {
      kept |= 1u << p;
      --count;
    }
  return kept;
}

// lock monitor registers from the loop file
struct MonitorKey {
  const char *key;
  pg::Register reg;
};

const MonitorKey kMonitorKeys[] = {
    {"lock_window", pg::REG_LOCK_WINDOW},           {"threshold_freq", pg::REG_FREQ_THRESHOLD},
    {"threshold_timing", pg::REG_TIMING_THRESHOLD}, {"threshold_phase", pg::REG_PHASE_THRESHOLD},
    {"reseed_jump", pg::REG_RESEED_JUMP},
};

bool monitor_key(const std::string &key) {
  for (const char *prefix : {"threshold_", "lock_", "monitor_", "reseed_", "refine_", "floor_", "loss_", "ref_floor"})
    if (key.rfind(prefix, 0) == 0) return true;
  return false;
}

// A monitor key of the loop file that no register takes fails the test, so a loop file with new
// monitor settings cannot run with them silently left out.
void apply_monitor(const LoopSettings &loop, pg::Config &config) {
  for (const auto &entry : loop.values) {
    if (!monitor_key(entry.first)) continue;
    bool known = false;
    for (const std::string base : {"monitor_pulse", "lock_window", "threshold_freq", "threshold_timing",
                                   "threshold_phase", "threshold_false", "threshold_false_high",
                                   "threshold_false_low", "reseed_windows", "refine_windows", "reseed_jump",
                                   "floor_windows", "loss_windows", "ref_floor"})
      known |= entry.first == base || entry.first == base + "_nc";
    for (const std::string sps : {"sps4", "sps6", "sps8"}) known |= entry.first == "reseed_jump_nc_" + sps;
    if (!known) throw TestFailure("loop file monitor setting " + entry.first + " has no register in this test");
  }
  for (const MonitorKey &map : kMonitorKeys) {
    const std::string key = build_key(loop, map.key);
    if (loop.has(key))
      config.reg[map.reg] = loop.number(key);
    else if (map.reg != pg::REG_RESEED_JUMP)
      throw TestFailure("loop file has no key " + key);
  }

  apply_false_lock(loop, config);

  // these runs are at 4 samples per symbol, where the noncoherent jump has its own key
  if (!coherent_build && loop.has("reseed_jump_nc_sps4"))
    config.reg[pg::REG_RESEED_JUMP] = loop.number("reseed_jump_nc_sps4");

  // a zero jump would re-seed without moving the timing
  const bool band = config.reg[pg::REG_FALSE_HIGH] != 0x7FFFFFFFu || config.reg[pg::REG_FALSE_LOW] != 0x80000000u;
  if (band && config.reseed_jump() == 0)
    throw TestFailure("loop file enables false-lock detection but gives no reseed_jump");

  const uint32_t monitor = loop.number(build_key(loop, "monitor_pulse"));
  config.reg[pg::REG_CTRL] = (config.reg[pg::REG_CTRL] & ~(3u << 18)) | (monitor << 18);
}

std::string monitor_text(const pg::Config &config) {
  char text[600];
  std::snprintf(text, sizeof text,
                "monitor pulse %u, LOCK_WINDOW %u, FREQ_THRESHOLD %u, TIMING_THRESHOLD %u, PHASE_THRESHOLD %u, "
                "FALSE_HIGH %d, FALSE_LOW %d, re-seed run %u, refinement limit %u, floor run %u, REF_FLOOR %d, "
                "loss run %u, FREQ_SCHEDULE 0x%08x, RESEED_JUMP 0x%x",
                config.monitor_pulse(), config.lock_window(), config.reg[pg::REG_FREQ_THRESHOLD],
                config.reg[pg::REG_TIMING_THRESHOLD], config.reg[pg::REG_PHASE_THRESHOLD],
                config.false_high(), config.false_low(), config.reseed_run_length(), config.refine_windows(),
                floor_run_length(config), ref_floor(config), loss_run_length(config), config.reg[pg::REG_FREQ_SCHEDULE],
                config.reseed_jump());
  return text;
}

struct Receiver {
  pg::Config config;
  pg::FloatConfig reference;
};

// every pulse detected, three early/late pulses, tracking gains in every state, first-order phase
// loop, no frequency loop
Receiver ber_receiver(const ModeFiles &files, const Mode &mode) {
  const LoopSettings &loop = files.loop;
  const unsigned pulses = pulses_in(files.profile);
  const unsigned ted = lowest(pulses, 3);
  const unsigned fdd = loop.number("fdd_pulse");
  const unsigned monitor = loop.number(build_key(loop, "monitor_pulse"));
  if (std::bitset<4>(ted | 1u << fdd | 1u << monitor).count() > 3)
    throw TestFailure("TED mask, FDD pulse and monitor pulse use more than three pulses");
  const std::string timing = coherent_build ? "timing_" : "timing_nc_";

  Receiver receiver;
  pg::Config &config = receiver.config;
  config.reg[pg::REG_CTRL] = 1 | (mode.slot << 1) | (pulses << 4) | (ted << 8) | (pulses << 12) | (fdd << 16) |
                             (loop.number(coherent_build ? "bm_shift" : "bm_shift_nc") << 24);
  config.reg[pg::REG_SYMRATE] = 10000;
  config.reg[pg::REG_SPS] = 0x4000;
  config.reg[pg::REG_GAIN_TIMING_ACQ] = loop.number("gain_" + timing + "trk_sps4");
  config.reg[pg::REG_GAIN_TIMING_TRK] = loop.number("gain_" + timing + "trk_sps4");
  config.reg[pg::REG_GAIN_PHASE_ACQ] = loop.number("gain_phase_trk");
  config.reg[pg::REG_GAIN_PHASE_TRK] = loop.number("gain_phase_trk");

  apply_monitor(loop, config);

  // the double-precision model reads the monitor thresholds from the loop file on its own terms
  pg::FloatConfig &reference = receiver.reference;
  reference = pg::float_config(files.steps, 4, false, coherent_build);
  if (reference.monitor_pulse != int(config.monitor_pulse()) || reference.lock_window != int(config.lock_window()) ||
      reference.refine_windows != int(config.refine_windows()))
    throw TestFailure("monitor pulse, window or refinement limit differs between the register and double-precision "
                      "settings");
  reference.reseed_jump = config.reseed_jump() / 65536.0;
  reference.detect_mask = pulses;
  reference.ted_mask = ted;
  reference.ped_mask = pulses;
  reference.fdd_pulse = int(fdd);
  reference.phase_second_order = false;
  const double timing_step = files.steps.number("gamma_" + timing + "trk_sps4") / 65536.0;
  const double phase_step = files.steps.number("gamma_phase_trk") / kWord;
  reference.timing_gain = {timing_step, timing_step};
  reference.freq_gain = {0.0, 0.0};
  reference.phase_gain = {phase_step, phase_step};
  reference.phint_gain = {0.0, 0.0};
  return receiver;
}

struct Tally {
  uint64_t errors = 0;
  uint64_t bits = 0;
  int lag = 0;
};

// bit errors of the symbols from first on, best lag in -span..span
Tally bit_errors(const std::vector<int> &received, const std::vector<int> &sent, size_t first, size_t end,
                 int span) {
  Tally best;
  bool have = false;
  for (int lag = -span; lag <= span; ++lag) {
    Tally tally;
    tally.lag = lag;
    for (size_t k = first; k < end && k < received.size(); ++k) {
      const long t = long(k) + lag;
      if (t < 0 || t >= long(sent.size())) continue;
      const int diff = received[k] ^ sent[size_t(t)];
      tally.errors += (diff & 1) + (diff >> 1 & 1);
      tally.bits += 2;
    }
    if (tally.bits && (!have || tally.errors * best.bits < best.errors * tally.bits)) {
      best = tally;
      have = true;
    }
  }
  return best;
}

std::vector<int> as_ints(const std::vector<uint8_t> &values) { return std::vector<int>(values.begin(), values.end()); }

struct Counters {
  uint32_t status, locks, losses, false_locks, slips;
};

Counters counters(Bench &bench, unsigned channel) {
  const uint32_t base = channel_base(channel);
  return {bench.apb_read(base + kRegStatus), bench.apb_read(base + kRegLockCount),
          bench.apb_read(base + kRegLossCount), bench.apb_read(base + kRegFalseCount),
          bench.apb_read(base + kRegSlipCount)};
}

// BER check against the double-precision model on the same samples. Every channel is counted. A
// channel that either model leaves outside tracking, or stuck at a false timing or phase point,
// fails the test.
const double kGapRatio = 1.3;
const uint64_t kGapErrors = 10;
const double kHangBer = 0.05;
const double kPoints[2] = {10.0, 12.0};
const unsigned kBerChannels = 12;
const uint64_t kBerSymbols = 36000;
const size_t kSettle = 3000;

void test_ber(Bench &bench, const Mode &mode, uint64_t stream_base) {
  const ModeFiles files(mode);
  const Receiver receiver = ber_receiver(files, mode);
  bench.load_profile(mode.slot, files.profile);
  char text[600];
  std::snprintf(text, sizeof text, "%s, %u states, CTRL 0x%08x, %s", mode.name.c_str(), files.profile.states(),
                receiver.config.reg[pg::REG_CTRL], monitor_text(receiver.config).c_str());
  bench.note(text);
  std::snprintf(text, sizeof text, "test seed %" PRIu64 ", streams %" PRIu64 " to %" PRIu64, test_seed, stream_base,
                stream_base + kBerChannels - 1);
  bench.note(text);

  std::vector<std::shared_ptr<ModulatorSource>> sources;
  std::vector<pg::CpmSettings> settings;
  for (unsigned c = 0; c < kBerChannels; ++c) {
    pg::Xoshiro256 draw(stimulus_seed(stream_base + c));
    pg::CpmSettings s = quaternary(mode);
    s.timing_offset = 0.4 * (draw.uniform() - 0.5);
    s.phase_offset = 0.6 * (draw.uniform() - 0.5);
    s.noise = true;
    s.es_n0_db = kPoints[c * 2 / kBerChannels];
    s.seed = draw.next();
    settings.push_back(s);
    sources.push_back(std::make_shared<ModulatorSource>(s));
    start_channel(bench, c, receiver.config, sources.back());
  }
  bench.run(kBerSymbols * kClockKhz / 10000);
  check_all(bench, 300000);

  Tally rtl_total[2], float_total[2];
  unsigned rtl_hangs[2] = {0, 0}, float_hangs[2] = {0, 0};
  for (unsigned c = 0; c < kBerChannels; ++c) {
    pg::FloatModel reference(files.float_profile, receiver.reference);
    for (const pg::Cplx &sample : bench.channel(c).log) reference.push(double(sample.i), double(sample.q));
    std::vector<int> float_decisions;
    for (const pg::FloatDecision &d : reference.decisions())
      if (d.symbol == float_decisions.size()) float_decisions.push_back(d.value);

    const std::vector<int> received = as_ints(bench.decisions(c));
    const std::vector<int> &sent = sources[c]->symbols();
    const size_t end = std::min(received.size(), float_decisions.size());
    const Counters seen = counters(bench, c);
    const int span = 2 + int(std::max<uint64_t>(seen.slips, reference.slips()));
    const Tally rtl = bit_errors(received, sent, kSettle, end, span);
    const Tally dp = bit_errors(float_decisions, sent, kSettle, end, span);
    const unsigned point = c * 2 / kBerChannels;
    const unsigned rtl_state = (seen.status >> 4) & 3;

    std::string rtl_hang, float_hang;
    if (seen.locks == 0)
      rtl_hang = "never in tracking";
    else if (rtl_state != 2)
      rtl_hang = "not in tracking at the end";
    else if (rtl.errors > kHangBer * double(rtl.bits))
      rtl_hang = "stuck";
    if (reference.lock_events() == 0)
      float_hang = "never in tracking";
    else if (reference.lock_state() != 2)
      float_hang = "not in tracking at the end";
    else if (dp.errors > kHangBer * double(dp.bits))
      float_hang = "stuck";
    rtl_hangs[point] += !rtl_hang.empty();
    float_hangs[point] += !float_hang.empty();
    rtl_total[point].errors += rtl.errors;
    rtl_total[point].bits += rtl.bits;
    float_total[point].errors += dp.errors;
    float_total[point].bits += dp.bits;

    std::snprintf(text, sizeof text,
                  "channel %2u stream %" PRIu64 " Es/N0 %.1f dB, timing %+.3f symbol, phase %+.3f rad: %zu decisions "
                  "against the bit-true model, RTL %" PRIu64 " and double %" PRIu64 " errors in %" PRIu64
                  " bits (lag %d, %d); lock state %u and %d, lock events %u and %" PRIu64 ", losses %u and %" PRIu64
                  ", false locks %u and %" PRIu64 ", slips %u and %" PRIu64,
                  c, stream_base + c, settings[c].es_n0_db, settings[c].timing_offset, settings[c].phase_offset,
                  received.size(), rtl.errors, dp.errors, rtl.bits, rtl.lag, dp.lag, rtl_state, reference.lock_state(),
                  seen.locks, reference.lock_events(), seen.losses, reference.loss_events(), seen.false_locks,
                  reference.false_locks(), seen.slips, reference.slips());
    bench.note(text);
    if (rtl.bits != dp.bits || rtl.bits < 2 * (kBerSymbols / 2))
      bench.error("channel " + std::to_string(c) + " compared too few or unequal bits");
    if (!rtl_hang.empty()) bench.error("channel " + std::to_string(c) + " hangs in the RTL: " + rtl_hang);
    if (!float_hang.empty())
      bench.error("channel " + std::to_string(c) + " hangs in the double-precision model: " + float_hang);
  }

  for (unsigned point = 0; point < 2; ++point) {
    const Tally &rtl = rtl_total[point];
    const Tally &dp = float_total[point];
    const double allowed = kGapRatio * double(dp.errors) + double(kGapErrors);
    std::snprintf(text, sizeof text,
                  "%s Es/N0 %.1f dB: BER RTL %.3e (%" PRIu64 " of %" PRIu64 "), double %.3e (%" PRIu64
                  "), RTL errors allowed %.0f, all %u channels counted, hang-ups RTL %u and double %u",
                  mode.name.c_str(), kPoints[point], double(rtl.errors) / double(std::max<uint64_t>(rtl.bits, 1)),
                  rtl.errors, rtl.bits, double(dp.errors) / double(std::max<uint64_t>(dp.bits, 1)), dp.errors,
                  allowed, kBerChannels / 2, rtl_hangs[point], float_hangs[point]);
    bench.note(text);
    if (double(rtl.errors) > allowed) bench.error("RTL BER exceeds the double-precision model by more than allowed");
  }
}

// false lock on quaternary 3RC, ten of the twenty runs of the bit-true target in each simulation
const unsigned kRuns = 20;
const unsigned kRunsPerSimulation = 10;
const double kFalseLockEsN0 = 12.0;
const uint64_t kFalseLockSymbols = 36000;
const uint32_t kDeadline = 30000;
const double kBerLimit = 1e-2;
const uint64_t kMinimumBits = 2000;
const uint64_t kPollCycles = 1000;

pg::Config false_lock_receiver(const ModeFiles &files) {
  const LoopSettings &loop = files.loop;
  const std::string timing = coherent_build ? "gain_timing_bt0.005_sps4" : "gain_timing_nc_bt0.005_sps4";
  pg::Config config;
  config.reg[pg::REG_CTRL] = 1 | (kRc3.slot << 1) | (loop.number("detect_mask") << 4) |
                             (loop.number(build_key(loop, "ted_mask")) << 8) | (loop.number("ped_mask") << 12) |
                             (loop.number("fdd_pulse") << 16) |
                             (loop.number(coherent_build ? "bm_shift" : "bm_shift_nc") << 24);
  config.reg[pg::REG_SYMRATE] = 10000;
  config.reg[pg::REG_SPS] = 0x4000;
  config.reg[pg::REG_GAIN_TIMING_ACQ] = loop.number(timing);
  config.reg[pg::REG_GAIN_TIMING_TRK] = loop.number(timing);
  config.reg[pg::REG_GAIN_PHASE_ACQ] = loop.number("gain_phase_acq");
  config.reg[pg::REG_GAIN_PHASE_TRK] = loop.number("gain_phase_trk");
  apply_monitor(loop, config);
  return config;
}

struct Stretch {
  int64_t start = -1;
  uint32_t locks = 0;
  uint32_t jobs = 0;
  bool done = false;
};

void test_false_lock(Bench &bench, unsigned part) {
  const ModeFiles files(kRc3);
  const pg::Config config = false_lock_receiver(files);
  bench.load_profile(kRc3.slot, files.profile);
  char text[600];
  std::snprintf(text, sizeof text, "quaternary 3RC h = 1/2, Es/N0 %.0f dB, %" PRIu64 " symbols a run, deadline %u, "
                "CTRL 0x%08x, %s", kFalseLockEsN0, kFalseLockSymbols, kDeadline, config.reg[pg::REG_CTRL],
                monitor_text(config).c_str());
  bench.note(text);

  // offsets drawn in the order of the bit-true target
  pg::Xoshiro256 offsets(2026);
  std::vector<pg::CpmSettings> settings;
  for (unsigned k = 0; k < kRuns; ++k) {
    pg::CpmSettings s = quaternary(kRc3);
    s.timing_offset = offsets.uniform() - 0.5;
    s.phase_offset = 2.0 * kPi * offsets.uniform();
    s.noise = true;
    s.es_n0_db = kFalseLockEsN0;
    s.seed = 9100 + k;
    settings.push_back(s);
  }
  const unsigned first = part * kRunsPerSimulation;
  std::vector<std::shared_ptr<ModulatorSource>> sources;
  for (unsigned c = 0; c < kRunsPerSimulation; ++c) {
    sources.push_back(std::make_shared<ModulatorSource>(settings[first + c]));
    start_channel(bench, c, config, sources.back());
  }

  // tracking stretches seen through STATUS, a new one whenever LOCK_COUNT moves
  std::vector<Stretch> stretches(kRunsPerSimulation);
  for (unsigned left = kRunsPerSimulation; left;) {
    bench.run(kPollCycles);
    for (unsigned c = 0; c < kRunsPerSimulation; ++c) {
      Stretch &stretch = stretches[c];
      if (stretch.done) continue;
      const uint32_t base = channel_base(c);
      const uint32_t status = bench.apb_read(base + kRegStatus);
      const uint32_t locks = bench.apb_read(base + kRegLockCount);
      stretch.jobs = bench.apb_read(base + kRegJobCount);
      if (((status >> 4) & 3) != 2)
        stretch.start = -1;
      else if (stretch.start < 0 || locks != stretch.locks)
        stretch.start = stretch.jobs;
      stretch.locks = locks;
      if (stretch.jobs >= kFalseLockSymbols) {
        stretch.done = true;
        --left;
      }
    }
  }
  check_all(bench, 300000);

  unsigned good = 0;
  std::string misses;
  for (unsigned c = 0; c < kRunsPerSimulation; ++c) {
    const pg::CpmSettings &s = settings[first + c];
    const Stretch &stretch = stretches[c];
    const Counters seen = counters(bench, c);
    const std::vector<int> received = as_ints(bench.decisions(c));
    Tally tally;
    if (stretch.start >= 0)
      tally = bit_errors(received, sources[c]->symbols(), size_t(stretch.start), kFalseLockSymbols - 36,
                         2 + int(seen.slips));
    const double ber = tally.bits ? double(tally.errors) / double(tally.bits) : 1.0;
    const bool in_time = stretch.start >= 0 && stretch.start <= kDeadline;
    const bool ok = in_time && tally.bits >= kMinimumBits && ber < kBerLimit;
    std::string why;
    if (!ok) {
      why = stretch.start < 0 ? "no lock" : !in_time ? "late" : "bad decisions";
      misses += " " + std::to_string(s.seed) + " (" + why + ")";
    }
    good += ok;
    std::snprintf(text, sizeof text,
                  "run %2u seed %" PRIu64 " channel %u: timing %+.3f symbol, phase %.2f rad, %s, symbols to lock "
                  "%" PRId64 ", BER %.2e (%" PRIu64 " of %" PRIu64 " bits, lag %d), %zu decisions against the "
                  "bit-true model, lock events %u, false-lock re-seeds %u, losses %u, slips %u%s",
                  first + c, s.seed, c, s.timing_offset, s.phase_offset, stretch.start < 0 ? "not locked" : "locked",
                  stretch.start, ber, tally.errors, tally.bits, tally.lag, received.size(), seen.locks,
                  seen.false_locks, seen.losses, seen.slips, ok ? "" : (", miss: " + why).c_str());
    bench.note(text);
  }
  std::snprintf(text, sizeof text, "locked correctly %u of %u (%s), misses:%s", good, kRunsPerSimulation,
                coherent_build ? "coherent" : "noncoherent", misses.empty() ? " none" : misses.c_str());
  bench.note(text);
}

// Acquisition from a quarter of the symbol rate, twelve seeded runs a simulation. The seed of a run
// sets the sign of the offset, the timing offset and the carrier phase, and neither the test seed nor
// the simulation that holds the run changes them.
const uint64_t kQuarterFirstSeed = 4001;
const unsigned kQuarterRuns = 40;
const unsigned kQuarterChannels = 12;
const double kQuarterEsN0 = 12.0;
const uint64_t kQuarterSymbols = 6000;
const int64_t kQuarterLockJob = 4000;

std::shared_ptr<CarrierSource> quarter_source(const Mode &mode, uint64_t seed) {
  pg::Xoshiro256 draw(seed);
  pg::CpmSettings s = quaternary(mode);
  s.freq_offset = (draw.next() >> 63) ? -0.25 : 0.25;
  s.timing_offset = draw.uniform() - 0.5;
  s.phase_offset = 2.0 * kPi * draw.uniform();
  s.noise = true;
  s.es_n0_db = kQuarterEsN0;
  s.seed = seed;
  return std::make_shared<CarrierSource>(s);
}

// nearest-rank percentile of sorted values
int64_t percentile(const std::vector<int64_t> &sorted, unsigned percent) {
  const size_t rank = (sorted.size() * percent + 99) / 100;
  return sorted[std::max<size_t>(rank, 1) - 1];
}

void test_acquire_quarter(Bench &bench, const Mode &mode, unsigned part) {
  const pg::Profile profile = read_profile_file(cases_dir + "/profile_" + mode.name + ".txt");
  const LoopSettings loop = read_loop_file(cases_dir + "/loop_" + mode.name + ".txt");
  bench.load_profile(mode.slot, profile);
  const pg::Config config = gmsk_config(loop, mode.slot, 10000, 0x4000);
  const std::string build = coherent_build ? "coherent" : "noncoherent";
  const uint64_t first_seed = kQuarterFirstSeed + part * kQuarterChannels;
  const unsigned runs = unsigned(std::min<uint64_t>(kQuarterChannels, kQuarterFirstSeed + kQuarterRuns - first_seed));
  char text[600];
  std::snprintf(text, sizeof text,
                "%s %s, Es/N0 %.0f dB, offset a quarter of the symbol rate, %" PRIu64 " symbols a run, seeds %" PRIu64
                " to %" PRIu64 ", CTRL 0x%08x, %s",
                build.c_str(), mode.name.c_str(), kQuarterEsN0, kQuarterSymbols, first_seed, first_seed + runs - 1,
                config.reg[pg::REG_CTRL], monitor_text(config).c_str());
  bench.note(text);

  std::vector<std::shared_ptr<CarrierSource>> sources;
  std::vector<EventWatch::Limit> limits;
  EventWatch watch(bench, kEventLock | kEventLoss);
  for (unsigned c = 0; c < runs; ++c) {
    sources.push_back(quarter_source(mode, first_seed + c));
    start_channel(bench, c, config, sources.back());
    limits.push_back({c, sources.back().get(), 4 * kQuarterSymbols});
  }
  watch.run_samples(limits);
  check_all(bench, 400000);

  unsigned good = 0;
  std::string misses;
  std::vector<int64_t> lock_jobs;
  for (unsigned c = 0; c < runs; ++c) {
    const uint64_t seed = first_seed + c;
    const int64_t first_lock = watch.first(c, kEventLock);
    const int64_t lock = first_lock < 0 ? -1 : first_lock - 1;
    const Counters seen = counters(bench, c);
    const unsigned state = (seen.status >> 4) & 3;
    Tally tally;
    if (lock >= 0)
      tally = bit_errors(as_ints(bench.decisions(c)), sources[c]->symbols(), size_t(lock), kQuarterSymbols,
                         2 + int(seen.slips));
    const double ber = tally.bits ? double(tally.errors) / double(tally.bits) : 1.0;
    std::string reason;
    if (bench.channel(c).wrong_words)
      reason = "decisions differ from the bit-true model";
    else if (lock < 0)
      reason = "no lock";
    else if (lock > kQuarterLockJob)
      reason = "first lock after job 4000";
    else if (state != 2)
      reason = "not in tracking at the end";
    else if (ber >= kBerLimit)
      reason = "BER after lock not below 1e-2";
    if (lock >= 0) lock_jobs.push_back(lock);
    if (reason.empty())
      ++good;
    else
      misses += " " + std::to_string(seed) + " (" + reason + ")";
    std::snprintf(text, sizeof text,
                  "run %s %s seed %" PRIu64 " channel %2u: %s lock job %s, state %u at the end, BER after lock %.2e "
                  "(%" PRIu64 " of %" PRIu64 " bits, lag %d), losses %u, false locks %u, slips %u%s%s",
                  build.c_str(), mode.name.c_str(), seed, c, reason.empty() ? "PASS" : "MISS",
                  lock < 0 ? "none" : std::to_string(lock).c_str(), state, ber, tally.errors, tally.bits, tally.lag,
                  seen.losses, seen.false_locks, seen.slips, reason.empty() ? "" : ", ", reason.c_str());
    std::printf("%s\n", text);
  }

  std::sort(lock_jobs.begin(), lock_jobs.end());
  if (lock_jobs.empty())
    std::snprintf(text, sizeof text, "lock jobs: no run locked");
  else
    std::snprintf(text, sizeof text,
                  "lock jobs of %zu locked runs: min %" PRId64 ", median %" PRId64 ", 90th percentile %" PRId64
                  ", max %" PRId64,
                  lock_jobs.size(), lock_jobs.front(), percentile(lock_jobs, 50), percentile(lock_jobs, 90),
                  lock_jobs.back());
  bench.note(text);
  std::snprintf(text, sizeof text, "locked correctly %u of %u (%s %s), misses:%s", good, runs, build.c_str(),
                mode.name.c_str(), misses.empty() ? " none" : misses.c_str());
  bench.note(text);
}

const TestRegistration ber_2rc_test("ber_2rc_h14", 3000000, [](Bench &b) { test_ber(b, kRc2, 72000); });
const TestRegistration ber_3rc_test("ber_3rc_h12", 3000000, [](Bench &b) { test_ber(b, kRc3, 73000); });
const TestRegistration false_lock_a_test("false_lock_rtl_a", 3000000, [](Bench &b) { test_false_lock(b, 0); });
const TestRegistration false_lock_b_test("false_lock_rtl_b", 3000000, [](Bench &b) { test_false_lock(b, 1); });

const TestRegistration quarter_2rc_test("acquire_quarter_2rc", 1000000, [](Bench &b) { test_acquire_quarter(b, kRc2, 0); });
const TestRegistration quarter_2rc_2_test("acquire_quarter_2rc_2", 1000000, [](Bench &b) { test_acquire_quarter(b, kRc2, 1); });
const TestRegistration quarter_2rc_3_test("acquire_quarter_2rc_3", 1000000, [](Bench &b) { test_acquire_quarter(b, kRc2, 2); });
const TestRegistration quarter_2rc_4_test("acquire_quarter_2rc_4", 1000000, [](Bench &b) { test_acquire_quarter(b, kRc2, 3); });
const TestRegistration quarter_3rc_test("acquire_quarter_3rc", 1000000, [](Bench &b) { test_acquire_quarter(b, kRc3, 0); });
const TestRegistration quarter_3rc_2_test("acquire_quarter_3rc_2", 1000000, [](Bench &b) { test_acquire_quarter(b, kRc3, 1); });
const TestRegistration quarter_3rc_3_test("acquire_quarter_3rc_3", 1000000, [](Bench &b) { test_acquire_quarter(b, kRc3, 2); });
const TestRegistration quarter_3rc_4_test("acquire_quarter_3rc_4", 1000000, [](Bench &b) { test_acquire_quarter(b, kRc3, 3); });

}  // namespace
