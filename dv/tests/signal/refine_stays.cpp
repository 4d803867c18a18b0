#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "cpm_modulator.h"
#include "pg_float_model.h"

using namespace pg;

namespace {

struct Mode {
  std::string name;
  CpmSettings signal;
  std::vector<double> offsets;
  std::vector<double> points;
};

std::vector<Mode> modes() {
  CpmSettings gmsk;
  gmsk.bits_per_symbol = 1;
  gmsk.h = 0.5;
  gmsk.pulse = FrequencyPulse::gaussian;
  gmsk.length = 4;
  gmsk.bt = 0.25;

  CpmSettings rc2;
  rc2.bits_per_symbol = 2;
  rc2.h = 0.25;
  rc2.pulse = FrequencyPulse::rc;
  rc2.length = 2;

  CpmSettings rc3 = rc2;
  rc3.h = 0.5;
  rc3.length = 3;

  return {{"gmsk", gmsk, {0.0, 0.05, 0.25, 0.5}, {10.0, 20.0}},
          {"2rc_h14", rc2, {0.0, 1e-3, 1e-2, 0.25}, {12.0, 20.0}},
          {"3rc_h12", rc3, {0.0, 1e-3, 3e-3, 1e-2, 2e-2, 0.25}, {12.0, 20.0}}};
}

struct Run {
  bool locked = false;
  int longest = 0;
  int stays = 0;
};

// decisions after the first lock event against the sent symbols, best of a few lags
double ber_after(const FloatModel& model, const CpmModulator& source, uint64_t first, int bits, int span) {
  double best = 1.0;
  const auto& sent = source.symbols();
  for (int lag = -span; lag <= span; ++lag) {
    uint64_t errors = 0, compared = 0;
    for (const auto& d : model.decisions()) {
      if (d.symbol < first) continue;
      const int64_t k = static_cast<int64_t>(d.symbol) + lag;
      if (k < 0 || k >= static_cast<int64_t>(sent.size())) continue;
      const int diff = d.value ^ sent[static_cast<size_t>(k)];
      compared += bits;
      errors += (diff & 1) + (diff >> 1 & 1);
    }
    if (compared >= 1000) best = std::min(best, static_cast<double>(errors) / static_cast<double>(compared));
  }
  return best;
}

Run measure(const Mode& mode, const FloatProfile& profile, const FloatConfig& config, uint64_t seed, double offset,
            double es_n0, uint64_t symbols) {
  Xoshiro256 draw(seed);
  CpmSettings s = mode.signal;
  s.noise = true;
  s.es_n0_db = es_n0;
  s.freq_offset = (draw.next() >> 63) ? -offset : offset;
  s.timing_offset = draw.uniform() - 0.5;
  s.phase_offset = 2.0 * 3.14159265358979 * draw.uniform();
  s.seed = seed;
  CpmModulator source(s);
  FloatModel model(profile, config);
  for (uint64_t k = 0; k < 4 * symbols; ++k) {
    const IqSample x = source.next();
    model.push(x.i, x.q);
  }

  Run run;
  int stay = 0;
  for (const auto& w : model.windows()) {
    if (w.lock == 3 || w.lock == 1) {
      ++stay;
      continue;
    }
    if (stay) ++run.stays;
    run.longest = std::max(run.longest, stay);
    stay = 0;
  }
  run.longest = std::max(run.longest, stay);

  int64_t locked_at = -1;
  for (const auto& t : model.traces())
    if (t.lock == 2) {
      locked_at = static_cast<int64_t>(t.job);
      break;
    }
  if (locked_at >= 0 && model.lock_state() == 2)
    run.locked = ber_after(model, source, static_cast<uint64_t>(locked_at), mode.signal.bits_per_symbol,
                           2 + static_cast<int>(model.slips())) < 1e-2;
  return run;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 3) {
    std::fprintf(stderr, "usage: %s cases_dir coherent|noncoherent [mode|all [windows [limit]]]\n", argv[0]);
    return 2;
  }
  const std::string cases = argv[1];
  const bool coherent = std::string(argv[2]) == "coherent";
  const std::string only = argc > 3 && std::string(argv[3]) != "all" ? argv[3] : "";
  const uint64_t windows = argc > 4 ? std::strtoull(argv[4], nullptr, 10) : 6;
  const bool limited = argc > 5 && std::string(argv[5]) == "limit";

  for (const Mode& mode : modes()) {
    if (!only.empty() && mode.name != only) continue;
    const FloatProfile profile = load_float_profile(cases + "/profile_" + mode.name + ".txt");
    const LoopSettings loop(cases + "/loop_" + mode.name + ".txt");
    FloatConfig config = float_config(loop, 4, coherent, coherent);

    // the stays are measured without the limit, and its effect with it
    if (!limited) config.refine_windows = 0;
    const uint64_t symbols = std::max<uint64_t>(windows * static_cast<uint64_t>(config.lock_window), 6000);

    // seeds 9000 to 9999 shared out over the conditions in turn
    const int per_condition = 1000 / static_cast<int>(mode.points.size() * mode.offsets.size());
    uint64_t seed = 9000;
    int longest_locked = 0, longest_other = 0, runs = 0, locked = 0;
    for (double es_n0 : mode.points)
      for (double offset : mode.offsets) {
        int condition_longest = 0, condition_locked = 0;
        std::vector<int> histogram(1, 0);
        for (int k = 0; k < per_condition; ++k, ++seed) {
          const Run r = measure(mode, profile, config, seed, offset, es_n0, symbols);
          ++runs;
          if (!r.locked) {
            longest_other = std::max(longest_other, r.longest);
            continue;
          }
          ++locked;
          ++condition_locked;
          if (static_cast<int>(histogram.size()) <= r.longest) histogram.resize(r.longest + 1, 0);
          ++histogram[r.longest];
          if (r.longest > condition_longest)
            std::printf("  %s seed %llu: longest stay %d windows\n", mode.name.c_str(),
                        static_cast<unsigned long long>(seed), r.longest);
          condition_longest = std::max(condition_longest, r.longest);
        }
        longest_locked = std::max(longest_locked, condition_longest);
        std::printf("%s %s %.0f dB offset %g: %d of %d locked, longest stay %d windows, counts by stay",
                    mode.name.c_str(), coherent ? "coherent" : "noncoherent", es_n0, offset, condition_locked,
                    per_condition, condition_longest);
        for (size_t n = 0; n < histogram.size(); ++n) std::printf(" %d", histogram[n]);
        std::printf("\n");
        std::fflush(stdout);
      }
    std::printf("RESULT %s %s, refine_windows %d: %d of %d runs locked, %llu symbols a run, longest stay in "
                "states 3 and 1 %d windows when locked, %d otherwise\n",
                mode.name.c_str(), coherent ? "coherent" : "noncoherent", config.refine_windows, locked, runs,
                static_cast<unsigned long long>(symbols), longest_locked, longest_other);
    std::fflush(stdout);
  }
  return 0;
}
