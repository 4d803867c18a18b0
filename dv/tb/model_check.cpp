#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <random>
#include <string>
#include <vector>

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
  profile.words[0] = 1 | (2 << 2) | (tilt_step << 8) | (8 << 12);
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
  const Config reset;
  expect("reset frequency threshold never good", reset.reg[REG_FREQ_THRESHOLD], 0x7FFFFFFF);
  expect("reset phase threshold never good", reset.reg[REG_PHASE_THRESHOLD], 0x7FFFFFFF);
  expect("reset false-lock high", reset.reg[REG_FALSE_HIGH], 0x7FFFFFFF);
  expect("reset false-lock low", reset.reg[REG_FALSE_LOW], 0x80000000u);
  expect("reset schedule", reset.reg[REG_FREQ_SCHEDULE], 0);
  expect("reset window", reset.reg[REG_LOCK_WINDOW], 64);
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

void check_lock_statistics() {
  expect("c_ref aligned", reference_coherence({625, 188}, 5000, 1500, 8), 52);
  expect("c_ref converging", reference_coherence({1172, 352}, 5000, 1500, 8), 97);
  expect("c_ref quadrature", reference_coherence({0, 1000}, 1000, 0, 8), -15);
  expect("c_ref opposite", reference_coherence({-4000, 0}, 4000, 0, 8), -244);
  expect("c_ref rounds half up", reference_coherence({1, 0}, 32768, 0, 8), 1);
  expect("c_ref negative half", reference_coherence({1, 0}, -32768, 0, 8), 0);
  expect("c_ref rounds before magnitude", reference_coherence({0, -1}, 32768, 0, 8), -1);
  expect("c_ref negative vq half", reference_coherence({0, 1}, 32768, 0, 8), 0);

  // saturation needs projections wider than the 19 bits of the datapath, so only the function sees it
  expect("c_ref saturates low", reference_coherence({-524288, -524288}, 1048576, -1048576, 8), -8388608);
  expect("c_ref saturates high", reference_coherence({524287, 524287}, 2097152, 2097152, 8), 8388607);

  expect("e_vq aligned", quadrature_correlation({625, 188}, 5000, 1500), 0);
  expect("e_vq quadrature", quadrature_correlation({0, 1000}, 1000, 0), -15);
  expect("e_vq positive", quadrature_correlation({1000, 0}, 0, 1000), 15);
  expect("e_vq rounds half up", quadrature_correlation({0, -1}, 32768, 0), 1);
  expect("e_vq negative half", quadrature_correlation({0, 1}, 32768, 0), 0);
  expect("e_vq saturates high", quadrature_correlation({524287, -524288}, 4194304, 4194304), 8388607);
  expect("e_vq saturates low", quadrature_correlation({-524288, 524287}, 4194304, 4194304), -8388608);

  expect("c_phase in phase", phase_coherence(5000, 1500, 8), 3500);
  expect("c_phase quadrature", phase_coherence(1500, -5000, 8), -3500);
  expect("c_phase negative ci", phase_coherence(-5000, 1500, 8), 3500);
  expect("c_phase both negative", phase_coherence(-1500, -5000, 8), -3500);
  expect("c_phase largest", phase_coherence(-1048576, 0, 8), 1048576);
  expect("c_phase smallest", phase_coherence(0, -1048576, 8), -1048576);
  expect("c_phase extremes", phase_coherence(1048575, -1048576, 8), -1);

  // weights other than one
  expect("c_ref weight 2.5", reference_coherence({0, 1000}, 1000, 0, 20), -37);
  expect("c_ref weight 0", reference_coherence({0, 1000}, 1000, 0, 0), 0);
  expect("c_ref weight 2.5 truncates", reference_coherence({0, -1}, 32768, 0, 20), -2);
  expect("c_phase weight 2.5", phase_coherence(5000, 1500, 20), 1250);
  expect("c_phase weight truncates", phase_coherence(1000, 3, 20), 993);
  expect("c_phase weight truncates negative cq", phase_coherence(1000, -3, 20), 993);
  expect("c_phase largest weight", phase_coherence(0, 1048576, 31), -4063232);
  expect("c_phase weight 0", phase_coherence(-7, 1048576, 0), 7);
  expect("c_phase saturates low", phase_coherence(0, 4194304, 31), -8388608);
  expect("c_phase saturates high", phase_coherence(-16777216, 0, 8), 8388607);

  // one tap of one half on constant input gives on-time outputs (5000, 1500) along angle 0
  const unsigned entries[4][3] = {{0, 0, 0}, {1, 1, 8}, {0, 1, 8}, {1, 0, 0}};
  for (bool coherent : {true, false}) {
    const std::string name = coherent ? "coherent" : "noncoherent";
    ChannelModel model(coherent, basic_config(), two_state_profile(0, entries));
    model.set_trace(true);
    feed_constant(model, 4 * 12 + 6, 20000, 6000);
    model.run();
    const auto &trace = model.trace();
    expect(name + " ontime i", trace[6].filters.ontime[0].i, 5000);
    expect(name + " ontime q", trace[6].filters.ontime[0].q, 1500);
    expect(name + " depth one angle", trace[7].depth_one_angle[0], 0);
    expect(name + " no c_ref before job 6", trace[5].errors.c_ref, 0);
    expect(name + " c_ref job 6 reads Q of zero", trace[6].errors.c_ref, 0);
    expect(name + " c_ref job 7", trace[7].errors.c_ref, 52);
    expect(name + " c_ref job 8", trace[8].errors.c_ref, 97);
    expect(name + " c_ref job 11", trace[11].errors.c_ref, 203);
    expect(name + " c_phase job 6", trace[6].errors.c_phase, coherent ? 3500 : 0);
    expect(name + " c_phase job 9", trace[9].errors.c_phase, coherent ? 3500 : 0);
    expect(name + " e_vq job 7", trace[7].errors.vq, 0);
  }
  ChannelModel rotated(true, basic_config(), two_state_profile(0, entries));
  rotated.set_trace(true);
  feed_constant(rotated, 4 * 12 + 6, 6000, 20000);
  rotated.run();
  expect("c_phase negative end to end", rotated.trace()[8].errors.c_phase, -3500);
  expect("c_ref rotated", rotated.trace()[8].errors.c_ref, 97);
}

// magnitude T of the earlier false-lock rule as the band (T, -T), all ones as the widest band
void set_false_magnitude(Config &config, uint32_t magnitude) {
  const bool never = magnitude == 0xFFFFFFFFu;
  config.reg[REG_FALSE_HIGH] = never ? 0x7FFFFFFFu : magnitude;
  config.reg[REG_FALSE_LOW] = never ? 0x80000000u : uint32_t(-int64_t(magnitude));
}

Config threshold_config(uint32_t freq, uint32_t timing, uint32_t phase, uint32_t false_lock) {
  Config config = basic_config();
  config.reg[REG_FREQ_THRESHOLD] = freq;
  config.reg[REG_TIMING_THRESHOLD] = timing;
  config.reg[REG_PHASE_THRESHOLD] = phase;
  set_false_magnitude(config, false_lock);
  return config;
}

void check_conditions() {
  const int64_t top = (int64_t(1) << 39) - 1;
  const int64_t bottom = -(int64_t(1) << 39);
  Config config = threshold_config(1000, 1000, 2000, 5000);
  auto conditions = [&](bool coherent, int64_t r, int64_t t, int64_t c, int64_t m) {
    return lock_conditions(coherent, WindowSums{r, t, c, m}, config);
  };
  expect("frequency at threshold", conditions(true, 1000, 0, 0, 0).frequency_good, 1);
  expect("frequency below threshold", conditions(true, 999, 0, 0, 0).frequency_good, 0);
  expect("frequency largest sum", conditions(true, top, 0, 0, 0).frequency_good, 1);
  expect("phase at threshold", conditions(true, 0, 0, 2000, 0).phase_good, 1);
  expect("phase below threshold", conditions(true, 0, 0, 1999, 0).phase_good, 0);
  expect("phase negative", conditions(true, 0, 0, -2000, 0).phase_good, 0);
  expect("phase ignored noncoherent", conditions(false, 0, 0, bottom, 0).phase_good, 1);
  expect("timing below threshold", conditions(true, 0, -999, 0, 0).timing_good, 1);
  expect("timing magnitude at threshold", conditions(true, 0, -1000, 0, 0).timing_good, 0);
  expect("timing positive at threshold", conditions(true, 0, 1000, 0, 0).timing_good, 0);
  expect("false lock negative sum", conditions(true, 0, 0, 0, -5000).false_lock, 1);
  expect("false lock below", conditions(true, 0, 0, 0, 4999).false_lock, 0);
  expect("false lock needs timing good", conditions(true, 0, 1000, 0, 5000).false_lock, 0);

  // signed thresholds against negative sums, and sums beyond 32 bits
  config = threshold_config(0, 0xFFFFFFFFu, 0, 0xFFFFFFFFu);
  expect("zero sum meets zero threshold", conditions(true, 0, 0, 0, 0).frequency_good, 1);
  expect("negative sum below zero threshold", conditions(true, -1, 0, 0, 0).frequency_good, 0);
  expect("negative phase below zero threshold", conditions(true, 0, 0, -1, 0).phase_good, 0);
  expect("lowest sum below zero threshold", conditions(true, bottom, 0, bottom, 0).frequency_good, 0);
  config = threshold_config(0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu);
  expect("minus one meets all ones", conditions(true, -1, 0, 0, 0).frequency_good, 1);
  expect("minus two below all ones", conditions(true, -2, 0, 0, 0).frequency_good, 0);
  expect("phase minus one meets all ones", conditions(true, 0, 0, -1, 0).phase_good, 1);
  expect("phase minus two below all ones", conditions(true, 0, 0, -2, 0).phase_good, 0);
  config = threshold_config(0x80000000u, 0xFFFFFFFFu, 0x80000000u, 0xFFFFFFFFu);
  expect("waived frequency at -2^31", conditions(true, -(int64_t(1) << 31), 0, 0, 0).frequency_good, 1);
  expect("waived frequency below -2^31", conditions(true, -(int64_t(1) << 31) - 1, 0, 0, 0).frequency_good, 0);
  expect("waived phase at -2^31", conditions(true, 0, 0, -(int64_t(1) << 31), 0).phase_good, 1);
  expect("waived phase at the lowest sum", conditions(true, 0, 0, bottom, 0).phase_good, 0);
  config = threshold_config(0x7FFFFFFFu, 0xFFFFFFFFu, 0x7FFFFFFFu, 0xFFFFFFFFu);
  expect("largest threshold met", conditions(true, 0x7FFFFFFFLL, 0, 0, 0).frequency_good, 1);
  expect("largest threshold missed", conditions(true, 0x7FFFFFFELL, 0, 0, 0).frequency_good, 0);
  expect("sum beyond 32 bits", conditions(true, top, 0, top, 0).phase_good, 1);

  // the timing threshold is unsigned, where a signed 32-bit compare would fail
  config = threshold_config(0, 0xFFFFFFFFu, 0, 0xFFFFFFFFu);
  expect("timing all ones", conditions(true, 0, 0xFFFFFFFELL, 0, 0).timing_good, 1);
  expect("timing at all ones", conditions(true, 0, -0xFFFFFFFFLL, 0, 0).timing_good, 0);
  expect("timing lowest sum", conditions(true, 0, bottom, 0, 0).timing_good, 0);
  config = threshold_config(0, 0, 0, 0);
  expect("timing never good at zero", conditions(true, 0, 0, 0, 0).timing_good, 0);
  expect("no false lock without timing", conditions(true, 0, 0, 0, 0).false_lock, 0);
}

void check_state_table() {
  struct Row {
    const char *name;
    unsigned state;
    bool frequency, timing, phase, false_lock;
    unsigned next;
    bool lock, loss, reseed;
  };
  const Row rows[] = {
      {"0 frequency good", 0, true, true, true, false, 3, false, false, false},
      {"0 false lock", 0, false, true, false, true, 3, false, false, false},
      {"3 false lock", 3, true, true, true, true, 3, false, false, true},
      {"3 frequency good", 3, true, false, false, false, 1, false, false, false},
      {"3 frequency bad", 3, false, true, true, false, 3, false, false, false},
      {"1 false lock before frequency", 1, false, true, true, true, 1, false, false, true},
      {"1 false lock", 1, true, true, true, true, 1, false, false, true},
      {"1 frequency bad", 1, false, true, true, false, 0, false, false, false},
      {"1 lock", 1, true, true, true, false, 2, true, false, false},
      {"1 timing bad", 1, true, false, true, false, 1, false, false, false},
      {"1 phase bad", 1, true, true, false, false, 3, false, false, false},
      {"1 timing and phase bad", 1, true, false, false, false, 3, false, false, false},
      {"2 false lock before frequency", 2, false, true, true, true, 1, false, true, true},
      {"2 false lock", 2, true, true, true, true, 1, false, true, true},
      {"2 frequency bad", 2, false, false, false, false, 0, false, true, false},
      {"2 timing bad", 2, true, false, true, false, 1, false, true, false},
      {"2 phase bad", 2, true, true, false, false, 1, false, true, false},
      {"2 holds", 2, true, true, true, false, 2, false, false, false},
  };
  for (const Row &row : rows) {
    LockConditions c;
    c.frequency_good = row.frequency;
    c.timing_good = row.timing;
    c.phase_good = row.phase;
    c.false_lock = row.false_lock;
    const Judgement j = judge(row.state, c);
    const std::string name = std::string("row ") + row.name;
    expect(name + " state", j.state, row.next);
    expect(name + " lock", j.lock, row.lock);
    expect(name + " loss", j.loss, row.loss);
    expect(name + " re-seed", j.reseed, row.reseed);
  }
}

