#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <exception>
#include <fstream>
#include <sstream>
#include <stdexcept>
#include <string>
#include <vector>

#include "cpm_modulator.h"
#include "pg_float_model.h"
#include "pg_model.h"

using namespace pg;

namespace {

std::string cases_dir = "dv/tests/cases";
int passed = 0;
int failed = 0;

const double kTargetBer = 1e-4;
const double kLimitDb = 0.3;
const uint64_t kSegmentSymbols = 200000;
const uint64_t kSettleSymbols = 3000;

void check(bool ok, const std::string &name, const std::string &detail) {
  (ok ? passed : failed)++;
  std::printf("%s %s %s\n", ok ? "PASS" : "FAIL", name.c_str(), detail.c_str());
}

Profile bit_true_profile(const std::string &path) {
  std::ifstream in(path);
  if (!in) throw std::runtime_error("cannot open " + path);
  Profile profile;
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string offset, data;
    if (!(fields >> offset >> data)) throw std::runtime_error("unparsed line in " + path + ": " + line);
    profile.write(uint32_t(std::stoul(offset, nullptr, 16)), uint32_t(std::stoul(data, nullptr, 16)));
  }
  const std::string problem = profile.check();
  if (!problem.empty()) throw std::runtime_error("bad profile " + path + ": " + problem);
  return profile;
}

uint32_t word(const LoopSettings &loop, const std::string &key) { return uint32_t(loop.number(key)); }

// two pulses detected, tracking gains in every lock state, frequency loop off
// The frequency threshold is never met, so the channel stays in state 3 and both loops run. The
// refinement limit stays 0 in both models to keep it there.
Config bit_true_config(const LoopSettings &loop) {
  Config config;
  config.reg[REG_CTRL] = 1 | (word(loop, "detect_mask") << 4) | (word(loop, "ted_mask") << 8) |
                         (word(loop, "ped_mask") << 12) | (word(loop, "fdd_pulse") << 16) |
                         (word(loop, "monitor_pulse") << 18) | (word(loop, "bm_shift") << 24);
  config.reg[REG_SYMRATE] = 10000;
  config.reg[REG_SPS] = 0x4000;
  config.reg[REG_GAIN_TIMING_ACQ] = word(loop, "gain_timing_bt0.001_sps4");
  config.reg[REG_GAIN_TIMING_TRK] = word(loop, "gain_timing_bt0.001_sps4");
  config.reg[REG_GAIN_PHASE_ACQ] = word(loop, "gain_phase_bt0.01");
  config.reg[REG_GAIN_PHASE_TRK] = word(loop, "gain_phase_bt0.01");
  config.reg[REG_LOCK_WINDOW] = word(loop, "lock_window");
  config.reg[REG_FREQ_THRESHOLD] = 0x7FFFFFFFu;
  config.reg[REG_TIMING_THRESHOLD] = word(loop, "threshold_timing");
  config.reg[REG_PHASE_THRESHOLD] = word(loop, "threshold_phase");
  config.reg[REG_FALSE_HIGH] = 0x7FFFFFFFu;
  config.reg[REG_FALSE_LOW] = 0x80000000u;
  return config;
}

FloatConfig reference_config(const LoopSettings &loop) {
  FloatConfig config = float_config(loop, 4, false);
  config.timing_gain = {loop.number("gamma_timing_bt0.001_sps4") / 65536.0,
                        loop.number("gamma_timing_bt0.001_sps4") / 65536.0};
  config.phase_gain = {loop.number("gamma_phase_bt0.01") / 4294967296.0,
                       loop.number("gamma_phase_bt0.01") / 4294967296.0};
  config.freq_gain = {0.0, 0.0};
  config.phint_gain = {0.0, 0.0};
  config.freq_threshold = 2147483647.0;
  config.refine_windows = 0;
  config.false_high = 2147483647.0;
  config.false_low = -2147483648.0;
  return config;
}

