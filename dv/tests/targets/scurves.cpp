#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <exception>
#include <fstream>
#include <map>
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

const double kLimit = 0.05;

void check(bool ok, const std::string &name, const std::string &detail) {
  (ok ? passed : failed)++;
  std::printf("%s %s %s\n", ok ? "PASS" : "FAIL", name.c_str(), detail.c_str());
}

struct Detector {
  std::string name;
  unsigned select;
  std::string unit;
  std::string units;
  double scale;     // printed offset units per modulator unit
  const char *key;  // analytic slope in the loop file
  const char *noncoherent_key;
};

// offsets are printed in input samples (sps 4), radians and cycles per symbol
const Detector kDetectors[] = {
    {"ted", 0, "input sample", "input samples", 4.0, "kp_ted_sps4", "kp_ted_nc_sps4"},
    {"ped", 1, "rad", "rad", 1.0, "kp_ped", "kp_ped"},
    {"fdd", 2, "cycle/symbol", "cycles/symbol", 1.0, "kp_fdd", "kp_fdd"},
    {"monitor", 3, "input sample", "input samples", 4.0, "kp_monitor_sps4", "kp_monitor_sps4"},
};

struct Mode {
  std::string name;
  int bits_per_symbol;
  FrequencyPulse pulse;
  int length;
  double h;
};

const Mode kModes[] = {
    {"gmsk", 1, FrequencyPulse::gaussian, 4, 0.5},
    {"2rc_h14", 2, FrequencyPulse::rc, 2, 0.25},
    {"3rc_h12", 2, FrequencyPulse::rc, 3, 0.5},
};

// One sweep per run, in both builds or the coherent one only. The fit takes the sign change nearest
// the centre (symbols, radians or cycles per symbol) and the points within the half width of it
// (printed units). The curve around the false crossing of the 3RC TED is straight over less than
// 0.2 input samples, so that sweep is fitted over a narrower stretch.
struct Curve {
  std::string run;
  const char *mode;
  int detector;
  bool noncoherent;
  double centre;
  double half_width;
};

const Curve kCurves[] = {
    {"scurve_ted", "gmsk", 0, true, 0.0, 0.4},
    {"scurve_ped", "gmsk", 1, true, 0.0, 0.3},
    {"scurve_fdd", "gmsk", 2, true, 0.0, 0.03},
    {"scurve_monitor", "gmsk", 3, true, 0.0, 0.4},
    {"scurve_2rc_ted", "2rc_h14", 0, true, 0.0, 0.4},
    {"scurve_2rc_ped", "2rc_h14", 1, false, 0.0, 0.3},
    {"scurve_2rc_fdd", "2rc_h14", 2, true, 0.0, 0.03},
    {"scurve_2rc_monitor", "2rc_h14", 3, true, 0.0, 0.4},
    {"scurve_3rc_ted", "3rc_h12", 0, true, 0.0, 0.4},
    {"scurve_3rc_ped", "3rc_h12", 1, false, 0.0, 0.3},
    {"scurve_3rc_fdd", "3rc_h12", 2, true, 0.0, 0.03},
    {"scurve_3rc_monitor", "3rc_h12", 3, true, 0.0, 0.4},
    {"scurve_3rc_false", "3rc_h12", 0, false, 0.40625, 0.08},
};

const char *const kBuilds[] = {"coherent", "noncoherent"};

struct Measured {
  double offset = 0.0;  // modulator units: symbols, radians, cycles per symbol
  uint64_t seed = 0;
  uint64_t job = 0;
  uint64_t length = 0;
  int64_t rtl_sum = 0;
  double rtl = 0.0;
  int64_t bit_true_sum = 0;
  double bit_true = 0.0;
  double reference = 0.0;
};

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
  return profile;
}

CpmSettings signal(const Mode &mode, unsigned select, double offset, uint64_t seed) {
  CpmSettings s;
  s.bits_per_symbol = mode.bits_per_symbol;
  s.pulse = mode.pulse;
  s.length = mode.length;
  s.h = mode.h;
  s.sps = 0x4000;
  s.seed = seed;
  if (select == 0 || select == 3) s.timing_offset = offset;
  if (select == 1) s.phase_offset = offset;
  if (select == 2) s.freq_offset = offset;
  return s;
}

