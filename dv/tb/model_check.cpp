#include <cstdio>
#include <functional>
#include <random>
#include <string>

#include "pg_model.h"

using namespace pg;

namespace {

unsigned passed = 0;
unsigned failed = 0;

void expect(const std::string &name, int64_t seen, int64_t expected) {
  if (seen == expected) {
    ++passed;
  } else {
    ++failed;
    std::printf("FAIL %s: expected %lld, seen %lld\n", name.c_str(), (long long)expected, (long long)seen);
  }
}

void expect_true(const std::string &name, bool condition) { expect(name, condition ? 1 : 0, 1); }

uint32_t branch_word(unsigned start, unsigned symbol, unsigned angle0, unsigned angle1 = 0) {
  return start | (symbol << 4) | (angle0 << 8) | (angle1 << 12);
}

// two states, one bit per symbol, pulse 0 a single tap of one half
Profile two_state_profile(unsigned tilt_step, const unsigned (&entries)[4][3]) {
  Profile profile;
  profile.words[0] = 1 | (2 << 2) | (tilt_step << 8);
  profile.words[1] = 16384;
  for (unsigned e = 0; e < 2; ++e)
    for (unsigned j = 0; j < 2; ++j) {
      const unsigned *entry = entries[2 * e + j];
      profile.words[64 + 4 * e + j] = branch_word(entry[0], entry[1], entry[2]);
    }
  return profile;
}

Config basic_config() {
  Config config;
  config.reg[REG_CTRL] = 1 | (1 << 4) | (1 << 8) | (1 << 12);
  config.reg[REG_SYMRATE] = 1000;
  return config;
}

void feed_constant(ChannelModel &model, unsigned count, int16_t i, int16_t q) {
  for (unsigned k = 0; k < count; ++k) model.push(i, q);
}

void check_operators() {
  expect("rnd positive half", rnd(5, 1), 3);
  expect("rnd negative half", rnd(-5, 1), -2);
  expect("rnd negative", rnd(-6, 2), -1);
  expect("rnd shift zero", rnd(7, 0), 7);
  expect("sat high", sat(40000, 16), 32767);
  expect("sat low", sat(-40000, 16), -32768);
  expect("sat inside", sat(-5, 16), -5);
  expect("wrap half", wrap(32768, 16), -32768);
  expect("wrap minus one", wrap(65535, 16), -1);
  expect("wrap below", wrap(-32769, 16), 32767);
  expect("clamp", clamp(5000, -3276, 3276), 3276);
}

void check_sine() {
  expect("cos 0", cos_entry(0), 32767);
  expect("sin 0", sin_entry(0), 0);
  expect("cos 1", cos_entry(1), 32766);
  expect("cos 128", cos_entry(128), 23170);
  expect("sin 128", sin_entry(128), 23170);
  expect("cos 256", cos_entry(256), 0);
  expect("sin 256", sin_entry(256), 32767);
  expect("cos 512", cos_entry(512), -32767);
  expect("sin 768", sin_entry(768), -32767);
  expect("address 0", sine_address(0), 0);
  expect("address below half step", sine_address(0x000FFFFF), 0);
  expect("address one", sine_address(0x00200000), 1);
  expect("address three halves", sine_address(0x00600000), 2);
  expect("address wraps", sine_address(0xFFE00000u), 0);
  expect("address quarter", sine_address(0x40000000u), 256);
}

void check_derotation() {
  Cplx y = derotate({1000, 0}, 0);
  expect("derotate 0 i", y.i, 1000);
  expect("derotate 0 q", y.q, 0);
  y = derotate({1000, 0}, 0x40000000u);
  expect("derotate 90 i", y.i, 0);
  expect("derotate 90 q", y.q, -1000);
  y = derotate({0, 1000}, 0x40000000u);
  expect("derotate 90 of j i", y.i, 1000);
  expect("derotate 90 of j q", y.q, 0);
  y = derotate({1000, 500}, 0x80000000u);
  expect("derotate 180 i", y.i, -1000);
  expect("derotate 180 q", y.q, -500);
  y = derotate({-32768, -32768}, 0x20000000u);
  expect("derotate 45 saturates i", y.i, -32768);
  expect("derotate 45 q", y.q, 0);
}

void check_projection() {
  expect("proj 0", proj(1000, 0, 0), 1000);
  expect("proj 2", proj(1000, 0, 2), 707);
  expect("proj 10", proj(1000, 0, 10), -707);
  expect("proj 8", proj(1000, 0, 8), -1000);
  expect("proj j at 4", proj(0, 1000, 4), 1000);
  expect("proj j at 12", proj(0, 1000, 12), -1000);
  expect("proj 1 positive", proj(3, 1, 1), 3);
  expect("proj 1 negative", proj(-3, -1, 1), -3);
  expect("proj 6 rounds up", proj(1, 0, 6), -1);
  expect("proj 14 negates", proj(1, 0, 14), 1);
  expect("proj angle wraps", proj(1000, 0, 18), 707);
}

void check_farrow() {
  expect("farrow linear mid", farrow(0, 100, 200, 300, 32768), 150);
  expect("farrow cubic mid", farrow(-64, 0, 64, 512, 32768), 8);
  expect("farrow mu zero", farrow(-500, 1000, 7000, -3000, 0), 1000);
  expect("farrow saturates", farrow(32767, 32767, 32767, 32767, 0), 32767);
  // x^3 scaled by 64 at mu = 0.25: exact value 1, truncations give 1
  expect("farrow cubic quarter", farrow(-64, 0, 64, 512, 16384), 1);
}

void check_tilt_and_gain() {
  expect("tilt 0", tilt(0, 4), 0);
  expect("tilt 1", tilt(1, 4), 12);
  expect("tilt 3", tilt(3, 4), 4);
  expect("tilt 17", tilt(17, 4), 12);
  expect("tilt 5 step 6", tilt(5, 6), 2);
  expect("tilt 2 step 12", tilt(2, 12), 8);
  expect("tilt minus 1", tilt(-1, 4), 4);
  expect("gain negative half", loop_gain(-3, 1 | (1 << 16)), -1);
  expect("gain positive half", loop_gain(3, 1 | (1 << 16)), 2);
  expect("gain saturates high", loop_gain(8388607, 0xFFFF), 2147483647);
  expect("gain saturates low", loop_gain(-8388608, 0xFFFF), -2147483648LL);
  expect("gain shift 31", loop_gain(8388607, 0xFFFF | (31 << 16)), 256);
  expect("beats across wrap", beats(-32768, 32767), 1);
  expect("beaten across wrap", beats(32767, -32768), 0);
  expect("tie does not beat", beats(5, 5), 0);
}

void check_profile_fields() {
  Profile profile;
  profile.write(0x000, 2 | (16 << 2) | (12 << 8));
  profile.write(4 * (1 + 10 * 3 + 9), 0x8001'7FFEu);
  profile.write(0x100 + 4 * (4 * 15 + 3), 0x00F3'A52Fu);
  expect("header bps", profile.bps(), 2);
  expect("header states", profile.states(), 16);
  expect("header tilt", profile.tilt_step(), 12);
  expect("tap even", profile.tap(3, 18), 0x7FFE);
  expect("tap odd", profile.tap(3, 19), -32767);
  Branch b = profile.branch(15, 3);
  expect("branch start", b.start, 15);
  expect("branch symbol", b.symbol, 2);
  expect("branch angle 0", b.angle[0], 5);
  expect("branch angle 1", b.angle[1], 10);
  expect("branch angle 2", b.angle[2], 3);
  expect("branch angle 3", b.angle[3], 15);
}

void check_config() {
  Config config = basic_config();
  expect("refuse none", config.refusal(0, 0), 0);
  Config bad = config;
  bad.reg[REG_SYMRATE] = 20000;
  expect("refuse symbol rate", bad.refusal(0, 0), 3);
  bad = config;
  bad.reg[REG_SPS] = 0x3FFF;
  expect("refuse sps", bad.refusal(0, 0), 4);
  bad = config;
  bad.reg[REG_CTRL] |= (0xF << 8);
  expect("refuse early late", bad.refusal(0, 0), 5);
  bad = config;
  bad.reg[REG_LOCK_WINDOW] = 15;
  expect("refuse window", bad.refusal(0, 0), 7);
  expect("refuse symbol load", config.refusal(127500, 0), 1);
  expect("refuse input load", config.refusal(0, 508500), 2);
  bad = config;
  bad.reg[REG_CTRL] &= ~1u;
  bad.reg[REG_SYMRATE] = 1;
  expect("disabled not checked", bad.refusal(0, 0), 0);
  Config changed = config;
  changed.reg[REG_CTRL] |= 7u << 24;
  expect("bm shift keeps context", changed.starts_context(config), 0);
  changed.reg[REG_CTRL] |= 1u << 18;
  expect("monitor pulse starts context", changed.starts_context(config), 1);
  changed = config;
  changed.reg[REG_SPS] = 0x5000;
  expect("sps starts context", changed.starts_context(config), 1);
  Config off = config;
  off.reg[REG_CTRL] &= ~1u;
  expect("enable starts context", config.starts_context(off), 1);
}

void check_front_end() {
  const unsigned entries[4][3] = {{0, 0, 0}, {1, 1, 8}, {0, 1, 8}, {1, 0, 0}};
  Config config = basic_config();
  config.reg[REG_FREQ_INIT] = 0x40000000u;
  ChannelModel model(true, config, two_state_profile(0, entries));
  model.set_trace(true);
  feed_constant(model, 6, 2000, 0);
  expect("job 0 waits for sample 5", model.ready(), 1);
  model.step();
  expect("job 0 reads six samples", model.trace()[0].samples_read, 6);
  expect("job 0 consumed", model.samples_consumed(), 6);
  expect("rotated 0", model.rotated(0).i, 2000);
  expect("rotated 1 i", model.rotated(1).i, 0);
  expect("rotated 1 q", model.rotated(1).q, -2000);
  expect("rotated 2 i", model.rotated(2).i, -2000);
  expect("rotated 3 q", model.rotated(3).q, 2000);
  expect("line 0 q", model.trace()[0].line[1].q, -2000);
  expect("job 1 not ready", model.ready(), 0);
  feed_constant(model, 4, 2000, 0);
  expect("job 1 ready", model.ready(), 1);
  model.step();
  expect("job 1 reads four samples", model.trace()[1].samples_read, 4);

  // sps 5.0 puts the second output at mu = 0.25
  config.reg[REG_SPS] = 0x5000;
  config.reg[REG_FREQ_INIT] = 0;
  ChannelModel fractional(true, config, two_state_profile(0, entries));
  fractional.set_trace(true);
  for (int k = 0; k < 8; ++k) fractional.push(int16_t(100 * k), 0);
  fractional.step();
  expect("sps 5 job 0 reads", fractional.trace()[0].samples_read, 6);
  expect("sps 5 line 1", fractional.trace()[0].line[1].i, 125);
  expect("sps 5 line 2", fractional.trace()[0].line[2].i, 250);
}

void check_trellis() {
  // state 0 stays with metric +500, state 1 trails by 1000 once running
  const unsigned entries[4][3] = {{0, 0, 0}, {1, 1, 8}, {0, 1, 8}, {1, 0, 4}};
  Config config = basic_config();
  ChannelModel model(true, config, two_state_profile(0, entries));
  model.set_trace(true);
  feed_constant(model, 4 * 80 + 8, 2000, 0);
  model.run();
  const auto &trace = model.trace();
  expect("ontime symbol 0", trace[5].filters.ontime[0].i, 500);
  expect("early symbol 0 reads z[-1]", trace[5].filters.early[0].i, 0);
  expect("early symbol 1", trace[6].filters.early[0].i, 500);
  expect("metric (0,0)", trace[5].metrics[0][0], 500);
  expect("metric (0,1)", trace[5].metrics[0][1], -500);
  expect("metric (1,1)", trace[5].metrics[1][1], 0);
  expect("tie takes lowest state", trace[5].best_state, 0);
  bool best_zero = true;
  for (unsigned n = 5; n < trace.size(); ++n) best_zero &= trace[n].best_state == 0;
  expect_true("best state across wrap", best_zero);
  expect("path metric wraps", model.path_metric(0), wrap(500 * int64_t(model.jobs() - 5), 16));
  expect("trailing state", model.path_metric(1), wrap(500 * int64_t(model.jobs() - 5) - 1000, 16));
  ChannelModel early(true, config, two_state_profile(0, entries));
  feed_constant(early, 40, 2000, 0);
  while (early.jobs() < 6) early.step();
  expect("state 1 first winner", early.winner(1), 1);
  early.step();
  expect("tie takes lowest predecessor", early.winner(1), 0);
  expect("spread", model.max_spread(), 1000);
  expect_true("no spread violation", !model.spread_violation());

  // tilt step 8 flips the metric sign on odd symbols
  ChannelModel tilted(true, config, two_state_profile(8, entries));
  tilted.set_trace(true);
  feed_constant(tilted, 40, 2000, 0);
  tilted.run();
  expect("tilt even symbol", tilted.trace()[5].metrics[0][0], 500);
  expect("tilt odd symbol", tilted.trace()[6].metrics[0][0], -500);
  expect("tilt depth one", tilted.trace()[6].depth_one_angle[0], 0);

  // bm shift and clamp
  config.reg[REG_CTRL] |= 1u << 24;
  ChannelModel shifted(true, config, two_state_profile(0, entries));
  shifted.set_trace(true);
  feed_constant(shifted, 40, 2000, 0);
  shifted.run();
  expect("bm shift", shifted.trace()[5].metrics[0][0], 250);
  ChannelModel clamped(true, basic_config(), two_state_profile(0, entries));
  clamped.set_trace(true);
  feed_constant(clamped, 40, 32000, 0);
  clamped.run();
  expect("bm clamp", clamped.trace()[5].metrics[0][0], 3276);
  expect("bm clamp low", clamped.trace()[5].metrics[0][1], -3276);
}

void check_decisions() {
  // zero input ties every branch, so predecessor 0 wins and state 1 loops with symbol 1
  const unsigned entries[4][3] = {{1, 1, 0}, {0, 0, 0}, {1, 1, 0}, {0, 0, 0}};
  ChannelModel model(true, basic_config(), two_state_profile(0, entries));
  feed_constant(model, 4 * (36 + 40) + 3, 0, 0);
  model.run();
  expect("decision count", model.decisions().size(), 40);
  expect("decision value", model.decisions()[0], 1);
  expect("one full beat", model.beats().size(), 1);
  expect("beat data", model.beats()[0].data, 0xFFFFFFFFu);
  expect("beat count", model.beats()[0].count, 32);
  model.flush();
  expect("partial beat count", model.beats()[1].count, 8);
  expect("partial beat first", model.beats()[1].first, 32);
  expect("partial beat data", model.beats()[1].data, 0xFF);
}

void check_noncoherent() {
  const unsigned entries[4][3] = {{0, 0, 0}, {1, 1, 8}, {0, 1, 8}, {1, 0, 0}};
  ChannelModel model(false, basic_config(), two_state_profile(0, entries));
  model.set_trace(true);
  feed_constant(model, 4 * 8 + 6, 32000, 0);
  model.run();
  const auto &trace = model.trace();
  expect("first symbol metric zero", trace[5].metrics[0][0], 0);
  ChannelModel one(false, basic_config(), two_state_profile(0, entries));
  feed_constant(one, 4 * 5 + 6, 32000, 0);
  one.run();
  expect("jobs for one symbol", one.jobs(), 6);
  expect("reference state 0", one.reference(0).i, 63);
  expect("reference state 0 q", one.reference(0).q, 0);
  expect("reference state 1 lowest predecessor", one.reference(1).i, -62);
  expect("second symbol metric", trace[6].metrics[0][0], 1);
  expect("second symbol metric from state 1", trace[6].metrics[0][1], 1);
}

void check_lock_monitor() {
  const unsigned entries[4][3] = {{0, 0, 0}, {1, 1, 8}, {0, 1, 8}, {1, 0, 0}};
  Config config = basic_config();
  config.reg[REG_LOCK_WINDOW] = 16;
  config.reg[REG_FREQ_THRESHOLD] = 0xFFFFFFFFu;
  config.reg[REG_TIMING_THRESHOLD] = 0xFFFFFFFFu;
  config.reg[REG_PHASE_THRESHOLD] = 0xFFFFFFFFu;
  ChannelModel model(true, config, two_state_profile(0, entries));
  model.set_trace(true);
  feed_constant(model, 4 * 70, 1000, 300);
  model.run();
  const auto &trace = model.trace();
  expect("state at job 24", trace[24].lock_state, 0);
  expect("refinement at job 25", trace[25].lock_state, 3);
  expect("refinement at job 40", trace[40].lock_state, 3);
  expect("acquisition at job 41", trace[41].lock_state, 1);
  expect("acquisition at job 56", trace[56].lock_state, 1);
  expect("tracking at job 57", trace[57].lock_state, 2);
  expect("lock events", model.locks(), 1);

  config.reg[REG_FALSE_THRESHOLD] = 0;
  config.reg[REG_RESEED_JUMP] = 131072;
  ChannelModel reseeding(true, config, two_state_profile(0, entries));
  reseeding.set_trace(true);
  feed_constant(reseeding, 4 * 90, 1000, 300);
  reseeding.run();
  const auto &rt = reseeding.trace();
  expect("reseed at job 56", rt[56].reseed, 1);
  expect("reseed delta", rt[56].loop.delta, 131072);
  expect("jump applied by job 59", rt[59].position - rt[58].position, 4 * 65536 + 131072);
  expect("half symbol is no slip", rt[59].slip, 0);
  expect("next reseed after hold-off", rt[80].reseed, 1);
  expect("no reseed before", rt[79].reseed, 0);
  expect("one symbol of drift slips", rt[83].slip, 1);
  expect("tau back in the middle", rt[83].tau, 0);
  expect("slips", reseeding.slips(), 1);
  expect("false locks", reseeding.false_locks(), 2);
  expect("stays in state 1", rt[85].lock_state, 1);

  // probe freezes the monitor and counts its errors
  config.reg[REG_FALSE_THRESHOLD] = 0xFFFFFFFFu;
  config.reg[REG_PROBE] = 1 | (2 << 1) | (20 << 16);
  ChannelModel probing(true, config, two_state_profile(0, entries), true);
  probing.set_trace(true);
  std::mt19937 random(3);
  for (unsigned k = 0; k < 4 * 70; ++k) probing.push(int16_t(random() % 8000 - 4000), int16_t(random() % 8000 - 4000));
  probing.run();
  int64_t sum = 0;
  for (unsigned n = 6; n < 26; ++n) sum += probing.trace()[n].errors.fdd;
  expect("probe done", probing.probe_done(), 1);
  expect("probe sum", probing.probe_sum(), sum);
  expect_true("probe sum not trivial", sum != 0);
  expect("monitor frozen", probing.trace()[40].lock_state, 0);
  expect("monitor resumes", probing.trace()[51].lock_state, 3);
}

void check_loops() {
  const unsigned entries[4][3] = {{0, 0, 0}, {1, 1, 8}, {0, 1, 8}, {1, 0, 0}};
  Config config = basic_config();
  config.reg[REG_GAIN_FREQ_ACQ] = 1;
  config.reg[REG_GAIN_TIMING_ACQ] = 1;
  ChannelModel model(true, config, two_state_profile(0, entries));
  model.set_trace(true);
  std::mt19937 random(7);
  for (unsigned k = 0; k < 400; ++k) model.push(int16_t(random() % 4000 - 2000), int16_t(random() % 4000 - 2000));
  model.run();
  const auto &trace = model.trace();
  bool ok = true;
  uint32_t nu = 0;
  for (unsigned n = 0; n < trace.size(); ++n) {
    if (n >= 6) nu += uint32_t(trace[n].errors.fdd);
    ok &= trace[n].loop.nu == nu;
    ok &= trace[n].loop.delta == (n >= 6 ? clamp(trace[n].errors.ted, -65536, 65536) : 0);
    ok &= trace[n].loop.theta == 0;
    if (n >= 4) ok &= trace[n].position == trace[n - 1].position + 4 * 65536 + trace[n - 3].loop.delta;
  }
  expect_true("loop outputs and positions", ok);

  // refinement runs the frequency loop at its tracking gain and holds it from state 1
  config.reg[REG_GAIN_FREQ_TRK] = 2;
  config.reg[REG_GAIN_TIMING_TRK] = 5;
  config.reg[REG_LOCK_WINDOW] = 16;
  config.reg[REG_FREQ_THRESHOLD] = 0xFFFFFFFFu;
  ChannelModel refining(true, config, two_state_profile(0, entries));
  refining.set_trace(true);
  for (unsigned k = 0; k < 400; ++k) refining.push(int16_t(random() % 4000 - 2000), int16_t(random() % 4000 - 2000));
  refining.run();
  const auto &rt = refining.trace();
  ok = true;
  nu = 0;
  for (unsigned n = 6; n < rt.size(); ++n) {
    const unsigned lock = rt[n].lock_state;
    if (lock == 0) nu += uint32_t(rt[n].errors.fdd);
    if (lock == 3) nu += uint32_t(2 * rt[n].errors.fdd);
    ok &= rt[n].loop.nu == nu;
    ok &= rt[n].loop.delta == clamp(rt[n].errors.ted, -65536, 65536);
  }
  expect_true("frequency gain by lock state", ok);
  expect("refinement reached", rt[30].lock_state, 3);
  expect("acquisition reached", rt[45].lock_state, 1);
}

void check_random_run(bool coherent) {
  const unsigned entries[4][3] = {{0, 0, 12}, {1, 1, 4}, {0, 1, 4}, {1, 0, 12}};
  Config config = basic_config();
  config.reg[REG_SPS] = 0x5A3C;
  config.reg[REG_GAIN_TIMING_ACQ] = 100 | (8 << 16);
  Profile profile = two_state_profile(4, entries);
  profile.words[1] = 0;
  for (unsigned t = 0; t < 20; ++t) profile.words[1 + t / 2] |= uint32_t(uint16_t(3000 * t - 20000)) << (16 * (t & 1));
  ChannelModel model(coherent, config, profile);
  std::mt19937 random(coherent ? 11 : 12);
  for (unsigned k = 0; k < 20000; ++k) model.push(int16_t(random()), int16_t(random()));
  model.run();
  const std::string name = coherent ? "coherent" : "noncoherent";
  expect_true(name + " random run consumes every available job", !model.ready());
  expect_true(name + " random run leaves under 13 samples", model.samples_pushed() - model.samples_consumed() <= 13);
  expect(name + " decisions follow jobs", model.decisions().size(), model.jobs() - 36);
  expect_true(name + " spread bound", !model.spread_violation());
}

}  // namespace

int main() {
  check_operators();
  check_sine();
  check_derotation();
  check_projection();
  check_farrow();
  check_tilt_and_gain();
  check_profile_fields();
  check_config();
  check_front_end();
  check_trellis();
  check_decisions();
  check_noncoherent();
  check_lock_monitor();
  check_loops();
  check_random_run(true);
  check_random_run(false);
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