CpmSettings gmsk(double es_n0_db, uint64_t seed) {
  CpmSettings s;
  s.bits_per_symbol = 1;
  s.h = 0.5;
  s.pulse = FrequencyPulse::gaussian;
  s.length = 4;
  s.bt = 0.25;
  s.sps = 0x4000;
  s.timing_offset = 0.3;
  s.phase_offset = 0.3;
  s.noise = true;
  s.es_n0_db = es_n0_db;
  s.seed = seed;
  return s;
}

struct Count {
  uint64_t compared = 0;
  uint64_t errors = 0;
  double ber() const { return compared ? double(errors) / double(compared) : 1.0; }
};

// symbol lag from the settling stretch, which is not counted
template <typename Value>
void tally(const std::vector<int> &sent, uint64_t count, const Value &value, Count &total, int &lag_out) {
  int lag = 0;
  uint64_t fewest = ~0ull;
  for (int trial = -2; trial <= 2; ++trial) {
    uint64_t wrong = 0;
    for (uint64_t k = 1000; k < kSettleSymbols && k < count; ++k) wrong += value(k) != sent[k + trial];
    if (wrong < fewest) {
      fewest = wrong;
      lag = trial;
    }
  }
  lag_out = lag;
  for (uint64_t k = kSettleSymbols; k < count; ++k) {
    const int64_t t = int64_t(k) + lag;
    if (t < 0 || t >= int64_t(sent.size())) continue;
    ++total.compared;
    total.errors += value(k) != sent[size_t(t)];
  }
}

struct Point {
  double es_n0_db = 0.0;
  Count bit_true;
  Count reference;
  uint64_t segments = 0;
  uint64_t slips = 0;
  uint64_t lag_faults = 0;
};

void run_segment(const Profile &profile, const Config &config, const FloatProfile &float_profile,
                 const FloatConfig &float_cfg, Point &point, uint64_t seed) {
  CpmModulator source(gmsk(point.es_n0_db, seed));
  ChannelModel bit_true(true, config, profile);
  FloatModel reference(float_profile, float_cfg);
  const uint64_t samples = 4 * (kSegmentSymbols + 40);
  for (uint64_t k = 0; k < samples; ++k) {
    const IqSample s = source.next();
    bit_true.push(s.i, s.q);
    reference.push(s.i, s.q);
    if ((k & 255) == 255) bit_true.run();
  }
  bit_true.run();

  const auto &sent = source.symbols();
  const auto &hard = bit_true.decisions();
  const auto &soft = reference.decisions();
  const uint64_t count = std::min<uint64_t>(std::min<uint64_t>(hard.size(), soft.size()), kSegmentSymbols);
  int lag_bit_true = 0, lag_reference = 0;
  tally(sent, count, [&](uint64_t k) { return int(hard[k]); }, point.bit_true, lag_bit_true);
  tally(sent, count, [&](uint64_t k) { return soft[k].value; }, point.reference, lag_reference);
  point.lag_faults += lag_bit_true != 0 || lag_reference != 0;
  point.slips += bit_true.slips() + reference.slips();
  ++point.segments;
}

// Es/N0 where log10 BER crosses the target, linear between the bracketing points
bool crossing(const std::vector<Point> &points, bool bit_true, double *db, size_t *index) {
  for (size_t k = 0; k + 1 < points.size(); ++k) {
    const Count &a = bit_true ? points[k].bit_true : points[k].reference;
    const Count &b = bit_true ? points[k + 1].bit_true : points[k + 1].reference;
    if (a.errors == 0 || b.errors == 0) continue;
    const double la = std::log10(a.ber()), lb = std::log10(b.ber()), lt = std::log10(kTargetBer);
    if (la >= lt && lb < lt) {
      *db = points[k].es_n0_db + (la - lt) / (la - lb) * (points[k + 1].es_n0_db - points[k].es_n0_db);
      *index = k;
      return true;
    }
  }
  return false;
}

