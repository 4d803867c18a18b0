#include <algorithm>
#include <chrono>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "../tests/acquisition/acquisition.h"
#include "top_tests.h"
#include "verilated.h"

using namespace tb;

namespace {

// a: one channel acquired from a quarter of the symbol rate, or tracked from a small offset with the
// frequency loop off, bit-exact and measured against the transmitted symbols from its first lock on
// as the lock definition of the acquisition target counts them
void test_acquisition(Bench &bench, double es_n0_db, double ber_limit, bool frequency_loop = true) {
  const Gmsk gmsk = load_gmsk();
  bench.load_profile(0, gmsk.profile);
  pg::Config config = gmsk_config(gmsk.loop, 0, 10000, 0x4000);
  if (!frequency_loop) {
    config.reg[pg::REG_GAIN_FREQ_ACQ] = 0;
    config.reg[pg::REG_GAIN_FREQ_TRK] = 0;
  }
  auto source = carrier(101, es_n0_db, frequency_loop ? 0.25 : 0.002);
  EventWatch watch(bench, kEventLock | kEventLoss);
  start_channel(bench, 0, config, source);
  watch.run(620000);
  const uint32_t status = bench.apb_read(channel_base(0) + kRegStatus);
  check_all(bench, 200000);

  const int64_t first_lock = watch.first(0, kEventLock);
  const int64_t lock = first_lock < 0 ? -1 : first_lock - 1;
  const DecisionErrors after = decision_errors(bench, 0, *source, size_t(std::max<int64_t>(lock, 0)));
  const size_t decided = bench.decisions(0).size();
  char text[200];
  std::snprintf(text, sizeof text, "Es/N0 %.1f dB: lock by job %lld, %zu decisions, BER after lock %.2e (%u of %zu, lag %d)",
                es_n0_db, (long long)lock, decided, after.ber, after.errors, after.compared, after.lag);
  bench.note(text);
  std::snprintf(text, sizeof text, "lock events %u, losses %u, false locks %u, slips %u",
                bench.apb_read(channel_base(0) + kRegLockCount), bench.apb_read(channel_base(0) + kRegLossCount),
                bench.apb_read(channel_base(0) + kRegFalseCount), bench.apb_read(channel_base(0) + kRegSlipCount));
  bench.note(text);
  if (decided < 8000) bench.error("fewer than 8000 decisions");
  if (lock < 0 || lock > 4000) bench.error("no lock within 4000 symbols");
  if (after.compared < 2000 || after.ber >= ber_limit) bench.error("BER after lock not below " + std::to_string(ber_limit));
  if (((status >> 4) & 3) != 2) bench.error("channel not in tracking at the end");
}

// b: channels at different symbol rates, each against its own model. The lowest rate is 400 ksym/s
// so that every channel sends several words in the run, and slow_channel covers 50 ksym/s.
void test_rates(Bench &bench) {
  const Gmsk gmsk = load_gmsk();
  bench.load_profile(1, gmsk.profile);
  const uint32_t rates[5] = {10000, 4000, 1000, 250, 400};
  const uint32_t sps[5] = {0x4000, 0x6000, 0x8000, 0x5A3C, 0x4000};
  const unsigned channels[5] = {3, 0, 9, 15, 6};
  for (unsigned k = 0; k < 5; ++k) {
    const pg::Config config = gmsk_config(gmsk.loop, 1, rates[k], sps[k]);
    start_channel(bench, channels[k], config, modulator(sps[k], 12.0 + k, 200 + k));
  }
  bench.run(360000);
  check_all(bench, 400000);
  for (unsigned k = 0; k < 5; ++k) {
    char text[96];
    const size_t decided = bench.decisions(channels[k]).size();
    std::snprintf(text, sizeof text, "channel %u at %u ksym/s: %zu decisions", channels[k], rates[k], decided);
    bench.note(text);
    if (decided < 64) bench.error("fewer than 64 decisions on channel " + std::to_string(channels[k]));
  }
}

// c: global reset in mid-traffic, then a beat and an APB access in the first cycle after it
void test_global_reset(Bench &bench) {
  const Gmsk gmsk = load_gmsk();
  bench.load_profile(0, gmsk.profile);
  for (unsigned c = 0; c < 3; ++c)
    start_channel(bench, c, gmsk_config(gmsk.loop, 0, 8000, 0x4000), modulator(0x4000, 15.0, 300 + c));
  bench.run(80000);

  // reset while a beat of the disabled channel 5 waits at the port
  bench.reset_with_beat(5, 5, {1234, -1234});
  for (unsigned c = 0; c < kChannels; ++c) bench.set_stream(c, nullptr, 0);

  const uint64_t before = bench.sent(5);
  const pg::Config first = gmsk_config(gmsk.loop, 0, 8000, 0x4000);
  bench.apb_write(channel_base(1), first.reg[pg::REG_CTRL]);
  const unsigned first_waits = bench.last_apb_waits();
  const int tready_low = bench.ready_low_cycles_after_reset();
  const int pready_low = bench.pready_low_cycles_after_reset();
  const uint32_t id = bench.apb_read(kRegId);
  char text[200];
  std::snprintf(text, sizeof text, "after reset: TREADY high in cycle %d, PREADY high in cycle %d, first write took %u waits",
                tready_low, pready_low, first_waits);
  bench.note(text);
  if (bench.apb_read(channel_base(1)) != first.reg[pg::REG_CTRL]) bench.error("CTRL written in the first cycle was lost");
  if (id != 0x50474350) bench.error("ID read after reset returned " + std::to_string(id));
  if (tready_low != 2) bench.error("TREADY not first high in the third cycle after reset");
  if (pready_low != 4 || first_waits != 3)
    bench.error("the access held through reset did not complete in the fifth cycle after reset");
  if (bench.sent(5) != before + 1) bench.error("beat held through reset was not accepted");
  if (bench.apb_read(channel_base(5) + kRegDropCount) != 1) bench.error("held beat not counted as a drop");
  if (bench.apb_read(kRegBuild) != (coherent_build ? 0x1001u : 0x1000u)) bench.error("BUILD value");
  if (bench.apb_read(channel_base(0) + kRegActiveCtrl) != 0) bench.error("ACTIVE_CTRL not reset");
  if (bench.apb_read(channel_base(0) + kRegSlipCount) != 0) bench.error("SLIP_COUNT not reset");
  if (bench.apb_read(channel_base(2) + kRegActiveSps) != 0x4000) bench.error("ACTIVE_SPS not reset");
  bench.apb_write(channel_base(5) + kRegCmd, 4);

  bench.load_profile(0, gmsk.profile);
  for (unsigned c = 1; c < 4; ++c)
    start_channel(bench, c, gmsk_config(gmsk.loop, 0, 8000, 0x4000), modulator(0x4000, 15.0, 310 + c));
  bench.run(120000);
  check_all(bench, 200000);
}

// d: random TREADY with long stalls, nothing lost
void test_backpressure(Bench &bench) {
  const Gmsk gmsk = load_gmsk();
  bench.load_profile(2, gmsk.profile);
  for (unsigned c = 0; c < 12; ++c)
    start_channel(bench, c, gmsk_config(gmsk.loop, 2, 10000, 0x4000), modulator(0x4000, 14.0, 400 + c));
  for (unsigned round = 0; round < 12; ++round) {
    bench.set_ready_probability(0.3);
    bench.run(9000);
    bench.set_ready_probability(0.0);
    bench.run(2500);
    bench.set_ready_probability(1.0);
    bench.run(9000);
  }
  bench.set_ready_probability(0.5);
  check_all(bench, 300000);
  char text[96];
  std::snprintf(text, sizeof text, "%" PRIu64 " beats, %" PRIu64 " stalled cycles", bench.out_beats(),
                bench.stall_cycles());
  bench.note(text);
}

// e: soft reset of one channel under traffic
void test_soft_reset(Bench &bench) {
  const Gmsk gmsk = load_gmsk();
  bench.load_profile(3, gmsk.profile);
  bench.set_ready_probability(0.8);
  std::shared_ptr<SampleSource> sources[4];
  for (unsigned c = 0; c < 4; ++c) {
    sources[c] = modulator(0x4000, 13.0, 500 + c);
    start_channel(bench, 4 + c, gmsk_config(gmsk.loop, 3, 10000 - 1000 * c, 0x4000), sources[c]);
  }
  for (unsigned round = 0; round < 3; ++round) {
    std::uniform_int_distribution<int> wait(30000, 70000);
    bench.run(uint64_t(wait(bench.random())));
    bench.pause(5);
    bench.soft_reset(5);
    bench.clear_counters(5);
    bench.resume(5);
  }
  bench.run(60000);
  check_all(bench, 200000);
  if (bench.apb_read(channel_base(5) + kRegEvent) & 0x40) bench.apb_write(channel_base(5) + kRegEvent, 0x40);
}

// f: reconfiguration of one channel mid-stream and a refused commit
void test_reconfigure(Bench &bench) {
  const Gmsk gmsk = load_gmsk();
  bench.load_profile(0, gmsk.profile);
  bench.load_profile(1, gmsk.profile);
  bench.set_ready_probability(0.9);
  pg::Config configs[4];
  for (unsigned c = 0; c < 4; ++c) {
    configs[c] = gmsk_config(gmsk.loop, 0, 5000, 0x4000);
    start_channel(bench, c, configs[c], modulator(0x4000, 13.0, 600 + c));
  }
  bench.run(70000);

  // new context on channel 2 with a new rate and profile, keeping its unread samples
  bench.pause(2);
  pg::Config changed = gmsk_config(gmsk.loop, 1, 7000, 0x4800);
  CommitResult result = bench.commit(2, changed);
  if (!result.applied) bench.error("reconfiguration of channel 2 refused");
  bench.set_stream(2, modulator(0x4800, 13.0, 611), input_rate(changed));
  if (bench.apb_read(channel_base(2) + kRegActiveSymrate) != 7000) bench.error("ACTIVE_SYMRATE after commit");

  // loop change on channel 0 without a new context
  pg::Config gains = configs[0];
  gains.reg[pg::REG_GAIN_TIMING_TRK] = gains.reg[pg::REG_GAIN_TIMING_ACQ];
  gains.reg[pg::REG_CTRL] |= 2u << 24;
  result = bench.commit(0, gains);
  if (!result.applied) bench.error("gain commit of channel 0 refused");
  char text[128];
  std::snprintf(text, sizeof text, "channel 0 gain commit took effect at job %u", result.commit_job);
  bench.note(text);

  // S-curve probe of the FDD on channel 1 from its next job
  pg::Config probing = configs[1];
  probing.reg[pg::REG_PROBE] = 1 | (2u << 1) | (300u << 16);
  result = bench.commit(1, probing);
  if (!result.applied) bench.error("probe commit of channel 1 refused");

  // refused commits leave the active configuration
  pg::Config bad = configs[3];
  bad.reg[pg::REG_SYMRATE] = 20000;
  result = bench.commit(3, bad);
  if (result.applied || result.reason != 3) bench.error("SYMRATE 20000: reason " + std::to_string(result.reason));
  bad = configs[3];
  bad.reg[pg::REG_LOCK_WINDOW] = 8;
  result = bench.commit(3, bad);
  if (result.applied || result.reason != 7) bench.error("LOCK_WINDOW 8: reason " + std::to_string(result.reason));
  bad = configs[3];
  bad.reg[pg::REG_CTRL] |= 0xF00;
  result = bench.commit(3, bad);
  if (result.applied || result.reason != 5) bench.error("four early/late pulses: reason " + std::to_string(result.reason));
  if (bench.apb_read(channel_base(3) + kRegActiveSymrate) != 5000) bench.error("ACTIVE_SYMRATE changed by refusal");
  bench.write_shadow(3, configs[3]);

  // access errors
  bench.apb_write(profile_base(0) + 0x10, 0x1234, true);
  if (bench.apb_read(profile_base(0) + 0x10) != gmsk.profile.words[4]) bench.error("profile in use was written");
  bench.apb_read(0x0100, true);
  bench.apb_write(kRegId, 1, true);
  bench.apb_write(channel_base(1) + kRegJobCount, 1, true);
  bench.apb_read(profile_base(2) + 0x0B0, true);
  if (bench.apb_read(channel_base(1) + kRegCmd) != 0) bench.error("CMD does not read as zero");

  bench.run(90000);
  check_all(bench, 300000);
}

// g: a flooded channel drops exactly the samples beyond its partition
void test_flood(Bench &bench) {
  const Gmsk gmsk = load_gmsk();
  bench.load_profile(0, gmsk.profile);
  bench.set_ready_probability(0.9);
  for (unsigned c = 0; c < 4; ++c)
    start_channel(bench, c, gmsk_config(gmsk.loop, 0, 10000, 0x4000), modulator(0x4000, 13.0, 700 + c));

  // zero timing gain keeps the positions of the flooded channel independent of its data
  pg::Config flooded = gmsk_config(gmsk.loop, 0, 2000, 0x5000);
  flooded.reg[pg::REG_GAIN_TIMING_ACQ] = 0;
  flooded.reg[pg::REG_GAIN_TIMING_TRK] = 0;
  flooded.reg[pg::REG_FALSE_HIGH] = 0x7FFFFFFFu;
  flooded.reg[pg::REG_FALSE_LOW] = 0x80000000u;
  start_channel(bench, 9, flooded, std::make_shared<NoiseSource>(77, 6000));
  bench.uncheck(9);
  bench.run(20000);
  bench.set_flood(9, true);
  bench.run(60000);
  bench.set_flood(9, false);
  bench.run(60000);
  check_all(bench, 300000);

  const uint32_t jobs = bench.apb_read(channel_base(9) + kRegJobCount);
  const uint32_t level = bench.apb_read(channel_base(9) + kRegFifoLevel);
  const uint32_t drops = bench.apb_read(channel_base(9) + kRegDropCount);
  const int64_t step = 4 * int64_t(flooded.sps());
  const int64_t consumed = jobs ? ((int64_t(jobs - 1) * 4 * step + 3 * step) >> 16) + 3 : 0;
  const int64_t expected = int64_t(bench.sent(9)) - consumed - level;
  char text[200];
  std::snprintf(text, sizeof text, "flooded channel: %" PRIu64 " sent, %u jobs, %u left, DROP_COUNT %u, expected %" PRId64,
                bench.sent(9), jobs, level, drops, expected);
  bench.note(text);
  if (int64_t(drops) != expected) bench.error("DROP_COUNT of the flooded channel");
  if (drops == 0) bench.error("flood produced no drops");
  if (!(bench.apb_read(channel_base(9) + kRegEvent) & 0x20)) bench.error("sample-dropped event not set");
}

// h: twelve channels at 10 Msym/s with one reconfigured, one flooded and one fed noise only
void test_full_load(Bench &bench) {
  const Gmsk gmsk = load_gmsk();
  bench.load_profile(0, gmsk.profile);
  bench.set_ready_probability(0.7);
  pg::Config configs[12];
  for (unsigned c = 0; c < 12; ++c) {
    configs[c] = gmsk_config(gmsk.loop, 0, 10000, 0x4000);
    std::shared_ptr<SampleSource> source;
    if (c == 7)
      source = std::make_shared<NoiseSource>(800 + c, 8000);
    else
      source = modulator(0x4000, 12.0 + c % 4, 800 + c);
    start_channel(bench, c, configs[c], source);
  }
  const unsigned reconfigured = 4, flooded = 10;
  bench.uncheck(flooded);
  bench.run(60000);
  bench.set_flood(flooded, true);
  bench.run(60000);

  bench.pause(reconfigured);
  pg::Config changed = configs[reconfigured];
  changed.reg[pg::REG_CTRL] = (changed.reg[pg::REG_CTRL] & ~0xF0u) | (1u << 4);
  if (!bench.commit(reconfigured, changed).applied) bench.error("reconfiguration refused");
  bench.resume(reconfigured);
  bench.run(200000);
  bench.set_flood(flooded, false);
  bench.pause(flooded);

  // throughput before the streams stop
  int64_t worst = 0;
  for (unsigned c = 0; c < 12; ++c) {
    if (c == flooded) continue;
    const uint32_t jobs = bench.apb_read(channel_base(c) + kRegJobCount);
    const uint64_t eligible = bench.model_jobs(c);
    const int64_t behind = int64_t(eligible) - int64_t(jobs);
    // three jobs in flight and a macro word of staged samples are not counted as lag
    const int64_t allowed = 5 + int64_t(eligible / 10000);
    worst = std::max(worst, behind);
    if (behind > allowed) {
      char text[160];
      std::snprintf(text, sizeof text, "channel %u is %" PRId64 " jobs behind its input (%u of %" PRIu64 "), allowed %" PRId64,
                    c, behind, jobs, eligible, allowed);
      bench.error(text);
    }
  }
  check_all(bench, 300000);
  char text[160];
  std::snprintf(text, sizeof text, "channel 0: %zu decisions, largest lag %" PRId64 " jobs, flooded channel DROP_COUNT %u",
                bench.decisions(0).size(), worst, bench.apb_read(channel_base(flooded) + kRegDropCount));
  bench.note(text);
}

// several channels at 10 Msym/s with full TREADY, for locating load-dependent faults
unsigned load_channels = 8;

void test_load(Bench &bench) {
  const Gmsk gmsk = load_gmsk();
  bench.load_profile(0, gmsk.profile);
  for (unsigned c = 0; c < load_channels; ++c)
    start_channel(bench, c, gmsk_config(gmsk.loop, 0, 10000, 0x4000), modulator(0x4000, 14.0, 900 + c));
  bench.run(150000);
  check_all(bench, 200000);
}

// detection-loss loops, tracking gains in every state and no frequency loop
pg::Config detection_config(const LoopSettings &loop, uint32_t symrate) {
  pg::Config config = gmsk_config(loop, 0, symrate, 0x4000);
  config.reg[pg::REG_CTRL] &= ~(1u << 20);
  config.reg[pg::REG_GAIN_TIMING_ACQ] = loop.number("gain_timing_bt0.001_sps4");
  config.reg[pg::REG_GAIN_TIMING_TRK] = loop.number("gain_timing_bt0.001_sps4");
  config.reg[pg::REG_GAIN_FREQ_ACQ] = 0;
  config.reg[pg::REG_GAIN_FREQ_TRK] = 0;
  config.reg[pg::REG_GAIN_PHASE_ACQ] = loop.number("gain_phase_bt0.01");
  config.reg[pg::REG_GAIN_PHASE_TRK] = loop.number("gain_phase_bt0.01");
  config.reg[pg::REG_GAIN_PHINT_ACQ] = 0;
  config.reg[pg::REG_GAIN_PHINT_TRK] = 0;
  config.reg[pg::REG_FREQ_THRESHOLD] = 0x7FFFFFFFu;
  config.reg[pg::REG_FALSE_HIGH] = 0x7FFFFFFFu;
  config.reg[pg::REG_FALSE_LOW] = 0x80000000u;

  // the frequency threshold is never met, so the refinement limit is off to keep every channel in
  // state 3, as in the detection-loss target's models
  config.reg[pg::REG_LOCK_WINDOW] &= ~(0xFu << 20);
  return config;
}

// one noisy segment per channel at one Es/N0
void test_detection_segment(Bench &bench, double es_n0_db, uint64_t symbols) {
  const Gmsk gmsk = load_gmsk();
  bench.load_profile(0, gmsk.profile);
  const pg::Config config = detection_config(gmsk.loop, 8000);
  std::vector<std::shared_ptr<ModulatorSource>> sources;
  for (unsigned c = 0; c < kChannels; ++c) {
    pg::CpmSettings settings;
    settings.timing_offset = 0.3;
    settings.phase_offset = 0.3;
    settings.noise = true;
    settings.es_n0_db = es_n0_db;
    settings.seed = 61000 + c;
    sources.push_back(std::make_shared<ModulatorSource>(settings));
    start_channel(bench, c, config, sources.back());
  }
  bench.run(symbols * kClockKhz / 8000);
  check_all(bench, 300000);

  uint64_t errors = 0, compared = 0, words = 0;
  for (unsigned c = 0; c < kChannels; ++c) {
    const std::vector<uint8_t> received = bench.decisions(c);
    const std::vector<int> &sent = sources[c]->symbols();
    uint64_t channel_errors = 0, channel_compared = 0;
    for (size_t k = 3000; k < received.size() && k < sent.size(); ++k) {
      channel_errors += received[k] != sent[k];
      ++channel_compared;
    }
    char text[160];
    std::snprintf(text, sizeof text, "segment channel %u seed %" PRIu64 " esn0 %.2f decisions %zu compared %" PRIu64
                  " errors %" PRIu64, c, uint64_t(61000 + c), es_n0_db, received.size(), channel_compared,
                  channel_errors);
    bench.note(text);
    if (received.size() < symbols / 2) bench.error("channel " + std::to_string(c) + " made too few decisions");
    errors += channel_errors;
    compared += channel_compared;
    words += bench.channel(c).beats;
  }
  char text[160];
  std::snprintf(text, sizeof text, "Es/N0 %.2f dB: %" PRIu64 " errors in %" PRIu64 " symbols (BER %.2e), %" PRIu64
                " words compared with the bit-true model", es_n0_db, errors, compared,
                compared ? double(errors) / double(compared) : 1.0, words);
  bench.note(text);
}

// S-curve sweeps, offsets in symbols, radians or cycles per symbol. The noncoherent TED and the
// monitor TED of GMSK cross zero about 0.05 symbol early. With this data and probe length the FDD
// of 2RC crosses at -0.0096 and that of 3RC at -0.022 cycles per symbol in both models, and the
// false crossing of the 3RC TED lies near 0.4 symbol. These sweeps are centred on their crossings.
struct Sweep {
  const char *mode;
  unsigned select;
  double first;
  double step;
  unsigned length;
};

const Sweep kGmskTed = {"gmsk", 0, coherent_build ? -0.1875 : -0.2375, 0.025, 8000};
const Sweep kGmskPed = {"gmsk", 1, -0.375, 0.05, coherent_build ? 8000u : 1000u};
const Sweep kGmskFdd = {"gmsk", 2, -0.0375, 0.005, 8000};
const Sweep kGmskMonitor = {"gmsk", 3, -0.2375, 0.025, 8000};
const Sweep k2rcTed = {"2rc_h14", 0, -0.1875, 0.025, 4000};
const Sweep k2rcPed = {"2rc_h14", 1, -0.375, 0.05, 4000};
const Sweep k2rcFdd = {"2rc_h14", 2, -0.0475, 0.005, 4000};
const Sweep k2rcMonitor = {"2rc_h14", 3, -0.1875, 0.025, 4000};
const Sweep k3rcTed = {"3rc_h12", 0, -0.1875, 0.025, 4000};
const Sweep k3rcPed = {"3rc_h12", 1, -0.375, 0.05, 4000};
const Sweep k3rcFdd = {"3rc_h12", 2, -0.06, 0.005, 4000};
const Sweep k3rcMonitor = {"3rc_h12", 3, -0.1875, 0.025, 4000};
const Sweep k3rcFalse = {"3rc_h12", 0, 0.3725, 0.00375, 4000};

// One channel per offset and every loop at zero gain. All channels carry the same data to keep
// the pattern noise common to the points, and the probe starts once the trellis has settled. The
// noncoherent PED probe only has to read zero, because that build forms no PED error.
void test_scurve(Bench &bench, const std::string &run, const Sweep &sweep) {
  const char *names[4] = {"ted", "ped", "fdd", "monitor"};
  const std::string mode = sweep.mode;
  const unsigned select = sweep.select;
  const unsigned length = sweep.length;
  const uint64_t seed = 62000 + select;

  const unsigned profile = mode == "gmsk" ? 0 : mode == "2rc_h14" ? 1 : 2;
  const LoopSettings loop = read_loop_file(cases_dir + "/loop_" + mode + ".txt");
  bench.load_profile(profile, read_profile_file(cases_dir + "/profile_" + mode + ".txt"));
  pg::Config config = gmsk_config(loop, profile, 8000, 0x4000);
  for (unsigned r = pg::REG_GAIN_TIMING_ACQ; r <= pg::REG_GAIN_PHINT_TRK; ++r) config.reg[r] = 0;
  double offsets[kChannels];
  for (unsigned c = 0; c < kChannels; ++c) {
    offsets[c] = sweep.first + sweep.step * c;
    pg::CpmSettings settings;
    if (mode != "gmsk") {
      settings.bits_per_symbol = 2;
      settings.pulse = pg::FrequencyPulse::rc;
      settings.h = mode == "2rc_h14" ? 0.25 : 0.5;
      settings.length = mode == "2rc_h14" ? 2 : 3;
    }
    settings.seed = seed;
    if (select == 0 || select == 3) settings.timing_offset = offsets[c];
    if (select == 1) settings.phase_offset = offsets[c];
    if (select == 2) settings.freq_offset = offsets[c];
    start_channel(bench, c, config, std::make_shared<ModulatorSource>(settings));
  }
  bench.run(200 * kClockKhz / 8000);

  pg::Config probing = config;
  probing.reg[pg::REG_PROBE] = 1 | (select << 1) | (length << 16);
  uint32_t jobs[kChannels];
  for (unsigned c = 0; c < kChannels; ++c) {
    const CommitResult result = bench.commit(c, probing);
    if (!result.applied) throw TestFailure("probe commit of channel " + std::to_string(c) + " refused");
    jobs[c] = result.commit_job;
  }

  // probe-done event on every channel
  uint32_t done = 0;
  for (unsigned round = 0; done != (1u << kChannels) - 1; ++round) {
    if (round > 200) throw TestFailure("probes did not complete");
    bench.run(5000);
    for (unsigned c = 0; c < kChannels; ++c)
      if (!(done >> c & 1) && (bench.apb_read(channel_base(c) + kRegEvent) & 0x80)) done |= 1u << c;
  }

  for (unsigned c = 0; c < kChannels; ++c) {
    const uint32_t status = bench.apb_read(channel_base(c) + kRegStatus);
    if (status & 0x40) bench.error("channel " + std::to_string(c) + " probe still running after its done event");
    const uint64_t low = bench.apb_read(channel_base(c) + kRegProbeSumLow);
    const uint64_t high = bench.apb_read(channel_base(c) + kRegProbeSumHigh);
    const int64_t sum = int64_t(((high << 32) | low) << 16) >> 16;
    char text[200];
    std::snprintf(text, sizeof text,
                  "scurve %s.%s %s ctrl 0x%08x offset %.6f seed %" PRIu64 " job %u length %u sum %" PRId64,
                  coherent_build ? "coherent" : "noncoherent", run.c_str(), names[select], config.reg[pg::REG_CTRL],
                  offsets[c], seed, jobs[c], length, sum);
    bench.note(text);
  }
  check_all(bench, 300000);
}

// probe at the false zero crossing of the 3RC TED, beside an unprobed channel
// with the same configuration and stimulus that the monitor re-seeds
void test_probe_false_crossing(Bench &bench) {
  // delay in symbols where both models' open-loop TED S-curve crosses zero again, rising, at zero phase
  const double crossing = 0.40625;
  const unsigned window = 256;
  const unsigned length = 8 * window;
  const uint64_t seed = 63000;

  const pg::Profile profile = read_profile_file(cases_dir + "/profile_3rc_h12.txt");
  const LoopSettings loop = read_loop_file(cases_dir + "/loop_3rc_h12.txt");
  bench.load_profile(2, profile);

  // monitor pulse 1 as in the false-lock target, threshold near half the mean monitor sum at the crossing
  pg::Config config;
  config.reg[pg::REG_CTRL] = 1 | (2u << 1) | (loop.number("detect_mask") << 4) | (loop.number("ted_mask") << 8) |
                             (loop.number("ped_mask") << 12) | (loop.number("fdd_pulse") << 16) | (1u << 18) |
                             (loop.number("bm_shift") << 24);
  config.reg[pg::REG_SYMRATE] = 8000;
  config.reg[pg::REG_SPS] = 0x4000;
  config.reg[pg::REG_LOCK_WINDOW] = window;
  config.reg[pg::REG_FREQ_THRESHOLD] = loop.number("threshold_freq");
  const uint64_t file_window = loop.number("lock_window");
  config.reg[pg::REG_TIMING_THRESHOLD] = uint32_t(uint64_t(loop.number("threshold_timing")) * window / file_window);
  config.reg[pg::REG_PHASE_THRESHOLD] = loop.number("threshold_phase");
  config.reg[pg::REG_FALSE_HIGH] = 18 * window;
  config.reg[pg::REG_FALSE_LOW] = uint32_t(-int64_t(18 * window));
  config.reg[pg::REG_RESEED_JUMP] = 0x10000;
  pg::Config probing = config;
  probing.reg[pg::REG_PROBE] = 1 | (length << 16);

  pg::CpmSettings settings;
  settings.bits_per_symbol = 2;
  settings.h = 0.5;
  settings.pulse = pg::FrequencyPulse::rc;
  settings.length = 3;
  settings.timing_offset = crossing;
  settings.seed = seed;

  // expected values from the bit-true model alone
  pg::ChannelModel probed(true, probing, profile, true);
  pg::ChannelModel free_running(true, config, profile);
  free_running.set_trace(true);
  pg::CpmModulator reference(settings);
  while (probed.probe_running() || probed.jobs() < length + 6) {
    const pg::IqSample sample = reference.next();
    probed.push(sample.i, sample.q);
    free_running.push(sample.i, sample.q);
    while (probed.probe_running() && probed.step()) {
    }
    while (free_running.jobs() < probed.jobs() && free_running.step()) {
    }
  }
  int64_t first_reseed = -1;
  for (const auto &job : free_running.trace())
    if (job.reseed) {
      first_reseed = int64_t(job.job);
      break;
    }
  char text[240];
  std::snprintf(text, sizeof text,
                "model at probe done (job %" PRIu64 "): probe sum %" PRId64 ", false locks %" PRIu64
                " probed and %" PRIu64 " unprobed, first re-seed of the unprobed channel at job %" PRId64,
                probed.jobs() - 1, probed.probe_sum(), probed.false_locks(), free_running.false_locks(), first_reseed);
  bench.note(text);
  if (probed.false_locks() != 0) bench.error("the model re-seeds the probed channel");
  if (free_running.false_locks() == 0) bench.error("the model does not re-seed the unprobed channel before the probe ends");

  start_channel(bench, 0, probing, std::make_shared<ModulatorSource>(settings));
  start_channel(bench, 1, config, std::make_shared<ModulatorSource>(settings));

  // both channels polled while the probe runs
  const uint32_t base = channel_base(0);
  bool done = false;
  for (unsigned round = 0; !done; ++round) {
    if (round > 1000) throw TestFailure("probe did not complete");
    bench.run(1000);
    const uint32_t event = bench.apb_read(base + kRegEvent);
    const uint32_t false_count = bench.apb_read(base + kRegFalseCount);
    const uint32_t status = bench.apb_read(base + kRegStatus);
    done = event & 0x80;
    if (false_count != 0 || (event & 0x10)) {
      std::snprintf(text, sizeof text, "probed channel: FALSE_COUNT %u, EVENT 0x%02x, STATUS 0x%03x", false_count,
                    event, status);
      bench.error(text);
      break;
    }
    if (done) {
      const uint64_t low = bench.apb_read(base + kRegProbeSumLow);
      const uint64_t high = bench.apb_read(base + kRegProbeSumHigh);
      const int64_t sum = int64_t(((high << 32) | low) << 16) >> 16;
      const uint32_t other_count = bench.apb_read(channel_base(1) + kRegFalseCount);
      const uint32_t other_event = bench.apb_read(channel_base(1) + kRegEvent);
      std::snprintf(text, sizeof text,
                    "probe done at job %u: probe sum %" PRId64 ", lock state %u, FALSE_COUNT %u; unprobed channel "
                    "FALSE_COUNT %u, EVENT 0x%02x",
                    bench.apb_read(base + kRegJobCount), sum, (status >> 4) & 3, false_count, other_count,
                    other_event);
      bench.note(text);
      if (sum != probed.probe_sum()) bench.error("probe sum differs from the bit-true model");
      if (((status >> 4) & 3) != 0) bench.error("lock state moved while the probe ran");
      if (other_count == 0 || !(other_event & 0x10)) bench.error("unprobed channel was not re-seeded");
    }
  }

  // the monitor resumes after the probe, and the scoreboard checks the counters against the model
  bench.run(1200 * kClockKhz / 8000);
  check_all(bench, 300000);
  std::snprintf(text, sizeof text, "at the end: FALSE_COUNT %u probed, %u unprobed",
                bench.apb_read(base + kRegFalseCount), bench.apb_read(channel_base(1) + kRegFalseCount));
  bench.note(text);
}

const TestRegistration acquire_12db_test("acquire_12db", 2000000, [](Bench &b) { test_acquisition(b, 12.0, 1e-3); });
const TestRegistration acquire_8db_test("acquire_8db", 2000000, [](Bench &b) { test_acquisition(b, 8.0, 1e-2); });
const TestRegistration track_12db_test("track_12db", 2000000, [](Bench &b) { test_acquisition(b, 12.0, 1e-3, false); });
const TestRegistration track_8db_test("track_8db", 2000000, [](Bench &b) { test_acquisition(b, 8.0, 1e-2, false); });
const TestRegistration rates_test("rates", 2000000, test_rates);
const TestRegistration global_reset_test("global_reset", 2000000, test_global_reset);
const TestRegistration backpressure_test("backpressure", 2000000, test_backpressure);
const TestRegistration soft_reset_test("soft_reset", 2000000, test_soft_reset);
const TestRegistration reconfigure_test("reconfigure", 2000000, test_reconfigure);
const TestRegistration flood_test("flood", 2000000, test_flood);
const TestRegistration full_load_test("full_load", 2000000, test_full_load);
const TestRegistration load_test("load", 2000000, test_load);
const TestRegistration detect_segment_test("detect_segment", 3000000, [](Bench &b) { test_detection_segment(b, 9.0, 12000); });
const TestRegistration scurve_ted_test("scurve_ted", 2000000, [](Bench &b) { test_scurve(b, "scurve_ted", kGmskTed); });
const TestRegistration scurve_ped_test("scurve_ped", 2000000, [](Bench &b) { test_scurve(b, "scurve_ped", kGmskPed); });
const TestRegistration scurve_fdd_test("scurve_fdd", 2000000, [](Bench &b) { test_scurve(b, "scurve_fdd", kGmskFdd); });
const TestRegistration scurve_monitor_test("scurve_monitor", 2000000, [](Bench &b) { test_scurve(b, "scurve_monitor", kGmskMonitor); });
const TestRegistration scurve_2rc_ted_test("scurve_2rc_ted", 2000000, [](Bench &b) { test_scurve(b, "scurve_2rc_ted", k2rcTed); });
const TestRegistration scurve_2rc_ped_test("scurve_2rc_ped", 2000000, [](Bench &b) { test_scurve(b, "scurve_2rc_ped", k2rcPed); });
const TestRegistration scurve_2rc_fdd_test("scurve_2rc_fdd", 2000000, [](Bench &b) { test_scurve(b, "scurve_2rc_fdd", k2rcFdd); });
const TestRegistration scurve_2rc_monitor_test("scurve_2rc_monitor", 2000000, [](Bench &b) { test_scurve(b, "scurve_2rc_monitor", k2rcMonitor); });
const TestRegistration scurve_3rc_ted_test("scurve_3rc_ted", 2000000, [](Bench &b) { test_scurve(b, "scurve_3rc_ted", k3rcTed); });
const TestRegistration scurve_3rc_ped_test("scurve_3rc_ped", 2000000, [](Bench &b) { test_scurve(b, "scurve_3rc_ped", k3rcPed); });
const TestRegistration scurve_3rc_fdd_test("scurve_3rc_fdd", 2000000, [](Bench &b) { test_scurve(b, "scurve_3rc_fdd", k3rcFdd); });
const TestRegistration scurve_3rc_monitor_test("scurve_3rc_monitor", 2000000, [](Bench &b) { test_scurve(b, "scurve_3rc_monitor", k3rcMonitor); });
const TestRegistration scurve_3rc_false_test("scurve_3rc_false", 2000000, [](Bench &b) { test_scurve(b, "scurve_3rc_false", k3rcFalse); });
const TestRegistration probe_false_crossing_test("probe_false_crossing", 2000000, test_probe_false_crossing);

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  std::vector<std::string> selected;
  uint64_t seed = 1;
  bool assertions = true;
  for (int k = 1; k < argc; ++k) {
    const std::string arg = argv[k];
    if (arg == "--cases" && k + 1 < argc)
      cases_dir = argv[++k];
    else if (arg == "--no-assert")
      assertions = false;
    else if (arg == "--channels" && k + 1 < argc)
      load_channels = unsigned(std::stoul(argv[++k]));
    else if (arg == "--seed" && k + 1 < argc)
      seed = std::stoull(argv[++k]);
    else if (arg == "--shared-run" && k + 1 < argc)
      shared_run_file = argv[++k];
    else if (arg == "--part") {
      unsigned index = 0, count = 0;
      char tail = 0;
      if (k + 1 >= argc || std::sscanf(argv[k + 1], "%u/%u%c", &index, &count, &tail) != 2 || index < 1 ||
          index > count) {
        std::printf("--part takes K/N with 1 <= K <= N\n0 passed, 1 failed\n");
        return 1;
      }
      part_index = index;
      part_count = count;
      ++k;
    } else if (arg[0] != '+')
      selected.push_back(arg);
  }
  test_seed = seed;

