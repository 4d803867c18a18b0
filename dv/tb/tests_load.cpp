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

constexpr uint32_t kRegLoadSymbol = 0x018;
constexpr uint32_t kRegLoadInput = 0x01C;
constexpr uint32_t kSymbolLimit = 128000;
constexpr uint32_t kInputLimit = 512000;
constexpr uint32_t kTracking = 2;

// modes and their stimulus
struct ModeSetup {
  std::string name;
  unsigned profile = 0;
  pg::Profile coefficients;
  LoopSettings loop;
  pg::CpmSettings signal;
};

ModeSetup load_mode(const std::string &name, unsigned profile) {
  ModeSetup mode;
  mode.name = name;
  mode.profile = profile;
  mode.coefficients = read_profile_file(cases_dir + "/profile_" + name + ".txt");
  mode.loop = read_loop_file(cases_dir + "/loop_" + name + ".txt");
  if (name != "gmsk") {
    mode.signal.bits_per_symbol = 2;
    mode.signal.pulse = pg::FrequencyPulse::rc;
    mode.signal.h = name == "2rc_h14" ? 0.25 : 0.5;
    mode.signal.length = name == "2rc_h14" ? 2 : 3;
  }
  return mode;
}

// GMSK as the other full-load tests feed it, the quaternary modes at the Es/N0 and carrier offset of mode_change
std::shared_ptr<ModulatorSource> mode_source(const ModeSetup &mode, uint32_t sps, uint64_t stream) {
  if (mode.name == "gmsk") return modulator(sps, 14.0, stream);
  pg::Xoshiro256 draw(stimulus_seed(stream));
  pg::CpmSettings settings = mode.signal;
  settings.sps = uint16_t(sps);
  settings.timing_offset = draw.uniform();
  settings.phase_offset = 6.283185307 * draw.uniform();
  settings.freq_offset = 0.001;
  settings.noise = true;
  settings.es_n0_db = 20.0;
  settings.seed = draw.next();
  return std::make_shared<ModulatorSource>(settings);
}

// lag allowances in jobs, as in the isolation tests
constexpr int64_t kStagingJobs = 2;
constexpr int64_t kWaitJobs = 3;
constexpr int64_t kFlightJobs = 3;

struct LoadWatch {
  std::array<int64_t, kChannels> worst_jobs{};
  std::array<int64_t, kChannels> worst_symbols{};
  std::array<uint32_t, kChannels> worst_level{};
  std::array<unsigned, kChannels> measured{};
  std::array<int64_t, kChannels> tracking_job{};
  unsigned samples = 0;

  LoadWatch() { tracking_job.fill(-1); }

  void sample(Bench &bench) {
    ++samples;
    for (unsigned c = 0; c < kChannels; ++c) {
      const uint32_t base = channel_base(c);
      const uint32_t issued = bench.apb_read(base + kRegJobCount);
      const uint32_t status = bench.apb_read(base + kRegStatus);
      const uint32_t level = bench.apb_read(base + kRegFifoLevel);
      worst_level[c] = std::max(worst_level[c], level);
      if (tracking_job[c] < 0 && ((status >> 4) & 3) == kTracking) tracking_job[c] = issued;

      const int64_t allowed = int64_t(bench.model_jobs(c));
      Channel &channel = bench.channel(c);
      if (channel.contexts.empty() || !channel.contexts.front().placed) continue;
      const Context &context = channel.contexts.front();
      ++measured[c];
      const int64_t word = 32 / context.model->bps();
      const int64_t decided = std::max<int64_t>(allowed - 36, 0);
      const int64_t job_lag = allowed - int64_t(issued);
      const int64_t symbol_lag = decided - int64_t(context.matched);
      const int64_t job_limit = kStagingJobs + kWaitJobs + allowed / 10000;
      const int64_t symbol_limit = kStagingJobs + kWaitJobs + kFlightJobs + 2 * word - 1 + decided / 10000;
      worst_jobs[c] = std::max(worst_jobs[c], job_lag);
      worst_symbols[c] = std::max(worst_symbols[c], symbol_lag);
      char text[200];
      if (job_lag > job_limit) {
        std::snprintf(text, sizeof text, "channel %u JOB_COUNT %u, input allows %" PRId64 " jobs (limit %" PRId64 " behind)",
                      c, issued, allowed, job_limit);
        bench.error(text);
      }
      if (symbol_lag > symbol_limit) {
        std::snprintf(text, sizeof text,
                      "channel %u: %" PRIu64 " decisions received, input allows %" PRId64 " (limit %" PRId64 " behind)", c,
                      context.matched, decided, symbol_limit);
        bench.error(text);
      }
    }
  }

  void run(Bench &bench, uint64_t cycles, uint64_t interval = 10000) {
    for (uint64_t done = 0; done < cycles; done += interval) {
      bench.run(std::min(interval, cycles - done));
      sample(bench);
    }
  }