void check_lock_monitor() {
  const unsigned entries[4][3] = {{0, 0, 0}, {1, 1, 8}, {0, 1, 8}, {1, 0, 0}};
  Config config = threshold_config(0, 0xFFFFFFFFu, 0, 0xFFFFFFFFu);
  config.reg[REG_LOCK_WINDOW] = 16;
  ChannelModel model(true, config, two_state_profile(0, entries));
  model.set_trace(true);
  feed_constant(model, 4 * 70, 20000, 6000);
  model.run();
  const auto &trace = model.trace();
  expect("state at job 24", trace[24].lock_state, 0);
  expect("first window judged at job 24", trace[24].judged, 1);
  expect("no judgement at job 23", trace[23].judged, 0);
  int64_t sum = 0;
  for (unsigned n = 9; n <= 24; ++n) sum += trace[n].errors.c_ref;
  expect("Sr over jobs 9 to 24", trace[24].window.reference, sum);
  expect("Sc over jobs 9 to 24", trace[24].window.phase, 16 * 3500);
  expect("refinement at job 25", trace[25].lock_state, 3);
  expect("refinement at job 40", trace[40].lock_state, 3);
  expect("acquisition at job 41", trace[41].lock_state, 1);
  expect("acquisition at job 56", trace[56].lock_state, 1);
  expect("tracking at job 57", trace[57].lock_state, 2);
  expect("lock events", model.locks(), 1);

  // Sc of 56,000 per window: a threshold just above it drops tracking back to state 1
  Config strict = config;
  strict.reg[REG_PHASE_THRESHOLD] = 16 * 3500 + 1;
  ChannelModel waiting(true, strict, two_state_profile(0, entries));
  waiting.set_trace(true);
  feed_constant(waiting, 4 * 100, 20000, 6000);
  waiting.run();
  expect("phase not good returns to state 3", waiting.trace()[57].lock_state, 3);
  expect("state 1 again at job 73", waiting.trace()[73].lock_state, 1);
  expect("no lock without phase", waiting.locks(), 0);
  ChannelModel ignoring(false, strict, two_state_profile(0, entries));
  ignoring.set_trace(true);
  feed_constant(ignoring, 4 * 70, 20000, 6000);
  ignoring.run();
  expect("noncoherent ignores phase", ignoring.trace()[57].lock_state, 2);
  expect("noncoherent c_phase sum", ignoring.trace()[56].window.phase, 0);

  // a commit of a stricter phase threshold in tracking gives a loss, and a frequency threshold
  // above the reference sum then sends state 1 back to state 0
  ChannelModel losing(true, config, two_state_profile(0, entries));
  losing.set_trace(true);
  feed_constant(losing, 4 * 160, 20000, 6000);
  while (losing.jobs() < 60) losing.step();
  losing.commit(strict);
  while (losing.jobs() < 90) losing.step();
  Config deaf = strict;
  deaf.reg[REG_FREQ_THRESHOLD] = 0x7FFFFFFFu;
  losing.commit(deaf);
  losing.run();
  const auto &lt = losing.trace();
  expect("tracking before the commit", lt[59].lock_state, 2);
  expect("hold-off after the commit", lt[68].judged, 0);
  expect("first window after the commit at job 84", lt[84].judged, 1);
  expect("tracking until job 84", lt[84].lock_state, 2);
  expect("loss to state 1 at job 85", lt[85].lock_state, 1);
  expect("one loss", losing.losses(), 1);
  expect("state 1 until job 114", lt[114].lock_state, 1);
  expect("state 0 at job 115", lt[115].lock_state, 0);
  expect("state 0 for one window", lt[130].lock_state, 0);
  expect("state 3 without frequency good", lt[131].lock_state, 3);
  expect("state 3 holds", lt[150].lock_state, 3);
  expect("judged in state 3 at job 146", lt[146].judged, 1);

  // false lock from the first window of state 3, every W + 9 jobs
  set_false_magnitude(config, 0);
  config.reg[REG_RESEED_JUMP] = 131072;
  ChannelModel reseeding(true, config, two_state_profile(0, entries));
  reseeding.set_trace(true);
  feed_constant(reseeding, 4 * 100, 20000, 6000);
  reseeding.run();
  const auto &rt = reseeding.trace();
  expect("no re-seed in state 0", rt[24].reseed, 0);
  expect("reseed at job 40", rt[40].reseed, 1);
  expect("reseed delta", rt[40].loop.delta, 131072);
  expect("jump applied by job 43", rt[43].position - rt[42].position, 4 * 65536 + 131072);
  expect("half symbol is no slip", rt[43].slip, 0);
  expect("no window in the hold-off", rt[49].judged, 0);
  expect("next reseed after hold-off of 9", rt[65].reseed, 1);
  expect("no reseed before", rt[64].reseed, 0);
  expect("one symbol of drift slips", rt[68].slip, 1);
  expect("tau back in the middle", rt[68].tau, 0);
  expect("third reseed", rt[90].reseed, 1);
  expect("slips", reseeding.slips(), 1);
  expect("false locks", reseeding.false_locks(), 3);
  expect("stays in state 3", rt[95].lock_state, 3);

  // probe freezes the monitor and counts its errors
  set_false_magnitude(config, 0xFFFFFFFFu);
  config.reg[REG_FREQ_THRESHOLD] = 0;
  config.reg[REG_PROBE] = 1 | (2 << 1) | (20 << 16);
  ChannelModel probing(true, config, two_state_profile(0, entries), true);
  probing.set_trace(true);
  std::mt19937 random(3);
  for (unsigned k = 0; k < 4 * 70; ++k) probing.push(int16_t(random() % 8000 - 4000), int16_t(random() % 8000 - 4000));
  probing.run();
  sum = 0;
  for (unsigned n = 6; n < 26; ++n) sum += probing.trace()[n].errors.fdd;
  expect("probe done", probing.probe_done(), 1);
  expect("probe sum", probing.probe_sum(), sum);
  expect_true("probe sum not trivial", sum != 0);
  expect("monitor frozen", probing.trace()[40].lock_state, 0);
  bool judged_while_probing = false;
  for (unsigned n = 0; n < 26; ++n) judged_while_probing |= probing.trace()[n].judged;
  expect("no window while probing", judged_while_probing, 0);
  expect("first window after the probe at job 50", probing.trace()[50].judged, 1);
}

void check_loops() {
  const unsigned entries[4][3] = {{0, 0, 0}, {1, 1, 8}, {0, 1, 8}, {1, 0, 0}};
  Config config = basic_config();
  config.reg[REG_GAIN_FREQ_ACQ] = 1;
  config.reg[REG_GAIN_TIMING_ACQ] = 1;
  config.reg[REG_LOCK_WINDOW] = 1000;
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
    ok &= trace[n].lock_state == 0;
    if (n >= 4) ok &= trace[n].position == trace[n - 1].position + 4 * 65536 + trace[n - 3].loop.delta;
  }
  expect_true("loop outputs and positions", ok);

  // refinement runs the frequency loop at its tracking gain and holds it from state 1, and the
  // phase loop runs from state 3 at its acquisition gains
  config.reg[REG_GAIN_FREQ_TRK] = 2;
  config.reg[REG_GAIN_TIMING_TRK] = 5;
  config.reg[REG_GAIN_PHASE_ACQ] = 3;
  config.reg[REG_GAIN_PHASE_TRK] = 7;
  config.reg[REG_LOCK_WINDOW] = 16;
  config.reg[REG_FREQ_THRESHOLD] = 0;
  config.reg[REG_TIMING_THRESHOLD] = 0xFFFFFFFFu;
  config.reg[REG_PHASE_THRESHOLD] = 0;
  config.reg[REG_GAIN_PHINT_ACQ] = 11 | (1 << 16);
  config.reg[REG_GAIN_PHINT_TRK] = 13 | (2 << 16);
  for (bool second_order : {false, true}) {
    Config loop_config = config;
    if (second_order) loop_config.reg[REG_CTRL] |= 1u << 20;
    const std::string name = second_order ? "second order" : "first order";
    ChannelModel refining(true, loop_config, two_state_profile(0, entries));
    refining.set_trace(true);
    for (unsigned k = 0; k < 640; ++k) refining.push(int16_t(random() % 4000 + 8000), int16_t(random() % 4000 - 2000));
    while (refining.jobs() < 70) refining.step();
    Config deaf = loop_config;
    deaf.reg[REG_FREQ_THRESHOLD] = 0x7FFFFFFFu;
    refining.commit(deaf);
    refining.run();
    const auto &rt = refining.trace();
    ok = true;
    nu = 0;
    uint32_t theta = 0;
    int64_t integrator = 0;
    bool saw_state[4] = {false, false, false, false};
    for (unsigned n = 6; n < rt.size(); ++n) {
      const unsigned lock = rt[n].lock_state;
      const int64_t ped = rt[n].errors.ped;
      saw_state[lock] = true;
      if (lock == 0) integrator = 0;
      if (lock == 0) nu += uint32_t(rt[n].errors.fdd);
      if (lock == 3) nu += uint32_t(2 * rt[n].errors.fdd);
      if (lock != 0) {
        const int64_t proportional = lock == 2 ? 7 * ped : 3 * ped;
        if (lock != 2 || second_order) integrator += lock == 2 ? rnd(13 * ped, 2) : rnd(11 * ped, 1);
        theta += uint32_t(proportional + integrator);
      }
      ok &= rt[n].loop.nu == nu;
      ok &= rt[n].loop.theta == theta;
      ok &= rt[n].loop.delta == clamp((lock == 2 ? 5 : 1) * rt[n].errors.ted, -65536, 65536);
    }
    expect_true(name + " loops by lock state", ok);
    expect_true(name + " walk reached every state", saw_state[0] && saw_state[1] && saw_state[2] && saw_state[3]);
    expect(name + " refinement reached", rt[30].lock_state, 3);
    expect(name + " acquisition reached", rt[45].lock_state, 1);
    expect_true(name + " phase moved in state 3", rt[40].loop.theta != rt[24].loop.theta);
    expect_true(name + " integrator not trivial", integrator != 0);
    expect(name + " fall back to state 0 at job 95", rt[95].lock_state, 0);
    expect(name + " state 0 holds the phase", rt[110].loop.theta, rt[94].loop.theta);
    expect(name + " state 3 again at job 111", rt[111].lock_state, 3);
    const int64_t ped = rt[111].errors.ped;
    expect(name + " integrator restarts from zero", uint32_t(rt[111].loop.theta - rt[110].loop.theta),
           uint32_t(3 * ped + rnd(11 * ped, 1)));
  }
}

// the noncoherent frequency loop runs on e_fdd in states 0 and 3 and on e_vq in states 1 and 2
void check_noncoherent_frequency() {
  const unsigned entries[4][3] = {{0, 0, 0}, {1, 1, 8}, {0, 1, 8}, {1, 0, 0}};
  Config config = threshold_config(0, 0xFFFFFFFFu, 0x80000000u, 0xFFFFFFFFu);
  config.reg[REG_LOCK_WINDOW] = 16;
  config.reg[REG_GAIN_FREQ_ACQ] = 1;
  config.reg[REG_GAIN_FREQ_TRK] = 2;
  for (bool coherent : {false, true}) {
    const std::string name = coherent ? "coherent" : "noncoherent";
    ChannelModel model(coherent, config, two_state_profile(0, entries));
    model.set_trace(true);
    std::mt19937 random(9);
    for (unsigned k = 0; k < 4 * 100; ++k) model.push(int16_t(random() % 4000 + 8000), int16_t(random() % 8000 - 4000));
    model.run();
    const auto &trace = model.trace();
    bool ok = true;
    bool saw_state[4] = {false, false, false, false};
    int vq_nonzero = 0;
    uint32_t nu = 0;
    for (unsigned n = 6; n < trace.size(); ++n) {
      const unsigned lock = trace[n].lock_state;
      saw_state[lock] = true;
      if (lock == 0) nu += uint32_t(trace[n].errors.fdd);
      if (lock == 3) nu += uint32_t(2 * trace[n].errors.fdd);
      if ((lock == 1 || lock == 2) && !coherent) nu += uint32_t(2 * trace[n].errors.vq);
      vq_nonzero += (lock == 1 || lock == 2) && trace[n].errors.vq != 0;
      ok &= trace[n].loop.nu == nu;
    }
    expect_true(name + " frequency error by lock state", ok);
    expect_true(name + " walk reached state 2", saw_state[1] && saw_state[2] && saw_state[3]);
    expect_true(name + " e_vq not trivial", vq_nonzero > 10);
  }
}

