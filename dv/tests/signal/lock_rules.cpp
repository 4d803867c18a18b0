#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <exception>
#include <stdexcept>
#include <string>
#include <vector>

#include "cpm_modulator.h"
#include "pg_float_model.h"

using namespace pg;

namespace {

const double kPi = 3.14159265358979323846;

struct Options {
  std::string cases = "dv/tests/cases";
  std::string mode = "3rc_h12";
  bool coherent = true;
  uint64_t first = 9320;
  int count = 20;
  double es_n0 = 12.0;
  bool rules_off = false;
  bool have_floor = false;
  double floor = 0.0;  // per symbol
  int floor_windows = -1;
  int loss_windows = -1;
  double step = 0.0;
  uint64_t symbols = 36000;
  std::vector<double> levels = {0.0, 10.0, 12.0, 20.0};
  bool verbose = false;
};

CpmSettings signal(const std::string& mode) {
  CpmSettings s;
  if (mode == "gmsk") {
    s.bits_per_symbol = 1;
    s.h = 0.5;
    s.pulse = FrequencyPulse::gaussian;
    s.length = 4;
    s.bt = 0.25;
  } else {
    s.bits_per_symbol = 2;
    s.h = mode == "3rc_h12" ? 0.5 : 0.25;
    s.pulse = FrequencyPulse::rc;
    s.length = mode == "3rc_h12" ? 3 : 2;
  }
  return s;
}

// loop file settings with the rules overridden from the command line
FloatConfig settings(const Options& o, const LoopSettings& loop, bool second_order) {
  FloatConfig c = float_config(loop, 4, second_order, o.coherent);
  if (o.rules_off) {
    c.floor_windows = 0;
    c.loss_windows = 1;
  }
  if (o.have_floor) c.ref_floor = std::round(o.floor * c.lock_window);
  if (o.floor_windows >= 0) c.floor_windows = o.floor_windows;
  if (o.loss_windows >= 0) c.loss_windows = o.loss_windows;
  return c;
}

void describe(const FloatConfig& c) {
  std::printf("  window %d, ref_floor %.0f (%.1f per symbol), floor_windows %d, loss_windows %d\n", c.lock_window,
              c.ref_floor, c.ref_floor / c.lock_window, c.floor_windows, c.loss_windows);
}

double bit_error_rate(const FloatModel& model, const CpmModulator& source, uint64_t first, int bits, int span) {
  uint64_t best_errors = 0, best_compared = 0;
  for (int lag = -span; lag <= span; ++lag) {
    uint64_t errors = 0, compared = 0;
    for (const auto& d : model.decisions()) {
      if (d.symbol < first) continue;
      const int64_t k = static_cast<int64_t>(d.symbol) + lag;
      if (k < 0 || k >= static_cast<int64_t>(source.symbols().size())) continue;
      const int diff = d.value ^ source.symbols()[static_cast<size_t>(k)];
      errors += (diff & 1) + (diff >> 1 & 1);
      compared += bits;
    }
    if (compared && (!best_compared || errors * best_compared < best_errors * compared)) {
      best_errors = errors;
      best_compared = compared;
    }
  }
  return best_compared < 2000 ? 1.0 : static_cast<double>(best_errors) / static_cast<double>(best_compared);
}

// receiver of the false-lock target, timing loop at 5e-3 in every state and no frequency loop
void false_lock(const Options& o) {
  const FloatProfile profile = load_float_profile(o.cases + "/profile_3rc_h12.txt");
  const LoopSettings loop(o.cases + "/loop_3rc_h12.txt");
  FloatConfig c = settings(o, loop, false);
  const double timing = loop.number(o.coherent ? "gamma_timing_bt0.005_sps4" : "gamma_timing_nc_bt0.005_sps4") / 65536.0;
  c.timing_gain = {timing, timing};
  c.freq_gain = {0.0, 0.0};
  c.phase_gain = {loop.number("gamma_phase_acq") / 4294967296.0, loop.number("gamma_phase_trk") / 4294967296.0};
  c.phint_gain = {0.0, 0.0};
  describe(c);

  int good = 0;
  uint64_t floor_reseeds = 0;
  double lowest_locking = 1e30;
  for (int k = 0; k < o.count; ++k) {
    const uint64_t seed = o.first + static_cast<uint64_t>(k);
    Xoshiro256 draw(seed);
    CpmSettings s = signal("3rc_h12");
    s.timing_offset = draw.uniform() - 0.5;
    s.phase_offset = 2.0 * kPi * draw.uniform();
    s.noise = true;
    s.es_n0_db = o.es_n0;
    s.seed = seed;
    CpmModulator source(s);
    FloatModel model(profile, c);
    while (model.jobs() < o.symbols) {
      const IqSample x = source.next();
      model.push(x.i, x.q);
    }
    int64_t locked_at = -1;
    for (const auto& t : model.traces()) {
      if (t.job >= o.symbols) break;
      if (t.lock != 2)
        locked_at = -1;
      else if (locked_at < 0)
        locked_at = static_cast<int64_t>(t.job);
    }
    const double ber = locked_at < 0 ? 1.0
                                     : bit_error_rate(model, source, static_cast<uint64_t>(locked_at), 2,
                                                      2 + static_cast<int>(model.slips()));
    const bool ok = locked_at >= 0 && locked_at <= 30000 && ber < 1e-2;
    good += ok;
    floor_reseeds += model.floor_reseeds();

    // c_ref of the windows judged in state 3
    std::string state3;
    double lowest = 1e30;
    for (const auto& w : model.windows()) {
      if (w.lock != 3) continue;
      lowest = std::min(lowest, w.reference / c.lock_window);
      char text[16];
      std::snprintf(text, sizeof text, " %.0f", w.reference / c.lock_window);
      state3 += text;
    }
    if (ok) lowest_locking = std::min(lowest_locking, lowest);
    if (o.verbose)
      std::printf("  seed %llu: timing %+.3f, %s at %lld, BER %.2e, %llu re-seeds (%llu floor), %llu losses, state 3 c_ref%s\n",
                static_cast<unsigned long long>(seed), s.timing_offset, ok ? "locked" : "MISS",
                static_cast<long long>(locked_at), ber, static_cast<unsigned long long>(model.false_locks()),
                static_cast<unsigned long long>(model.floor_reseeds()),
                static_cast<unsigned long long>(model.loss_events()), state3.c_str());
  }
  std::printf("false lock %s: %d of %d locked correctly, %llu floor re-seeds, lowest state-3 window of a locking run %.1f\n",
              o.coherent ? "coherent" : "noncoherent", good, o.count, static_cast<unsigned long long>(floor_reseeds),
              lowest_locking);
}

// noise alone at the power of the given Es/N0, 200,000 symbols
void noise(const Options& o) {
  const FloatProfile profile = load_float_profile(o.cases + "/profile_" + o.mode + ".txt");
  const LoopSettings loop(o.cases + "/loop_" + o.mode + ".txt");
  const FloatConfig c = settings(o, loop, o.coherent);
  describe(c);
  uint64_t locks = 0, floor_reseeds = 0, windows = 0;
  double lowest = 1e30;
  for (double level : o.levels) {
    double level_lowest = 1e30, level_sum = 0.0;
    uint64_t level_windows = 0, level_reseeds = 0;
    for (int k = 0; k < o.count; ++k) {
      const uint64_t seed = o.first + static_cast<uint64_t>(k);
      FloatModel model(profile, c);
      Xoshiro256 source(seed);
      const double sigma = 8192.0 * std::sqrt(4.0 / std::pow(10.0, level / 10.0) / 2.0);
      for (uint64_t n = 0; n < 4 * o.symbols; ++n) {
        const double i = std::clamp(std::round(sigma * source.gaussian()), -32768.0, 32767.0);
        const double q = std::clamp(std::round(sigma * source.gaussian()), -32768.0, 32767.0);
        model.push(i, q);
      }
      for (const auto& w : model.windows()) {
        if (w.lock != 3) continue;
        ++windows;
        ++level_windows;
        level_sum += w.reference / c.lock_window;
        level_lowest = std::min(level_lowest, w.reference / c.lock_window);
      }
      locks += model.lock_events();
      floor_reseeds += model.floor_reseeds();
      level_reseeds += model.floor_reseeds();
    }
    lowest = std::min(lowest, level_lowest);
    std::printf("  noise for %.0f dB: %llu state-3 windows, mean c_ref %.1f, lowest %.1f per symbol, %llu floor re-seeds\n",
                level, static_cast<unsigned long long>(level_windows), level_sum / std::max<uint64_t>(level_windows, 1),
                level_lowest, static_cast<unsigned long long>(level_reseeds));
  }
  std::printf("noise %s %s: %d runs of %llu symbols at each level, %llu lock events, %llu floor re-seeds, "
              "lowest of %llu state-3 windows %.1f per symbol\n",
              o.mode.c_str(), o.coherent ? "coherent" : "noncoherent", o.count,
              static_cast<unsigned long long>(o.symbols), static_cast<unsigned long long>(locks),
              static_cast<unsigned long long>(floor_reseeds), static_cast<unsigned long long>(windows), lowest);
}

// acquisition from small offsets with the loop file's settings, then windows in tracking, with an
// optional carrier frequency step (cycles per symbol) two thirds into the run
void hold(const Options& o) {
  const FloatProfile profile = load_float_profile(o.cases + "/profile_" + o.mode + ".txt");
  const LoopSettings loop(o.cases + "/loop_" + o.mode + ".txt");
  const FloatConfig c = settings(o, loop, o.coherent);
  describe(c);
  uint64_t windows = 0, losses = 0, floor_reseeds = 0, reported = 0, stepped = 0;
  int64_t latest = -1;
  double lowest = 1e30;
  const uint64_t step_at = o.symbols * 2 / 3;
  for (int k = 0; k < o.count; ++k) {
    const uint64_t seed = o.first + static_cast<uint64_t>(k);
    Xoshiro256 draw(seed);
    CpmSettings s = signal(o.mode);
    s.noise = true;
    s.es_n0_db = o.es_n0;
    s.timing_offset = 0.4 * (draw.uniform() - 0.5);
    s.phase_offset = 2.0 * kPi * draw.uniform();
    s.freq_offset = o.mode == "3rc_h12" ? 0.0 : 1e-3;
    s.seed = seed;
    CpmModulator source(s);
    FloatModel model(profile, c);
    double phase = 0.0;
    for (uint64_t n = 0; n < 4 * o.symbols; ++n) {
      const IqSample x = source.next();
      Complex v(x.i, x.q);
      if (n >= 4 * step_at) {
        phase += 2.0 * kPi * o.step / 4.0;
        v *= Complex(std::cos(phase), std::sin(phase));
      }
      model.push(v.real(), v.imag());
    }

    // losses before the step are false, the first after it is the real one
    uint64_t before = 0;
    int64_t first_loss = -1;
    int previous = 0;
    bool tracking_at_step = false;
    for (const auto& t : model.traces()) {
      if (t.job == step_at) tracking_at_step = t.lock == 2;
      if (previous == 2 && t.lock != 2) {
        if (t.job < step_at || o.step == 0.0)
          ++before;
        else if (first_loss < 0)
          first_loss = static_cast<int64_t>(t.job - step_at);
      }
      previous = t.lock;
    }
    for (const auto& w : model.windows()) {
      if (w.lock == 2 && (o.step == 0.0 || w.job < step_at)) {
        ++windows;
        lowest = std::min(lowest, w.reference / c.lock_window);
      }
    }
    losses += before;
    floor_reseeds += model.floor_reseeds();
    if (o.step != 0.0 && tracking_at_step) {
      ++stepped;
      if (first_loss >= 0) {
        ++reported;
        latest = std::max(latest, first_loss);
      }
    }
    if (!o.verbose) continue;
    std::printf("  seed %llu: %llu lock events, %llu false losses, %llu re-seeds (%llu floor), state %d%s",
                static_cast<unsigned long long>(seed), static_cast<unsigned long long>(model.lock_events()),
                static_cast<unsigned long long>(before), static_cast<unsigned long long>(model.false_locks()),
                static_cast<unsigned long long>(model.floor_reseeds()), model.lock_state(),
                o.step == 0.0 ? "\n" : "");
    if (o.step != 0.0) {
      // windows judged in tracking after the step, f not frequency good, t not timing good, p not phase good
      std::string marks;
      for (const auto& w : model.windows()) {
        if (w.job < step_at || w.lock != 2) continue;
        std::string mark;
        if (w.reference < c.freq_threshold) mark += "f";
        if (std::fabs(w.timing) >= c.timing_threshold) mark += "t";
        if (c.coherent && w.phase < c.phase_threshold) mark += "p";
        marks += " " + (mark.empty() ? std::string("ok") : mark);
      }
      std::printf(", step %s, loss %lld jobs after it, windows in tracking after it%s\n",
                  tracking_at_step ? "in tracking" : "outside tracking", static_cast<long long>(first_loss),
                  marks.c_str());
    }
  }
  std::printf("hold %s %s %.0f dB: %llu false losses in %llu windows judged in tracking, lowest c_ref %.1f per symbol, "
              "%llu floor re-seeds",
              o.mode.c_str(), o.coherent ? "coherent" : "noncoherent", o.es_n0, static_cast<unsigned long long>(losses),
              static_cast<unsigned long long>(windows), lowest, static_cast<unsigned long long>(floor_reseeds));
  if (o.step != 0.0)
    std::printf(", step %g: %llu of %llu reported, latest %lld jobs, bound %d", o.step,
                static_cast<unsigned long long>(reported), static_cast<unsigned long long>(stepped),
                static_cast<long long>(latest), (std::max(c.loss_windows, 1) + 1) * c.lock_window + 9);
  std::printf("\n");
}

// 3RC from a carrier offset, as the acquisition table of the datapath, counting floor re-seeds
void acquire(const Options& o) {
  const FloatProfile profile = load_float_profile(o.cases + "/profile_3rc_h12.txt");
  const LoopSettings loop(o.cases + "/loop_3rc_h12.txt");
  const FloatConfig c = settings(o, loop, o.coherent);
  describe(c);
  const uint64_t symbols = 6 * static_cast<uint64_t>(c.lock_window);
  int good = 0;
  uint64_t floor_reseeds = 0;
  double lowest = 1e30;
  for (int k = 0; k < o.count; ++k) {
    const uint64_t seed = o.first + static_cast<uint64_t>(k);
    Xoshiro256 draw(seed);
    CpmSettings s = signal("3rc_h12");
    s.noise = true;
    s.es_n0_db = o.es_n0;
    s.freq_offset = (draw.next() >> 63) ? -o.step : o.step;
    s.timing_offset = draw.uniform() - 0.5;
    s.phase_offset = 2.0 * kPi * draw.uniform();
    s.seed = seed;
    CpmModulator source(s);
    FloatModel model(profile, c);
    for (uint64_t n = 0; n < 4 * symbols; ++n) {
      const IqSample x = source.next();
      model.push(x.i, x.q);
    }
    int64_t last_lock = -1;
    int previous = 0;
    for (const auto& t : model.traces()) {
      if (t.lock == 2 && previous != 2) last_lock = static_cast<int64_t>(t.job);
      previous = t.lock;
    }
    const double ber = last_lock < 0 ? 1.0
                                     : bit_error_rate(model, source, static_cast<uint64_t>(last_lock), 2,
                                                      2 + static_cast<int>(model.slips()));
    const bool ok = model.lock_state() == 2 && ber < 1e-2;
    good += ok;
    floor_reseeds += model.floor_reseeds();
    for (const auto& w : model.windows())
      if (w.lock == 3) lowest = std::min(lowest, w.reference / c.lock_window);
  }
  std::printf("acquire 3rc %s %.0f dB offset %g: %d of %d, %llu floor re-seeds, lowest state-3 window %.1f per symbol\n",
              o.coherent ? "coherent" : "noncoherent", o.es_n0, o.step, good, o.count,
              static_cast<unsigned long long>(floor_reseeds), lowest);
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    std::printf("usage: lock_rules falselock|noise|hold|acquire [options]\n");
    return 2;
  }
  const std::string what = argv[1];
  Options o;
  for (int k = 2; k < argc; ++k) {
    const std::string arg = argv[k];
    auto value = [&]() -> std::string {
      if (k + 1 >= argc) throw std::runtime_error("no value for " + arg);
      return argv[++k];
    };
    try {
      if (arg == "--cases") o.cases = value();
      else if (arg == "--mode") o.mode = value();
      else if (arg == "--noncoherent") o.coherent = false;
      else if (arg == "--seeds") o.first = std::stoull(value());
      else if (arg == "--count") o.count = std::stoi(value());
      else if (arg == "--esn0") o.es_n0 = std::stod(value());
      else if (arg == "--before") o.rules_off = true;
      else if (arg == "--verbose") o.verbose = true;
      else if (arg == "--floor") o.have_floor = true, o.floor = std::stod(value());
      else if (arg == "--floor-windows") o.floor_windows = std::stoi(value());
      else if (arg == "--loss-windows") o.loss_windows = std::stoi(value());
      else if (arg == "--step") o.step = std::stod(value());
      else if (arg == "--symbols") o.symbols = std::stoull(value());
      else if (arg == "--levels") {
        o.levels.clear();
        std::string list = value();
        for (size_t at = 0; at < list.size();) {
          size_t comma = list.find(',', at);
          if (comma == std::string::npos) comma = list.size();
          o.levels.push_back(std::stod(list.substr(at, comma - at)));
          at = comma + 1;
        }
      }
      else throw std::runtime_error("unknown argument " + arg);
    } catch (const std::exception& e) {
      std::printf("%s\n", e.what());
      return 2;
    }
  }
  try {
    if (what == "falselock") false_lock(o);
    else if (what == "noise") noise(o);
    else if (what == "hold") hold(o);
    else if (what == "acquire") acquire(o);
    else throw std::runtime_error("unknown run " + what);
  } catch (const std::exception& e) {
    std::printf("FAIL %s: %s\n", what.c_str(), e.what());
    return 1;
  }
  return 0;
}