  void report(Bench &bench) const {
    std::string jobs, symbols, levels;
    for (unsigned c = 0; c < kChannels; ++c) {
      jobs += " " + std::to_string(worst_jobs[c]);
      symbols += " " + std::to_string(worst_symbols[c]);
      levels += " " + std::to_string(worst_level[c]);
    }
    bench.note("largest lag over " + std::to_string(samples) + " samples, jobs:" + jobs);
    bench.note("largest lag, decisions:" + symbols);
    bench.note("largest FIFO_LEVEL:" + levels);
    for (unsigned c = 0; c < kChannels; ++c)
      if (2 * measured[c] < samples)
        bench.error("lag of channel " + std::to_string(c) + " measured in fewer than half the samples");
  }
};

struct Lane {
  unsigned mode = 0;
  uint32_t symrate = 0;
  uint32_t sps = 0;
};

uint64_t total_sent(const Bench &bench) {
  uint64_t total = 0;
  for (unsigned c = 0; c < kChannels; ++c) total += bench.sent(c);
  return total;
}

void expect_load(Bench &bench, uint32_t symbols, uint32_t input, const std::string &when) {
  const uint32_t symbol_load = bench.apb_read(kRegLoadSymbol);
  const uint32_t input_load = bench.apb_read(kRegLoadInput);
  char text[200];
  std::snprintf(text, sizeof text, "%s: LOAD_SYMBOL %u, LOAD_INPUT %u", when.c_str(), symbol_load, input_load);
  bench.note(text);
  if (symbol_load != symbols || input_load != input) {
    std::snprintf(text, sizeof text, "%s: LOAD_SYMBOL %u and LOAD_INPUT %u, expected %u and %u", when.c_str(),
                  symbol_load, input_load, symbols, input);
    bench.error(text);
  }
}

// a commit one step above a limit, refused with the expected reason and without effect
void expect_refusal(Bench &bench, unsigned channel, const pg::Config &active, const pg::Config &over,
                    unsigned reason) {
  const CommitResult result = bench.commit(channel, over);
  char text[200];
  std::snprintf(text, sizeof text, "channel %u: SYMRATE %u SPS 0x%04x %s with reason %u", channel, over.symrate(),
                over.sps(), result.applied ? "applied" : "refused", result.reason);
  bench.note(text);
  if (result.applied || result.reason != reason) {
    std::snprintf(text, sizeof text, "channel %u: commit above the limit not refused with reason %u", channel, reason);
    bench.error(text);
  }
  bench.write_shadow(channel, active);
  if (bench.apb_read(channel_base(channel) + kRegActiveSymrate) != active.symrate() ||
      bench.apb_read(channel_base(channel) + kRegActiveSps) != active.sps())
    bench.error("refused commit changed the active configuration of channel " + std::to_string(channel));
}

void expect_tracking(Bench &bench, const LoadWatch &watch, const std::vector<unsigned> &channels,
                     const std::vector<ModeSetup> &modes, const std::array<Lane, kChannels> &lanes,
                     const std::string &phase) {
  for (unsigned c : channels) {
    const uint32_t status = bench.apb_read(channel_base(c) + kRegStatus);
    const uint32_t drops = bench.apb_read(channel_base(c) + kRegDropCount);
    char text[200];
    std::snprintf(text, sizeof text, "%s: channel %2u %-7s %5u ksym/s SPS 0x%04x, tracking from job %" PRId64
                  ", lock state %u, DROP_COUNT %u", phase.c_str(), c, modes[lanes[c].mode].name.c_str(),
                  lanes[c].symrate, lanes[c].sps, watch.tracking_job[c], (status >> 4) & 3, drops);
    bench.note(text);
    if (watch.tracking_job[c] < 0 || ((status >> 4) & 3) != kTracking)
      bench.error(phase + ": channel " + std::to_string(c) + " not in tracking");
    if (drops != 0) bench.error(phase + ": channel " + std::to_string(c) + " dropped samples");
  }
}