  unsigned passed = 0, failed = 0;
  const std::string build = coherent_build ? "coherent" : "noncoherent";
  for (const TestCase &test : test_registry()) {
    if (!selected.empty()) {
      bool wanted = false;
      for (const auto &name : selected) wanted |= name == test.name || name == "all";
      if (!wanted) continue;
    }
    const std::string name = build + "." + test.name;
    bool ok = false;
    if (part_index && part_count != test.parts) {
      if (test.parts)
        std::printf("  %s splits into %u parts, not %u\n", test.name.c_str(), test.parts, part_count);
      else
        std::printf("  %s does not split into parts\n", test.name.c_str());
      std::printf("FAIL %s\n", name.c_str());
      ++failed;
      continue;
    }
    if (part_index == 1 && !shared_run_file.empty()) std::remove(shared_run_file.c_str());
    const auto started = std::chrono::steady_clock::now();
    try {
      Bench bench(coherent_build, seed * 1000003 + std::hash<std::string>()(test.name) % 1000, test.budget, assertions);
      if (!assertions) bench.error("assertions were switched off");
      test.body(bench);
      ok = bench.error_count() == 0;
      const double seconds =
          std::chrono::duration<double>(std::chrono::steady_clock::now() - started).count();
      std::printf("  %" PRIu64 " cycles in %.1f s, %u errors\n", bench.cycle(), seconds, bench.error_count());
    } catch (const std::exception &failure) {
      std::printf("  %s\n", failure.what());
    }
    std::printf("%s %s\n", ok ? "PASS" : "FAIL", name.c_str());
    std::fflush(stdout);
    (ok ? passed : failed)++;
  }
  if (passed + failed == 0) {
    std::printf("no test selected\n");
    failed = 1;
  }
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