void check_probe_freeze() {
  const unsigned entries[4][3] = {{0, 0, 0}, {1, 1, 8}, {0, 1, 8}, {1, 0, 0}};
  Config config = threshold_config(0, 0xFFFFFFFFu, 0, 0xFFFFFFFFu);
  config.reg[REG_LOCK_WINDOW] = 16;
  config.reg[REG_CTRL] |= 1u << 20;
  config.reg[REG_GAIN_FREQ_ACQ] = 1;
  config.reg[REG_GAIN_FREQ_TRK] = 1;
  config.reg[REG_GAIN_PHASE_ACQ] = 3;
  config.reg[REG_GAIN_PHINT_ACQ] = 1;
  config.reg[REG_GAIN_TIMING_ACQ] = 1;
  config.reg[REG_GAIN_TIMING_TRK] = 1;
  ChannelModel model(true, config, two_state_profile(0, entries));
  model.set_trace(true);
  std::mt19937 random(5);
  for (unsigned k = 0; k < 4 * 160; ++k) model.push(int16_t(random() % 4000 + 8000), int16_t(random() % 4000 - 2000));
  while (model.jobs() < 30) model.step();

  // an FDD probe in state 3 holds the frequency and the phase
  Config probe = config;
  probe.reg[REG_PROBE] = 1 | (2 << 1) | (20 << 16);
  model.commit(probe);
  while (model.jobs() < 80) model.step();

  // a commit without the enable lets a running probe finish its own length
  probe.reg[REG_PROBE] = 1 | (0 << 1) | (30 << 16);
  model.commit(probe);
  while (model.jobs() < 90) model.step();
  Config plain = config;
  plain.reg[REG_PROBE] = 0;
  model.commit(plain);
  while (model.jobs() < 100) model.step();
  expect("probe runs on after a plain commit", model.probe_running(), 1);
  model.run();
  const auto &trace = model.trace();
  expect("state 3 during the FDD probe", trace[30].lock_state, 3);
  bool held = true;
  for (unsigned n = 30; n < 50; ++n) held &= trace[n].loop.nu == trace[29].loop.nu && trace[n].loop.theta == trace[29].loop.theta;
  expect_true("FDD probe holds frequency and phase", held);
  expect_true("phase moves after the probe", trace[55].loop.theta != trace[49].loop.theta);
  int64_t sum = 0;
  for (unsigned n = 80; n < 110; ++n) sum += trace[n].errors.ted;
  expect("probe done at its own length", model.probe_done(), 1);
  expect("latched probe sum", model.probe_sum(), sum);
  bool frozen = true;
  for (unsigned n = 80; n < 110; ++n) frozen &= trace[n].loop.delta == 0;
  expect_true("timing frozen for the latched length", frozen);
  expect_true("timing moves after the probe", trace[110].loop.delta != 0 || trace[111].loop.delta != 0);
}

void check_new_fields() {
  Config config;
  config.write(0x30, 0xFFFFFFFFu);
  expect("lock window mask", config.reg[REG_LOCK_WINDOW], 0x03FFFFFF);
  expect("reseed windows field", config.reseed_windows(), 3);
  expect("window beside the field", config.lock_window(), 0xFFFF);
  config.write(0x30, 64);
  expect("reseed windows zero", config.reseed_windows(), 0);
  expect("zero read as one", config.reseed_run_length(), 1);
  config.write(0x40, 0x80000001u);
  config.write(0x4C, 0x7FFFFFFEu);
  expect("false high signed", config.false_high(), -0x7FFFFFFF);
  expect("false low signed", config.false_low(), 0x7FFFFFFE);
  config.write(0x50, 0xFFFFFFFFu);
  expect("schedule mask", config.reg[REG_FREQ_SCHEDULE], 0xFFFF0337u);
  config.write(0x50, 0xABCD0000u | (3u << 8) | (2u << 4) | 5u);
  expect("steps", config.freq_steps(), 5);
  expect("step shift", config.freq_step_shift(), 2);
  expect("length shift", config.freq_length_shift(), 3);
  expect("step length", config.freq_step_length(), 0xABCD);
  expect("false low at 0x4c", REG_FALSE_LOW * 4, 0x4C);
  expect("schedule at 0x50", REG_FREQ_SCHEDULE * 4, 0x50);
  Config changed = basic_config();
  changed.reg[REG_FREQ_SCHEDULE] = 0x00100001u;
  changed.reg[REG_FALSE_LOW] = 5;
  changed.reg[REG_LOCK_WINDOW] |= 2u << 16;
  expect("new fields keep the context", changed.starts_context(basic_config()), 0);

  // step lengths
  config.reg[REG_FREQ_SCHEDULE] = (5u << 16) | 7u;
  expect("length shift 0, step 0", config.freq_step_jobs(0), 5);
  expect("length shift 0, step 6", config.freq_step_jobs(6), 5);
  config.reg[REG_FREQ_SCHEDULE] = (5u << 16) | (2u << 8) | 7u;
  expect("length shift 2, step 1", config.freq_step_jobs(1), 20);
  expect("length shift 2, step 3", config.freq_step_jobs(3), 320);
  config.reg[REG_FREQ_SCHEDULE] = (0xFFFFu << 16) | (3u << 8) | 7u;
  expect("longest step", config.freq_step_jobs(6), 0xFFFFLL << 18);
  config.reg[REG_FREQ_SCHEDULE] = (2u << 8) | 7u;
  expect("zero step length read as one", config.freq_step_jobs(4), 256);
  config.reg[REG_FREQ_SCHEDULE] = (0xFFFFu << 16) | (3u << 8) | 7u;
  expect("step count range", config.freq_step_jobs(7), 0xFFFFLL << 21);

  // scheduled shift
  expect("step 0 keeps the gain", scheduled_gain(0x0005ABCDu, 0, 3), 0x0005ABCDu);
  expect("step 2 of shift 3", scheduled_gain(0x0005ABCDu, 2, 3), 0x000BABCDu);
  expect("shift sum at 31", scheduled_gain(0x001C0007u, 1, 3), 0x001F0007u);
  expect("shift sum above 31", scheduled_gain(0x001E0007u, 6, 3), 0x001F0007u);
  expect("step shift 0", scheduled_gain(0x00030007u, 6, 0), 0x00030007u);
}

// band edges, waiver values, sums beyond 32 bits and crossed bands
void check_false_band() {
  const int64_t top = (int64_t(1) << 39) - 1;
  const int64_t bottom = -(int64_t(1) << 39);
  const int64_t half = int64_t(1) << 31;
  Config config = threshold_config(0, 0xFFFFFFFFu, 0, 0xFFFFFFFFu);
  const auto band = [&](uint32_t high, uint32_t low) {
    config.reg[REG_FALSE_HIGH] = high;
    config.reg[REG_FALSE_LOW] = low;
  };
  const auto false_lock = [&](int64_t sum) {
    return lock_conditions(true, WindowSums{0, 0, 0, sum}, config).false_lock;
  };

  band(5000, uint32_t(-3000));
  expect("band at high", false_lock(5000), 1);
  expect("band below high", false_lock(4999), 0);
  expect("band at low", false_lock(-3000), 1);
  expect("band above low", false_lock(-2999), 0);
  expect("band zero", false_lock(0), 0);
  expect("band largest sum", false_lock(top), 1);
  expect("band lowest sum", false_lock(bottom), 1);

  band(0x7FFFFFFFu, 0x80000000u);
  expect("widest band below high", false_lock(half - 2), 0);
  expect("widest band at high", false_lock(half - 1), 1);
  expect("widest band above low", false_lock(-half + 1), 0);
  expect("widest band at low", false_lock(-half), 1);
  expect("widest band 2^32", false_lock(half * 2), 1);
  expect("widest band below -2^31", false_lock(-half - 1), 1);
  expect("widest band lowest sum", false_lock(bottom), 1);

  band(uint32_t(-10), uint32_t(-100));
  expect("negative high at edge", false_lock(-10), 1);
  expect("negative high below", false_lock(-11), 0);
  expect("negative low at edge", false_lock(-100), 1);
  expect("negative low above", false_lock(-99), 0);
  expect("negative low far below", false_lock(-half * 4), 1);

  band(0x7FFFFFFFu, uint32_t(-5));
  expect("low sign-extended, sum -2^31 - 1", false_lock(-half - 1), 1);
  expect("low sign-extended, sum -2^35", false_lock(-half * 16), 1);
  expect("low sign-extended, sum -4", false_lock(-4), 0);

  band(uint32_t(-100), 100);
  expect("crossed band zero", false_lock(0), 1);
  expect("crossed band high sum", false_lock(top), 1);
  expect("crossed band low sum", false_lock(bottom), 1);
  band(7, 7);
  expect("equal band at value", false_lock(7), 1);
  expect("equal band above", false_lock(8), 1);
  expect("equal band below", false_lock(6), 1);

  band(0, 0);
  config.reg[REG_TIMING_THRESHOLD] = 1000;
  expect("band needs timing good", lock_conditions(true, WindowSums{0, 1000, 0, 5}, config).false_lock, 0);
  expect("band with timing good", lock_conditions(true, WindowSums{0, 999, 0, 5}, config).false_lock, 1);
  config.reg[REG_TIMING_THRESHOLD] = 0xFFFFFFFFu;

  // earlier magnitude rule against the band (T, -T)
  const uint32_t magnitudes[] = {0, 1, 2, 1000, 150000, 0x3FFFFFFFu, 0x7FFFFFFEu, 0x7FFFFFFFu};
  std::mt19937_64 random(17);
  bool same = true;
  for (uint32_t magnitude : magnitudes) {
    std::vector<int64_t> sums = {0, 1, -1, half - 1, -half, half, -half - 1, 2 * half, top, bottom};
    for (int64_t offset : {-1, 0, 1}) {
      sums.push_back(int64_t(magnitude) + offset);
      sums.push_back(-int64_t(magnitude) + offset);
    }
    for (unsigned k = 0; k < 200; ++k) sums.push_back(wrap(int64_t(random()), 40) >> (k % 40));
    set_false_magnitude(config, magnitude);
    for (int64_t sum : sums) same &= false_lock(sum) == (std::abs(sum) >= int64_t(magnitude));
  }
  expect_true("magnitude rule equals the band", same);
}