// Sixteen channels at exactly 512 MS/s of input and 128 Msym/s, then a mix of 4 and 8 samples per
// symbol at 512 MS/s and 116 Msym/s. The 3RC channels keep their context through both loads,
// because their window of 4096 symbols makes a second acquisition too long for the run. The
// channels at 3 Msym/s are GMSK for the same reason, as 2RC took up to 7,000 symbols to track.
void test_load_limit(Bench &bench) {
  const std::vector<ModeSetup> modes = {load_mode("gmsk", 0), load_mode("2rc_h14", 1), load_mode("3rc_h12", 2)};
  for (const ModeSetup &mode : modes) bench.load_profile(mode.profile, mode.coefficients);
  bench.set_ready_probability(0.8);

  const unsigned gmsk = 0, rc2 = 1, rc3 = 2;
  const std::array<unsigned, kChannels> mode_of = {gmsk, rc2, gmsk, rc2, gmsk, gmsk, gmsk, gmsk,
                                                   rc3,  rc2, rc3,  rc2, rc3,  rc2,  rc3,  rc2};
  const std::vector<unsigned> faster = {0, 1, 2, 3}, slower = {4, 5, 6, 7};
  std::array<Lane, kChannels> lanes;
  std::array<pg::Config, kChannels> configs;
  auto configure = [&](unsigned c, uint32_t symrate, uint32_t sps) {
    lanes[c] = {mode_of[c], symrate, sps};
    const ModeSetup &mode = modes[mode_of[c]];
    configs[c] = gmsk_config(mode.loop, mode.profile, symrate, sps);
  };

  // even load, each commit admitted up to the last, which meets both limits
  for (unsigned c = 0; c < kChannels; ++c) {
    configure(c, 8000, 0x4000);
    start_channel(bench, c, configs[c], mode_source(modes[mode_of[c]], 0x4000, 1400 + c));
  }
  uint32_t symbols = 0, input = 0;
  for (const pg::Config &config : configs) {
    symbols += config.symrate();
    input += uint32_t(input_rate(config));
  }
  if (symbols != kSymbolLimit || input != kInputLimit) throw TestFailure("even load is not at both limits");
  expect_load(bench, kSymbolLimit, kInputLimit, "even load");

  LoadWatch watch;
  watch.run(bench, 40000);

  // one symbol more, or 1/4096 of a sample more per symbol, goes over a limit
  pg::Config over = configs[15];
  over.reg[pg::REG_SYMRATE] = 8001;
  expect_refusal(bench, 15, configs[15], over, 1);
  over = configs[15];
  over.reg[pg::REG_SPS] = 0x4001;
  expect_refusal(bench, 15, configs[15], over, 2);
  expect_load(bench, kSymbolLimit, kInputLimit, "after the refusals");

  // six windows of the 3RC monitor at 8 Msym/s
  const uint64_t sent_before = total_sent(bench);
  const uint64_t even_start = bench.cycle();
  const uint64_t window = modes[rc3].loop.number(build_key(modes[rc3].loop, "lock_window"));
  watch.run(bench, 6 * window * kClockKhz / 8000);
  const uint64_t sent_after = total_sent(bench);
  const double accepted = double(sent_after - sent_before) * double(kClockKhz) / double(bench.cycle() - even_start);
  char text[200];
  std::snprintf(text, sizeof text, "even load: %" PRIu64 " samples accepted in %" PRIu64 " cycles, %.1f MS/s",
                sent_after - sent_before, bench.cycle() - even_start, accepted / 1000.0);
  bench.note(text);
  if (accepted < 0.995 * kInputLimit) bench.error("input port accepted less than the admitted input rate");
  std::vector<unsigned> all;
  for (unsigned c = 0; c < kChannels; ++c) all.push_back(c);
  expect_tracking(bench, watch, all, modes, lanes, "even load");

  // mixed load, lowered channels first so that every commit stays within the limits
  for (unsigned c : slower) {
    bench.pause(c);
    configure(c, 3000, 0x8000);
    if (!bench.commit(c, configs[c]).applied) bench.error("commit of channel " + std::to_string(c) + " refused");
    bench.set_stream(c, mode_source(modes[mode_of[c]], 0x8000, 1420 + c), input_rate(configs[c]));
  }
  for (unsigned c : faster) {
    bench.pause(c);
    configure(c, 10000, 0x4000);
    if (!bench.commit(c, configs[c]).applied) bench.error("commit of channel " + std::to_string(c) + " refused");
    bench.set_stream(c, mode_source(modes[mode_of[c]], 0x4000, 1420 + c), input_rate(configs[c]));
  }
  symbols = input = 0;
  for (const pg::Config &config : configs) {
    symbols += config.symrate();
    input += uint32_t(input_rate(config));
  }
  if (input != kInputLimit || symbols > kSymbolLimit) throw TestFailure("mixed load is not at the input limit");
  expect_load(bench, symbols, kInputLimit, "mixed load");
  over = configs[slower[0]];
  over.reg[pg::REG_SYMRATE] = 3001;
  expect_refusal(bench, slower[0], configs[slower[0]], over, 2);

  // 5,000 symbols of the 3 Msym/s channels, in which the changed channels acquire again
  for (unsigned c : faster) watch.tracking_job[c] = -1;
  for (unsigned c : slower) watch.tracking_job[c] = -1;
  watch.run(bench, 5000 * kClockKhz / 3000);
  expect_tracking(bench, watch, all, modes, lanes, "mixed load");

  check_all(bench, 300000);
  watch.report(bench);
  for (unsigned c = 0; c < kChannels; ++c) {
    std::snprintf(text, sizeof text, "channel %2u: %zu decisions checked, %" PRIu64 " samples", c,
                  bench.decisions(c).size(), bench.sent(c));
    bench.note(text);
    if (bench.decisions(c).size() < 2000) bench.error("channel " + std::to_string(c) + " made too few decisions");
  }
}

const TestRegistration load_limit_test("load_limit", 4000000, test_load_limit);

}  // namespace