// all loops at zero gain, so every offset stays open loop
Config open_loop(uint32_t ctrl) {
  Config config;
  config.reg[REG_CTRL] = ctrl;
  config.reg[REG_SYMRATE] = 8000;
  config.reg[REG_SPS] = 0x4000;
  return config;
}

void model_point(const Mode &mode, const Detector &detector, bool coherent, uint32_t ctrl, const Profile &profile,
                 const FloatProfile &float_profile, const LoopSettings &loop, Measured &point) {
  CpmModulator source(signal(mode, detector.select, point.offset, point.seed));
  const Config config = open_loop(ctrl);
  Config probing = config;
  probing.reg[REG_PROBE] = 1 | (detector.select << 1) | uint32_t(point.length << 16);
  ChannelModel bit_true(coherent, config, profile);

  FloatConfig float_cfg = float_config(loop, 4, false, coherent);
  float_cfg.detect_mask = (ctrl >> 4) & 15;
  float_cfg.ted_mask = (ctrl >> 8) & 15;
  float_cfg.ped_mask = (ctrl >> 12) & 15;
  float_cfg.fdd_pulse = int((ctrl >> 16) & 3);
  float_cfg.monitor_pulse = int((ctrl >> 18) & 3);
  float_cfg.timing_gain = {0.0, 0.0};
  float_cfg.freq_gain = {0.0, 0.0};
  float_cfg.phase_gain = {0.0, 0.0};
  float_cfg.phint_gain = {0.0, 0.0};
  // an open loop never locks, and a re-seed at the refinement limit would move its timing
  float_cfg.refine_windows = 0;
  FloatModel reference(float_profile, float_cfg);

  const uint64_t samples = 4 * (point.job + point.length + 16);
  bool committed = false;
  for (uint64_t k = 0; k < samples; ++k) {
    const IqSample s = source.next();
    bit_true.push(s.i, s.q);
    reference.push(s.i, s.q);
    for (;;) {
      if (!committed && bit_true.jobs() == point.job) {
        bit_true.commit(probing);
        committed = true;
      }
      if (!bit_true.step()) break;
    }
  }
  if (!committed || bit_true.probe_running() || !bit_true.probe_done())
    throw std::runtime_error(detector.name + ": bit-true probe did not complete");
  point.bit_true_sum = bit_true.probe_sum();
  point.bit_true = double(point.bit_true_sum) / double(point.length);

  const auto &traces = reference.traces();
  if (traces.size() < point.job + point.length) throw std::runtime_error(detector.name + ": double model too short");
  double sum = 0.0;
  for (uint64_t n = point.job; n < point.job + point.length; ++n) {
    const FloatTrace &t = traces[n];
    const double errors[4] = {t.ted, t.ped, t.fdd, t.monitor};
    sum += errors[detector.select];
  }
  point.reference = sum / double(point.length);
}

struct Fit {
  bool ok = false;
  double crossing = 0.0;
  double slope = 0.0;
  double residual = 0.0;  // rms about the line, error units
  int used = 0;
};

// least-squares line through the points within the half width of the sign change nearest the centre
Fit fit(const std::vector<Measured> &points, const Detector &detector, double centre, double half_width,
        double Measured::*value) {
  Fit result;
  double guess = 0.0;
  bool found = false;
  for (size_t k = 0; k + 1 < points.size(); ++k) {
    const double a = points[k].*value, b = points[k + 1].*value;
    if ((a <= 0.0) == (b <= 0.0)) continue;
    const double x = points[k].offset + a / (a - b) * (points[k + 1].offset - points[k].offset);
    if (!found || std::fabs(x - centre) < std::fabs(guess - centre)) guess = x;
    found = true;
  }
  if (!found) return result;
  const double half = half_width / detector.scale;
  double sx = 0, sy = 0, sxx = 0, sxy = 0;
  std::vector<std::pair<double, double>> used;
  for (const Measured &p : points) {
    if (std::fabs(p.offset - guess) > half) continue;
    const double x = p.offset * detector.scale, y = p.*value;
    sx += x;
    sy += y;
    sxx += x * x;
    sxy += x * y;
    used.emplace_back(x, y);
  }
  const int n = int(used.size());
  if (n < 3) return result;
  const double slope = (n * sxy - sx * sy) / (n * sxx - sx * sx);
  const double intercept = (sy - slope * sx) / n;
  double squares = 0.0;
  for (const auto &[x, y] : used) squares += (y - intercept - slope * x) * (y - intercept - slope * x);
  result.ok = slope != 0.0;
  result.slope = slope;
  result.crossing = -intercept / slope;
  result.residual = std::sqrt(squares / n);
  result.used = n;
  return result;
}