// run r against reseed_windows, and the order of the state 2 rows
void check_reseed_run() {
  LockConditions clean;
  clean.frequency_good = clean.timing_good = clean.phase_good = true;
  LockConditions falsely = clean;
  falsely.false_lock = true;
  for (unsigned windows : {0u, 1u}) {
    const Judgement j = judge(2, falsely, true, 0, windows);
    const std::string name = "R field " + std::to_string(windows);
    expect(name + " re-seeds", j.reseed, 1);
    expect(name + " loss", j.loss, 1);
    expect(name + " state 1", j.state, 1);
    expect(name + " run cleared", j.run, 0);
  }
  Judgement j = judge(2, falsely, true, 0, 2);
  expect("R 2 first window holds", j.state, 2);
  expect("R 2 first window no re-seed", j.reseed, 0);
  expect("R 2 first window no loss", j.loss, 0);
  expect("R 2 first window run", j.run, 1);
  j = judge(2, falsely, true, 1, 2);
  expect("R 2 second window re-seeds", j.reseed, 1);
  expect("R 2 second window state 1", j.state, 1);
  expect("R 2 second window run cleared", j.run, 0);
  j = judge(2, falsely, true, 1, 3);
  expect("R 3 second window holds", j.state, 2);
  expect("R 3 second window run", j.run, 2);
  j = judge(2, falsely, true, 2, 3);
  expect("R 3 third window re-seeds", j.reseed, 1);
  expect("R 3 third window run cleared", j.run, 0);
  j = judge(2, clean, true, 2, 3);
  expect("clean window holds", j.state, 2);
  expect("clean window counts the run down", j.run, 1);
  expect("clean window at run 0", judge(2, clean, true, 0, 3).run, 0);

  // a false-lock window that is also not frequency good
  LockConditions deaf = falsely;
  deaf.frequency_good = false;
  j = judge(2, deaf, true, 0, 2);
  expect("short run, not frequency good, state 0", j.state, 0);
  expect("short run, not frequency good, loss", j.loss, 1);
  expect("short run, not frequency good, no re-seed", j.reseed, 0);
  expect("short run, not frequency good, run", j.run, 0);
  j = judge(2, deaf, true, 1, 2);
  expect("full run wins over frequency", j.state, 1);
  expect("full run re-seeds", j.reseed, 1);
  LockConditions unphased = falsely;
  unphased.phase_good = false;
  j = judge(2, unphased, true, 0, 3);
  expect("short run, not phase good, state 1", j.state, 1);
  expect("short run, not phase good, loss", j.loss, 1);
  expect("short run, not phase good, run", j.run, 0);

  // states 3 and 1 re-seed on every false-lock window
  j = judge(3, falsely, true, 0, 3);
  expect("state 3 ignores R", j.reseed, 1);
  expect("state 3 run", j.run, 0);
  j = judge(1, falsely, true, 0, 3);
  expect("state 1 ignores R", j.reseed, 1);
  expect("state 1 keeps state", j.state, 1);

  // state 0 rows
  expect("state 0 before the schedule completes", judge(0, clean, false).state, 0);
  expect("state 0 with the schedule complete", judge(0, clean, true).state, 3);
  expect("state 0 never re-seeds", judge(0, falsely, true).reseed, 0);
  expect("state 0 run", judge(0, falsely, false, 1, 2).run, 0);

  // constant input reaches tracking at job 57 with Sm = 0, so the band (0, 0) makes every
  // later window a false lock
  const unsigned entries[4][3] = {{0, 0, 0}, {1, 1, 8}, {0, 1, 8}, {1, 0, 0}};
  const Profile profile = two_state_profile(0, entries);
  Config config = threshold_config(0, 0xFFFFFFFFu, 0, 0xFFFFFFFFu);
  config.reg[REG_LOCK_WINDOW] = 16;
  for (unsigned windows : {0u, 1u, 2u, 3u}) {
    Config locked = config;
    locked.reg[REG_LOCK_WINDOW] |= windows << 16;
    Config falsely_locked = locked;
    set_false_magnitude(falsely_locked, 0);
    ChannelModel model(true, locked, profile);
    model.set_trace(true);
    feed_constant(model, 4 * 170, 20000, 6000);
    while (model.jobs() < 60) model.step();
    model.commit(falsely_locked);
    model.run();
    const auto &trace = model.trace();
    const unsigned run_length = windows ? windows : 1;
    const unsigned reseed_job = 84 + 16 * (run_length - 1);
    const std::string name = "R " + std::to_string(windows);
    expect(name + " tracking at job 60", trace[60].lock_state, 2);
    for (unsigned w = 0; w + 1 < run_length; ++w) {
      const unsigned end = 84 + 16 * w;
      expect(name + " no re-seed at job " + std::to_string(end), trace[end].reseed, 0);
      expect(name + " run after job " + std::to_string(end), trace[end + 1].false_run, w + 1);
      expect(name + " tracking after job " + std::to_string(end), trace[end + 1].lock_state, 2);
    }
    expect(name + " re-seed at job " + std::to_string(reseed_job), trace[reseed_job].reseed, 1);
    expect(name + " state 1 after the re-seed", trace[reseed_job + 1].lock_state, 1);
    expect(name + " run cleared by the re-seed", trace[reseed_job + 1].false_run, 0);
    expect(name + " one loss", model.losses(), 1);
  }

  // a commit clears the run
  Config locked = config;
  locked.reg[REG_LOCK_WINDOW] |= 3u << 16;
  Config falsely_locked = locked;
  set_false_magnitude(falsely_locked, 0);
  ChannelModel model(true, locked, profile);
  model.set_trace(true);
  feed_constant(model, 4 * 170, 20000, 6000);
  while (model.jobs() < 60) model.step();
  model.commit(falsely_locked);
  while (model.jobs() < 90) model.step();
  model.commit(falsely_locked);
  model.run();
  const auto &trace = model.trace();
  expect("run 1 before the commit", trace[89].false_run, 1);
  expect("commit clears the run", trace[90].false_run, 0);
  expect("no re-seed at job 130", trace[130].reseed, 0);
  expect("run 2 after job 130", trace[131].false_run, 2);
  expect("re-seed three windows after the commit", trace[146].reseed, 1);
}

// a window in tracking without false lock counts the run down by one
void check_run_down() {
  const unsigned entries[4][3] = {{0, 0, 0}, {1, 1, 8}, {0, 1, 8}, {1, 0, 0}};
  Config config = threshold_config(0, 0xFFFFFFFFu, 0, 0xFFFFFFFFu);
  config.reg[REG_LOCK_WINDOW] = 16 | (3u << 16);
  config.reg[REG_FALSE_HIGH] = 5000;
  ChannelModel model(true, config, two_state_profile(0, entries));
  model.set_trace(true);

  // alternating input gives Sm near 12,000 a window, constant input gives 0
  for (unsigned k = 0; k < 4 * 330; ++k) {
    const bool alternate = (k >= 480 && k < 608) || (k >= 672 && k < 800) || k >= 864;
    model.push(alternate && k % 8 >= 4 ? -20000 : 20000, 6000);
  }
  model.run();

  // expected run and state from the window sums
  unsigned state = 2, run = 0, reseeds = 0;
  std::string pattern;
  bool ok = true;
  for (const JobTrace &job : model.trace()) {
    if (job.job <= 56 || !job.judged || state != 2) continue;
    ok &= job.lock_state == 2 && job.false_run == run;
    const bool false_lock = job.window.monitor >= 5000;
    pattern += false_lock ? 'F' : '.';
    ok &= job.conditions.false_lock == false_lock;
    if (false_lock && run + 1 >= 3) {
      ok &= job.reseed;
      state = 1;
      run = 0;
      ++reseeds;
    } else {
      ok &= !job.reseed;
      run = false_lock ? run + 1 : (run ? run - 1 : 0);
    }
  }
  expect_true("run and re-seed follow the window sums", ok);
  const size_t end = pattern.size();
  expect_true("re-seed after two, one clean and two: " + pattern, end >= 5 && pattern.substr(end - 5) == "FF.FF");
  expect("one re-seed in tracking", reseeds, 1);
}

// expected state 0 frequency update of job n from its own schedule step
uint32_t scheduled_update(int64_t error, uint32_t gain, unsigned step, unsigned step_shift) {
  const int64_t mantissa = gain & 0xFFFF;
  int64_t shift = ((gain >> 16) & 31) + int64_t(step) * step_shift;
  if (shift > 31) shift = 31;
  const int64_t product = error * mantissa;
  const int64_t rounded = shift ? (product + (int64_t(1) << (shift - 1))) >> shift : product;
  return uint32_t(sat(rounded, 32));
}

// jobs whose schedule step differs from the job before
std::vector<unsigned> step_starts(const std::vector<JobTrace> &trace) {
  std::vector<unsigned> starts;
  for (unsigned n = 1; n < trace.size(); ++n)
    if (trace[n].schedule_step != trace[n - 1].schedule_step) starts.push_back(n);
  return starts;
}

std::string list(const std::vector<unsigned> &values) {
  std::string text;
  for (unsigned v : values) text += (text.empty() ? "" : " ") + std::to_string(v);
  return text;
}

void check_schedule() {
  const unsigned entries[4][3] = {{0, 0, 0}, {1, 1, 8}, {0, 1, 8}, {1, 0, 0}};
  const Profile profile = two_state_profile(0, entries);
  const auto run_schedule = [&](Config config, unsigned jobs) {
    ChannelModel model(true, config, profile);
    model.set_trace(true);
    std::mt19937 random(21);
    for (unsigned k = 0; k < 4 * jobs + 40; ++k)
      model.push(int16_t(random() % 4000 + 8000), int16_t(random() % 8000 - 4000));
    while (model.jobs() < jobs) model.step();
    return model;
  };
  Config config = threshold_config(0, 0xFFFFFFFFu, 0, 0xFFFFFFFFu);
  config.reg[REG_LOCK_WINDOW] = 1000;

  // step lengths, counted from job 9 after the hold-off
  config.reg[REG_FREQ_SCHEDULE] = (5u << 16) | 3u;
  ChannelModel model = run_schedule(config, 200);
  expect("length shift 0 steps", list(step_starts(model.trace())) == "14 19 24", 1);
  expect("last step count stops at its length", model.step_count(), 5);
  expect("schedule complete", model.schedule_complete(), 1);
  expect("last step counted up to job 28", model.trace()[28].step_count, 4);
  expect("last step complete from job 29", model.trace()[29].step_count, 5);
  config.reg[REG_FREQ_SCHEDULE] = (5u << 16) | (2u << 8) | 3u;
  model = run_schedule(config, 200);
  expect("length shift 2 steps", list(step_starts(model.trace())) == "14 34 114", 1);
  expect("step stays at steps", model.schedule_step(), 3);
  expect("last step of 320 still counting", model.step_count(), 86);
  expect("schedule not complete", model.schedule_complete(), 0);
  config.reg[REG_FREQ_SCHEDULE] = (2u << 8) | 3u;
  model = run_schedule(config, 200);
  expect("zero step length read as one", list(step_starts(model.trace())) == "10 14 30", 1);
  config.reg[REG_FREQ_SCHEDULE] = (1u << 16) | 3u;
  model = run_schedule(config, 200);
  expect("step length 1 steps", list(step_starts(model.trace())) == "10 11 12", 1);
  config.reg[REG_FREQ_SCHEDULE] = 3u;
  model = run_schedule(config, 200);
  expect("step length 0 steps", list(step_starts(model.trace())) == "10 11 12", 1);
  config.reg[REG_FREQ_SCHEDULE] = (5u << 16);
  model = run_schedule(config, 200);
  expect("no steps", step_starts(model.trace()).empty(), 1);
  expect("single step count", model.step_count(), 5);
  config.reg[REG_FREQ_SCHEDULE] = 0;
  model = run_schedule(config, 200);
  expect("reset schedule complete after job 9", model.trace()[10].step_count, 1);
  expect("reset schedule count stops", model.step_count(), 1);

  // state 0 frequency gain at each step, with shift sums below and above 31
  for (uint32_t gain : {40000u | (2u << 16), 0xFFFFu | (27u << 16)}) {
    Config scheduled = config;
    scheduled.reg[REG_GAIN_FREQ_ACQ] = gain;
    scheduled.reg[REG_FREQ_SCHEDULE] = (10u << 16) | (1u << 8) | (3u << 4) | 3u;
    model = run_schedule(scheduled, 150);
    const auto &trace = model.trace();
    bool ok = true;
    uint32_t nu = 0;
    for (unsigned n = 0; n < trace.size(); ++n) {
      if (n >= 6) nu += scheduled_update(trace[n].errors.fdd, gain, trace[n].schedule_step, 3);
      ok &= trace[n].lock_state == 0 && trace[n].loop.nu == nu;
    }
    const std::string name = "gain shift " + std::to_string(gain >> 16);
    expect_true(name + " state 0 frequency updates", ok);
    expect(name + " steps", list(step_starts(trace)) == "19 39 79", 1);
  }

  // state 0 ends at the first window end with the last step run in full
  config.reg[REG_LOCK_WINDOW] = 16;
  config.reg[REG_FREQ_SCHEDULE] = (20u << 16) | 2u;
  model = run_schedule(config, 100);
  expect("two steps, last step from job 49", list(step_starts(model.trace())) == "29 49", 1);
  expect("two steps, state 0 at job 72", model.trace()[72].lock_state, 0);
  expect("two steps, state 3 at job 73", model.trace()[73].lock_state, 3);
  config.reg[REG_FREQ_SCHEDULE] = (16u << 16) | 1u;
  model = run_schedule(config, 100);
  expect("schedule complete with the window, state 0 at job 40", model.trace()[40].lock_state, 0);
  expect("schedule complete with the window, state 3 at job 41", model.trace()[41].lock_state, 3);
  config.reg[REG_FREQ_SCHEDULE] = (17u << 16) | 1u;
  config.reg[REG_GAIN_FREQ_ACQ] = 1;
  model = run_schedule(config, 100);
  expect("schedule complete after the window, state 0 at job 56", model.trace()[56].lock_state, 0);
  expect("schedule complete after the window, state 3 at job 57", model.trace()[57].lock_state, 3);
  expect("step kept in state 3", model.trace()[60].schedule_step, 1);
  expect("step count kept in state 3", model.trace()[60].step_count, 17);
  expect_true("state 0 moves the frequency", model.trace()[56].loop.nu != model.trace()[9].loop.nu);
  expect("state 3 refines at the tracking gain of zero", model.trace()[72].loop.nu, model.trace()[56].loop.nu);
}

