#include <chrono>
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
#include "pg_model.h"

using namespace pg;

namespace {

std::string cases_dir = "dv/tests/cases";
int passed = 0;
int failed = 0;

// customer target
const int kRuns = 20;
const int kNeeded = 19;
const double kEsN0 = 12.0;

// a run locks correctly when its last stretch in tracking starts by the deadline and lasts to the end
const uint64_t kSymbols = 36000;
const int64_t kDeadline = 30000;
const double kBerLimit = 1e-2;

// monitor settings
const unsigned kMonitorPulse = 1;
const uint32_t kWindow = 4096;
const int32_t kFalseMagnitude = 150000;
const uint32_t kReseedJump = 0x10000;

const double kPi = 3.14159265358979323846;

void check(bool ok, const std::string &name, const std::string &detail) {
  (ok ? passed : failed)++;
  std::printf("%s %s %s\n", ok ? "PASS" : "FAIL", name.c_str(), detail.c_str());
}

std::vector<std::pair<std::string, std::string>> read_pairs(const std::string &path) {
  std::ifstream in(path);
  if (!in) throw std::runtime_error("cannot open " + path);
  std::vector<std::pair<std::string, std::string>> pairs;
  std::string line;
  while (std::getline(in, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string key, value;
    if (!(fields >> key >> value)) throw std::runtime_error("unparsed line in " + path + ": " + line);
    pairs.emplace_back(key, value);
  }
  if (pairs.empty()) throw std::runtime_error("empty file " + path);
  return pairs;
}

Profile read_profile(const std::string &path) {
  Profile profile;
  for (const auto &[offset, data] : read_pairs(path))
    profile.write(uint32_t(std::stoul(offset, nullptr, 16)), uint32_t(std::stoul(data, nullptr, 16)));
  const std::string problem = profile.check();
  if (!problem.empty()) throw std::runtime_error("bad profile " + path + ": " + problem);
  return profile;
}

class LoopFile {
 public:
  explicit LoopFile(const std::string &path) : path_(path) {
    for (const auto &[key, value] : read_pairs(path)) values_[key] = value;
  }
  uint32_t number(const std::string &key) const {
    auto found = values_.find(key);
    if (found == values_.end()) throw std::runtime_error(path_ + " has no key " + key);
    return uint32_t(std::stoul(found->second, nullptr, 0));
  }
  bool has(const std::string &key) const { return values_.count(key) != 0; }

 private:
  std::string path_;
  std::map<std::string, std::string> values_;
};

int32_t as_signed(uint32_t word) { return int32_t(word); }

// floor and loss runs of the loop file, the floor scaled from the file's window to the receiver's
void apply_runs(const LoopFile &loop, const std::string &suffix, uint64_t file_window, Config &config) {
  const uint32_t floor_run = loop.number("floor_windows" + suffix);
  const uint32_t loss_run = loop.number("loss_windows" + suffix);
  const uint32_t floor = loop.number("ref_floor" + suffix);
  const uint64_t window = config.reg[REG_LOCK_WINDOW] & 0xFFFF;
  config.reg[REG_LOCK_WINDOW] |= (floor_run << 18) | (loss_run << 24);
  config.reg[REG_REF_FLOOR] =
      floor == 0x80000000u ? floor : uint32_t(int64_t(as_signed(floor)) * int64_t(window) / int64_t(file_window));
}

// timing loop at B_tau T_s = 5e-3 in every state, first-order phase loop, no frequency loop
Config receiver(const LoopFile &loop) {
  Config config;
  config.reg[REG_CTRL] = 1 | (loop.number("detect_mask") << 4) | (loop.number("ted_mask") << 8) |
                         (loop.number("ped_mask") << 12) | (loop.number("fdd_pulse") << 16) | (kMonitorPulse << 18) |
                         (loop.number("bm_shift") << 24);
  config.reg[REG_SYMRATE] = 8000;
  config.reg[REG_SPS] = 0x4000;
  config.reg[REG_GAIN_TIMING_ACQ] = loop.number("gain_timing_bt0.005_sps4");
  config.reg[REG_GAIN_TIMING_TRK] = loop.number("gain_timing_bt0.005_sps4");
  config.reg[REG_GAIN_PHASE_ACQ] = loop.number("gain_phase_acq");
  config.reg[REG_GAIN_PHASE_TRK] = loop.number("gain_phase_trk");

  // the coherence thresholds of 3RC are waived, so only the timing threshold scales with the window
  const uint64_t file_window = loop.number("lock_window");
  const uint32_t run = loop.has("reseed_windows") ? loop.number("reseed_windows") : 1;
  const uint32_t limit = loop.has("refine_windows") ? loop.number("refine_windows") : 0;
  config.reg[REG_LOCK_WINDOW] = kWindow | (run << 16) | (limit << 20);
  config.reg[REG_FREQ_THRESHOLD] = loop.number("threshold_freq");
  config.reg[REG_TIMING_THRESHOLD] = uint32_t(uint64_t(loop.number("threshold_timing")) * kWindow / file_window);
  config.reg[REG_PHASE_THRESHOLD] = loop.number("threshold_phase");
  config.reg[REG_FALSE_HIGH] = uint32_t(kFalseMagnitude);
  config.reg[REG_FALSE_LOW] = uint32_t(-kFalseMagnitude);
  config.reg[REG_RESEED_JUMP] = kReseedJump;
  apply_runs(loop, "", file_window, config);
  return config;
}

// the noncoherent build takes every monitor setting from the loop file, as the RTL target does
Config receiver_nc(const LoopFile &loop) {
  Config config;
  config.reg[REG_CTRL] = 1 | (loop.number("detect_mask") << 4) | (loop.number("ted_mask_nc") << 8) |
                         (loop.number("ped_mask") << 12) | (loop.number("fdd_pulse") << 16) |
                         (loop.number("monitor_pulse") << 18) | (loop.number("bm_shift_nc") << 24);
  config.reg[REG_SYMRATE] = 8000;
  config.reg[REG_SPS] = 0x4000;
  config.reg[REG_GAIN_TIMING_ACQ] = loop.number("gain_timing_nc_bt0.005_sps4");
  config.reg[REG_GAIN_TIMING_TRK] = loop.number("gain_timing_nc_bt0.005_sps4");
  const uint32_t window = loop.number("lock_window_nc");
  config.reg[REG_LOCK_WINDOW] =
      window | (loop.number("reseed_windows_nc") << 16) | (loop.number("refine_windows_nc") << 20);
  config.reg[REG_FREQ_THRESHOLD] = loop.number("threshold_freq_nc");
  config.reg[REG_TIMING_THRESHOLD] = loop.number("threshold_timing_nc");
  config.reg[REG_PHASE_THRESHOLD] = loop.number("threshold_phase_nc");
  config.reg[REG_FALSE_HIGH] = loop.number("threshold_false_high_nc");
  config.reg[REG_FALSE_LOW] = loop.number("threshold_false_low_nc");
  config.reg[REG_RESEED_JUMP] = loop.number("reseed_jump_nc_sps4");
  config.reg[REG_FREQ_SCHEDULE] = loop.number("freq_schedule_nc");
  apply_runs(loop, "_nc", window, config);
  return config;
}

struct BitErrors {
  uint64_t errors = 0;
  uint64_t compared = 0;
  int lag = 0;
};

// best alignment over lags -span..span, two bits per symbol
BitErrors count_errors(const std::vector<uint8_t> &received, const std::vector<int> &sent, uint64_t first, int span) {
  BitErrors best;
  bool have = false;
  for (int lag = -span; lag <= span; ++lag) {
    BitErrors r;
    r.lag = lag;
    for (uint64_t k = first; k < received.size(); ++k) {
      const int64_t t = int64_t(k) + lag;
      if (t < 0 || t >= int64_t(sent.size())) continue;
      const int diff = received[k] ^ sent[size_t(t)];
      r.errors += (diff & 1) + (diff >> 1 & 1);
      r.compared += 2;
    }
    if (r.compared && (!have || r.errors * best.compared < best.errors * r.compared)) {
      best = r;
      have = true;
    }
  }
  return best;
}

void measure(bool coherent) {
  const Profile profile = read_profile(cases_dir + "/profile_3rc_h12.txt");
  const LoopFile loop(cases_dir + "/loop_3rc_h12.txt");
  const Config config = coherent ? receiver(loop) : receiver_nc(loop);
  std::printf("  %s build, quaternary 3RC h = 1/2, Es/N0 %.0f dB, %llu symbols a run, lock deadline %lld symbols\n",
              coherent ? "coherent" : "noncoherent", kEsN0, (unsigned long long)kSymbols, (long long)kDeadline);
  std::printf("  CTRL 0x%08x, LOCK_WINDOW 0x%08x, TIMING_THRESHOLD %u, PHASE_THRESHOLD %u, FALSE_HIGH %d, "
              "FALSE_LOW %d, RESEED_JUMP 0x%x, REF_FLOOR %d\n",
              config.reg[REG_CTRL], config.reg[REG_LOCK_WINDOW], config.reg[REG_TIMING_THRESHOLD],
              config.reg[REG_PHASE_THRESHOLD], config.false_high(), config.false_low(),
              config.reg[REG_RESEED_JUMP], config.ref_floor());

  Xoshiro256 offsets(2026);
  int good = 0;
  std::string misses;
  for (int k = 0; k < kRuns; ++k) {
    CpmSettings s;
    s.bits_per_symbol = 2;
    s.h = 0.5;
    s.pulse = FrequencyPulse::rc;
    s.length = 3;
    s.timing_offset = offsets.uniform() - 0.5;
    s.phase_offset = 2.0 * kPi * offsets.uniform();
    s.noise = true;
    s.es_n0_db = kEsN0;
    s.seed = 9100 + uint64_t(k);
    CpmModulator source(s);
    ChannelModel model(coherent, config, profile);
    model.set_trace(true);
    while (model.jobs() < kSymbols) {
      const IqSample sample = source.next();
      model.push(sample.i, sample.q);
      while (model.jobs() < kSymbols && model.step()) {
      }
    }

    int64_t locked_at = -1;
    for (const JobTrace &job : model.trace()) {
      if (job.lock_state != 2)
        locked_at = -1;
      else if (locked_at < 0)
        locked_at = int64_t(job.job);
    }

    // the timing may slip while it acquires, so the symbol count can be off by as many symbols
    BitErrors r;
    if (locked_at >= 0)
      r = count_errors(model.decisions(), source.symbols(), uint64_t(locked_at), 2 + int(model.slips()));
    const double ber = r.compared ? double(r.errors) / double(r.compared) : 1.0;
    const bool in_time = locked_at >= 0 && locked_at <= kDeadline;
    const bool ok = in_time && r.compared >= 2000 && ber < kBerLimit;
    good += ok;
    std::string why;
    if (!ok) {
      why = locked_at < 0 ? "no lock" : !in_time ? "late" : "bad decisions";
      misses += " " + std::to_string(s.seed) + " (" + why + ")";
    }
    std::printf("  run %2d seed %llu: timing %+.3f symbol, phase %.2f rad, %s, symbols to lock %lld, BER %.2e "
                "(%llu of %llu bits, lag %d), %llu false-lock re-seeds, %llu losses, %llu slips%s\n",
                k, (unsigned long long)s.seed, s.timing_offset, s.phase_offset,
                locked_at < 0 ? "not locked" : "locked", (long long)locked_at, ber, (unsigned long long)r.errors,
                (unsigned long long)r.compared, r.lag, (unsigned long long)model.false_locks(),
                (unsigned long long)model.losses(), (unsigned long long)model.slips(),
                ok ? "" : (", miss: " + why).c_str());
  }

  char detail[240];
  std::snprintf(detail, sizeof detail,
                "%d of %d runs locked correctly within %lld symbols with BER below %.0e after lock (need %d)", good,
                kRuns, (long long)kDeadline, kBerLimit, kNeeded);
  check(good >= kNeeded, coherent ? "false_lock" : "false_lock_nc",
        std::string(detail) + (misses.empty() ? ", no misses" : ", misses:" + misses));
}

}  // namespace

int main(int argc, char **argv) {
  for (int k = 1; k < argc; ++k) {
    const std::string arg = argv[k];
    if (arg == "--cases" && k + 1 < argc) {
      cases_dir = argv[++k];
    } else {
      std::printf("unknown argument %s\n", arg.c_str());
      return 2;
    }
  }
  const auto started = std::chrono::steady_clock::now();
  for (bool coherent : {true, false}) {
    try {
      measure(coherent);
    } catch (const std::exception &e) {
      check(false, coherent ? "false_lock" : "false_lock_nc", std::string("exception: ") + e.what());
    }
  }
  std::printf("  %.1f s\n", std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count());
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 && passed > 0 ? 0 : 1;
}