// lines "scurve <build>.<run> <detector> ctrl ... sum <n>", keyed by build and run
std::map<std::string, std::vector<Measured>> read_log(const std::string &path, std::map<std::string, uint32_t> &ctrl,
                                                      std::map<std::string, bool> &verdict) {
  std::ifstream in(path);
  if (!in) throw std::runtime_error("cannot open " + path);
  std::map<std::string, std::vector<Measured>> points;
  std::string line;
  while (std::getline(in, line)) {
    std::istringstream fields(line);
    std::string word;
    if (!(fields >> word)) continue;
    if (word == "PASS" || word == "FAIL") {
      std::string name;
      fields >> name;
      if (name.find(".scurve_") != std::string::npos) verdict[name] = word == "PASS";
      continue;
    }
    if (word != "scurve") continue;
    std::string name, detector, k1, k2, k3, k4, k5, k6;
    Measured m;
    std::string ctrl_text;
    if (!(fields >> name >> detector >> k1 >> ctrl_text >> k2 >> m.offset >> k3 >> m.seed >> k4 >> m.job >> k5 >>
          m.length >> k6 >> m.rtl_sum) ||
        k1 != "ctrl" || k2 != "offset" || k3 != "seed" || k4 != "job" || k5 != "length" || k6 != "sum" || m.length == 0)
      throw std::runtime_error("unparsed line in " + path + ": " + line);
    ctrl[name] = uint32_t(std::stoul(ctrl_text, nullptr, 16));
    m.rtl = double(m.rtl_sum) / double(m.length);
    points[name].push_back(m);
  }
  return points;
}

double percent(double a, double b) { return 100.0 * (a / b - 1.0); }

struct ModeFiles {
  Profile profile;
  FloatProfile float_profile;
  LoopSettings loop;
};