// commits keep the step count and limit k, losses restart the schedule, the probe holds it
void check_schedule_events() {
  const unsigned entries[4][3] = {{0, 0, 0}, {1, 1, 8}, {0, 1, 8}, {1, 0, 0}};
  const Profile profile = two_state_profile(0, entries);
  Config config = threshold_config(0, 0xFFFFFFFFu, 0, 0xFFFFFFFFu);
  config.reg[REG_LOCK_WINDOW] = 24;
  config.reg[REG_FREQ_SCHEDULE] = (10u << 16) | 5u;

  // six jobs of step 3 are counted before the commit at job 45
  for (unsigned steps : {5u, 2u}) {
    ChannelModel model(true, config, profile);
    model.set_trace(true);
    feed_constant(model, 4 * 120, 20000, 6000);
    while (model.jobs() < 45) model.step();
    Config changed = config;
    changed.reg[REG_FREQ_SCHEDULE] = (10u << 16) | steps;
    model.commit(changed);
    model.run();
    const auto &trace = model.trace();
    const std::string name = "commit with steps " + std::to_string(steps);
    expect(name + ", step 3 before", trace[44].schedule_step, 3);
    expect(name + ", step count kept", trace[45].step_count, 6);
    expect(name + ", state 0 at job 77", trace[77].lock_state, 0);
    expect(name + ", state 3 at job 78", trace[78].lock_state, 3);
    if (steps == 5) {
      expect(name + ", step kept", trace[45].schedule_step, 3);
      expect(name + ", step ends after four more jobs", list(step_starts(trace)) == "19 29 39 58 68", 1);
    } else {
      expect(name + ", step limited", trace[45].schedule_step, 2);
      expect(name + ", no step after the commit", list(step_starts(trace)) == "19 29 39 45", 1);
      expect(name + ", last step complete at job 57", trace[58].step_count, 10);
    }
  }

  // a loss from tracking back to state 0 runs the schedule again
  config.reg[REG_LOCK_WINDOW] = 16;
  config.reg[REG_FREQ_SCHEDULE] = (20u << 16) | 1u;
  ChannelModel losing(true, config, profile);
  losing.set_trace(true);
  feed_constant(losing, 4 * 220, 20000, 6000);
  while (losing.jobs() < 100) losing.step();
  Config deaf = config;
  deaf.reg[REG_FREQ_THRESHOLD] = 0x7FFFFFFFu;
  losing.commit(deaf);
  while (losing.jobs() < 130) losing.step();
  losing.commit(config);
  losing.run();
  const auto &lt = losing.trace();
  expect("schedule step 1 at job 29", lt[29].schedule_step, 1);
  expect("schedule state 3 at job 57", lt[57].lock_state, 3);
  expect("schedule state 1 at job 73", lt[73].lock_state, 1);
  expect("schedule tracking at job 89", lt[89].lock_state, 2);
  expect("step kept in tracking", lt[124].schedule_step, 1);
  expect("tracking until job 124", lt[124].lock_state, 2);
  expect("schedule loss to state 0 at job 125", lt[125].lock_state, 0);
  expect("loss clears the step", lt[125].schedule_step, 0);
  expect("loss clears the step count", lt[125].step_count, 0);
  expect("commit in state 0 keeps the count", lt[139].step_count, 5);
  expect("schedule step 1 again at job 154", lt[154].schedule_step, 1);
  expect("state 0 again until job 186", lt[186].lock_state, 0);
  expect("state 3 again at job 187", lt[187].lock_state, 3);

  // a probe from the first job holds the schedule and the hold-off
  config.reg[REG_LOCK_WINDOW] = 100;
  config.reg[REG_FREQ_SCHEDULE] = (10u << 16) | 2u;
  config.reg[REG_PROBE] = 1 | (20u << 16);
  ChannelModel probing(true, config, profile, true);
  probing.set_trace(true);
  feed_constant(probing, 4 * 80, 20000, 6000);
  probing.run();
  expect("probe holds the schedule", list(step_starts(probing.trace())) == "45 55", 1);
  expect("context starts at step 0", ChannelModel(true, config, profile).schedule_step(), 0);
  expect("context starts with no run", ChannelModel(true, config, profile).false_run(), 0);
}

