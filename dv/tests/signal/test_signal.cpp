#include <algorithm>
#include <array>
#include <cmath>
#include <cstdlib>
#include <cstdio>
#include <exception>
#include <fstream>
#include <functional>
#include <map>
#include <sstream>
#include <string>
#include <vector>

#include "cpm_modulator.h"
#include "pg_float_model.h"

using namespace pg;

namespace {

std::string cases_dir = "dv/tests/cases";
std::string known_path = "dv/known_issues.txt";
std::map<std::string, std::string> known_issues;
int passed = 0;
int failed = 0;
int known_failed = 0;

struct Mode {
  std::string name;
  CpmSettings signal;
  int bits_per_symbol;
  int states;
  int tilt_step;
};

std::vector<Mode> modes() {
  std::vector<Mode> list;
  CpmSettings gmsk;
  gmsk.bits_per_symbol = 1;
  gmsk.h = 0.5;
  gmsk.pulse = FrequencyPulse::gaussian;
  gmsk.length = 4;
  gmsk.bt = 0.25;
  list.push_back({"gmsk", gmsk, 1, 4, 4});

  CpmSettings rc2;
  rc2.bits_per_symbol = 2;
  rc2.h = 0.25;
  rc2.pulse = FrequencyPulse::rc;
  rc2.length = 2;
  list.push_back({"2rc_h14", rc2, 2, 4, 6});

  CpmSettings rc3 = rc2;
  rc3.h = 0.5;
  rc3.length = 3;
  list.push_back({"3rc_h12", rc3, 2, 8, 12});
  return list;
}

void check(bool ok, const std::string& name, const std::string& detail) {
  auto known = known_issues.find(name);
  if (ok) {
    ++passed;
    std::printf("PASS %s %s\n", name.c_str(), detail.c_str());
  } else if (known != known_issues.end()) {
    ++known_failed;
    std::printf("FAIL %s %s (known issue: %s)\n", name.c_str(), detail.c_str(), known->second.c_str());
  } else {
    ++failed;
    std::printf("FAIL %s %s\n", name.c_str(), detail.c_str());
  }
}

// a missing file lists nothing, a line without a reason is an error
void read_known_issues(const std::string& path) {
  std::ifstream in(path);
  if (!in) return;
  std::string raw;
  int number = 0;
  while (std::getline(in, raw)) {
    ++number;
    std::istringstream fields(raw);
    std::string name, reason;
    if (!(fields >> name) || name[0] == '#') continue;
    std::getline(fields >> std::ws, reason);
    while (!reason.empty() && (reason.back() == '\r' || reason.back() == ' ' || reason.back() == '\t'))
      reason.pop_back();
    if (reason.empty()) {
      check(false, "known_issues", path + ":" + std::to_string(number) + ": no reason given for " + name);
      continue;
    }
    known_issues[name] = reason;
  }
}

void run(const std::string& name, const std::function<void()>& body) {
  try {
    body();
  } catch (const std::exception& e) {
    check(false, name, std::string("exception: ") + e.what());
  }
}

std::string profile_path(const std::string& mode) { return cases_dir + "/profile_" + mode + ".txt"; }
std::string loop_path(const std::string& mode) { return cases_dir + "/loop_" + mode + ".txt"; }

double qfunc(double x) { return 0.5 * std::erfc(x / std::sqrt(2.0)); }

struct RunResult {
  uint64_t compared = 0;
  uint64_t errors = 0;
  int lag = 0;
};

// best alignment of decisions against transmitted symbols over lags -span..span
RunResult count_errors(const FloatModel& model, const CpmModulator& source, uint64_t first_symbol,
                       int bits_per_symbol, int span = 2) {
  RunResult best;
  bool have = false;
  const auto& sent = source.symbols();
  for (int lag = -span; lag <= span; ++lag) {
    RunResult r;
    r.lag = lag;
    for (const auto& d : model.decisions()) {
      if (d.symbol < first_symbol) continue;
      int64_t k = static_cast<int64_t>(d.symbol) + lag;
      if (k < 0 || k >= static_cast<int64_t>(sent.size())) continue;
      int diff = d.value ^ sent[static_cast<size_t>(k)];
      r.compared += bits_per_symbol;
      r.errors += (diff & 1) + (diff >> 1 & 1);
    }
    if (!have || (r.compared && r.errors * best.compared < best.errors * r.compared)) {
      best = r;
      have = true;
    }
  }
  return best;
}

void feed(FloatModel& model, CpmModulator& source, uint64_t samples) {
  for (uint64_t k = 0; k < samples; ++k) {
    IqSample s = source.next();
    model.push(s.i, s.q);
  }
}

FloatConfig open_loop(const LoopSettings& loop, int sps, bool coherent = true) {
  FloatConfig c = float_config(loop, sps, false, coherent);
  c.timing_gain = {0.0, 0.0};
  c.freq_gain = {0.0, 0.0};
  c.phase_gain = {0.0, 0.0};
  c.phint_gain = {0.0, 0.0};
  return c;
}

void test_profiles() {
  for (const Mode& m : modes()) {
    run("profile_" + m.name, [&] {
      FloatProfile p = load_float_profile(profile_path(m.name));
      std::string problem = check_float_profile(p);
      char detail[160];
      std::snprintf(detail, sizeof detail, "bps %d states %d tilt %d %s", p.bits_per_symbol, p.states,
                    p.tilt_step, problem.empty() ? "trellis ok" : problem.c_str());
      check(problem.empty() && p.bits_per_symbol == m.bits_per_symbol && p.states == m.states &&
                p.tilt_step == m.tilt_step,
            "profile_" + m.name, detail);

      LoopSettings loop(loop_path(m.name));
      for (int sps : {4, 6, 8}) {
        float_config(loop, sps, false);
        float_config(loop, sps, true);
        float_config(loop, sps, false, false);
      }
      check(loop.number("bm_shift") >= 0 && loop.number("bm_shift") <= 15, "loop_" + m.name,
            "keys present for sps 4, 6, 8");
    });
  }
}

void test_modulator() {
  run("modulator", [&] {
    CpmSettings s = modes()[0].signal;
    s.seed = 7;
    CpmModulator a(s), b(s);
    bool same = true, on_circle = true;
    for (int k = 0; k < 4000; ++k) {
      IqSample x = a.next(), y = b.next();
      same = same && x.i == y.i && x.q == y.q;
      double r = std::hypot(x.i, x.q);
      on_circle = on_circle && std::fabs(r - 8192.0) < 1.5;
    }
    check(same && on_circle, "modulator_noiseless", "repeatable, |r| = 8192");

    // noise power against Es/N0 and samples per symbol
    s.noise = true;
    s.es_n0_db = 3.0;
    s.sps = 0x6000;
    CpmSettings clean = s;
    clean.noise = false;
    CpmModulator clean_source(clean);
    CpmModulator noisy(s);
    double power = 0.0;
    const int count = 200000;
    for (int k = 0; k < count; ++k) {
      IqSample x = noisy.next(), c = clean_source.next();
      double di = x.i - c.i, dq = x.q - c.q;
      power += di * di + dq * dq;
    }
    power /= count;
    double expected = 8192.0 * 8192.0 * 6.0 / std::pow(10.0, 0.3);
    char detail[120];
    std::snprintf(detail, sizeof detail, "noise power %.4g, expected %.4g", power, expected);
    check(std::fabs(power / expected - 1.0) < 0.02, "modulator_noise", detail);
  });
}

void test_noiseless() {
  for (const Mode& m : modes()) {
    std::vector<int> list = {4, -4};
    if (m.name == "gmsk") list = {4, 6, 8, -4};
    for (int entry : list) {
      int sps = std::abs(entry);
      bool coherent = entry > 0;
      std::string name = std::string("noiseless_") + (coherent ? "" : "nc_") + m.name + "_sps" + std::to_string(sps);
      run(name, [&] {
        FloatProfile p = load_float_profile(profile_path(m.name));
        LoopSettings loop(loop_path(m.name));
        FloatModel model(p, open_loop(loop, sps, coherent));
        CpmSettings s = m.signal;
        s.sps = static_cast<uint16_t>(sps * 4096);
        s.seed = 100 + sps;
        CpmModulator source(s);
        feed(model, source, static_cast<uint64_t>(sps) * 3000);
        uint64_t errors = 0, compared = 0;
        for (const auto& d : model.decisions()) {
          if (d.symbol < 8) continue;
          ++compared;
          errors += d.value != source.symbols()[d.symbol];
        }
        char detail[120];
        std::snprintf(detail, sizeof detail, "%llu symbols, %llu errors",
                      static_cast<unsigned long long>(compared), static_cast<unsigned long long>(errors));
        check(compared > 2500 && errors == 0, name, detail);
      });
    }
  }
}

void test_ber() {
  // coherent gmsk reference Pb = Q(sqrt(2 a Eb/N0)) with a = 0.68 for BT = 0.25; a pass
  // needs the BER below the reference taken 1 dB lower and above the MSK bound
  const double points[] = {6.0, 8.0, 9.5};
  for (double es_n0 : points) {
    char name[64];
    std::snprintf(name, sizeof name, "ber_gmsk_%.1fdb", es_n0);
    run(name, [&] {
      FloatProfile p = load_float_profile(profile_path("gmsk"));
      LoopSettings loop(loop_path("gmsk"));
      FloatConfig c = float_config(loop, 4, false);
      c.timing_gain[0] = c.timing_gain[1];
      c.phase_gain[0] = c.phase_gain[1];
      c.phint_gain = {0.0, 0.0};
      c.freq_gain = {0.0, 0.0};
      FloatModel model(p, c);
      CpmSettings s = modes()[0].signal;
      s.noise = true;
      s.es_n0_db = es_n0;
      s.seed = 1000 + static_cast<uint64_t>(es_n0);
      CpmModulator source(s);
      const uint64_t symbols = es_n0 > 9.0 ? 300000 : 120000;
      feed(model, source, 4 * symbols);
      uint64_t first = 500;
      for (const auto& t : model.traces()) {
        if (t.lock == 2) {
          first = std::max<uint64_t>(first, t.job);
          break;
        }
      }
      RunResult r = count_errors(model, source, first, 1);
      double ebn0 = std::pow(10.0, es_n0 / 10.0);
      double reference = qfunc(std::sqrt(2.0 * 0.68 * ebn0));
      double worse = qfunc(std::sqrt(2.0 * 0.68 * ebn0 * std::pow(10.0, -0.1)));
      double msk = qfunc(std::sqrt(2.0 * ebn0));
      double ber = static_cast<double>(r.errors) / static_cast<double>(r.compared);
      char detail[200];
      std::snprintf(detail, sizeof detail,
                    "BER %.3e (%llu/%llu from symbol %llu, lag %d), reference %.3e, limit %.3e (1 dB), MSK %.3e, lock %d",
                    ber, static_cast<unsigned long long>(r.errors), static_cast<unsigned long long>(r.compared),
                    static_cast<unsigned long long>(first), r.lag, reference, worse, msk, model.lock_state());
      check(r.lag == 0 && ber <= worse && ber >= msk, name, detail);
    });
  }
}

void test_vq_slope() {
  // the noncoherent frequency gain assumes the loop file's kp_vq, measured by the generator on the true path
  run("vq_slope_gmsk", [&] {
    FloatProfile p = load_float_profile(profile_path("gmsk"));
    LoopSettings loop(loop_path("gmsk"));
    const double step = 0.002;
    std::array<double, 2> mean{};
    for (int k = 0; k < 2; ++k) {
      FloatModel model(p, open_loop(loop, 4, false));
      CpmSettings s = modes()[0].signal;
      s.freq_offset = k ? step : -step;
      s.seed = 300;
      CpmModulator source(s);
      feed(model, source, 4 * 6000);
      int count = 0;
      for (const auto& t : model.traces()) {
        if (!t.errors_valid || t.job < 100) continue;
        mean[k] += t.quadrature;
        ++count;
      }
      mean[k] /= count;
    }
    double slope = (mean[1] - mean[0]) / (2.0 * step);
    double expected = loop.number("kp_vq");
    char detail[160];
    std::snprintf(detail, sizeof detail, "slope %.4g per cycle per symbol, kp_vq %.4g, within 10%%", slope, expected);
    check(std::fabs(slope / expected - 1.0) < 0.1, "vq_slope_gmsk", detail);
  });
}

// A seeded run draws the sign of the carrier offset, the timing offset and the phase from its
// seed. It reaches lock when its first lock event comes by job 4,000 and it is still tracking at
// the end, and its decisions are right when the BER from that event to the end is below 1e-2.
struct Acquisition {
  uint64_t seed = 0;
  double offset = 0.0;
  double timing = 0.0;
  int64_t locked_at = -1;
  double ber = 1.0;
  uint64_t losses = 0;
  uint64_t slips = 0;
  std::string miss;
};

const int64_t kLockDeadline = 4000;
const double kLockBer = 1e-2;

Acquisition acquire(const Mode& mode, const FloatProfile& p, const FloatConfig& c, uint64_t seed, double offset,
                    double es_n0, uint64_t symbols, int64_t deadline = kLockDeadline, double ber_limit = kLockBer) {
  Acquisition a;
  a.seed = seed;
  Xoshiro256 draw(seed);
  CpmSettings s = mode.signal;
  s.noise = true;
  s.es_n0_db = es_n0;
  s.freq_offset = (draw.next() >> 63) ? -offset : offset;
  s.timing_offset = draw.uniform() - 0.5;
  s.phase_offset = 2.0 * 3.14159265358979 * draw.uniform();
  s.seed = seed;
  a.offset = s.freq_offset;
  a.timing = s.timing_offset;
  CpmModulator source(s);
  FloatModel model(p, c);
  feed(model, source, 4 * symbols);

  for (const auto& t : model.traces()) {
    if (t.lock == 2) {
      a.locked_at = static_cast<int64_t>(t.job);
      break;
    }
  }
  a.losses = model.loss_events();
  a.slips = model.slips();

  // the timing wanders freely until the phase is acquired, so the symbol count may be off by as
  // many symbols as it slipped
  RunResult r;
  if (a.locked_at >= 0)
    r = count_errors(model, source, static_cast<uint64_t>(a.locked_at), mode.bits_per_symbol,
                     2 + static_cast<int>(model.slips()));
  if (r.compared) a.ber = static_cast<double>(r.errors) / static_cast<double>(r.compared);

  if (a.locked_at < 0)
    a.miss = "no lock";
  else if (a.locked_at > deadline)
    a.miss = "late";
  else if (model.lock_state() != 2)
    a.miss = "not tracking at the end";
  else if (r.compared < 1000 || a.ber >= ber_limit)
    a.miss = "bad decisions";
  return a;
}

void print_run(const Acquisition& a) {
  std::printf("  seed %llu: offset %+.3f, timing %+.3f, lock at %lld, BER %.2e, %llu losses, %llu slips%s%s\n",
              static_cast<unsigned long long>(a.seed), a.offset, a.timing, static_cast<long long>(a.locked_at), a.ber,
              static_cast<unsigned long long>(a.losses), static_cast<unsigned long long>(a.slips),
              a.miss.empty() ? "" : ", miss: ", a.miss.c_str());
}

void test_acquisition() {
  for (bool coherent : {true, false}) {
    const std::string name = coherent ? "acquire_gmsk" : "acquire_gmsk_nc";
    run(name, [&] {
      FloatProfile p = load_float_profile(profile_path("gmsk"));
      LoopSettings loop(loop_path("gmsk"));
      FloatConfig c = float_config(loop, 4, coherent, coherent);

      const int needed = 38;
      const double offset = 0.25;
      const double es_n0 = 10.0;
      int acquired = 0;
      std::string misses;
      for (uint64_t seed = 4001; seed <= 4040; ++seed) {
        Acquisition a = acquire(modes()[0], p, c, seed, offset, es_n0, 6000);
        print_run(a);
        if (a.miss.empty())
          ++acquired;
        else
          misses += " " + std::to_string(seed) + " (" + a.miss + ")";
      }
      char detail[200];
      std::snprintf(detail, sizeof detail,
                    "%d of 40 seeds locked by job %lld with BER below %.0e after lock (need %d), "
                    "offset %.2f cycles per symbol, Es/N0 %.0f dB",
                    acquired, static_cast<long long>(kLockDeadline), kLockBer, needed, offset, es_n0);
      check(acquired >= needed, name, std::string(detail) + (misses.empty() ? "" : ", missed:" + misses));
    });
  }
}

void test_pull_in() {
  // inside the FDD's pull-in range the channel acquires, far outside it never reports lock
  run("pull_in_gmsk", [&] {
    FloatProfile p = load_float_profile(profile_path("gmsk"));
    LoopSettings loop(loop_path("gmsk"));
    FloatConfig c = float_config(loop, 4, true);
    int inside = 0, outside = 0;
    std::string misses;
    for (uint64_t seed = 4101; seed <= 4110; ++seed) {
      Acquisition a = acquire(modes()[0], p, c, seed, 0.5, 10.0, 6000);
      print_run(a);
      if (a.miss.empty())
        ++inside;
      else
        misses += " " + std::to_string(seed) + " at 0.5 (" + a.miss + ")";
    }
    for (uint64_t seed = 4201; seed <= 4210; ++seed) {
      Acquisition a = acquire(modes()[0], p, c, seed, 1.0, 10.0, 20000);
      print_run(a);
      if (a.locked_at >= 0) {
        ++outside;
        misses += " " + std::to_string(seed) + " at 1.0 (reported lock)";
      }
    }
    char detail[200];
    std::snprintf(detail, sizeof detail,
                  "%d of 10 acquired from 0.5 cycles per symbol (need 10), %d of 10 reported lock from 1.0 "
                  "within 20,000 symbols (need 0)",
                  inside, outside);
    check(inside == 10 && outside == 0, "pull_in_gmsk", std::string(detail) + (misses.empty() ? "" : ", missed:" + misses));
  });
}

void test_lock_point_2rc_nc() {
  // the carrier is exact and the frequency loop off, so only the timing loop and the monitor act
  run("lock_point_2rc_nc", [&] {
    const Mode mode = modes()[1];
    FloatProfile p = load_float_profile(profile_path(mode.name));
    LoopSettings loop(loop_path(mode.name));
    FloatConfig c = float_config(loop, 4, false, false);
    c.freq_gain = {0.0, 0.0};

    const int needed = 19;
    const uint64_t symbols = 6000;
    const uint64_t last = 2000;
    int reached = 0;
    uint64_t reseeds = 0;
    std::string misses;
    for (uint64_t seed = 4301; seed <= 4320; ++seed) {
      Xoshiro256 draw(seed);
      CpmSettings s = mode.signal;
      s.noise = true;
      s.es_n0_db = 20.0;
      s.timing_offset = draw.uniform() - 0.5;
      s.phase_offset = 2.0 * 3.14159265358979 * draw.uniform();
      s.seed = seed;
      CpmModulator source(s);
      FloatModel model(p, c);
      feed(model, source, 4 * symbols);

      double residual = s.timing_offset - model.traces().back().tau / 4.0;
      residual -= std::round(residual);
      RunResult r = count_errors(model, source, symbols - last, mode.bits_per_symbol, 2 + static_cast<int>(model.slips()));
      double ber = r.compared ? static_cast<double>(r.errors) / static_cast<double>(r.compared) : 1.0;
      reseeds += model.false_locks();
      bool ok = std::fabs(residual) < 0.1 && r.compared > 0 && ber < 1e-2;
      std::printf("  seed %llu: timing %+.3f, end %+.3f, BER %.2e over the last %llu symbols, %llu re-seeds, state %d\n",
                  static_cast<unsigned long long>(seed), s.timing_offset, residual, ber,
                  static_cast<unsigned long long>(last), static_cast<unsigned long long>(model.false_locks()),
                  model.lock_state());
      if (ok)
        ++reached;
      else
        misses += " " + std::to_string(seed);
    }
    char detail[240];
    std::snprintf(detail, sizeof detail,
                  "%d of 20 seeds end within 0.1 symbol of the true lock point with BER below 1e-2 over the last "
                  "%llu symbols (need %d), %llu re-seeds (need at least 1), Es/N0 20 dB",
                  reached, static_cast<unsigned long long>(last), needed, static_cast<unsigned long long>(reseeds));
    check(reached >= needed && reseeds > 0, "lock_point_2rc_nc",
          std::string(detail) + (misses.empty() ? "" : ", missed:" + misses));
  });
}

// 3RC under the conditions of the mode-change test, six lock windows from 1e-3 cycles per symbol at 20 dB
void test_acquisition_3rc() {
  const Mode mode = modes()[2];
  for (bool coherent : {true, false}) {
    const std::string name = coherent ? "acquire_3rc" : "acquire_3rc_nc";
    run(name, [&] {
      FloatProfile p = load_float_profile(profile_path(mode.name));
      LoopSettings loop(loop_path(mode.name));
      FloatConfig c = float_config(loop, 4, coherent, coherent);
      const auto symbols = 6 * static_cast<uint64_t>(c.lock_window);
      const int needed = coherent ? 19 : 17;
      const double ber_limit = 2e-3;
      int acquired = 0;
      std::string misses;
      for (uint64_t seed = 4401; seed <= 4420; ++seed) {
        Acquisition a = acquire(mode, p, c, seed, 1e-3, 20.0, symbols, static_cast<int64_t>(symbols), ber_limit);
        print_run(a);
        if (a.miss.empty())
          ++acquired;
        else
          misses += " " + std::to_string(seed) + " (" + a.miss + ")";
      }
      char detail[200];
      std::snprintf(detail, sizeof detail,
                    "%d of 20 seeds tracking by job %llu and at the end with BER below %.0e after lock (need %d), "
                    "offset 1e-3 cycles per symbol, Es/N0 20 dB",
                    acquired, static_cast<unsigned long long>(symbols), ber_limit, needed);
      check(acquired >= needed, name, std::string(detail) + (misses.empty() ? "" : ", missed:" + misses));
    });
  }
}

// noise alone must never reach tracking, whatever its power against the 8192 amplitude the thresholds assume
void test_noise_3rc() {
  const Mode mode = modes()[2];
  for (bool coherent : {true, false}) {
    const std::string name = coherent ? "noise_3rc" : "noise_3rc_nc";
    run(name, [&] {
      FloatProfile p = load_float_profile(profile_path(mode.name));
      LoopSettings loop(loop_path(mode.name));
      const FloatConfig c = float_config(loop, 4, coherent, coherent);
      const uint64_t symbols = 200000;
      uint64_t locks = 0;
      double highest = -1e30;
      int runs = 0;
      for (double level : {20.0, 10.0, 0.0}) {
        for (uint64_t seed = 4451; seed <= 4452; ++seed) {
          FloatModel model(p, c);
          Xoshiro256 noise(seed);
          const double sigma = 8192.0 * std::sqrt(4.0 / std::pow(10.0, level / 10.0) / 2.0);
          for (uint64_t k = 0; k < 4 * symbols; ++k) {
            double i = std::clamp(std::round(sigma * noise.gaussian()), -32768.0, 32767.0);
            double q = std::clamp(std::round(sigma * noise.gaussian()), -32768.0, 32767.0);
            model.push(i, q);
          }
          locks += model.lock_events();
          for (const auto& w : model.windows()) highest = std::max(highest, w.reference / c.lock_window);
          std::printf("  seed %llu, noise for Es/N0 %.0f dB: %llu lock events, state %d\n",
                      static_cast<unsigned long long>(seed), level, static_cast<unsigned long long>(model.lock_events()),
                      model.lock_state());
          ++runs;
        }
      }
      char detail[200];
      std::snprintf(detail, sizeof detail,
                    "%d noise-only runs of %llu symbols, %llu lock events (need 0), highest window c_ref %.1f per "
                    "symbol against a threshold of %.1f",
                    runs, static_cast<unsigned long long>(symbols), static_cast<unsigned long long>(locks), highest,
                    c.freq_threshold / c.lock_window);
      check(locks == 0, name, detail);
    });
  }
}

// locked 3RC in the configuration of the top-level BER test: every pulse detected, TED on pulses 0 to 2,
// tracking gains in every state, first-order phase loop and no frequency loop
void test_hold_3rc() {
  const Mode mode = modes()[2];
  for (bool coherent : {true, false}) {
    const std::string name = coherent ? "hold_3rc" : "hold_3rc_nc";
    run(name, [&] {
      FloatProfile p = load_float_profile(profile_path(mode.name));
      LoopSettings loop(loop_path(mode.name));
      FloatConfig c = float_config(loop, 4, false, coherent);
      c.detect_mask = 0xF;
      c.ted_mask = 0x7;
      c.ped_mask = 0xF;
      const double timing = loop.number(coherent ? "gamma_timing_trk_sps4" : "gamma_timing_nc_trk_sps4") / 65536.0;
      const double phase = loop.number("gamma_phase_trk") / 4294967296.0;
      c.timing_gain = {timing, timing};
      c.freq_gain = {0.0, 0.0};
      c.phase_gain = {phase, phase};
      c.phint_gain = {0.0, 0.0};

      const uint64_t symbols = 36000;
      uint64_t losses = 0, windows = 0;
      int tracking = 0, runs = 0;
      for (double es_n0 : {10.0, 12.0}) {
        for (uint64_t seed = 4471; seed <= 4476; ++seed) {
          Xoshiro256 draw(seed);
          CpmSettings s = mode.signal;
          s.noise = true;
          s.es_n0_db = es_n0;
          s.timing_offset = 0.4 * (draw.uniform() - 0.5);
          s.phase_offset = 0.6 * (draw.uniform() - 0.5);
          s.seed = seed;
          CpmModulator source(s);
          FloatModel model(p, c);
          feed(model, source, 4 * symbols);
          for (const auto& w : model.windows()) windows += w.lock == 2;
          losses += model.loss_events();
          tracking += model.lock_state() == 2;
          ++runs;
          std::printf("  seed %llu, Es/N0 %.0f dB: %llu lock events, %llu losses, %llu re-seeds, state %d\n",
                      static_cast<unsigned long long>(seed), es_n0, static_cast<unsigned long long>(model.lock_events()),
                      static_cast<unsigned long long>(model.loss_events()),
                      static_cast<unsigned long long>(model.false_locks()), model.lock_state());
        }
      }
      char detail[200];
      std::snprintf(detail, sizeof detail,
                    "%d of %d runs tracking at the end (need all), %llu losses in %llu windows judged in tracking "
                    "(need 0), Es/N0 10 and 12 dB",
                    tracking, runs, static_cast<unsigned long long>(losses), static_cast<unsigned long long>(windows));
      check(tracking == runs && losses == 0, name, detail);
    });
  }
}

// noncoherent 2RC with the loop file's settings, on seeds that were not used for tuning
Mode rc2_mode() { return modes()[1]; }

CpmSettings rc2_signal(double es_n0, uint64_t seed) {
  CpmSettings s = rc2_mode().signal;
  s.noise = true;
  s.es_n0_db = es_n0;
  s.seed = seed;
  return s;
}

void test_acquire_2rc_nc() {
  // as the 2RC segment of the mode change test, whose decisions after lock must have a BER below 2e-3
  run("acquire_2rc_nc", [&] {
    const Mode mode = rc2_mode();
    FloatProfile p = load_float_profile(profile_path(mode.name));
    LoopSettings loop(loop_path(mode.name));
    FloatConfig c = float_config(loop, 4, true, false);

    const int needed = 19;
    const double offset = 0.001;
    const double ber_limit = 2e-3;
    const uint64_t symbols = std::max<uint64_t>(6 * static_cast<uint64_t>(c.lock_window), 5000);
    int acquired = 0;
    std::string misses;
    for (uint64_t seed = 4401; seed <= 4420; ++seed) {
      Xoshiro256 draw(seed);
      CpmSettings s = rc2_signal(20.0, seed);
      s.freq_offset = offset;
      s.timing_offset = draw.uniform();
      s.phase_offset = 2.0 * 3.14159265358979 * draw.uniform();
      CpmModulator source(s);
      FloatModel model(p, c);
      feed(model, source, 4 * symbols);

      int64_t locked_at = -1;
      for (const auto& t : model.traces()) {
        if (t.lock == 2) {
          locked_at = static_cast<int64_t>(t.job);
          break;
        }
      }
      RunResult r;
      if (locked_at >= 0)
        r = count_errors(model, source, static_cast<uint64_t>(locked_at), mode.bits_per_symbol,
                         2 + static_cast<int>(model.slips()));
      double ber = r.compared ? static_cast<double>(r.errors) / static_cast<double>(r.compared) : 1.0;
      bool ok = locked_at >= 0 && model.lock_state() == 2 && r.compared >= 600 && ber < ber_limit;
      std::printf("  seed %llu: timing %+.3f, lock at %lld, BER %.2e, %llu re-seeds, %llu losses, state %d\n",
                  static_cast<unsigned long long>(seed), s.timing_offset, static_cast<long long>(locked_at), ber,
                  static_cast<unsigned long long>(model.false_locks()),
                  static_cast<unsigned long long>(model.loss_events()), model.lock_state());
      if (ok)
        ++acquired;
      else
        misses += " " + std::to_string(seed);
    }
    char detail[240];
    std::snprintf(detail, sizeof detail,
                  "%d of 20 seeds reach tracking within %llu symbols and decide with BER below %.0e after lock (need "
                  "%d), offset %.0e cycles per symbol, Es/N0 20 dB",
                  acquired, static_cast<unsigned long long>(symbols), ber_limit, needed, offset);
    check(acquired >= needed, "acquire_2rc_nc", std::string(detail) + (misses.empty() ? "" : ", missed:" + misses));
  });
}

void test_hold_2rc_nc() {
  // receiver of the quaternary BER test: every pulse with taps detected, TED on pulses 0 to 2, tracking
  // timing gain in every state and no frequency loop
  run("hold_2rc_nc", [&] {
    const Mode mode = rc2_mode();
    FloatProfile p = load_float_profile(profile_path(mode.name));
    LoopSettings loop(loop_path(mode.name));
    FloatConfig c = float_config(loop, 4, false, false);
    unsigned pulses = 0;
    for (int k = 0; k < 4; ++k)
      for (double tap : p.taps[k])
        if (tap != 0.0) pulses |= 1u << k;
    c.detect_mask = pulses;
    c.ted_mask = 0x7;
    c.timing_gain = {c.timing_gain[1], c.timing_gain[1]};
    c.freq_gain = {0.0, 0.0};

    const uint64_t symbols = 36000;
    const uint64_t settle = 3000;
    const double hang_ber = 0.05;
    int hangs = 0, outside = 0;
    uint64_t windows = 0, reseeds = 0, losses = 0;
    std::string misses;
    for (uint64_t seed = 4501; seed <= 4524; ++seed) {
      const double es_n0 = seed <= 4512 ? 10.0 : 12.0;
      Xoshiro256 draw(seed);
      CpmSettings s = rc2_signal(es_n0, seed);
      s.timing_offset = 0.4 * (draw.uniform() - 0.5);
      s.phase_offset = 0.6 * (draw.uniform() - 0.5);
      CpmModulator source(s);
      FloatModel model(p, c);
      feed(model, source, 4 * symbols);

      RunResult r = count_errors(model, source, settle, mode.bits_per_symbol, 2 + static_cast<int>(model.slips()));
      double ber = r.compared ? static_cast<double>(r.errors) / static_cast<double>(r.compared) : 1.0;
      uint64_t tracking = 0;
      for (const auto& w : model.windows()) tracking += w.lock == 2;
      windows += tracking;
      reseeds += model.false_locks();
      losses += model.loss_events();
      bool hang = ber > hang_ber;
      hangs += hang;
      outside += model.lock_state() != 2;
      std::printf("  seed %llu: Es/N0 %.0f dB, timing %+.3f, BER %.2e, %llu windows in tracking, %llu re-seeds, "
                  "%llu losses, state %d\n",
                  static_cast<unsigned long long>(seed), es_n0, s.timing_offset, ber,
                  static_cast<unsigned long long>(tracking), static_cast<unsigned long long>(model.false_locks()),
                  static_cast<unsigned long long>(model.loss_events()), model.lock_state());
      if (hang || model.lock_state() != 2 || model.false_locks() || model.loss_events())
        misses += " " + std::to_string(seed);
    }
    char detail[240];
    std::snprintf(detail, sizeof detail,
                  "12 channels at 10 dB and 12 at 12 dB: %d hang-ups (BER above %.2f from symbol %llu), %d outside "
                  "tracking at the end, %llu re-seeds and %llu losses in %llu windows judged in tracking (need none)",
                  hangs, hang_ber, static_cast<unsigned long long>(settle), outside,
                  static_cast<unsigned long long>(reseeds), static_cast<unsigned long long>(losses),
                  static_cast<unsigned long long>(windows));
    check(hangs == 0 && outside == 0 && reseeds == 0 && losses == 0, "hold_2rc_nc",
          std::string(detail) + (misses.empty() ? "" : ", missed:" + misses));
  });
}

// coherent 2RC acquired with the loop file's settings at 10 dB, where single bad windows were common
void test_hold_2rc() {
  run("hold_2rc", [&] {
    const Mode mode = rc2_mode();
    FloatProfile p = load_float_profile(profile_path(mode.name));
    LoopSettings loop(loop_path(mode.name));
    const FloatConfig c = float_config(loop, 4, true, true);

    const uint64_t symbols = 36000;
    uint64_t windows = 0, losses = 0;
    for (uint64_t seed = 4601; seed <= 4606; ++seed) {
      Xoshiro256 draw(seed);
      CpmSettings s = rc2_signal(10.0, seed);
      s.timing_offset = 0.4 * (draw.uniform() - 0.5);
      s.phase_offset = 2.0 * 3.14159265358979 * draw.uniform();
      s.freq_offset = 1e-3;
      CpmModulator source(s);
      FloatModel model(p, c);
      feed(model, source, 4 * symbols);
      uint64_t tracking = 0;
      for (const auto& w : model.windows()) tracking += w.lock == 2;
      windows += tracking;
      losses += model.loss_events();
      std::printf("  seed %llu: %llu windows in tracking, %llu lock events, %llu losses, state %d\n",
                  static_cast<unsigned long long>(seed), static_cast<unsigned long long>(tracking),
                  static_cast<unsigned long long>(model.lock_events()),
                  static_cast<unsigned long long>(model.loss_events()), model.lock_state());
    }
    char detail[200];
    std::snprintf(detail, sizeof detail,
                  "%llu losses in %llu windows judged in tracking (need at most one in 100 and at least 300 "
                  "windows), loss_windows %d, Es/N0 10 dB",
                  static_cast<unsigned long long>(losses), static_cast<unsigned long long>(windows), c.loss_windows);
    check(windows >= 300 && losses * 100 <= windows, "hold_2rc", detail);
  });
}

}  // namespace

int main(int argc, char** argv) {
  if (argc > 1) cases_dir = argv[1];
  if (argc > 2) known_path = argv[2];
  read_known_issues(known_path);
  test_profiles();
  test_modulator();
  test_noiseless();
  test_ber();
  test_vq_slope();
  test_acquisition();
  test_pull_in();
  test_lock_point_2rc_nc();
  test_acquisition_3rc();
  test_noise_3rc();
  test_hold_3rc();
  test_acquire_2rc_nc();
  test_hold_2rc_nc();
  test_hold_2rc();
  std::printf("%d known issues failed\n", known_failed);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}