// bit-true sums and zero crossings and slopes of one curve
void compare_curve(const std::string &build, const Curve &curve, const Mode &mode, std::vector<Measured> &points,
                   uint32_t ctrl, bool passed_run, const ModeFiles &files) {
  const Detector &detector = kDetectors[curve.detector];
  const bool coherent = build == "coherent";
  const std::string name = build + "." + curve.run;
  check(passed_run, name + "_rtl", "top-level run passed (probe sums and decisions bit-exact with the scoreboard)");
  std::sort(points.begin(), points.end(), [](const Measured &a, const Measured &b) { return a.offset < b.offset; });

  std::printf("  %s %s %s: offset (%s), RTL, bit-true model, double model, mean error per symbol over %llu symbols\n",
              build.c_str(), mode.name.c_str(), detector.name.c_str(), detector.units.c_str(),
              (unsigned long long)points[0].length);
  unsigned mismatches = 0;
  unsigned nonzero = 0;
  for (Measured &p : points) {
    model_point(mode, detector, coherent, ctrl, files.profile, files.float_profile, files.loop, p);
    mismatches += p.rtl_sum != p.bit_true_sum;
    nonzero += p.rtl_sum != 0 || p.bit_true_sum != 0 || p.reference != 0.0;
    std::printf("  %9.4f %12.2f %12.2f %12.2f%s\n", p.offset * detector.scale, p.rtl, p.bit_true, p.reference,
                p.rtl_sum != p.bit_true_sum ? "  sum differs" : "");
  }
  check(mismatches == 0, name + "_sums", std::to_string(mismatches) + " RTL probe sums differ from the bit-true model");

  // the noncoherent build forms no PED error, so its probe adds zeros
  if (!coherent && detector.select == 1) {
    check(nonzero == 0, name + "_zero",
          std::to_string(nonzero) + " of " + std::to_string(points.size()) +
              " points with a non-zero RTL, bit-true or double sum");
    return;
  }

  const Fit rtl = fit(points, detector, curve.centre, curve.half_width, &Measured::rtl);
  const Fit bit_true = fit(points, detector, curve.centre, curve.half_width, &Measured::bit_true);
  const Fit reference = fit(points, detector, curve.centre, curve.half_width, &Measured::reference);
  if (!rtl.ok || !bit_true.ok || !reference.ok) {
    check(false, name, "no zero crossing with three points around it in one of the curves");
    return;
  }
  const double analytic = files.loop.number(coherent ? detector.key : detector.noncoherent_key);
  char detail[500];
  std::snprintf(detail, sizeof detail,
                "crossing RTL %+.5f, bit-true %+.5f, double %+.5f %s; slope RTL %.2f, bit-true %.2f, double %.2f per "
                "%s (loop file %.1f); %d points within %.3f, rms residual RTL %.2f, double %.2f",
                rtl.crossing, bit_true.crossing, reference.crossing, detector.units.c_str(), rtl.slope, bit_true.slope,
                reference.slope, detector.unit.c_str(), analytic, rtl.used, curve.half_width, rtl.residual,
                reference.residual);
  std::printf("  %s\n", detail);

  // A crossing near an end of the sweep would be fitted from one side only.
  const double first = points.front().offset * detector.scale, last = points.back().offset * detector.scale;
  bool inside = true;
  for (const Fit &f : {rtl, bit_true, reference})
    inside = inside && f.crossing - curve.half_width >= first && f.crossing + curve.half_width <= last;
  std::snprintf(detail, sizeof detail, "every fitted crossing at least %.3f %s inside the sweep %+.4f to %+.4f",
                curve.half_width, detector.units.c_str(), first, last);
  check(inside, name + "_inside", detail);

  // the crossing is compared as a fraction of the fitted half width
  for (const auto &[model_name, model] : {std::pair<const char *, Fit>{"bit_true", bit_true}, {"double", reference}}) {
    const double crossing = 100.0 * (rtl.crossing - model.crossing) / curve.half_width;
    const double slope = percent(rtl.slope, model.slope);
    std::snprintf(detail, sizeof detail, "crossing %+.3f %% of %.3f %s, slope %+.3f %%, limit %.0f %%", crossing,
                  curve.half_width, detector.units.c_str(), slope, 100.0 * kLimit);
    check(std::fabs(crossing) <= 100.0 * kLimit && std::fabs(slope) <= 100.0 * kLimit, name + "_" + model_name,
          detail);
  }
}

void compare(const std::string &log_path) {
  std::map<std::string, ModeFiles> files;
  for (const Mode &mode : kModes) {
    const std::string profile = cases_dir + "/profile_" + mode.name + ".txt";
    files.emplace(mode.name, ModeFiles{bit_true_profile(profile), load_float_profile(profile),
                                       LoopSettings(cases_dir + "/loop_" + mode.name + ".txt")});
  }
  std::map<std::string, uint32_t> ctrl;
  std::map<std::string, bool> verdict;
  auto measured = read_log(log_path, ctrl, verdict);

  for (const std::string build : kBuilds)
    for (const Curve &curve : kCurves) {
      if (build == "noncoherent" && !curve.noncoherent) continue;
      const Mode &mode = *std::find_if(std::begin(kModes), std::end(kModes),
                                       [&curve](const Mode &m) { return m.name == curve.mode; });
      const std::string name = build + "." + curve.run;
      auto found = measured.find(name);
      if (found == measured.end() || found->second.size() < 5) {
        check(false, name, "fewer than five RTL points in " + log_path);
        continue;
      }
      compare_curve(build, curve, mode, found->second, ctrl[name], verdict.count(name) && verdict[name],
                    files.at(mode.name));
    }
}

}  // namespace

int main(int argc, char **argv) {
  std::string log_path;
  for (int k = 1; k < argc; ++k) {
    const std::string arg = argv[k];
    if (arg == "--cases" && k + 1 < argc)
      cases_dir = argv[++k];
    else if (log_path.empty() && arg[0] != '-')
      log_path = arg;
    else {
      std::printf("unknown argument %s\n", arg.c_str());
      return 2;
    }
  }
  try {
    if (log_path.empty()) throw std::runtime_error("no RTL log given");
    compare(log_path);
  } catch (const std::exception &e) {
    check(false, "scurves", std::string("exception: ") + e.what());
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}