// refinement run q against refine_windows, in the table and in a channel
void check_refine_run() {
  LockConditions stuck;
  stuck.timing_good = stuck.phase_good = true;
  LockConditions good = stuck;
  good.frequency_good = true;
  LockConditions falsely = stuck;
  falsely.false_lock = true;
  LockConditions unphased = good;
  unphased.phase_good = false;
  LockConditions untimed = good;
  untimed.timing_good = false;

  // a field of 0 leaves every row as it was
  bool same = true;
  for (unsigned state = 0; state < 4; ++state)
    for (unsigned bits = 0; bits < 16; ++bits) {
      LockConditions c;
      c.frequency_good = bits & 1;
      c.phase_good = bits & 2;
      c.timing_good = bits & 4;
      c.false_lock = bits & 8;
      for (unsigned run = 0; run < 3; ++run)
        for (unsigned refine = 0; refine < 16; ++refine) {
          const Judgement before = judge(state, c, true, run, 3);
          const Judgement after = judge(state, c, true, run, 3, refine, 0);
          same &= before.state == after.state && before.lock == after.lock && before.loss == after.loss &&
                  before.reseed == after.reseed && before.run == after.run;
        }
    }
  expect_true("Q 0 leaves the table unchanged", same);
  expect("Q 0 holds state 3", judge(3, stuck, true, 0, 1, 14, 0).state, 3);
  expect("Q 0 counts q", judge(3, stuck, true, 0, 1, 14, 0).refine_run, 15);
  expect("Q 0 q saturates at 15", judge(3, stuck, true, 0, 1, 15, 0).refine_run, 15);
  expect("Q 0 saturated q holds state 3", judge(3, stuck, true, 0, 1, 15, 0).state, 3);
  expect("Q 0 saturated q holds state 1", judge(1, untimed, true, 0, 1, 15, 0).state, 1);

  // the limit row of state 3 comes first
  Judgement j = judge(3, stuck, true, 0, 1, 0, 1);
  expect("Q 1 first window state 0", j.state, 0);
  expect("Q 1 first window re-seeds", j.reseed, 1);
  expect("Q 1 first window no loss", j.loss, 0);
  expect("Q 1 first window q cleared", j.refine_run, 0);
  j = judge(3, stuck, true, 0, 1, 13, 15);
  expect("Q 15 at q 13 holds state 3", j.state, 3);
  expect("Q 15 at q 13 no re-seed", j.reseed, 0);
  expect("Q 15 at q 13 counts q", j.refine_run, 14);
  j = judge(3, stuck, true, 0, 1, 14, 15);
  expect("Q 15 at q 14 state 0", j.state, 0);
  expect("Q 15 at q 14 re-seeds", j.reseed, 1);
  expect("Q 15 at q 14 q cleared", j.refine_run, 0);
  expect("Q 2 at q 0 holds state 3", judge(3, stuck, true, 0, 1, 0, 2).state, 3);
  expect("Q 2 beyond the limit state 0", judge(3, stuck, true, 0, 1, 7, 2).state, 0);
  j = judge(3, good, true, 0, 1, 4, 5);
  expect("frequency good at the limit state 0", j.state, 0);
  expect("frequency good at the limit re-seeds", j.reseed, 1);
  expect("frequency good at the limit q cleared", j.refine_run, 0);
  j = judge(3, falsely, true, 0, 1, 4, 5);
  expect("false lock at the limit state 0", j.state, 0);
  expect("false lock at the limit one re-seed", j.reseed, 1);
  expect("false lock at the limit q cleared", j.refine_run, 0);
  j = judge(3, falsely, true, 0, 1, 3, 5);
  expect("false lock below the limit re-seeds", j.reseed, 1);
  expect("false lock below the limit holds state 3", j.state, 3);
  expect("false lock below the limit counts q", j.refine_run, 4);
  j = judge(3, good, true, 0, 1, 3, 5);
  expect("frequency good below the limit state 1", j.state, 1);
  expect("3 -> 1 counts q", j.refine_run, 4);

  // state 1 checks the limit after the lock row
  j = judge(1, good, true, 0, 1, 4, 5);
  expect("lock at the limit state 2", j.state, 2);
  expect("lock at the limit lock event", j.lock, 1);
  expect("lock at the limit no re-seed", j.reseed, 0);
  expect("lock at the limit q cleared", j.refine_run, 0);
  j = judge(1, stuck, true, 0, 1, 4, 5);
  expect("state 1 not frequency good at the limit state 0", j.state, 0);
  expect("state 1 not frequency good at the limit no re-seed", j.reseed, 0);
  j = judge(1, falsely, true, 0, 1, 4, 5);
  expect("state 1 false lock at the limit re-seeds", j.reseed, 1);
  expect("state 1 false lock at the limit holds state 1", j.state, 1);
  expect("state 1 false lock at the limit counts q", j.refine_run, 5);
  j = judge(1, unphased, true, 0, 1, 4, 5);
  expect("state 1 not phase good at the limit state 0", j.state, 0);
  expect("state 1 not phase good at the limit re-seeds", j.reseed, 1);
  j = judge(1, untimed, true, 0, 1, 4, 5);
  expect("state 1 not timing good at the limit state 0", j.state, 0);
  expect("state 1 not timing good at the limit re-seeds", j.reseed, 1);
  j = judge(1, unphased, true, 0, 1, 3, 5);
  expect("1 -> 3 below the limit", j.state, 3);
  expect("1 -> 3 counts q", j.refine_run, 4);
  j = judge(1, untimed, true, 0, 1, 3, 5);
  expect("state 1 held below the limit", j.state, 1);
  expect("state 1 held counts q", j.refine_run, 4);

  // other states clear q
  expect("state 0 clears q", judge(0, stuck, true, 0, 1, 9, 2).refine_run, 0);
  expect("state 0 ignores the limit", judge(0, stuck, false, 0, 1, 9, 2).reseed, 0);
  expect("state 2 clears q", judge(2, good, true, 0, 1, 9, 2).refine_run, 0);
  expect("state 2 ignores the limit", judge(2, good, true, 0, 1, 9, 2).state, 2);

  // field and read-back
  Config field;
  field.write(REG_LOCK_WINDOW * 4, 0xFFFFFFFFu);
  expect("LOCK_WINDOW reads back bits 25:0", field.reg[REG_LOCK_WINDOW], 0x03FFFFFF);
  expect("refine_windows field", field.refine_windows(), 15);
  field.write(REG_LOCK_WINDOW * 4, 64 | (2u << 16) | (9u << 20));
  expect("refine_windows 9", field.refine_windows(), 9);
  expect("reseed_windows beside it", field.reseed_windows(), 2);
  expect("window beside it", field.lock_window(), 64);

  // Constant input is never frequency good. Windows of 16 jobs end at jobs 24 + 16 m, and each
  // re-seed delays the next window by the hold-off of 9.
  const unsigned entries[4][3] = {{0, 0, 0}, {1, 1, 8}, {0, 1, 8}, {1, 0, 0}};
  const Profile profile = two_state_profile(0, entries);
  Config config = threshold_config(0x7FFFFFFFu, 0xFFFFFFFFu, 0, 0xFFFFFFFFu);
  config.reg[REG_LOCK_WINDOW] = 16;
  const auto run_channel = [&](const Config &start, unsigned jobs) {
    ChannelModel model(true, start, profile);
    model.set_trace(true);
    feed_constant(model, 4 * jobs + 40, 20000, 6000);
    while (model.jobs() < jobs) model.step();
    return model;
  };
  for (unsigned limit : {1u, 2u, 15u}) {
    Config limited = config;
    limited.reg[REG_LOCK_WINDOW] |= limit << 20;
    const ChannelModel model = run_channel(limited, 24 + 16 * (2 * limit + 2) + 2);
    const auto &trace = model.trace();
    const unsigned fall = 24 + 16 * limit;
    const unsigned second = fall + 25 + 16 * limit;
    const std::string name = "Q " + std::to_string(limit);
    expect(name + " state 3 at job 25", trace[25].lock_state, 3);
    bool counted = true;
    for (unsigned m = 0; m < limit; ++m) counted &= trace[24 + 16 * m + 1].refine_run == m;
    expect_true(name + " q counts the windows", counted);
    expect(name + " state 3 at job " + std::to_string(fall), trace[fall].lock_state, 3);
    expect(name + " re-seed at job " + std::to_string(fall), trace[fall].reseed, 1);
    expect(name + " state 0 at job " + std::to_string(fall + 1), trace[fall + 1].lock_state, 0);
    expect(name + " q cleared", trace[fall + 1].refine_run, 0);
    expect(name + " state 0 until job " + std::to_string(fall + 25), trace[fall + 25].lock_state, 0);
    expect(name + " state 3 again at job " + std::to_string(fall + 26), trace[fall + 26].lock_state, 3);
    expect(name + " state 3 at job " + std::to_string(second), trace[second].lock_state, 3);
    expect(name + " state 0 again at job " + std::to_string(second + 1), trace[second + 1].lock_state, 0);
    expect(name + " two re-seeds", model.false_locks(), 2);
    expect(name + " no loss", model.losses(), 0);
  }
  const ChannelModel unlimited = run_channel(config, 24 + 16 * 20 + 2);
  bool held = true;
  for (unsigned n = 25; n < unlimited.trace().size(); ++n) held &= unlimited.trace()[n].lock_state == 3;
  expect_true("Q 0 stays in state 3 for 20 windows", held);
  expect("Q 0 q saturated", unlimited.refine_run(), 15);
  expect("Q 0 no re-seed", unlimited.false_locks(), 0);

  // the schedule runs again after 3 -> 0, one step of 5 jobs after the first
  Config scheduled = config;
  scheduled.reg[REG_LOCK_WINDOW] |= 2u << 20;
  scheduled.reg[REG_FREQ_SCHEDULE] = (5u << 16) | 1u;
  ChannelModel model = run_channel(scheduled, 140);
  expect("schedule steps and restarts", list(step_starts(model.trace())) == "14 57 71 114 128", 1);
  expect("schedule state 0 at job 57", model.trace()[57].lock_state, 0);
  expect("3 -> 0 clears the step", model.trace()[57].schedule_step, 0);
  expect("3 -> 0 clears the step count", model.trace()[57].step_count, 0);
  expect("hold-off after the fall keeps the count", model.trace()[66].step_count, 0);
  expect("schedule step count again at job 70", model.trace()[70].step_count, 4);
  expect("schedule state 3 again at job 82", model.trace()[82].lock_state, 3);
  expect("schedule state 0 again at job 114", model.trace()[114].lock_state, 0);

  // a false-lock window at the limit re-seeds once and falls back
  Config band = config;
  band.reg[REG_LOCK_WINDOW] |= 2u << 20;
  set_false_magnitude(band, 0);
  model = run_channel(band, 80);
  expect("false lock below the limit re-seeds at job 40", model.trace()[40].reseed, 1);
  expect("false lock below the limit q 1", model.trace()[41].refine_run, 1);
  expect("false lock at the limit, state 3 at job 65", model.trace()[65].lock_state, 3);
  expect("false lock at the limit, re-seed at job 65", model.trace()[65].reseed, 1);
  expect("false lock at the limit, state 0 at job 66", model.trace()[66].lock_state, 0);
  expect("false lock at the limit, two re-seeds", model.false_locks(), 2);

  // phase never good, so the channel passes between states 3 and 1 and falls from state 1
  Config unlocked = threshold_config(0, 0xFFFFFFFFu, 0x7FFFFFFFu, 0xFFFFFFFFu);
  unlocked.reg[REG_LOCK_WINDOW] = 16 | (4u << 20);
  model = run_channel(unlocked, 100);
  expect("3 and 1, state 1 at job 41", model.trace()[41].lock_state, 1);
  expect("3 and 1, state 3 at job 57", model.trace()[57].lock_state, 3);
  expect("3 and 1, q 2 at job 57", model.trace()[57].refine_run, 2);
  expect("3 and 1, state 1 at job 73", model.trace()[73].lock_state, 1);
  expect("3 and 1, q 3 at job 73", model.trace()[73].refine_run, 3);
  expect("3 and 1, re-seed from state 1 at job 88", model.trace()[88].reseed, 1);
  expect("3 and 1, state 0 at job 89", model.trace()[89].lock_state, 0);
  expect("3 and 1, no lock", model.locks(), 0);

  // a commit restarts the run
  Config committed = config;
  committed.reg[REG_LOCK_WINDOW] |= 3u << 20;
  model = ChannelModel(true, committed, profile);
  model.set_trace(true);
  feed_constant(model, 4 * 160, 20000, 6000);
  while (model.jobs() < 60) model.step();
  model.commit(committed);
  while (model.jobs() < 150) model.step();
  expect("q 2 before the commit", model.trace()[59].refine_run, 2);
  expect("commit clears q", model.trace()[60].refine_run, 0);
  expect("commit keeps state 3", model.trace()[60].lock_state, 3);
  expect("no fall at job 73 after the commit", model.trace()[73].lock_state, 3);
  expect("q 2 after job 100", model.trace()[101].refine_run, 2);
  expect("state 3 at job 116", model.trace()[116].lock_state, 3);
  expect("state 0 three windows after the commit", model.trace()[117].lock_state, 0);

  // a probe freezes the monitor, and its commit clears q
  Config probed = config;
  probed.reg[REG_LOCK_WINDOW] |= 2u << 20;
  model = ChannelModel(true, probed, profile);
  model.set_trace(true);
  feed_constant(model, 4 * 160, 20000, 6000);
  while (model.jobs() < 45) model.step();
  probed.reg[REG_PROBE] = 1 | (20u << 16);
  model.commit(probed);
  while (model.jobs() < 150) model.step();
  expect("q 1 before the probe", model.trace()[44].refine_run, 1);
  expect("probe commit clears q", model.trace()[45].refine_run, 0);
  expect("probe holds state 3 at job 72", model.trace()[73].lock_state, 3);
  expect("q 1 after the first window after the probe", model.trace()[90].refine_run, 1);
  expect("state 3 at job 105", model.trace()[105].lock_state, 3);
  expect("state 0 two windows after the probe", model.trace()[106].lock_state, 0);

  expect("context starts with no refinement run", ChannelModel(true, committed, profile).refine_run(), 0);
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

// the table as it stood before the floor and loss runs, for F = 0 and B = 1
Judgement table_without_runs(unsigned state, const LockConditions &c, unsigned run, unsigned reseed_windows,
                             unsigned refine_run, unsigned refine_windows) {
  Judgement j;
  j.state = state;
  const bool at_limit = refine_windows != 0 && refine_run + 1 >= refine_windows;
  if (state == 0) {
    j.state = 3;
  } else if (state == 3) {
    if (at_limit) {
      j.reseed = true;
      j.state = 0;
    } else if (c.false_lock) {
      j.reseed = true;
    } else if (c.frequency_good) {
      j.state = 1;
    }
  } else if (state == 1) {
    if (c.false_lock) {
      j.reseed = true;
    } else if (!c.frequency_good) {
      j.state = 0;
    } else if (c.timing_good && c.phase_good) {
      j.state = 2;
      j.lock = true;
    } else if (at_limit) {
      j.reseed = true;
      j.state = 0;
    } else if (!c.phase_good) {
      j.state = 3;
    }
  } else if (c.false_lock && run + 1 >= std::max(1u, reseed_windows)) {
    j.reseed = j.loss = true;
    j.state = 1;
  } else if (!c.frequency_good) {
    j.loss = true;
    j.state = 0;
  } else if (!c.timing_good || !c.phase_good) {
    j.loss = true;
    j.state = 1;
  }
  j.run = state == 2 && j.state == 2 ? (c.false_lock ? run + 1 : (run ? run - 1 : 0)) : 0;
  const bool refining = (state == 3 || state == 1) && (j.state == 3 || j.state == 1);
  j.refine_run = refining ? std::min(15u, refine_run + 1) : 0;
  return j;
}

LockConditions conditions_of(unsigned bits) {
  LockConditions c;
  c.frequency_good = bits & 1;
  c.phase_good = bits & 2;
  c.timing_good = bits & 4;
  c.false_lock = bits & 8;
  c.below_floor = bits & 16;
  return c;
}

Config lock_fields(unsigned reseed, unsigned floor, unsigned refine, unsigned loss) {
  Config config;
  config.write(REG_LOCK_WINDOW * 4, 16 | (reseed << 16) | (floor << 18) | (refine << 20) | (loss << 24));
  return config;
}

void check_lock_rule_fields() {
  const Config reset;
  expect("REF_FLOOR at 0x54", REG_REF_FLOOR * 4, 0x54);
  expect("REF_FLOOR reset", reset.reg[REG_REF_FLOOR], 0x80000000u);
  expect("REF_FLOOR reset signed", reset.ref_floor(), -(int64_t(1) << 31));
  expect("REF_FLOOR mask", register_mask(REG_REF_FLOOR), 0xFFFFFFFFu);
  expect("reset floor_windows", reset.floor_windows(), 0);
  expect("reset loss_windows", reset.loss_windows(), 0);
  expect("reset loss run length", reset.loss_run_length(), 1);

  Config config;
  config.write(0x30, 0xFFFFFFFFu);
  expect("floor_windows field", config.floor_windows(), 3);
  expect("loss_windows field", config.loss_windows(), 3);
  config.write(0x30, 64 | (1u << 18) | (2u << 24));
  expect("floor_windows 1", config.floor_windows(), 1);
  expect("loss_windows 2", config.loss_windows(), 2);
  expect("reseed_windows beside floor_windows", config.reseed_windows(), 0);
  expect("refine_windows beside loss_windows", config.refine_windows(), 0);
  config.write(0x30, 64 | (2u << 18) | (3u << 16) | (15u << 20) | (1u << 24));
  expect("floor_windows between fields", config.floor_windows(), 2);
  expect("reseed_windows below", config.reseed_windows(), 3);
  expect("refine_windows above", config.refine_windows(), 15);
  expect("loss_windows 1", config.loss_windows(), 1);
  config.write(0x30, 0xFC000000u | 64);
  expect("bits 31:26 dropped", config.reg[REG_LOCK_WINDOW], 64);
  config.write(0x54, 0xFFFFFFFFu);
  expect("REF_FLOOR all ones", config.ref_floor(), -1);
  config.write(0x54, 0x7FFFFFFFu);
  expect("REF_FLOOR largest", config.ref_floor(), 0x7FFFFFFF);
  Config changed = basic_config();
  changed.reg[REG_REF_FLOOR] = 5;
  changed.reg[REG_LOCK_WINDOW] |= (3u << 18) | (3u << 24);
  expect("floor and loss fields keep the context", changed.starts_context(basic_config()), 0);

  // below floor, signed and sign-extended to 40 bits
  const int64_t top = (int64_t(1) << 39) - 1;
  const int64_t bottom = -(int64_t(1) << 39);
  Config floor = threshold_config(0, 0xFFFFFFFFu, 0, 0xFFFFFFFFu);
  auto below = [&](int64_t reference) { return lock_conditions(true, WindowSums{reference, 0, 0, 0}, floor).below_floor; };
  floor.reg[REG_REF_FLOOR] = 1000;
  expect("floor at the sum", below(1000), 1);
  expect("floor below the sum", below(1001), 0);
  expect("negative sum below a positive floor", below(-5), 1);
  floor.reg[REG_REF_FLOOR] = uint32_t(-100);
  expect("negative floor at the sum", below(-100), 1);
  expect("negative floor above the sum", below(-99), 0);
  expect("zero above a negative floor", below(0), 0);
  floor.reg[REG_REF_FLOOR] = 0x80000000u;
  expect("reset floor at -2^31", below(-(int64_t(1) << 31)), 1);
  expect("reset floor above -2^31", below(-(int64_t(1) << 31) + 1), 0);
  expect("reset floor at the lowest sum", below(bottom), 1);
  expect("reset floor and zero", below(0), 0);
  floor.reg[REG_REF_FLOOR] = 0x7FFFFFFFu;
  expect("largest floor at 2^31 - 1", below(0x7FFFFFFF), 1);
  expect("largest floor beyond 32 bits", below(int64_t(0x80000000)), 0);
  expect("largest floor and the top sum", below(top), 0);
  floor.reg[REG_REF_FLOOR] = 0xFFFFFFFFu;
  expect("all-ones floor is minus one", below(-1), 1);
  expect("all-ones floor and zero", below(0), 0);
  expect("noncoherent floor", lock_conditions(false, WindowSums{-1, 0, 0, 0}, floor).below_floor, 1);
}

// F = 0 with B = 0 or 1 gives the old table for every condition and run
void check_old_table() {
  bool same = true;
  unsigned compared = 0;
  for (unsigned loss : {0u, 1u})
    for (unsigned reseed = 0; reseed < 4; ++reseed)
      for (unsigned refine = 0; refine < 16; ++refine) {
        const Config config = lock_fields(reseed, 0, refine, loss);
        for (unsigned state = 0; state < 4; ++state)
          for (unsigned bits = 0; bits < 32; ++bits)
            for (unsigned run = 0; run < 3; ++run)
              for (unsigned q = 0; q < 16; ++q) {
                const LockConditions c = conditions_of(bits);
                const Runs runs{run, q, 0, 0};
                const Judgement seen = judge(state, c, true, runs, config);
                const Judgement old = table_without_runs(state, c, run, reseed, q, refine);
                same &= seen.state == old.state && seen.lock == old.lock && seen.loss == old.loss &&
                        seen.reseed == old.reseed && seen.run == old.run && seen.refine_run == old.refine_run &&
                        seen.loss_run == 0;
                ++compared;
              }
      }
  expect_true("F 0 and B 1 give the old table in " + std::to_string(compared) + " judgements", same);
}

void check_floor_rows() {
  LockConditions low;
  low.timing_good = low.phase_good = true;
  low.below_floor = true;
  LockConditions high = low;
  high.below_floor = false;

  // run limits for F from 0 to 3
  for (unsigned floor = 0; floor < 4; ++floor) {
    const std::string name = "F " + std::to_string(floor);
    for (unsigned f = 0; f < 3; ++f) {
      const Judgement j = judge(3, low, true, Runs{0, 0, f, 0}, lock_fields(0, floor, 0, 0));
      const bool reseed = floor != 0 && f + 1 >= floor;
      const std::string at = name + " f " + std::to_string(f);
      expect(at + " re-seed", j.reseed, reseed);
      expect(at + " stays in state 3", j.state, 3);
      expect(at + " no loss", j.loss, 0);
      expect(at + " f after", j.floor_run, reseed ? 0 : f + 1);
      expect(at + " q counts on", j.refine_run, 1);
    }
  }
  expect("F 0 f saturates at 3", judge(3, low, true, Runs{0, 0, 3, 0}, lock_fields(0, 0, 0, 0)).floor_run, 3);
  expect("F 0 f counts from 2", judge(3, low, true, Runs{0, 0, 2, 0}, lock_fields(0, 0, 0, 0)).floor_run, 3);
  expect("F 0 never re-seeds at f 3", judge(3, low, true, Runs{0, 0, 3, 0}, lock_fields(0, 0, 0, 0)).reseed, 0);
  expect("F 3 re-seeds at f 2", judge(3, low, true, Runs{0, 0, 2, 0}, lock_fields(0, 3, 0, 0)).reseed, 1);
  expect("F 3 holds at f 1", judge(3, low, true, Runs{0, 0, 1, 0}, lock_fields(0, 3, 0, 0)).reseed, 0);

  // down counting
  for (unsigned f = 0; f < 4; ++f) {
    const Judgement j = judge(3, high, true, Runs{0, 0, f, 0}, lock_fields(0, 3, 0, 0));
    expect("window above the floor at f " + std::to_string(f), j.floor_run, f ? f - 1 : 0);
    expect("window above the floor keeps state 3 at f " + std::to_string(f), j.state, 3);
    expect("window above the floor no re-seed at f " + std::to_string(f), j.reseed, 0);
  }

  // alternating windows never reach F 2
  unsigned f = 0;
  bool reseeded = false;
  for (unsigned w = 0; w < 12; ++w) {
    const Judgement j = judge(3, w % 2 ? high : low, true, Runs{0, 0, f, 0}, lock_fields(0, 2, 0, 0));
    reseeded |= j.reseed;
    f = j.floor_run;
  }
  expect("alternating windows hold F 2 off", reseeded, 0);
  expect("alternating windows end at f 0", f, 0);
  const LockConditions pattern[] = {low, low, high, low, low};
  f = 0;
  unsigned reseeds = 0;
  for (const LockConditions &c : pattern) {
    const Judgement j = judge(3, c, true, Runs{0, 0, f, 0}, lock_fields(0, 3, 0, 0));
    reseeds += j.reseed;
    f = j.floor_run;
  }
  expect("two below, one above and two below reach F 3 once", reseeds, 1);

  // neighbours in state 3: limit, false lock and frequency good come first
  LockConditions falsely = low;
  falsely.false_lock = true;
  Judgement j = judge(3, falsely, true, Runs{0, 0, 2, 0}, lock_fields(0, 3, 0, 0));
  expect("false lock before the floor re-seeds", j.reseed, 1);
  expect("false lock before the floor state", j.state, 3);
  expect("false lock clears f", j.floor_run, 0);
  j = judge(3, falsely, true, Runs{0, 0, 0, 0}, lock_fields(0, 3, 0, 0));
  expect("false lock with f short of F re-seeds", j.reseed, 1);
  expect("false lock with f short of F clears f", j.floor_run, 0);
  LockConditions good = low;
  good.frequency_good = true;
  j = judge(3, good, true, Runs{0, 0, 2, 0}, lock_fields(0, 3, 0, 0));
  expect("frequency good before the floor state", j.state, 1);
  expect("frequency good before the floor no re-seed", j.reseed, 0);
  expect("frequency good below the floor counts f on", j.floor_run, 3);
  LockConditions good_high = good;
  good_high.below_floor = false;
  expect("frequency good above the floor counts f down",
         judge(3, good_high, true, Runs{0, 0, 2, 0}, lock_fields(0, 3, 0, 0)).floor_run, 1);
  j = judge(3, low, true, Runs{0, 3, 2, 0}, lock_fields(0, 3, 4, 0));
  expect("refinement limit before the floor state", j.state, 0);
  expect("refinement limit before the floor re-seeds", j.reseed, 1);
  expect("refinement limit clears f", j.floor_run, 0);
  j = judge(3, low, true, Runs{0, 2, 2, 0}, lock_fields(0, 3, 4, 0));
  expect("floor one window short of the limit", j.state, 3);
  expect("floor one window short of the limit re-seeds", j.reseed, 1);
  expect("floor re-seed counts q", j.refine_run, 3);
  j = judge(3, good, true, Runs{0, 0, 0, 0}, lock_fields(0, 1, 0, 0));
  expect("F 1 frequency good still leaves", j.state, 1);

  // state 1: the floor row follows the false-lock row and comes before every other row
  LockConditions locked = low;
  locked.frequency_good = true;
  LockConditions weak = locked;
  weak.timing_good = false;
  LockConditions unphased = locked;
  unphased.phase_good = false;
  struct StateOne {
    const char *name;
    LockConditions c;
    unsigned refine;
  };
  const StateOne ones[] = {{"not frequency good", low, 0},
                           {"lock", locked, 0},
                           {"timing bad", weak, 0},
                           {"refinement limit", weak, 3},
                           {"phase bad", unphased, 0}};
  for (const StateOne &one : ones) {
    j = judge(1, one.c, true, Runs{0, one.refine, 1, 0}, lock_fields(0, 2, 4, 0));
    const std::string name = std::string("state 1 floor before ") + one.name;
    expect(name + " state", j.state, 3);
    expect(name + " re-seed", j.reseed, 1);
    expect(name + " no lock", j.lock, 0);
    expect(name + " clears f", j.floor_run, 0);
    expect(name + " counts q", j.refine_run, one.refine + 1);
  }
  LockConditions false_one = locked;
  false_one.false_lock = true;
  j = judge(1, false_one, true, Runs{0, 0, 2, 0}, lock_fields(0, 1, 0, 0));
  expect("state 1 false lock before the floor state", j.state, 1);
  expect("state 1 false lock before the floor re-seeds", j.reseed, 1);
  expect("state 1 false lock clears f", j.floor_run, 0);
  j = judge(1, low, true, Runs{0, 0, 0, 0}, lock_fields(0, 2, 0, 0));
  expect("state 1 short floor run falls to state 0", j.state, 0);
  expect("state 1 fall clears f", j.floor_run, 0);
  j = judge(1, weak, true, Runs{0, 0, 0, 0}, lock_fields(0, 2, 0, 0));
  expect("state 1 short floor run waits", j.state, 1);
  expect("state 1 short floor run no re-seed", j.reseed, 0);
  expect("state 1 short floor run counts f", j.floor_run, 1);
  j = judge(1, unphased, true, Runs{0, 0, 1, 0}, lock_fields(0, 3, 0, 0));
  expect("state 1 to 3 counts f", j.floor_run, 2);
  expect("state 1 to 3 no re-seed", j.reseed, 0);
  LockConditions weak_high = weak;
  weak_high.below_floor = false;
  expect("state 1 above the floor counts f down",
         judge(1, weak_high, true, Runs{0, 0, 2, 0}, lock_fields(0, 3, 0, 0)).floor_run, 1);
  j = judge(1, locked, true, Runs{0, 0, 1, 0}, lock_fields(0, 3, 0, 0));
  expect("state 1 lock with a short floor run", j.state, 2);
  expect("lock clears f", j.floor_run, 0);

  // states 0 and 2 ignore the floor and clear f
  for (unsigned state : {0u, 2u}) {
    LockConditions c = low;
    c.frequency_good = true;
    const Judgement other = judge(state, c, true, Runs{0, 0, 2, 0}, lock_fields(0, 1, 0, 0));
    const std::string name = "state " + std::to_string(state);
    expect(name + " ignores the floor", other.reseed, 0);
    expect(name + " clears f", other.floor_run, 0);
  }
}

void check_loss_rows() {
  LockConditions clean;
  clean.frequency_good = clean.timing_good = clean.phase_good = true;
  LockConditions deaf = clean;
  deaf.frequency_good = false;
  LockConditions untimed = clean;
  untimed.timing_good = false;
  LockConditions unphased = clean;
  unphased.phase_good = false;

  // run limits for B from 0 to 3, with each kind of bad window
  struct Kind {
    const char *name;
    LockConditions c;
    unsigned state;
  };
  const Kind kinds[] = {{"frequency bad", deaf, 0}, {"timing bad", untimed, 1}, {"phase bad", unphased, 1}};
  for (unsigned loss = 0; loss < 4; ++loss) {
    const unsigned length = loss ? loss : 1;
    for (const Kind &kind : kinds)
      for (unsigned b = 0; b < 3; ++b) {
        const Judgement j = judge(2, kind.c, true, Runs{0, 0, 0, b}, lock_fields(0, 0, 0, loss));
        const bool lost = b + 1 >= length;
        const std::string at = "B " + std::to_string(loss) + " " + kind.name + " b " + std::to_string(b);
        expect(at + " loss", j.loss, lost);
        expect(at + " state", j.state, lost ? kind.state : 2);
        expect(at + " no re-seed", j.reseed, 0);
        expect(at + " b after", j.loss_run, lost ? 0 : b + 1);
      }
    for (unsigned b = 0; b < 3; ++b) {
      const Judgement j = judge(2, clean, true, Runs{0, 0, 0, b}, lock_fields(0, 0, 0, loss));
      const std::string at = "B " + std::to_string(loss) + " good window b " + std::to_string(b);
      expect(at + " holds", j.state, 2);
      expect(at + " counts down", j.loss_run, b ? b - 1 : 0);
    }
  }
  LockConditions noncoherent_bad = clean;
  noncoherent_bad.timing_good = false;
  expect("B 3 timing bad counts in tracking", judge(2, noncoherent_bad, true, Runs{0, 0, 0, 1}, lock_fields(0, 0, 0, 3)).loss_run, 2);

  // the window that completes the run chooses the state
  Judgement j = judge(2, deaf, true, Runs{0, 0, 0, 1}, lock_fields(0, 0, 0, 2));
  expect("phase-bad run ended by frequency bad goes to state 0", j.state, 0);
  j = judge(2, unphased, true, Runs{0, 0, 0, 1}, lock_fields(0, 0, 0, 2));
  expect("frequency-bad run ended by phase bad goes to state 1", j.state, 1);
  j = judge(2, untimed, true, Runs{0, 0, 0, 2}, lock_fields(0, 0, 0, 3));
  expect("run ended by timing bad goes to state 1", j.state, 1);
  LockConditions all_bad;
  j = judge(2, all_bad, true, Runs{0, 0, 0, 2}, lock_fields(0, 0, 0, 3));
  expect("run ended by a window bad in every way goes to state 0", j.state, 0);
  expect("run ended by a window bad in every way loss", j.loss, 1);

  // sequences of windows in tracking
  struct Walk {
    const char *name;
    unsigned loss;
    std::vector<LockConditions> windows;
    unsigned end;
    unsigned lost_at;
  };
  const Walk walks[] = {
      {"B 2 bad, good, bad, bad", 2, {unphased, clean, unphased, deaf}, 0, 3},
      {"B 3 bad, bad, good, bad, bad", 3, {deaf, untimed, clean, unphased, unphased}, 1, 4},
      {"B 3 alternating", 3, {deaf, clean, deaf, clean, deaf, clean}, 2, 99},
      {"B 1 first bad window", 1, {clean, clean, untimed}, 1, 2},
  };
  for (const Walk &walk : walks) {
    unsigned state = 2, b = 0, lost_at = 99;
    for (unsigned w = 0; w < walk.windows.size() && state == 2; ++w) {
      const Judgement step = judge(2, walk.windows[w], true, Runs{0, 0, 0, b}, lock_fields(0, 0, 0, walk.loss));
      state = step.state;
      b = step.loss_run;
      if (step.loss) lost_at = w;
    }
    expect(std::string(walk.name) + " state", state, walk.end);
    expect(std::string(walk.name) + " window of the loss", lost_at, walk.lost_at);
  }

  // neighbours in state 2: the false-lock row comes first and clears b
  LockConditions falsely = unphased;
  falsely.false_lock = true;
  j = judge(2, falsely, true, Runs{0, 0, 0, 2}, lock_fields(0, 0, 0, 3));
  expect("false lock before the loss run re-seeds", j.reseed, 1);
  expect("false lock before the loss run state", j.state, 1);
  expect("false lock before the loss run clears b", j.loss_run, 0);
  j = judge(2, falsely, true, Runs{0, 0, 0, 0}, lock_fields(2, 0, 0, 3));
  expect("short false-lock run and short loss run hold", j.state, 2);
  expect("short false-lock run counts r", j.run, 1);
  expect("short false-lock run counts b", j.loss_run, 1);
  LockConditions clean_false = clean;
  clean_false.false_lock = true;
  j = judge(2, clean_false, true, Runs{1, 0, 0, 2}, lock_fields(3, 0, 0, 3));
  expect("good false-lock window counts b down", j.loss_run, 1);
  expect("good false-lock window counts r up", j.run, 2);
  LockConditions deaf_false = deaf;
  deaf_false.false_lock = true;
  j = judge(2, deaf_false, true, Runs{0, 0, 0, 1}, lock_fields(2, 0, 0, 2));
  expect("frequency loss beside a short false-lock run", j.state, 0);
  expect("frequency loss beside a short false-lock run no re-seed", j.reseed, 0);

  // b is zero outside tracking
  for (unsigned state : {0u, 1u, 3u}) {
    const Judgement other = judge(state, deaf, true, Runs{0, 0, 0, 2}, lock_fields(0, 0, 0, 3));
    expect("state " + std::to_string(state) + " clears b", other.loss_run, 0);
    expect("state " + std::to_string(state) + " no loss", other.loss, 0);
  }
  j = judge(1, clean, true, Runs{0, 0, 0, 0}, lock_fields(0, 0, 0, 3));
  expect("lock enters tracking with b 0", j.loss_run, 0);
  expect("lock event with B 3", j.lock, 1);
}

// constant input in state 3 that is never frequency good and always below the floor
void check_floor_sequence() {
  const unsigned entries[4][3] = {{0, 0, 0}, {1, 1, 8}, {0, 1, 8}, {1, 0, 0}};
  const Profile profile = two_state_profile(0, entries);
  Config config = threshold_config(0x7FFFFFFFu, 0xFFFFFFFFu, 0, 0xFFFFFFFFu);
  config.reg[REG_LOCK_WINDOW] = 16;
  config.reg[REG_REF_FLOOR] = 0x7FFFFFFFu;
  config.reg[REG_RESEED_JUMP] = 1000;
  for (unsigned floor = 0; floor < 4; ++floor) {
    Config run = config;
    run.reg[REG_LOCK_WINDOW] |= floor << 18;
    ChannelModel model(true, run, profile);
    model.set_trace(true);
    feed_constant(model, 4 * 200, 20000, 6000);
    model.run();
    const auto &trace = model.trace();
    const std::string name = "floor run F " + std::to_string(floor);
    std::vector<unsigned> expected, seen;
    if (floor) {
      for (unsigned job = 24 + 16 * floor; job < trace.size(); job += 16 * floor + 9) expected.push_back(job);
    }
    bool state3 = true, counted = true;
    unsigned f = 0;
    for (const JobTrace &job : trace) {
      if (job.reseed) seen.push_back(unsigned(job.job));
      if (job.job > 24) state3 &= job.lock_state == 3;
      if (job.job > 24 && job.judged) {
        counted &= job.floor_run == f;
        f = job.reseed ? 0 : std::min(3u, f + 1);
      }
    }
    expect(name + " re-seeds", seen.size(), expected.size());
    expect_true(name + " re-seed jobs", seen == expected);
    expect_true(name + " stays in state 3", state3);
    expect_true(name + " f counts each window", counted);
    if (floor) {
      expect_true(name + " re-seed within F (W + 9) jobs", expected.size() > 1 &&
                                                              expected[1] - expected[0] <= floor * (16 + 9));
      expect(name + " jump", trace[expected[0]].loop.delta, 1000);
      expect(name + " schedule kept", trace[expected[0] + 1].schedule_step, 0);
    }
    expect(name + " no loss", model.losses(), 0);
  }

  // windows that pass between states 3 and 1 count one run, and state 1 re-seeds into state 3
  Config passing = config;
  passing.reg[REG_FREQ_THRESHOLD] = 0;
  passing.reg[REG_PHASE_THRESHOLD] = 0x7FFFFFFFu;
  passing.reg[REG_LOCK_WINDOW] |= 2u << 18;
  ChannelModel between(true, passing, profile);
  between.set_trace(true);
  feed_constant(between, 4 * 120, 20000, 6000);
  between.run();
  const auto &bt = between.trace();
  expect("state 1 after job 40", bt[41].lock_state, 1);
  expect("f 1 after job 40", bt[41].floor_run, 1);
  expect("state 1 re-seeds at job 56", bt[56].reseed, 1);
  expect("state 3 after the re-seed", bt[57].lock_state, 3);
  expect("f cleared by the re-seed", bt[57].floor_run, 0);
  expect("state 1 after job 81", bt[82].lock_state, 1);
  expect("second re-seed at job 97", bt[97].reseed, 1);
  expect("no loss passing between states", between.losses(), 0);
  expect("no lock passing between states", between.locks(), 0);

  // a floor just above the window sum, then at it
  ChannelModel probe_sum(true, config, profile);
  probe_sum.set_trace(true);
  feed_constant(probe_sum, 4 * 60, 20000, 6000);
  probe_sum.run();
  const int64_t sum = probe_sum.trace()[40].window.reference;
  expect_true("state 3 window sum in 32 bits", sum > -(int64_t(1) << 31) && sum < (int64_t(1) << 31) - 1);
  for (int64_t offset : {-1, 0}) {
    Config edge = config;
    edge.reg[REG_LOCK_WINDOW] |= 1u << 18;
    edge.reg[REG_REF_FLOOR] = uint32_t(int32_t(sum + offset));
    ChannelModel model(true, edge, profile);
    model.set_trace(true);
    feed_constant(model, 4 * 60, 20000, 6000);
    model.run();
    expect("floor " + std::to_string(offset) + " against the sum", model.trace()[40].reseed, offset == 0);
  }

  // a commit in the middle of a run of F 3 clears f, and a probe freezes it
  Config three = config;
  three.reg[REG_LOCK_WINDOW] |= 3u << 18;
  ChannelModel committed(true, three, profile);
  committed.set_trace(true);
  feed_constant(committed, 4 * 200, 20000, 6000);
  while (committed.jobs() < 60) committed.step();
  committed.commit(three);
  committed.run();
  const auto &ct = committed.trace();
  expect("f 2 before the commit", ct[59].floor_run, 2);
  expect("commit clears f", ct[60].floor_run, 0);
  expect("no re-seed at job 72", ct[72].reseed, 0);
  expect("first window after the commit", ct[84].judged, 1);
  expect("re-seed three windows after the commit", ct[116].reseed, 1);
  expect("no earlier re-seed", committed.false_locks(), std::count_if(ct.begin(), ct.end(), [](const JobTrace &t) {
           return t.reseed && t.job >= 116;
         }));
  Config probing = three;
  probing.reg[REG_PROBE] = 1 | (3u << 1) | (30u << 16);
  ChannelModel probed(true, three, profile);
  probed.set_trace(true);
  feed_constant(probed, 4 * 220, 20000, 6000);
  while (probed.jobs() < 60) probed.step();
  probed.commit(probing);
  probed.run();
  const auto &pt = probed.trace();
  bool frozen = true;
  for (unsigned n = 60; n < 90; ++n) frozen &= !pt[n].judged && pt[n].floor_run == 0;
  expect_true("probe freezes the floor run", frozen);
  expect("probe done", probed.probe_done(), 1);
  expect("first window after the probe", pt[114].judged, 1);
  expect("f 1 after it", pt[115].floor_run, 1);
  expect("re-seed three windows after the probe", pt[146].reseed, 1);
  expect("context starts with no floor run", ChannelModel(true, three, profile).floor_run(), 0);
}

// tracking from job 57 on constant input, then a commit that makes every window bad
void check_loss_sequence() {
  const unsigned entries[4][3] = {{0, 0, 0}, {1, 1, 8}, {0, 1, 8}, {1, 0, 0}};
  const Profile profile = two_state_profile(0, entries);
  Config config = threshold_config(0, 0xFFFFFFFFu, 0, 0xFFFFFFFFu);
  config.reg[REG_LOCK_WINDOW] = 16;
  for (unsigned loss = 0; loss < 4; ++loss)
    for (bool frequency : {false, true}) {
      Config locked = config;
      locked.reg[REG_LOCK_WINDOW] |= loss << 24;
      Config bad = locked;
      if (frequency)
        bad.reg[REG_FREQ_THRESHOLD] = 0x7FFFFFFFu;
      else
        bad.reg[REG_PHASE_THRESHOLD] = 0x7FFFFFFFu;
      ChannelModel model(true, locked, profile);
      model.set_trace(true);
      feed_constant(model, 4 * 170, 20000, 6000);
      while (model.jobs() < 60) model.step();
      model.commit(bad);
      model.run();
      const auto &trace = model.trace();
      const unsigned length = loss ? loss : 1;
      const unsigned at = 84 + 16 * (length - 1);
      const std::string name = std::string(frequency ? "frequency" : "phase") + " loss B " + std::to_string(loss);
      expect(name + " tracking at job 60", trace[60].lock_state, 2);
      for (unsigned w = 0; w + 1 < length; ++w) {
        const unsigned end = 84 + 16 * w;
        expect(name + " b after job " + std::to_string(end), trace[end + 1].loss_run, w + 1);
        expect(name + " tracking after job " + std::to_string(end), trace[end + 1].lock_state, 2);
      }
      expect(name + " state after the run", trace[at + 1].lock_state, frequency ? 0 : 1);
      expect(name + " b cleared", trace[at + 1].loss_run, 0);
      expect(name + " one loss", model.losses(), 1);
      expect(name + " no re-seed", model.false_locks(), 0);
      expect_true(name + " within (B + 1) W + 9 jobs of the commit", at - 60 <= (length + 1) * 16 + 9);
      expect(name + (frequency ? " schedule restarted" : " schedule kept"), trace[at + 1].step_count,
             frequency ? 0 : trace[at].step_count);
      expect_true(name + " schedule complete before", trace[at].step_count > 0);
    }

  // mixed windows from alternating input, followed window by window
  Config mixed = config;
  mixed.reg[REG_LOCK_WINDOW] = 16 | (3u << 24);
  mixed.reg[REG_FREQ_THRESHOLD] = 100;
  ChannelModel model(true, mixed, profile);
  model.set_trace(true);
  std::mt19937 random(5);
  for (unsigned k = 0; k < 4 * 600; ++k) {
    const unsigned block = k / 64;
    const bool quiet = k >= 4 * 60 && (random() % 3 == 0 || block % 5 == 3);
    model.push(quiet ? int16_t(random() % 2000 - 1000) : 20000, quiet ? int16_t(random() % 2000 - 1000) : 6000);
  }
  model.run();
  const auto &mt = model.trace();
  unsigned b = 0, losses = 0, held = 0;
  bool ok = true;
  for (size_t n = 0; n + 1 < mt.size(); ++n) {
    const JobTrace &job = mt[n];
    if (!job.judged) continue;
    if (job.lock_state != 2) {
      ok &= job.loss_run == 0;
      b = 0;
      continue;
    }
    ok &= job.loss_run == b;
    const LockConditions &c = job.conditions;
    const bool bad = !c.frequency_good || !c.timing_good || !c.phase_good;
    const unsigned next = mt[n + 1].lock_state;
    if (bad && b + 1 >= 3) {
      ok &= !job.reseed && next == (c.frequency_good ? 1u : 0u);
      ++losses;
      b = 0;
    } else {
      ok &= next == 2;
      b = bad ? b + 1 : (b ? b - 1 : 0);
      held += bad;
    }
  }

  // a commit or a probe in the middle of a run clears b
  Config three = config;
  three.reg[REG_LOCK_WINDOW] |= 3u << 24;
  Config unphased = three;
  unphased.reg[REG_PHASE_THRESHOLD] = 0x7FFFFFFFu;
  Config probing = unphased;
  probing.reg[REG_PROBE] = 1 | (1u << 1) | (20u << 16);
  for (bool probe : {false, true}) {
    ChannelModel cleared(true, three, profile);
    cleared.set_trace(true);
    feed_constant(cleared, 4 * 200, 20000, 6000);
    while (cleared.jobs() < 60) cleared.step();
    cleared.commit(unphased);
    while (cleared.jobs() < 110) cleared.step();
    cleared.commit(probe ? probing : unphased);
    cleared.run();
    const auto &trace = cleared.trace();
    const std::string name = probe ? "probe" : "commit";
    const unsigned first = probe ? 110 + 20 + 9 + 15 : 110 + 9 + 15;
    expect(name + " b 2 before", trace[109].loss_run, 2);
    expect(name + " clears b", trace[110].loss_run, 0);
    expect(name + " tracking kept", trace[110].lock_state, 2);
    expect(name + " first window after", trace[first].judged, 1);
    expect(name + " loss three windows after", trace[first + 32 + 1].lock_state, 1);
    expect(name + " no loss before", trace[first + 32].lock_state, 2);
  }
  expect("context starts with no loss run", ChannelModel(true, three, profile).loss_run(), 0);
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
  check_lock_statistics();
  check_conditions();
  check_state_table();
  check_lock_monitor();
  check_loops();
  check_noncoherent_frequency();
  check_probe_freeze();
  check_new_fields();
  check_false_band();
  check_reseed_run();
  check_run_down();
  check_schedule();
  check_schedule_events();
  check_refine_run();
  check_lock_rule_fields();
  check_old_table();
  check_floor_rows();
  check_loss_rows();
  check_floor_sequence();
  check_loss_sequence();
  check_random_run(true);
  check_random_run(false);
  std::printf("%u passed, %u failed\n", passed, failed);
  return failed ? 1 : 0;
}