void detection_loss(uint64_t min_errors, uint64_t max_symbols) {
  const Profile profile = bit_true_profile(cases_dir + "/profile_gmsk.txt");
  const FloatProfile float_profile = load_float_profile(cases_dir + "/profile_gmsk.txt");
  const LoopSettings loop(cases_dir + "/loop_gmsk.txt");
  const Config config = bit_true_config(loop);
  const FloatConfig float_cfg = reference_config(loop);

  std::vector<Point> points;
  for (double db : {8.5, 8.75, 9.0, 9.25, 9.5, 9.75, 10.0}) {
    Point point;
    point.es_n0_db = db;
    const auto started = std::chrono::steady_clock::now();
    while (point.bit_true.compared < max_symbols &&
           (point.bit_true.errors < min_errors || point.reference.errors < min_errors))
      run_segment(profile, config, float_profile, float_cfg, point, 7000 + uint64_t(db * 10) * 1000 + point.segments);
    const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
    std::printf("  Es/N0 %5.2f dB  bit-true %.3e (%6llu/%9llu)  double %.3e (%6llu/%9llu)  %llu segments, "
                "%llu slips, %.0f s\n",
                db, point.bit_true.ber(), (unsigned long long)point.bit_true.errors,
                (unsigned long long)point.bit_true.compared, point.reference.ber(),
                (unsigned long long)point.reference.errors, (unsigned long long)point.reference.compared,
                (unsigned long long)point.segments, (unsigned long long)point.slips, seconds);
    std::fflush(stdout);
    points.push_back(point);
  }

  uint64_t lag_faults = 0, slips = 0, symbols = 0, bit_true_errors = 0, reference_errors = 0;
  for (const Point &p : points) {
    lag_faults += p.lag_faults;
    slips += p.slips;
    symbols += p.bit_true.compared;
    bit_true_errors += p.bit_true.errors;
    reference_errors += p.reference.errors;
  }
  std::printf("  all points: bit-true %llu errors, double %llu errors on the same %llu symbols\n",
              (unsigned long long)bit_true_errors, (unsigned long long)reference_errors, (unsigned long long)symbols);
  char detail[200];
  std::snprintf(detail, sizeof detail, "%llu segments with a symbol lag, %llu slips", (unsigned long long)lag_faults,
                (unsigned long long)slips);
  check(lag_faults == 0 && slips == 0, "detection_loss_alignment", detail);

  double db_bit_true = 0.0, db_reference = 0.0;
  size_t at_bit_true = 0, at_reference = 0;
  const bool found_bit_true = crossing(points, true, &db_bit_true, &at_bit_true);
  const bool found_reference = crossing(points, false, &db_reference, &at_reference);
  if (!found_bit_true || !found_reference) {
    check(false, "detection_loss", "BER 1e-4 is not bracketed by the measured points");
    return;
  }

  // both bracketing points of each curve need enough errors to place the crossing
  const uint64_t fewest = std::min({points[at_bit_true].bit_true.errors, points[at_bit_true + 1].bit_true.errors,
                                    points[at_reference].reference.errors, points[at_reference + 1].reference.errors});
  std::snprintf(detail, sizeof detail, "fewest errors at a bracketing point %llu, need %llu",
                (unsigned long long)fewest, (unsigned long long)min_errors);
  check(fewest >= min_errors, "detection_loss_statistics", detail);

  const double loss = db_bit_true - db_reference;
  std::snprintf(detail, sizeof detail,
                "Es/N0 at BER 1e-4: bit-true (RTL) %.3f dB, double precision %.3f dB, loss %+.3f dB, limit %.1f dB",
                db_bit_true, db_reference, loss, kLimitDb);
  check(std::fabs(loss) <= kLimitDb, "detection_loss", detail);
}

