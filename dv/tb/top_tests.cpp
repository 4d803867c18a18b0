#include "top_tests.h"

#include <cinttypes>
#include <cstdio>
#include <climits>
#include <cstdlib>

namespace tb {

#ifndef PG_TB_COHERENT
#define PG_TB_COHERENT 1
#endif

std::string cases_dir = "dv/tests/cases";
const bool coherent_build = PG_TB_COHERENT != 0;
unsigned part_index = 0;
unsigned part_count = 0;
std::string shared_run_file;
uint64_t test_seed = 1;

std::vector<unsigned> part_share(unsigned items, unsigned first_part) {
  std::vector<unsigned> share;
  if (part_index == 0) {
    for (unsigned k = 0; k < items; ++k) share.push_back(k);
    return share;
  }
  if (part_index < first_part) return share;
  const unsigned parts = part_count - first_part + 1, index = part_index - first_part;
  for (unsigned k = index * items / parts; k < (index + 1) * items / parts; ++k) share.push_back(k);
  return share;
}

Gmsk load_gmsk() {
  Gmsk gmsk;
  gmsk.profile = read_profile_file(cases_dir + "/profile_gmsk.txt");
  gmsk.loop = read_loop_file(cases_dir + "/loop_gmsk.txt");
  return gmsk;
}

std::string sps_key(uint32_t sps) {
  if (sps < 0x5000) return "sps4";
  if (sps < 0x7000) return "sps6";
  return "sps8";
}

// the noncoherent build takes the _nc variant of a key where the loop file has one
std::string build_key(const LoopSettings &loop, const std::string &key) {
  if (!coherent_build && loop.has(key + "_nc")) return key + "_nc";
  return key;
}

// REF_FLOOR follows FREQ_SCHEDULE, and a model without it cannot run a test that sets it
constexpr unsigned kRefFloorIndex = 0x54 / 4;

void set_ref_floor(pg::Config &config, uint32_t value) {
  if (pg::CONFIG_REGISTERS <= kRefFloorIndex) throw TestFailure("the bit-true model has no REF_FLOOR register");
  config.reg[kRefFloorIndex] = value;
}

int32_t ref_floor(const pg::Config &config) {
  return pg::CONFIG_REGISTERS > kRefFloorIndex ? int32_t(config.reg[kRefFloorIndex]) : INT32_MIN;
}

unsigned loss_run_length(const pg::Config &config) {
  const unsigned field = (config.reg[pg::REG_LOCK_WINDOW] >> 24) & 3;
  return field ? field : 1;
}

unsigned floor_run_length(const pg::Config &config) { return (config.reg[pg::REG_LOCK_WINDOW] >> 18) & 3; }

namespace {

// a two-bit run field of LOCK_WINDOW, 0 when the loop file does not give it
uint32_t run_field(const LoopSettings &loop, const std::string &name) {
  const std::string key = build_key(loop, name);
  if (!loop.has(key)) return 0;
  const uint32_t value = loop.number(key);
  if (value > 3) throw TestFailure("loop file " + key + " " + std::to_string(value) + " does not fit two bits");
  return value;
}

}  // namespace

// A loop file written before the signed band gives the magnitude T, which is the band (T, -T), and
// 0xFFFFFFFF, which is no false lock. It has no re-seed run, which is then one window, no refinement
// limit and no schedule. A file without the floor and loss keys leaves the floor off and the loss run
// at one window.
void apply_false_lock(const LoopSettings &loop, pg::Config &config) {
  if (loop.has(build_key(loop, "threshold_false_high"))) {
    config.reg[pg::REG_FALSE_HIGH] = loop.number(build_key(loop, "threshold_false_high"));
    config.reg[pg::REG_FALSE_LOW] = loop.number(build_key(loop, "threshold_false_low"));
  } else {
    const uint32_t threshold = loop.number(build_key(loop, "threshold_false"));
    const bool never = threshold == 0xFFFFFFFFu;
    config.reg[pg::REG_FALSE_HIGH] = never ? 0x7FFFFFFFu : threshold;
    config.reg[pg::REG_FALSE_LOW] = never ? 0x80000000u : uint32_t(-int64_t(threshold));
  }
  const std::string windows = build_key(loop, "reseed_windows");
  const uint32_t run = loop.has(windows) ? loop.number(windows) : 1;
  const std::string refine = build_key(loop, "refine_windows");
  const uint32_t limit = loop.has(refine) ? loop.number(refine) : 0;
  const uint32_t floor_run = run_field(loop, "floor_windows");
  const uint32_t loss_run = run_field(loop, "loss_windows");
  config.reg[pg::REG_LOCK_WINDOW] = (config.reg[pg::REG_LOCK_WINDOW] & 0xFFFFu) | (run << 16) | (floor_run << 18) |
                                    (limit << 20) | (loss_run << 24);
  const std::string floor = build_key(loop, "ref_floor");
  if (loop.has(floor)) set_ref_floor(config, loop.number(floor));
  const std::string schedule = build_key(loop, "freq_schedule");
  config.reg[pg::REG_FREQ_SCHEDULE] = loop.has(schedule) ? loop.number(schedule) : 0;
}

pg::Config gmsk_config(const LoopSettings &loop, unsigned profile, uint32_t symrate, uint32_t sps) {
  // the noncoherent build has its own tuned keys where the loop file gives them
  auto pick = [&loop](const std::string &key, const std::string &noncoherent_key) {
    return loop.number(!coherent_build && loop.has(noncoherent_key) ? noncoherent_key : key);
  };
  pg::Config config;
  const std::string s = sps_key(sps);
  const uint32_t bm_shift = pick("bm_shift", "bm_shift_nc");
  config.reg[pg::REG_CTRL] = 1 | (profile << 1) | (pick("detect_mask", "detect_mask_nc") << 4) |
                             (pick("ted_mask", "ted_mask_nc") << 8) | (loop.number("ped_mask") << 12) |
                             (loop.number("fdd_pulse") << 16) | (loop.number("monitor_pulse") << 18) | (1u << 20) |
                             (bm_shift << 24);
  config.reg[pg::REG_SYMRATE] = symrate;
  config.reg[pg::REG_SPS] = sps;
  config.reg[pg::REG_GAIN_TIMING_ACQ] = pick("gain_timing_acq_" + s, "gain_timing_nc_acq_" + s);
  config.reg[pg::REG_GAIN_TIMING_TRK] = pick("gain_timing_trk_" + s, "gain_timing_nc_trk_" + s);
  config.reg[pg::REG_GAIN_FREQ_ACQ] = pick("gain_freq_acq_" + s, "gain_freq_nc_acq_" + s);
  config.reg[pg::REG_GAIN_FREQ_TRK] = pick("gain_freq_trk_" + s, "gain_freq_nc_trk_" + s);
  config.reg[pg::REG_GAIN_PHASE_ACQ] = loop.number("gain_phase2_acq");
  config.reg[pg::REG_GAIN_PHASE_TRK] = loop.number("gain_phase2_trk");
  config.reg[pg::REG_GAIN_PHINT_ACQ] = loop.number("gain_phint2_acq");
  config.reg[pg::REG_GAIN_PHINT_TRK] = loop.number("gain_phint2_trk");
  config.reg[pg::REG_LOCK_WINDOW] = pick("lock_window", "lock_window_nc");
  config.reg[pg::REG_FREQ_THRESHOLD] = pick("threshold_freq", "threshold_freq_nc");
  config.reg[pg::REG_TIMING_THRESHOLD] = pick("threshold_timing", "threshold_timing_nc");
  config.reg[pg::REG_PHASE_THRESHOLD] = pick("threshold_phase", "threshold_phase_nc");
  apply_false_lock(loop, config);
  if (!coherent_build && loop.has("reseed_jump_nc_" + s))
    config.reg[pg::REG_RESEED_JUMP] = loop.number("reseed_jump_nc_" + s);
  else if (loop.has("reseed_jump"))
    config.reg[pg::REG_RESEED_JUMP] = loop.number("reseed_jump");
  return config;
}

uint64_t input_rate(const pg::Config &config) { return config.input_rate(); }

uint64_t stimulus_seed(uint64_t stream) {
  uint64_t x = test_seed * 0x9E3779B97F4A7C15ull + stream;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

std::shared_ptr<ModulatorSource> modulator(uint32_t sps, double es_n0_db, uint64_t stream) {
  pg::Xoshiro256 draw(stimulus_seed(stream));
  pg::CpmSettings settings;
  settings.sps = uint16_t(sps);
  settings.timing_offset = draw.uniform();
  settings.phase_offset = 6.283185307 * draw.uniform();
  settings.freq_offset = 0.006 * (draw.uniform() - 0.5);
  settings.noise = es_n0_db < 90.0;
  settings.es_n0_db = es_n0_db;
  settings.seed = draw.next();
  if (std::getenv("TB_VERBOSE"))
    std::printf("  modulator %" PRIu64 ": timing %.3f, phase %.3f, frequency %.5f cycles per symbol\n", stream,
                settings.timing_offset, settings.phase_offset, settings.freq_offset);
  return std::make_shared<ModulatorSource>(settings);
}

void start_channel(Bench &bench, unsigned channel, const pg::Config &config, std::shared_ptr<SampleSource> source) {
  const CommitResult result = bench.commit(channel, config);
  if (!result.applied) throw TestFailure("commit of channel " + std::to_string(channel) + " refused, reason " +
                                         std::to_string(result.reason));
  bench.set_stream(channel, std::move(source), input_rate(config));
}

void check_all(Bench &bench, uint64_t drain_cycles) {
  bench.quiesce(drain_cycles);
  for (unsigned c = 0; c < kChannels; ++c) bench.final_check(c);
}

unsigned count_errors(const std::vector<uint8_t> &received, const std::vector<int> &sent, size_t skip, int *lag_out,
                      size_t *compared) {
  unsigned best = ~0u;
  for (int lag = -12; lag <= 12; ++lag) {
    unsigned errors = 0;
    size_t count = 0;
    for (size_t k = skip; k < received.size(); ++k) {
      const long t = long(k) + lag;
      if (t < 0 || t >= long(sent.size())) continue;
      errors += received[k] != sent[size_t(t)];
      ++count;
    }
    if (count && errors < best) {
      best = errors;
      *lag_out = lag;
      *compared = count;
    }
  }
  return best;
}

std::vector<TestCase> &test_registry() {
  static std::vector<TestCase> registry;
  return registry;
}

}  // namespace tb