// the RTL segment of the top-level run, recounted on the bit-true and double models
void segment(const std::string &path) {
  const Profile profile = bit_true_profile(cases_dir + "/profile_gmsk.txt");
  const FloatProfile float_profile = load_float_profile(cases_dir + "/profile_gmsk.txt");
  const LoopSettings loop(cases_dir + "/loop_gmsk.txt");
  const Config config = bit_true_config(loop);
  const FloatConfig float_cfg = reference_config(loop);

  std::ifstream in(path);
  if (!in) throw std::runtime_error("cannot open " + path);
  uint64_t channels = 0, mismatches = 0, rtl_total = 0, bit_true_total = 0, reference_total = 0, symbols = 0;
  bool rtl_passed = false;
  std::string line;
  while (std::getline(in, line)) {
    std::istringstream fields(line);
    std::string word;
    if (!(fields >> word)) continue;
    if (word == "PASS" && line.find(".detect_segment") != std::string::npos) rtl_passed = true;
    if (word != "segment") continue;
    std::string k1, k2, k3, k4, k5, k6;
    unsigned channel = 0;
    uint64_t seed = 0, decisions = 0, compared = 0, errors = 0;
    double es_n0_db = 0.0;
    if (!(fields >> k1 >> channel >> k2 >> seed >> k3 >> es_n0_db >> k4 >> decisions >> k5 >> compared >> k6 >>
          errors) ||
        k1 != "channel" || k2 != "seed" || k3 != "esn0" || k4 != "decisions" || k5 != "compared" || k6 != "errors")
      throw std::runtime_error("unparsed line in " + path + ": " + line);

    CpmModulator source(gmsk(es_n0_db, seed));
    ChannelModel bit_true(true, config, profile);
    FloatModel reference(float_profile, float_cfg);
    while (bit_true.decisions().size() < decisions || reference.decisions().size() < decisions) {
      const IqSample s = source.next();
      bit_true.push(s.i, s.q);
      reference.push(s.i, s.q);
      bit_true.run();
    }
    const auto &sent = source.symbols();
    uint64_t counted = 0, bit_true_errors = 0, reference_errors = 0;
    for (uint64_t k = kSettleSymbols; k < decisions && k < sent.size(); ++k) {
      ++counted;
      bit_true_errors += int(bit_true.decisions()[k]) != sent[k];
      reference_errors += reference.decisions()[k].value != sent[k];
    }
    const bool same = counted == compared && bit_true_errors == errors;
    mismatches += !same;
    std::printf("  channel %2u seed %llu: RTL %llu errors in %llu, bit-true %llu in %llu, double %llu%s\n", channel,
                (unsigned long long)seed, (unsigned long long)errors, (unsigned long long)compared,
                (unsigned long long)bit_true_errors, (unsigned long long)counted,
                (unsigned long long)reference_errors, same ? "" : "  differs");
    ++channels;
    rtl_total += errors;
    bit_true_total += bit_true_errors;
    reference_total += reference_errors;
    symbols += counted;
  }
  check(rtl_passed, "detection_segment_rtl", "top-level run passed with every decision word bit-exact");
  char detail[200];
  std::snprintf(detail, sizeof detail,
                "%llu channels, %llu symbols: RTL %llu errors, bit-true %llu, double %llu, %llu channels differ",
                (unsigned long long)channels, (unsigned long long)symbols, (unsigned long long)rtl_total,
                (unsigned long long)bit_true_total, (unsigned long long)reference_total,
                (unsigned long long)mismatches);
  check(channels > 0 && mismatches == 0, "detection_segment", detail);
}

}  // namespace

int main(int argc, char **argv) {
  uint64_t min_errors = 200;
  uint64_t max_symbols = 6000000;
  std::string segment_log;
  for (int k = 1; k < argc; ++k) {
    const std::string arg = argv[k];
    if (arg == "--cases" && k + 1 < argc)
      cases_dir = argv[++k];
    else if (arg == "--errors" && k + 1 < argc)
      min_errors = std::stoull(argv[++k]);
    else if (arg == "--symbols" && k + 1 < argc)
      max_symbols = std::stoull(argv[++k]);
    else if (arg == "--segment" && k + 1 < argc)
      segment_log = argv[++k];
    else {
      std::printf("unknown argument %s\n", arg.c_str());
      return 2;
    }
  }
  const auto started = std::chrono::steady_clock::now();
  try {
    if (!segment_log.empty()) segment(segment_log);
    detection_loss(min_errors, max_symbols);
  } catch (const std::exception &e) {
    check(false, "detection_loss", std::string("exception: ") + e.what());
  }
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
  std::printf("  %.0f s\n", seconds);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}
