#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <tuple>
#include <vector>

#include "Vtb_loops.h"
#include "verilated.h"

#ifndef COHERENT_BUILD
#define COHERENT_BUILD 1
#endif

namespace {

constexpr bool kCoherent = COHERENT_BUILD != 0;
constexpr int kChannels = 16;
constexpr int kPulses = 4;
constexpr int kErrorsBits = 7 * 24;
int print_limit = 20;

// directed scenarios judged on the model alone, for use while the RTL lags the specification
bool model_only = false;

// F = 0 and B at most 1 in every scenario, for an RTL without the floor and loss runs
bool old_rules = false;

// specification operators

int64_t rnd(int64_t x, int s) { return s == 0 ? x : (x + (int64_t(1) << (s - 1))) >> s; }

int64_t sat(int64_t x, int w) {
  const int64_t hi = (int64_t(1) << (w - 1)) - 1;
  const int64_t lo = -(int64_t(1) << (w - 1));
  return x > hi ? hi : (x < lo ? lo : x);
}

int64_t clampv(int64_t x, int64_t lo, int64_t hi) { return x > hi ? hi : (x < lo ? lo : x); }

int64_t sext(uint64_t x, int w) {
  const uint64_t m = (w == 64) ? ~uint64_t(0) : ((uint64_t(1) << w) - 1);
  x &= m;
  if (w < 64 && (x >> (w - 1)) & 1) return int64_t(x | ~m);
  return int64_t(x);
}

const int64_t kCos[8] = {16384, 15137, 11585, 6270, 0, -6270, -11585, -15137};
const int64_t kSin[8] = {0, 6270, 11585, 15137, 16384, 15137, 11585, 6270};

int64_t proj(int64_t vi, int64_t vq, unsigned a) {
  a &= 15;
  if (a >= 8) return -proj(vi, vq, a - 8);
  return rnd(vi * kCos[a] + vq * kSin[a], 14);
}

struct Gain {
  unsigned mant = 0;
  unsigned shift = 0;
};

int64_t gain(int64_t e, const Gain &g) { return sat(rnd(e * int64_t(g.mant), int(g.shift)), 32); }

struct Cfg {
  bool enable = true;
  unsigned profile = 0, detect_mask = 1, ted_mask = 1, ped_mask = 1, fdd_pulse = 0, monitor_pulse = 0;
  bool second_order = false;
  unsigned bm_shift = 0, symrate = 1000, sps = 0x4000;
  uint32_t freq_init = 0;
  Gain timing[2], freq[2], phase[2], phase_int[2];  // [0] acquisition, [1] tracking
  unsigned window = 64, reseed_windows = 0, refine_windows = 0, floor_windows = 0, loss_windows = 0;
  uint32_t ref_floor = 0x80000000u;
  uint32_t freq_th = 0, timing_th = 0, phase_th = 0;
  uint32_t false_high = 0x7fffffffu, false_low = 0x80000000u;
  unsigned jump = 0;
  unsigned steps = 0, step_shift = 0, length_shift = 0, step_length = 0;
  bool probe_enable = false;
  unsigned probe_select = 0, probe_length = 0;

  void band(uint32_t magnitude) {
    false_high = magnitude;
    false_low = uint32_t(-int64_t(magnitude));
  }

  uint64_t key() const {
    return (uint64_t(enable) << 63) ^ (uint64_t(profile) << 56) ^ (uint64_t(detect_mask) << 52) ^
           (uint64_t(ted_mask) << 48) ^ (uint64_t(ped_mask) << 44) ^ (uint64_t(fdd_pulse) << 40) ^
           (uint64_t(monitor_pulse) << 36) ^ (uint64_t(symrate) << 16) ^ uint64_t(sps);
  }
};

struct Cx {
  int64_t i = 0, q = 0;
};

struct MfOut {
  std::array<Cx, kPulses> ontime, early, late;
  Cx mid;
};

struct Apply {
  int64_t delta = 0;
  uint32_t freq = 0, phase = 0;
  bool operator==(const Apply &o) const { return delta == o.delta && freq == o.freq && phase == o.phase; }
};

// bit packing into Verilator wide words

void put_bits(uint32_t *w, int lsb, int width, uint64_t v) {
  for (int b = 0; b < width; b++) {
    const int pos = lsb + b;
    const uint32_t bit = (v >> b) & 1;
    w[pos / 32] = (w[pos / 32] & ~(1u << (pos % 32))) | (bit << (pos % 32));
  }
}

uint64_t get_bits(const uint32_t *w, int lsb, int width) {
  uint64_t v = 0;
  for (int b = 0; b < width; b++) {
    const int pos = lsb + b;
    v |= uint64_t((w[pos / 32] >> (pos % 32)) & 1) << b;
  }
  return v;
}

void pack_cx(uint32_t *w, int lsb, const Cx &v) {
  put_bits(w, lsb, 18, uint64_t(v.i));
  put_bits(w, lsb + 18, 18, uint64_t(v.q));
}

void pack_mf(uint32_t *w, const MfOut &m) {
  pack_cx(w, 0, m.mid);
  for (int p = 0; p < kPulses; p++) {
    pack_cx(w, 36 + 36 * p, m.late[p]);
    pack_cx(w, 36 + 144 + 36 * p, m.early[p]);
    pack_cx(w, 36 + 288 + 36 * p, m.ontime[p]);
  }
}

uint64_t pack_job(unsigned channel, uint32_t index) {
  return (uint64_t(channel) << 38) | (uint64_t(index) << 6) | uint64_t(index < 63 ? index : 63);
}

// stimulus shape of a channel: filter outputs are base plus uniform noise

struct Stim {
  int64_t noise = 131071;
  std::array<Cx, kPulses> ontime{}, early{}, late{};
  Cx mid{};
  bool random_angles = true;
  std::array<unsigned, kPulses> angle{};
  bool fixed_ref = false;
  Cx ref{};
};

// independent model of one channel

struct JobExpect {
  uint32_t context = 0;
  uint32_t index = 0;
  bool errors_valid = false;
  int64_t ted = 0, ped = 0, fdd = 0, mon = 0;
  int64_t c_ref = 0, c_phase = 0, vq = 0;
  bool lock = false, loss = false, false_lock = false;
  bool judged = false;
  int lock_state_before = 0;
  int lock_state_after = 0;
  unsigned step_before = 0, run_before = 0, run_after = 0;
  unsigned refine_after = 0;
  unsigned floor_before = 0, floor_after = 0, loss_before = 0, loss_after = 0;
  bool below_floor = false, bad = false, freq_good = false, false_window = false;
  int64_t monitor_sum = 0, reference_sum = 0, timing_sum = 0, phase_sum = 0;
  unsigned reseed_windows = 0, loss_windows = 0, floor_windows = 0;
  bool probe_running_after = false;
  bool probe_running_before = false;
  unsigned probe_select = 0;
  Apply out;
  int64_t integrator = 0;
  bool gain_saturated = false;
};

struct ProbeExpect {
  unsigned channel;
  int64_t sum;
};

struct ChannelModel {
  Cfg cfg;
  uint32_t context = 0;
  int64_t qi = 0, qq = 0;
  int lock_state = 0, holdoff = 9;
  unsigned count = 0;
  unsigned step = 0, run = 0, refine = 0, floor = 0, loss = 0;
  uint64_t step_count = 0;
  int64_t sums[4] = {0, 0, 0, 0};
  uint32_t nu = 0, theta = 0;
  int64_t integ = 0;
  bool probe_running = false;
  unsigned probe_select = 0, probe_length = 0;
  unsigned probe_count = 0;
  int64_t probe_sum = 0;
  std::vector<Apply> outputs;  // by job index of the current context

  // a probe keeps its select and length through a commit without the enable, and a probe of length
  // zero is completed by the register file at the commit
  void commit(const Cfg &next, bool new_context) {
    cfg = next;
    holdoff = 9;
    count = 0;
    run = 0;
    refine = 0;
    floor = 0;
    loss = 0;
    step = std::min(step, next.steps);
    for (auto &s : sums) s = 0;
    if (next.probe_enable || new_context) {
      probe_running = next.probe_enable && next.probe_length != 0;
      probe_select = next.probe_select;
      probe_length = next.probe_length;
      probe_count = 0;
      probe_sum = 0;
    }
    if (new_context) {
      context++;
      outputs.clear();
      lock_state = 0;
      step = 0;
      step_count = 0;
    }
  }

  uint64_t step_jobs(unsigned k) const { return uint64_t(std::max(1u, cfg.step_length)) << (k * cfg.length_shift); }

  bool schedule_complete() const { return step >= cfg.steps && step_count >= step_jobs(step); }

  void soft_reset() {
    holdoff = 9;
    count = 0;
    step = 0;
    step_count = 0;
    run = 0;
    refine = 0;
    floor = 0;
    loss = 0;
    for (auto &s : sums) s = 0;
    probe_running = false;
    context++;
    outputs.clear();
    lock_state = 0;
  }

  Apply initial() const { return Apply{0, cfg.freq_init, 0}; }

  JobExpect job(unsigned channel, uint32_t n, const MfOut &fresh, const MfOut &prev,
                const std::array<unsigned, kPulses> &angle, const Cx &start_ref, unsigned weight,
                std::deque<ProbeExpect> &probes) {
    JobExpect x;
    x.context = context;
    x.index = n;
    x.reseed_windows = cfg.reseed_windows;
    x.loss_windows = cfg.loss_windows;
    x.floor_windows = cfg.floor_windows;
    const uint32_t age = n < 63 ? n : 63;
    if (age == 0) {
      lock_state = 0;
      holdoff = 9;
      count = 0;
      step = 0;
      step_count = 0;
      run = 0;
      refine = 0;
      floor = 0;
      loss = 0;
      for (auto &s : sums) s = 0;
      nu = cfg.freq_init;
      theta = 0;
      integ = 0;
    }
    const bool ev = age >= 6;
    x.errors_valid = ev;
    if (ev) {
      if (age == 6) qi = qq = 0;
      std::array<Cx, kPulses> dl;
      for (int p = 0; p < kPulses; p++) {
        dl[p].i = prev.late[p].i - prev.early[p].i;
        dl[p].q = prev.late[p].q - prev.early[p].q;
      }
      int64_t ted = 0, ted_q = 0, ped = 0, ci = 0;
      for (int p = 0; p < kPulses; p++) {
        if ((cfg.ted_mask >> p) & 1) ted += proj(dl[p].i, dl[p].q, angle[p]);
        if ((cfg.ted_mask >> p) & 1) ted_q += proj(dl[p].i, dl[p].q, angle[p] + 4);
        if ((cfg.ped_mask >> p) & 1) ped += proj(prev.ontime[p].i, prev.ontime[p].q, angle[p] + 4);
        if ((cfg.ped_mask >> p) & 1) ci += proj(prev.ontime[p].i, prev.ontime[p].q, angle[p]);
      }
      x.c_phase = kCoherent ? sat(std::llabs(ci) - ((int64_t(weight) * std::llabs(ped)) >> 3), 24) : 0;
      x.ted = kCoherent ? sat(ted, 24) : sat(rnd(start_ref.i * ted + start_ref.q * ted_q, 15), 24);
      x.ped = kCoherent ? sat(ped, 24) : 0;
      const unsigned f = cfg.fdd_pulse;
      const Cx x0 = prev.mid;
      const Cx d0{fresh.early[f].i - prev.late[f].i, fresh.early[f].q - prev.late[f].q};
      const Cx x1 = fresh.ontime[f];
      const Cx d1{fresh.late[f].i - fresh.early[f].i, fresh.late[f].q - fresh.early[f].q};
      x.fdd = sat(rnd(x0.i * d0.q - x0.q * d0.i + x1.i * d1.q - x1.q * d1.i, 16), 24);
      const unsigned m = cfg.monitor_pulse;
      const int64_t dyi = proj(dl[m].i, dl[m].q, angle[m]);
      const int64_t dyq = proj(dl[m].i, dl[m].q, angle[m] + 4);
      const int64_t yi = proj(prev.ontime[m].i, prev.ontime[m].q, angle[m]);
      const int64_t yq = proj(prev.ontime[m].i, prev.ontime[m].q, angle[m] + 4);
      x.mon = sat(rnd(qi * dyi + qq * dyq, 16), 24);
      const int64_t vi = rnd(qi * yi + qq * yq, 16);
      const int64_t vq = rnd(qi * yq - qq * yi, 16);
      x.c_ref = sat(vi - ((int64_t(weight) * std::llabs(vq)) >> 3), 24);
      x.vq = sat(vq, 24);
      qi = sat(qi + rnd(yi - qi, 3), 20);
      qq = sat(qq + rnd(yq - qq, 3), 20);
    }

    // lock monitor
    const int lread = lock_state;
    const unsigned kread = step;
    x.lock_state_before = lread;
    x.step_before = kread;
    x.run_before = run;
    x.floor_before = floor;
    x.loss_before = loss;
    const bool frozen = probe_running;
    x.probe_running_before = frozen;
    x.probe_select = probe_select;
    bool reseed = false;
    if (frozen) {
      if (ev && probe_count != probe_length) {
        const int64_t sel[4] = {x.ted, x.ped, x.fdd, x.mon};
        probe_sum += sel[probe_select];
        probe_count++;
      }
      if (probe_count == probe_length) {
        probe_running = false;
        probes.push_back(ProbeExpect{channel, probe_sum});
      }
    } else if (holdoff != 0 || !ev) {
      if (holdoff != 0) holdoff--;
    } else {
      const int64_t e[4] = {x.c_ref, x.ted, x.c_phase, x.mon};
      for (int k = 0; k < 4; k++) sums[k] = sat(sums[k] + e[k], 40);
      count++;

      // schedule step, advanced ahead of the judgement of the same job
      if (lread == 0 && !schedule_complete()) {
        step_count++;
        if (step_count >= step_jobs(step) && step < cfg.steps) {
          step++;
          step_count = 0;
        }
      }

      if (count == cfg.window) {
        x.judged = true;
        x.monitor_sum = sums[3];
        x.reference_sum = sums[0];
        x.timing_sum = sums[1];
        x.phase_sum = sums[2];
        auto mag = [](int64_t v) { return v < 0 ? -v : v; };
        const bool freq_good = sums[0] >= int64_t(int32_t(cfg.freq_th));
        const bool timing_good = mag(sums[1]) < int64_t(cfg.timing_th);
        const bool phase_good = kCoherent ? sums[2] >= int64_t(int32_t(cfg.phase_th)) : true;
        const bool false_lock =
            (sums[3] >= int64_t(int32_t(cfg.false_high)) || sums[3] <= int64_t(int32_t(cfg.false_low))) && timing_good;
        const bool below_floor = sums[0] <= int64_t(int32_t(cfg.ref_floor));
        const bool bad = !freq_good || !timing_good || !phase_good;
        x.below_floor = below_floor;
        x.bad = bad;
        x.freq_good = freq_good;
        x.false_window = false_lock;
        const unsigned windows = cfg.reseed_windows == 0 ? 1 : cfg.reseed_windows;
        const unsigned loss_windows = cfg.loss_windows == 0 ? 1 : cfg.loss_windows;
        const bool at_limit = cfg.refine_windows != 0 && refine + 1 >= cfg.refine_windows;
        const bool at_floor = cfg.floor_windows != 0 && below_floor && floor + 1 >= cfg.floor_windows;
        const bool lost = loss + 1 >= loss_windows;
        const int judged_state = lock_state;
        if (lock_state == 0) {
          if (schedule_complete()) lock_state = 3;
        } else if (lock_state == 3) {
          if (at_limit) {
            reseed = true;
            lock_state = 0;
          } else if (false_lock) {
            reseed = true;
          } else if (freq_good) {
            lock_state = 1;
          } else if (at_floor) {
            reseed = true;
          }
        } else if (lock_state == 1) {
          if (false_lock) {
            reseed = true;
          } else if (at_floor) {
            reseed = true;
            lock_state = 3;
          } else if (!freq_good) {
            lock_state = 0;
          } else if (timing_good && phase_good) {
            lock_state = 2;
            x.lock = true;
          } else if (at_limit) {
            reseed = true;
            lock_state = 0;
          } else if (!phase_good) {
            lock_state = 3;
          }
        } else {
          if (false_lock && run + 1 >= windows) {
            reseed = true;
            x.loss = true;
            lock_state = 1;
          } else if (!freq_good && lost) {
            x.loss = true;
            lock_state = 0;
          } else if (bad && lost) {
            x.loss = true;
            lock_state = 1;
          }
        }
        if (reseed) {
          x.false_lock = true;
          holdoff = 9;
        }
        if (judged_state == 2 && lock_state == 2) {
          run = false_lock ? run + 1 : (run > 0 ? run - 1 : 0);
          loss = bad ? loss + 1 : (loss > 0 ? loss - 1 : 0);
        } else {
          run = 0;
          loss = 0;
        }
        const bool refining = (judged_state == 3 || judged_state == 1) && (lock_state == 3 || lock_state == 1);
        refine = refining ? std::min(15u, refine + 1) : 0;
        if (refining && !reseed) {
          floor = below_floor ? std::min(3u, floor + 1) : (floor > 0 ? floor - 1 : 0);
        } else {
          floor = 0;
        }
        if (lock_state == 0 && judged_state != 0) {
          step = 0;
          step_count = 0;
        }
        for (auto &s : sums) s = 0;
        count = 0;
      }
    }

    // loops
    const int g = lread == 2 ? 1 : 0;
    const int gf = lread == 0 ? 0 : 1;
    int64_t delta = 0;
    auto note = [&](int64_t e, const Gain &gn) {
      const int64_t raw = rnd(e * int64_t(gn.mant), int(gn.shift));
      if (raw != sat(raw, 32)) x.gain_saturated = true;
      return gain(e, gn);
    };
    Gain freq_gain = cfg.freq[gf];
    if (lread == 0) freq_gain.shift = std::min(31u, cfg.freq[0].shift + kread * cfg.step_shift);
    if (lread == 0) integ = 0;
    if (ev) {
      if (!(frozen && probe_select == 0)) delta = clampv(note(x.ted, cfg.timing[g]), -65536, 65536);
      if (reseed) delta += cfg.jump;
      if (!(frozen && probe_select == 2) && (lread == 0 || lread == 3)) {
        nu = uint32_t(nu + uint32_t(note(x.fdd, freq_gain)));
      } else if (!(frozen && probe_select == 2) && !kCoherent) {
        nu = uint32_t(nu + uint32_t(note(x.vq, cfg.freq[1])));
      }
      if (kCoherent && !(frozen && (probe_select == 1 || probe_select == 2)) && lread != 0) {
        const int64_t gp = note(x.ped, cfg.phase[g]);
        if (lread != 2 || cfg.second_order) integ = sat(integ + note(x.ped, cfg.phase_int[g]), 32);
        theta = uint32_t(theta + uint32_t(gp) + uint32_t(integ));
      }
    }
    x.out = Apply{sext(uint64_t(delta), 20), nu, theta};
    x.integrator = integ;
    x.lock_state_after = lock_state;
    x.run_after = run;
    x.refine_after = refine;
    x.floor_after = floor;
    x.loss_after = loss;
    x.probe_running_after = probe_running;
    if (outputs.size() != n) {
      std::fprintf(stderr, "model job order broken\n");
      std::exit(2);
    }
    outputs.push_back(x.out);
    return x;
  }
};

// testbench

struct Action {
  uint64_t at_jobs;  // total jobs issued on the channel before the commit
  Cfg cfg;
  Stim stim;
  bool soft_reset = false;
  bool stimulus_only = false;
};

struct ObservedJob {
  uint32_t context, index;
  bool lock, loss, false_lock;
  int lock_state;
};

struct PendingStrobe {
  unsigned channel;
  uint32_t index;
  MfOut fresh, prev;
  std::array<unsigned, kPulses> angle;
  Cx start_ref;
};

// runs of the lock monitor reached by the random scenarios

struct RunCover {
  // by the R, B or F of the window
  std::array<int, 4> reseed{}, loss_good{}, loss_bad{}, past{}, floor3{}, floor1{};
  std::array<std::array<int, 3>, 4> short_run{};
  int lowered = 0, reach3 = 0, saturated = 0, floor_down = 0;

  // r, b and f cleared by a commit that keeps the context, and by a soft reset
  std::array<int, 3> commit{}, reset{};

  void note(const JobExpect &x, bool after_loss) {
    if (!x.judged) return;
    const unsigned r_windows = std::max(1u, x.reseed_windows), b_windows = std::max(1u, x.loss_windows);
    const unsigned f_windows = x.floor_windows;
    if (x.lock_state_before == 2) {
      if (x.false_lock && x.run_before + 1 == r_windows) reseed[x.reseed_windows]++;
      if (!x.false_lock && x.lock_state_after == 2 && x.run_before > 0 && x.run_after + 1 == x.run_before) lowered++;
      if (x.loss && !x.false_lock && x.loss_before + 1 == b_windows) (x.freq_good ? loss_good : loss_bad)[x.loss_windows]++;
      if (!x.bad && x.lock_state_after == 2 && x.loss_before > 0 && x.loss_before < b_windows)
        short_run[x.loss_windows][x.loss_before]++;
    }
    if (after_loss && x.bad) past[x.loss_windows]++;
    const bool floor_reseed = x.false_lock && !x.false_window && x.below_floor && f_windows != 0 &&
                              x.floor_before + 1 >= f_windows && x.lock_state_after == 3;
    if (floor_reseed && x.lock_state_before == 3) floor3[f_windows]++;
    if (floor_reseed && x.lock_state_before == 1) floor1[f_windows]++;
    if (f_windows == 3 && x.floor_before == 2 && x.floor_after == 3) reach3++;
    if (x.floor_before == 3 && x.below_floor && x.floor_after == 3) saturated++;
    if (x.floor_before > 0 && !x.below_floor && x.floor_after + 1 == x.floor_before) floor_down++;
  }

  void add(const RunCover &o) {
    for (int k = 0; k < 4; k++) {
      reseed[k] += o.reseed[k];
      loss_good[k] += o.loss_good[k];
      loss_bad[k] += o.loss_bad[k];
      past[k] += o.past[k];
      floor3[k] += o.floor3[k];
      floor1[k] += o.floor1[k];
      for (int l = 0; l < 3; l++) short_run[k][l] += o.short_run[k][l];
    }
    for (int k = 0; k < 3; k++) {
      commit[k] += o.commit[k];
      reset[k] += o.reset[k];
    }
    lowered += o.lowered;
    reach3 += o.reach3;
    saturated += o.saturated;
    floor_down += o.floor_down;
  }

  // every bin with its name, those that old_rules leaves out marked
  std::vector<std::tuple<std::string, int, bool>> bins() const {
    std::vector<std::tuple<std::string, int, bool>> out;
    const char *runs[3] = {"r", "b", "f"};
    for (unsigned k = 0; k < 4; k++) {
      const std::string n = std::to_string(k);
      out.emplace_back("re-seed after the run R " + n, reseed[k], true);
      out.emplace_back("loss into state 1 B " + n, loss_good[k], k < 2);
      out.emplace_back("loss into state 0 B " + n, loss_bad[k], k < 2);
      out.emplace_back("bad window after the loss B " + n, past[k], k < 2);
      for (unsigned l = 1; l < std::max(1u, k); l++)
        out.emplace_back("run of " + std::to_string(l) + " ended by a good window B " + n, short_run[k][l], false);
      if (k > 0) out.emplace_back("floor re-seed from state 3 F " + n, floor3[k], false);
      if (k > 0) out.emplace_back("floor re-seed from state 1 F " + n, floor1[k], false);
    }
    out.emplace_back("r lowered by a clean window", lowered, true);
    out.emplace_back("f reaches 3 with F 3", reach3, false);
    out.emplace_back("f held at 3", saturated, false);
    out.emplace_back("f counted down", floor_down, false);
    for (int k = 0; k < 3; k++) {
      out.emplace_back(std::string("commit with ") + runs[k] + " > 0", commit[k], k == 0);
      out.emplace_back(std::string("soft reset with ") + runs[k] + " > 0", reset[k], k == 0);
    }
    return out;
  }
};

// mid-run actions of steered channels alternate between a commit and a soft reset for each run
std::array<unsigned, 3> action_turn{};

int64_t draw_value(std::mt19937_64 &rng, int64_t base, int64_t noise) {
  const int64_t v = base + (noise ? int64_t(rng() % uint64_t(2 * noise + 1)) - noise : 0);
  return clampv(v, -131072, 131071);
}

Cx draw_cx(std::mt19937_64 &rng, const Cx &base, int64_t noise) {
  return Cx{draw_value(rng, base.i, noise), draw_value(rng, base.q, noise)};
}

MfOut draw_mf(std::mt19937_64 &rng, const Stim &s) {
  MfOut m{};
  for (int p = 0; p < kPulses; p++) {
    m.ontime[p] = draw_cx(rng, s.ontime[p], s.noise);
    m.early[p] = draw_cx(rng, s.early[p], s.noise);
    m.late[p] = draw_cx(rng, s.late[p], s.noise);
  }
  m.mid = draw_cx(rng, s.mid, s.noise);
  return m;
}

// a vector of length d at angle a, which the projection at a returns as d
Cx along(int64_t d, unsigned a) {
  a &= 15;
  if (a >= 8) {
    const Cx v = along(d, a - 8);
    return Cx{-v.i, -v.q};
  }
  return Cx{rnd(d * kCos[a], 14), rnd(d * kSin[a], 14)};
}

enum Level { kStrong, kMedium, kWeak };

// Window stimulus of a steered channel. The reference coherence of the monitor pulse sets the level:
// strong is frequency good above the floor, medium frequency good below it and weak neither. An early
// to late step on the monitor pulse puts the monitor sum in the false-lock band, one on the TED pulse
// makes the window timing bad, and the PED pulse turned by 90 degrees makes it phase bad.
struct Template {
  int level = kStrong;
  bool false_lock = false, timing_bad = false, phase_bad = false;
};

struct Steer {
  int goal = 0;  // 0 re-seed run, 1 loss run, 2 floor run
  unsigned m = 0, t = 1, p = 2;
  int64_t amplitude[3] = {}, phase_amplitude = 0, false_step = 0, timing_step = 0;
  Stim base;
  bool chosen = false, action_done = false;
  int plan = -1;  // length of the bad-window run under way in tracking

  Stim shaped(const Template &k) const {
    Stim x = base;
    x.ontime[m] = along(amplitude[k.level], x.angle[m]);
    const Cx half = k.false_lock ? along(false_step, x.angle[m]) : Cx{};
    x.late[m] = half;
    x.early[m] = Cx{-half.i, -half.q};
    const Cx slip = k.timing_bad ? along(timing_step, x.angle[t]) : Cx{};
    x.late[t] = slip;
    x.early[t] = Cx{-slip.i, -slip.q};
    x.ontime[p] = along(phase_amplitude, x.angle[p] + (k.phase_bad ? 4 : 0));
    return x;
  }
};

// Thresholds, floor and band of a steered channel between the sums of its templates. The model runs
// the channel through every change of level and random flags with the checks waived, and every edge
// is placed halfway across the gap, so that the first job of a window and the settling of the
// reference after a change of level stay on their side.
bool calibrate(const Steer &s, Cfg &cfg, unsigned weight, uint64_t seed) {
  std::mt19937_64 rng(seed);
  Cfg open = cfg;
  open.false_high = 0x7fffffffu;
  open.false_low = 0x80000000u;
  open.refine_windows = 0;
  open.floor_windows = 0;
  ChannelModel model;
  model.commit(open, true);
  std::deque<ProbeExpect> probes;
  const int64_t big = int64_t(1) << 40;
  int64_t level_min[3] = {big, big, big}, level_max[3] = {-big, -big, -big};
  int64_t timing_good = 0, timing_bad = big, phase_bad = -big, phase_good = big, outside = 0, inside = big;
  const int sign = s.false_step < 0 ? -1 : 1;

  // every ordered pair of levels
  const int order[10] = {kStrong, kStrong, kMedium, kStrong, kWeak, kMedium, kMedium, kWeak, kWeak, kStrong};
  MfOut last{};
  uint32_t n = 0;
  for (int w = 0; w < 30; w++) {
    const Template k{order[w % 10], bool(rng() & 1), bool(rng() & 1), bool(rng() & 1)};
    const Stim stim = s.shaped(k);
    for (;;) {
      const MfOut fresh = n >= 5 ? draw_mf(rng, stim) : MfOut{};
      const MfOut prev = n >= 6 ? last : MfOut{};
      last = fresh;
      const JobExpect x = model.job(0, n++, fresh, prev, stim.angle, stim.ref, weight, probes);
      if (!x.judged) continue;
      level_min[k.level] = std::min(level_min[k.level], x.reference_sum);
      level_max[k.level] = std::max(level_max[k.level], x.reference_sum);
      const int64_t timing = x.timing_sum < 0 ? -x.timing_sum : x.timing_sum;
      if (k.timing_bad) timing_bad = std::min(timing_bad, timing);
      else timing_good = std::max(timing_good, timing);
      if (k.phase_bad) phase_bad = std::max(phase_bad, x.phase_sum);
      else phase_good = std::min(phase_good, x.phase_sum);
      if (k.false_lock) inside = std::min(inside, sign * x.monitor_sum);
      else outside = std::max(outside, x.monitor_sum < 0 ? -x.monitor_sum : x.monitor_sum);
      break;
    }
  }

  const int64_t margin = 1000;
  if (level_max[kWeak] + margin > level_min[kMedium] || level_max[kMedium] + margin > level_min[kStrong] ||
      timing_good + margin > timing_bad || outside + margin > inside ||
      (kCoherent && phase_bad + margin > phase_good))
    return false;
  auto across = [](int64_t low, int64_t high) { return low + (high - low + 1) / 2; };
  cfg.freq_th = uint32_t(int32_t(across(level_max[kWeak], level_min[kMedium])));
  cfg.ref_floor = uint32_t(int32_t(across(level_max[kMedium], level_min[kStrong]) - 1));
  cfg.timing_th = uint32_t(across(timing_good, timing_bad));
  if (kCoherent) cfg.phase_th = uint32_t(int32_t(across(phase_bad, phase_good)));
  const int64_t edge = across(outside, inside);
  switch (rng() % 3) {
    case 0: cfg.band(uint32_t(edge)); break;
    default:
      cfg.false_high = sign > 0 ? uint32_t(edge) : 0x7fffffffu;
      cfg.false_low = sign > 0 ? 0x80000000u : uint32_t(int32_t(-edge));
      break;
  }
  return true;
}

class Bench {
 public:
  Bench(uint64_t seed, const std::string &name) : rng_(seed), name_(name) {
    ctx_ = std::make_unique<VerilatedContext>();
    ctx_->randReset(2);
    ctx_->randSeed(int(seed & 0x7fffffff));
    top_ = std::make_unique<Vtb_loops>(ctx_.get());
    mf_latency_ = 8 + rng_() % 52;
    vit_latency_ = 4 + rng_() % 17;
    weight_[2] = unsigned(rng_() % 32);
    weight_[3] = unsigned(rng_() % 32);
  }

  std::mt19937_64 rng_;
  std::string name_;
  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vtb_loops> top_;
  unsigned mf_latency_, vit_latency_;
  std::array<unsigned, 4> weight_{8, 20, 8, 8};
  uint64_t cycle_ = 0;
  int failures_ = 0;
  int checks_ = 0;

  // per-channel bench state
  struct Chan {
    bool active = false;
    ChannelModel model;
    Stim stim;
    std::deque<Action> actions;
    uint64_t target_jobs = 0;
    uint64_t issued = 0;
    uint32_t next_index = 0;
    int in_flight = 0;
    int64_t last_issue_slot = -100;
    bool commit_pending = false;
    MfOut last_fresh{};
    std::deque<JobExpect> expect;
    int events_lock = 0, events_loss = 0, events_false = 0;
    std::vector<ObservedJob> observed;
    std::map<std::pair<uint32_t, uint32_t>, Apply> rtl_outputs;  // (context, job) from front-end reads
    std::map<std::pair<uint32_t, uint32_t>, JobExpect> model_jobs;
    uint64_t last_done_cycle = 0;
    uint64_t pulse_cycle = UINT64_MAX;
    uint64_t start_cycle = UINT64_MAX;
    uint64_t resume_cycle = 0;
    std::unique_ptr<Steer> steer;
    RunCover cover;
    bool after_loss = false;
    uint32_t judged_context = 0;
  };
  std::array<Chan, kChannels> ch_;
  std::deque<std::pair<unsigned, JobExpect>> det_expect_channel_;
  std::deque<ProbeExpect> probe_expect_;
  std::map<uint64_t, PendingStrobe> mf_events_, vit_events_;
  unsigned rr_ = 0;
  int tight_reads_ = 0;
  double skip_probability_ = 0.0;

  struct ReadCheck {
    bool valid = false;
    unsigned channel = 0;
    Apply expect;
    bool tracked = false;
    uint32_t context = 0, job = 0;
  } read_check_;

  void fail(const char *what, unsigned channel, uint32_t index, const std::string &detail) {
    failures_++;
    if (failures_ <= print_limit) {
      std::printf("FAIL %s: %s channel %u job %u at cycle %llu: %s\n", name_.c_str(), what, channel, index,
                  (unsigned long long)cycle_, detail.c_str());
    }
  }

  void check(bool ok, const char *what, unsigned channel, uint32_t index, const std::string &detail = "") {
    checks_++;
    if (!ok) fail(what, channel, index, detail);
  }

  // start-state references are 16 bits, with the extremes drawn often
  int64_t draw_ref() {
    if (rng_() % 16 == 0) return (rng_() & 1) ? 32767 : -32768;
    return int64_t(rng_() % 65536) - 32768;
  }

  // the coherence weights are static inputs, driven every cycle
  void clear_inputs() {
    uint32_t packed = 0;
    for (unsigned p = 0; p < 4; p++) packed |= (weight_[p] & 31) << (5 * p);
    top_->profile_coherence_weight = packed;
    top_->regs_context_start = 0;
    top_->cfg_write = 0;
    top_->regs_commit_applied = 0;
    top_->mf_bmu_valid = 0;
    top_->vit_det_valid = 0;
    top_->sched_loop_read_valid = 0;
  }

  void tick() {
    top_->clk = 1;
    top_->eval();
    ctx_->timeInc(1);
    top_->clk = 0;
    top_->eval();
    ctx_->timeInc(1);
    cycle_++;
  }

  void reset() {
    clear_inputs();
    top_->rst_n = 0;
    top_->clk = 0;
    top_->eval();
    for (int k = 0; k < 4; k++) tick();
    top_->rst_n = 1;
    tick();
    check(top_->cfg_complete, "every configuration field driven", 0, 0,
          std::to_string(top_->cfg_bits) + " bits in the package");
    check(top_->errors_bits == kErrorsBits, "errors width", 0, 0);
  }

  void write_cfg(unsigned c, const Cfg &cfg) {
    top_->cfg_enable = cfg.enable;
    top_->cfg_profile = cfg.profile;
    top_->cfg_detect_mask = cfg.detect_mask;
    top_->cfg_ted_mask = cfg.ted_mask;
    top_->cfg_ped_mask = cfg.ped_mask;
    top_->cfg_fdd_pulse = cfg.fdd_pulse;
    top_->cfg_monitor_pulse = cfg.monitor_pulse;
    top_->cfg_phase_second_order = cfg.second_order;
    top_->cfg_bm_shift = cfg.bm_shift;
    top_->cfg_symrate_ksps = cfg.symrate;
    top_->cfg_sps = cfg.sps;
    top_->cfg_freq_init = cfg.freq_init;
    uint64_t shifts = 0;
    int loop = 0;
    for (const Gain *pair : {cfg.timing, cfg.freq, cfg.phase, cfg.phase_int}) {
      for (int k = 0; k < 2; k++) {
        put_bits(top_->cfg_gain_mantissa.data(), 16 * (2 * loop + k), 16, pair[k].mant);
        shifts |= uint64_t(pair[k].shift & 31) << (5 * (2 * loop + k));
      }
      loop++;
    }
    top_->cfg_gain_shift = shifts;
    top_->cfg_lock_window = cfg.window;
    top_->cfg_reseed_windows = cfg.reseed_windows;
    top_->cfg_refine_windows = cfg.refine_windows;
    top_->cfg_floor_windows = cfg.floor_windows;
    top_->cfg_loss_windows = cfg.loss_windows;
    top_->cfg_ref_floor = cfg.ref_floor;
    top_->cfg_freq_threshold = cfg.freq_th;
    top_->cfg_timing_threshold = cfg.timing_th;
    top_->cfg_phase_threshold = cfg.phase_th;
    top_->cfg_false_high = cfg.false_high;
    top_->cfg_false_low = cfg.false_low;
    top_->cfg_reseed_jump = cfg.jump;
    top_->cfg_freq_steps = cfg.steps;
    top_->cfg_freq_step_shift = cfg.step_shift;
    top_->cfg_freq_length_shift = cfg.length_shift;
    top_->cfg_freq_step_length = cfg.step_length;
    top_->cfg_probe_enable = cfg.probe_enable;
    top_->cfg_probe_select = cfg.probe_select;
    top_->cfg_probe_length = cfg.probe_length;
    top_->cfg_write = 1;
    top_->cfg_channel = c;
  }

  // one cycle: drive, clock, observe
  void step() {
    clear_inputs();

    // commits of idle channels
    int commit_channel = -1;
    for (unsigned c = 0; c < kChannels && commit_channel < 0; c++) {
      Chan &h = ch_[c];
      if (h.commit_pending && h.in_flight == 0) commit_channel = int(c);
    }
    for (unsigned c = 0; c < kChannels; c++) {
      if (ch_[c].pulse_cycle == cycle_) top_->regs_commit_applied |= 1u << c;
      if (ch_[c].start_cycle == cycle_) top_->regs_context_start |= 1u << c;
    }
    if (commit_channel >= 0) do_commit(unsigned(commit_channel));

    // strobes
    auto mf = mf_events_.find(cycle_);
    if (mf != mf_events_.end()) {
      const PendingStrobe &s = mf->second;
      top_->mf_bmu_valid = 1;
      top_->mf_bmu_job = pack_job(s.channel, s.index);
      pack_mf(top_->mf_bmu_fresh.data(), s.fresh);
      pack_mf(top_->mf_bmu_prev.data(), s.prev);
      vit_events_[cycle_ + vit_latency_] = s;
      mf_events_.erase(mf);
    } else {
      // idle inputs carry noise so that nothing depends on them
      put_bits(top_->mf_bmu_fresh.data(), 0, 32, rng_());
      top_->mf_bmu_job = rng_() & ((uint64_t(1) << 42) - 1);
    }
    auto vit = vit_events_.find(cycle_);
    if (vit != vit_events_.end()) {
      const PendingStrobe &s = vit->second;
      top_->vit_det_valid = 1;
      top_->vit_det_job = pack_job(s.channel, s.index);
      uint64_t branch = uint64_t(rng_()) & 0xff;
      for (int p = 0; p < kPulses; p++) branch |= uint64_t(s.angle[p] & 15) << (8 + 4 * p);
      branch |= (uint64_t(s.start_ref.q) & 0xffff) << 24;
      branch |= (uint64_t(s.start_ref.i) & 0xffff) << 40;
      top_->vit_det_branch = branch;
      vit_events_.erase(vit);
    }

    // grant at the first cycle of a slot
    read_check_.valid = false;
    if (cycle_ % 4 == 0) issue();

    tick();
    observe();
  }

  void do_commit(unsigned c) {
    Chan &h = ch_[c];
    Action a = h.actions.front();
    h.actions.pop_front();
    if (h.steer) h.steer->chosen = false;
    const unsigned runs[3] = {h.model.run, h.model.loss, h.model.floor};
    if (a.soft_reset) {
      for (int k = 0; k < 3; k++) h.cover.reset[k] += runs[k] > 0;
      h.model.soft_reset();
      h.next_index = 0;
      h.last_fresh = MfOut{};
      h.commit_pending = false;
      top_->regs_context_start = 1u << c;
      h.resume_cycle = cycle_ + 3;
      return;
    }
    const bool new_context = a.cfg.enable && (a.cfg.key() != h.model.cfg.key() || !h.active);
    if (new_context) h.start_cycle = cycle_ + 1;
    if (a.cfg.enable && !new_context && h.active)
      for (int k = 0; k < 3; k++) h.cover.commit[k] += runs[k] > 0;
    write_cfg(c, a.cfg);
    const bool pulse_late = rng_() & 1;
    h.model.commit(a.cfg, new_context);
    h.stim = a.stim;
    h.active = a.cfg.enable;
    if (new_context) {
      h.next_index = 0;
      h.last_fresh = MfOut{};
    }
    h.commit_pending = false;
    // the pulse comes with the write or one cycle later
    if (pulse_late) {
      h.pulse_cycle = cycle_ + 1;
    } else {
      top_->regs_commit_applied |= 1u << c;
    }
    h.resume_cycle = cycle_ + 3;
  }

  void issue() {
    if (skip_probability_ > 0 && (rng_() % 1000) < unsigned(skip_probability_ * 1000)) return;
    const int64_t slot = int64_t(cycle_ / 4);
    for (unsigned k = 0; k < kChannels; k++) {
      const unsigned c = (rr_ + 1 + k) % kChannels;
      Chan &h = ch_[c];
      if (!h.active || h.commit_pending || cycle_ < h.resume_cycle) continue;
      if (h.steer && h.issued < h.target_jobs) steer(c);
      while (!h.actions.empty() && h.actions.front().stimulus_only && h.issued >= h.actions.front().at_jobs) {
        h.stim = h.actions.front().stim;
        h.actions.pop_front();
      }
      if (!h.actions.empty() && h.issued >= h.actions.front().at_jobs) {
        h.commit_pending = true;
        continue;
      }
      if (h.issued >= h.target_jobs) continue;
      if (slot - h.last_issue_slot < 8 || h.in_flight >= 3) continue;
      rr_ = c;
      issue_job(c, slot);
      return;
    }
  }

  void issue_job(unsigned c, int64_t slot) {
    Chan &h = ch_[c];
    const uint32_t n = h.next_index++;
    if (n >= 3 && h.in_flight == 2 && cycle_ - h.last_done_cycle <= 4) tight_reads_++;
    h.issued++;
    h.in_flight++;
    h.last_issue_slot = slot;

    // front-end read of ring entry (n + 1) mod 4
    top_->sched_loop_read_valid = 1;
    top_->sched_loop_read_channel = c;
    top_->sched_loop_read_index = n & 3;
    read_check_.valid = true;
    read_check_.channel = c;
    read_check_.tracked = n >= 3;
    read_check_.context = h.model.context;
    read_check_.job = n >= 3 ? n - 3 : 0;
    read_check_.expect = n < 3 ? h.model.initial() : h.model.outputs.at(n - 3);

    // filter outputs and depth-one angles
    const MfOut fresh = n >= 5 ? draw_mf(rng_, h.stim) : MfOut{};
    const MfOut prev = n >= 6 ? h.last_fresh : MfOut{};
    h.last_fresh = fresh;
    std::array<unsigned, kPulses> angle;
    for (int p = 0; p < kPulses; p++) angle[p] = h.stim.random_angles ? unsigned(rng_() & 15) : h.stim.angle[p];

    const Cx start_ref = h.stim.fixed_ref ? h.stim.ref : Cx{draw_ref(), draw_ref()};
    JobExpect x = h.model.job(c, n, fresh, prev, angle, start_ref, weight_[h.model.cfg.profile], probe_expect_);
    if (x.judged) {
      h.cover.note(x, h.after_loss && h.judged_context == x.context);
      h.after_loss = x.loss && !x.false_lock;
      h.judged_context = x.context;
    }
    h.expect.push_back(x);
    h.model_jobs[{x.context, n}] = x;
    det_expect_channel_.push_back({c, x});
    mf_events_[cycle_ + mf_latency_] = PendingStrobe{c, n, fresh, prev, angle, start_ref};
  }

  static int64_t errors_field(const uint32_t *w, int k) { return sext(get_bits(w, kErrorsBits - 24 * (k + 1), 24), 24); }

  Apply read_apply() {
    const uint32_t *w = top_->loop_front_apply.data();
    return Apply{sext(get_bits(w, 64, 20), 20), uint32_t(get_bits(w, 32, 32)), uint32_t(get_bits(w, 0, 32))};
  }

  void observe() {
    // ring read issued in the cycle just clocked
    if (read_check_.valid) {
      const Apply got = model_only ? read_check_.expect : read_apply();
      const Apply &e = read_check_.expect;
      char buf[200];
      std::snprintf(buf, sizeof buf, "got (%lld, %08x, %08x) expected (%lld, %08x, %08x)", (long long)got.delta,
                    got.freq, got.phase, (long long)e.delta, e.freq, e.phase);
      check(got == e, "front-end read", read_check_.channel, read_check_.job, buf);
      if (read_check_.tracked) ch_[read_check_.channel].rtl_outputs[{read_check_.context, read_check_.job}] = got;
      read_check_.valid = false;
    }

    // detector outputs
    if (top_->det_loop_valid) {
      if (det_expect_channel_.empty()) {
        fail("unexpected detector strobe", 0, 0, "");
      } else {
        auto [c, x] = det_expect_channel_.front();
        det_expect_channel_.pop_front();
        const uint64_t job = top_->det_loop_job;
        const unsigned got_channel = unsigned(job >> 38) & 15;
        const uint32_t got_index = uint32_t(job >> 6);
        if (!model_only) {
          check(got_channel == c && got_index == x.index, "detector job", c, x.index);
          check(bool(top_->det_loop_errors_valid) == x.errors_valid, "errors valid", c, x.index);
        }
        if (x.errors_valid && !model_only) {
          const uint32_t *w = top_->det_loop_errors.data();
          int64_t got[7];
          for (int k = 0; k < 7; k++) got[k] = errors_field(w, k);
          const int64_t exp[7] = {x.ted, x.ped, x.fdd, x.mon, x.c_ref, x.c_phase, x.vq};
          const char *names[7] = {"e_ted", "e_ped", "e_fdd", "e_mon", "c_ref", "c_phase", "e_vq"};
          for (int k = 0; k < 7; k++) {
            char buf[120];
            std::snprintf(buf, sizeof buf, "got %lld expected %lld", (long long)got[k], (long long)exp[k]);
            check(got[k] == exp[k], names[k], c, x.index, buf);
          }
        }
      }
    }

    // monitor events
    for (unsigned c = 0; c < kChannels; c++) {
      if ((top_->monitor_regs_lock >> c) & 1) ch_[c].events_lock++;
      if ((top_->monitor_regs_loss >> c) & 1) ch_[c].events_loss++;
      if ((top_->monitor_regs_false_lock >> c) & 1) ch_[c].events_false++;
    }

    // probe results
    const uint64_t probe = top_->monitor_regs_probe;
    if (model_only) probe_expect_.clear();
    if (((probe >> 52) & 1) && !model_only) {
      const unsigned pc = unsigned(probe >> 48) & 15;
      const int64_t ps = sext(probe, 48);
      if (probe_expect_.empty()) {
        fail("unexpected probe result", pc, 0, "");
      } else {
        const ProbeExpect e = probe_expect_.front();
        probe_expect_.pop_front();
        char buf[120];
        std::snprintf(buf, sizeof buf, "got channel %u sum %lld expected channel %u sum %lld", pc, (long long)ps,
                      e.channel, (long long)e.sum);
        check(pc == e.channel && ps == e.sum, "probe result", pc, 0, buf);
      }
    }

    // write-back
    if (top_->loop_sched_done_valid) {
      const unsigned c = top_->loop_sched_done_channel;
      Chan &h = ch_[c];
      if (h.expect.empty()) {
        fail("unexpected write-back", c, 0, "");
        return;
      }
      const JobExpect x = h.expect.front();
      h.expect.pop_front();
      h.in_flight--;
      h.last_done_cycle = cycle_;
      if (model_only) {
        h.events_lock = x.lock;
        h.events_loss = x.loss;
        h.events_false = x.false_lock;
      }
      const int lock_state = model_only ? x.lock_state_after : int((top_->monitor_regs_lock_state >> (2 * c)) & 3);
      const bool running = model_only ? x.probe_running_after : bool((top_->monitor_regs_probe_running >> c) & 1);
      char buf[160];
      std::snprintf(buf, sizeof buf, "events lock %d loss %d false %d state %d probe %d, expected %d %d %d %d %d",
                    h.events_lock, h.events_loss, h.events_false, lock_state, running, x.lock, x.loss,
                    x.false_lock, x.lock_state_after, x.probe_running_after);
      check(h.events_lock == int(x.lock) && h.events_loss == int(x.loss) && h.events_false == int(x.false_lock) &&
                lock_state == x.lock_state_after && running == x.probe_running_after,
            "monitor", c, x.index, buf);
      h.observed.push_back(
          ObservedJob{x.context, x.index, h.events_lock > 0, h.events_loss > 0, h.events_false > 0, lock_state});
      h.events_lock = h.events_loss = h.events_false = 0;
    }
  }

  void run(uint64_t max_cycles) {
    const uint64_t stop = cycle_ + max_cycles;
    while (cycle_ < stop) {
      step();
      bool busy = !mf_events_.empty() || !vit_events_.empty();
      for (auto &h : ch_) {
        busy = busy || h.in_flight > 0 || h.commit_pending || (h.active && h.issued < h.target_jobs) ||
               (!h.actions.empty());
      }
      if (!busy) break;
    }
    for (int k = 0; k < 40; k++) step();
    if (cycle_ >= stop) {
      for (unsigned c = 0; c < kChannels; c++) {
        const Chan &h = ch_[c];
        std::printf("  channel %u active %d issued %llu target %llu in flight %d pending %d actions %zu\n", c,
                    h.active, (unsigned long long)h.issued, (unsigned long long)h.target_jobs, h.in_flight,
                    h.commit_pending, h.actions.size());
      }
    }
    check(cycle_ < stop, "test finished in time", 0, 0);
    check(det_expect_channel_.empty(), "all detector strobes seen", 0, 0);
    check(probe_expect_.empty(), "all probe results seen", 0, 0);
    for (unsigned c = 0; c < kChannels; c++) check(ch_[c].expect.empty(), "all write-backs seen", c, 0);
  }

  // read every ring entry of every active channel once the pipeline is empty
  void sweep_ring() {
    for (unsigned c = 0; c < kChannels; c++) {
      Chan &h = ch_[c];
      if (!h.active) continue;
      for (unsigned e = 0; e < 4; e++) {
        clear_inputs();
        top_->sched_loop_read_valid = 1;
        top_->sched_loop_read_channel = c;
        top_->sched_loop_read_index = (e + 3) & 3;
        Apply expect = h.model.initial();
        uint32_t job = 0;
        for (uint32_t m = 0; m < h.model.outputs.size(); m++) {
          if ((m & 3) == e) {
            expect = h.model.outputs[m];
            job = m;
          }
        }
        read_check_ = ReadCheck{true, c, expect, false, 0, job};
        tick();
        observe();
      }
    }
    clear_inputs();
    tick();
  }

  void start(unsigned c, const Cfg &cfg, const Stim &stim, uint64_t jobs) {
    Chan &h = ch_[c];
    h.actions.push_back(Action{h.issued, cfg, stim});
    h.commit_pending = true;
    h.target_jobs = h.issued + jobs;
  }

  void schedule_commit(unsigned c, uint64_t at_jobs, const Cfg &cfg, const Stim &stim) {
    ch_[c].actions.push_back(Action{at_jobs, cfg, stim});
  }

  // a change of stimulus alone keeps the monitor state, which a commit would clear
  void schedule_stimulus(unsigned c, uint64_t at_jobs, const Stim &stim) {
    ch_[c].actions.push_back(
        Action{at_jobs, ch_[c].actions.empty() ? ch_[c].model.cfg : ch_[c].actions.back().cfg, stim, false, true});
  }

  void schedule_soft_reset(unsigned c, uint64_t at_jobs) {
    ch_[c].actions.push_back(Action{at_jobs, ch_[c].actions.empty() ? ch_[c].model.cfg : ch_[c].actions.back().cfg,
                                    ch_[c].stim, true});
  }

  // Template of the window that the next job opens on a steered channel, or a commit or soft reset
  // while a run is under way. The lock state and runs are read from the model, which has taken
  // every job issued so far.
  void steer(unsigned c) {
    Chan &h = ch_[c];
    Steer &s = *h.steer;
    const ChannelModel &m = h.model;
    if (m.count != 0) {
      s.chosen = false;
      return;
    }
    if (s.chosen) return;
    s.chosen = true;

    const Cfg &cfg = m.cfg;
    const RunCover &own = h.cover;
    const int state = m.lock_state;
    const unsigned r_windows = std::max(1u, cfg.reseed_windows), b_windows = std::max(1u, cfg.loss_windows);
    const unsigned f_windows = cfg.floor_windows;
    if (state != 2) s.plan = -1;

    // templates
    const Template strong{kStrong}, medium{kMedium}, weak{kWeak};
    const Template medium_slip{kMedium, false, true, false};
    const Template strong_slip{kStrong, false, true, false};
    auto bad_good_frequency = [&]() {
      const bool phase = kCoherent && (rng_() & 1);
      return Template{kStrong, false, !phase, phase};
    };
    auto any_bad = [&]() {
      switch (rng_() % 3) {
        case 0: return weak;
        default: return bad_good_frequency();
      }
    };
    auto false_window = [&]() { return Template{rng_() & 1 ? kStrong : kMedium, true, false, false}; };
    auto random_window = [&]() {
      return Template{int(rng_() % 3), rng_() % 4 == 0, rng_() % 4 == 0, rng_() % 4 == 0};
    };

    // run under way: 0 r, 1 b, 2 f
    auto act = [&](int run) {
      const bool soft = action_turn[run]++ & 1;
      Cfg next = cfg;
      if (!soft) {
        next.timing[1].mant = rng_() & 0xffff;
        next.jump = rng_() % (8 * next.sps + 1);
      }
      h.actions.push_front(Action{h.issued, next, h.stim, soft});
      s.action_done = true;
    };

    Template k = state == 0 ? Template{int(rng_() % 3)} : strong;
    bool wander = false;
    if (s.goal == 0) {
      const unsigned R = cfg.reseed_windows;
      const bool met = own.reseed[R] > 0 && (r_windows < 2 || own.lowered > 0);
      wander = met && (r_windows < 2 || s.action_done);
      if (state == 2 && !met) {
        k = r_windows >= 2 && own.lowered == 0 && m.run == 1 ? strong : false_window();
      } else if (state == 2 && !wander) {
        if (m.run > 0) return act(0);
        k = false_window();
      }
    } else if (s.goal == 1) {
      const unsigned B = cfg.loss_windows;
      bool met = own.loss_good[B] > 0 && own.loss_bad[B] > 0 && own.past[B] > 0;
      int shortest = -1;
      for (unsigned l = b_windows - 1; l >= 1; l--)
        if (own.short_run[B][l] == 0) shortest = int(l);
      met = met && shortest < 0;
      wander = met && (b_windows < 2 || s.action_done);
      if (h.after_loss && own.past[B] == 0) {
        k = state == 0 ? weak : strong_slip;
      } else if (state == 2 && !met) {
        if (s.plan < 0 && m.loss == 0) s.plan = shortest > 0 ? shortest : int(b_windows);
        if (s.plan < 0 || m.loss >= unsigned(s.plan)) {
          k = strong;
          s.plan = -1;
        } else if (m.loss + 1 == b_windows) {
          const bool frequency_good = own.loss_good[B] == 0 || (own.loss_bad[B] > 0 && (rng_() & 1));
          k = frequency_good ? bad_good_frequency() : weak;
        } else {
          k = any_bad();
        }
      } else if (state == 2 && !wander) {
        if (m.loss > 0) return act(1);
        k = any_bad();
      }
    } else {
      const unsigned F = f_windows;
      const unsigned f = m.floor;
      bool met = own.floor_down > 0;
      if (F == 0) met = met && own.saturated > 0;
      if (F != 0) met = met && own.floor3[F] > 0 && own.floor1[F] > 0;
      if (F == 3) met = met && own.reach3 > 0;
      wander = met && s.action_done;
      if (state == 2 && !wander) {
        k = weak;
      } else if (state == 3 && !met) {
        if (F == 0) {
          k = own.saturated == 0 || f == 0 ? weak : strong;
        } else if (own.floor3[F] == 0) {
          k = weak;
        } else if (F == 3 && own.reach3 == 0) {
          k = f < 2 ? weak : medium;
        } else if (own.floor1[F] == 0) {
          k = medium;
        } else {
          k = f > 0 ? strong : (F == 1 ? medium : weak);
        }
      } else if (state == 1 && !met) {
        if (F == 0) {
          k = own.saturated == 0 || f == 0 ? medium_slip : strong_slip;
        } else if (own.floor1[F] == 0 || own.floor3[F] == 0 || (F == 3 && own.reach3 == 0)) {
          k = f + 1 >= F ? medium : medium_slip;
        } else {
          k = f > 0 ? strong_slip : medium_slip;
        }
      } else if ((state == 3 || state == 1) && !wander) {
        if (f > 0) return act(2);
        k = state == 1 ? medium_slip : (F == 1 ? medium : weak);
      }
    }
    if (wander) {
      if (rng_() % 16 == 0) {
        const bool soft = rng_() % 3 == 0;
        Cfg next = cfg;
        next.timing[0].mant = rng_() & 0xffff;
        h.actions.push_front(Action{h.issued, next, h.stim, soft});
        return;
      }
      k = random_window();
    }
    h.stim = s.shaped(k);
  }
};

// configurations

Cfg base_cfg() {
  Cfg c;
  c.window = 16;
  c.timing[0] = {4000, 14};
  c.timing[1] = {2000, 14};
  c.freq[0] = {3000, 10};
  c.freq[1] = {1000, 10};
  c.phase[0] = {5000, 12};
  c.phase[1] = {2500, 12};
  c.phase_int[0] = {300, 12};
  c.phase_int[1] = {100, 12};
  return c;
}

Stim quiet_stim() {
  Stim s;
  s.noise = 0;
  s.random_angles = false;
  s.angle = {0, 0, 0, 0};
  return s;
}

// band, run and schedule values, drawn toward their edges
void random_lock_fields(Cfg &c, std::mt19937_64 &rng) {
  auto edge = [&]() -> uint32_t {
    switch (rng() % 8) {
      case 0: return 0x7fffffffu;
      case 1: return 0x80000000u;
      case 2: return uint32_t(int32_t(rng() % 5) - 2);
      case 3: return uint32_t(rng());
      default: {
        const unsigned bits = 6 + rng() % 20;
        const int64_t v = int64_t((uint64_t(1) << bits) | (rng() & ((uint64_t(1) << bits) - 1)));
        return uint32_t(rng() & 1 ? v : -v);
      }
    }
  };
  switch (rng() % 8) {
    case 0:
    case 1:
    case 2:
      c.false_high = 0x7fffffffu;
      c.false_low = 0x80000000u;
      break;
    case 3:
    case 4:
    case 5: c.band(uint32_t(1 + rng() % 2000000)); break;
    default:
      c.false_high = edge();
      c.false_low = edge();
      break;
  }
  c.reseed_windows = rng() & 3;
  switch (rng() % 8) {
    case 0:
    case 1:
    case 2:
    case 3:
    case 4: c.refine_windows = 0; break;
    case 5:
    case 6: c.refine_windows = 1 + rng() % 3; break;
    default: c.refine_windows = 1 + rng() % 15; break;
  }
  const unsigned pick = rng() % 4;
  c.steps = pick < 2 ? 0 : (pick == 2 ? 7 : 1 + rng() % 6);
  c.step_shift = rng() & 3;
  c.length_shift = rng() & 3;
  const unsigned lengths[8] = {0, 0, 1, 1, 2, 16, 0, 1};
  c.step_length = lengths[rng() % 8];
  if (rng() % 12 == 0) c.step_length = rng() % 300;
  if (rng() % 16 == 0) c.step_length = 65535;
  if (rng() % 4 == 0) c.freq[0].shift = 28 + rng() % 4;

  // floor and loss runs, the floor often near the window sums
  c.floor_windows = rng() % 3 == 0 ? 0 : rng() & 3;
  c.loss_windows = rng() & 3;
  switch (rng() % 6) {
    case 0: c.ref_floor = 0x80000000u; break;
    case 1: c.ref_floor = 0x7fffffffu; break;
    case 2: c.ref_floor = edge(); break;
    default: c.ref_floor = uint32_t(int32_t(rng() % 4000001) - 2000000); break;
  }
  if (old_rules) {
    c.floor_windows = 0;
    c.loss_windows &= 1;
  }
}

Cfg random_cfg(std::mt19937_64 &rng) {
  Cfg c;
  c.profile = rng() & 3;
  c.detect_mask = 1 + rng() % 15;
  c.ted_mask = rng() & 15;
  c.ped_mask = rng() & 15;
  c.fdd_pulse = rng() & 3;
  c.monitor_pulse = rng() & 3;
  c.second_order = rng() & 1;
  c.symrate = 50 + rng() % 9950;
  c.sps = 0x4000 + rng() % 0x4001;
  c.freq_init = uint32_t(rng());
  for (Gain *pair : {c.timing, c.freq, c.phase, c.phase_int}) {
    for (int k = 0; k < 2; k++) {
      pair[k].mant = rng() & 0xffff;
      pair[k].shift = (rng() % 4 == 0) ? rng() % 32 : 10 + rng() % 14;
    }
  }
  c.window = 16 + rng() % (rng() % 4 == 0 ? 48 : 8);
  auto threshold = [&]() -> uint32_t {
    switch (rng() % 12) {
      case 0: return 0;
      case 1: return 0xffffffffu;
      case 2: return 0x80000000u;
      case 3: return 0x7fffffffu;
      case 4: return uint32_t(-int32_t(rng() % 100000));
      default: {
        const unsigned bits = 6 + rng() % 20;
        return uint32_t((uint64_t(1) << bits) | (rng() & ((uint64_t(1) << bits) - 1)));
      }
    }
  };
  c.freq_th = threshold();
  c.timing_th = threshold();
  c.phase_th = threshold();
  random_lock_fields(c, rng);
  c.jump = rng() % (8 * c.sps + 1);
  c.probe_enable = rng() % 6 == 0;
  c.probe_select = rng() & 3;
  c.probe_length = rng() % 80;
  return c;
}

Stim random_stim(std::mt19937_64 &rng) {
  Stim s;
  const int64_t levels[4] = {131071, 20000, 2000, 100};
  s.noise = levels[rng() % 4];
  for (int p = 0; p < kPulses; p++) {
    s.ontime[p] = Cx{int64_t(rng() % 60001) - 30000, int64_t(rng() % 60001) - 30000};
    s.early[p] = Cx{int64_t(rng() % 2001) - 1000, int64_t(rng() % 2001) - 1000};
    s.late[p] = Cx{int64_t(rng() % 2001) - 1000, int64_t(rng() % 2001) - 1000};
  }
  s.mid = Cx{int64_t(rng() % 2001) - 1000, int64_t(rng() % 2001) - 1000};
  s.random_angles = rng() & 1;
  for (int p = 0; p < kPulses; p++) s.angle[p] = rng() & 15;
  return s;
}

struct Result {
  int passed = 0, failed = 0;
  void add(const std::string &name, bool ok, int checks) {
    std::printf("%s %s (%d checks)\n", ok ? "PASS" : "FAIL", name.c_str(), checks);
    (ok ? passed : failed)++;
  }
};

// false lock from the first window of state 3 on: every judged window re-seeds, the state stays 3
// and the next window starts ten jobs later
void test_false_lock(Result &r, uint64_t seed) {
  Bench b(seed, "false_lock");
  b.reset();
  Cfg c = base_cfg();
  c.window = 16;
  c.freq_th = 1000;
  c.timing_th = 0xffffffffu;
  c.band(1000);
  c.ted_mask = 1;
  c.monitor_pulse = 1;
  c.jump = 4000;
  Stim s = quiet_stim();
  s.noise = 3;
  s.ontime[1] = Cx{20000, 5000};
  s.late[1] = Cx{9000, -3000};
  s.early[1] = Cx{-9000, 3000};
  b.start(3, c, s, 200);
  b.run(200000);
  b.sweep_ring();
  const auto &obs = b.ch_[3].observed;
  std::vector<uint32_t> reseeds;
  int state3_at = -1, state1_at = -1;
  for (const auto &o : obs) {
    if (o.false_lock) reseeds.push_back(o.index);
    if (o.lock_state == 3 && state3_at < 0) state3_at = int(o.index);
    if (o.lock_state == 1 && state1_at < 0) state1_at = int(o.index);
  }
  b.check(state3_at == 9 + 16 - 1, "first window judged at job 24", 3, uint32_t(state3_at));
  b.check(state1_at < 0, "false lock keeps state 3", 3, uint32_t(state1_at));
  b.check(reseeds.size() >= 5, "re-seeds seen", 3, uint32_t(reseeds.size()));
  if (!reseeds.empty()) b.check(reseeds[0] == 24 + 16, "first re-seed at job 40", 3, reseeds[0]);
  for (size_t k = 1; k < reseeds.size(); k++) {
    b.check(reseeds[k] - reseeds[k - 1] == 16 + 9, "re-seed spacing W + 9", 3, reseeds[k]);
  }
  for (uint32_t n : reseeds) {
    auto it = b.ch_[3].rtl_outputs.find({1, n});
    b.check(it != b.ch_[3].rtl_outputs.end() && it->second.delta >= 4000 - 65536, "jump in delta", 3, n);
  }
  r.add(b.name_, b.failures_ == 0, b.checks_);
}

// lock with the minimum window, then a commit without a new context holds
// off nine jobs
void test_commit_holdoff(Result &r, uint64_t seed) {
  Bench b(seed, "commit_holdoff");
  b.reset();
  Cfg c = base_cfg();
  c.window = 64;
  c.freq_th = 0x7fffffffu;
  Stim s = quiet_stim();
  s.noise = 200;
  s.ontime[0] = Cx{20000, 5000};
  b.start(5, c, s, 60);
  Cfg d = c;
  d.window = 16;
  d.freq_th = 1000;
  d.timing[0].mant = 1234;
  b.schedule_commit(5, 60, d, s);
  b.ch_[5].target_jobs = 120;
  b.run(200000);
  b.sweep_ring();
  int first_state3 = -1;
  for (const auto &o : b.ch_[5].observed) {
    if (o.lock_state == 3 && first_state3 < 0) first_state3 = int(o.index);
  }
  b.check(first_state3 == 60 + 9 + 16 - 1, "first window after commit judged at n0 + 24", 5,
          uint32_t(first_state3));
  r.add(b.name_, b.failures_ == 0, b.checks_);
}

// walk through states 0, 3, 1 and 2 with windows of 16 and every judgement
// passing, and check each loop's gain or hold against the state of the job
void test_lock_walk(Result &r, uint64_t seed) {
  Bench b(seed, "lock_walk");
  b.reset();
  const unsigned c = 12;
  Cfg cfg = base_cfg();
  cfg.window = 16;
  cfg.freq_th = 1000;
  cfg.timing_th = 0xffffffffu;
  cfg.phase_th = 1000;
  cfg.ted_mask = 1;
  cfg.ped_mask = 1;
  cfg.fdd_pulse = 2;
  cfg.freq_init = 0x12345678u;
  Stim s = quiet_stim();
  s.noise = 4000;
  s.ontime[0] = Cx{20000, -7000};
  s.ontime[2] = Cx{15000, 9000};
  s.mid = Cx{3000, -2000};
  b.start(c, cfg, s, 96);
  b.run(300000);
  b.sweep_ring();

  // state read by job n: judgements at jobs 24, 40 and 56
  auto state_of = [](uint32_t n) { return n <= 24 ? 0 : (n <= 40 ? 3 : (n <= 56 ? 1 : 2)); };
  auto &h = b.ch_[c];
  for (const auto &o : h.observed) {
    if (o.index == 24) b.check(o.lock_state == 3, "state 3 after job 24", c, o.index);
    if (o.index == 40) b.check(o.lock_state == 1, "state 1 after job 40", c, o.index);
    if (o.index == 56) b.check(o.lock_state == 2 && o.lock, "state 2 and lock after job 56", c, o.index);
    if (o.index != 24 && o.index != 40 && o.index != 56 && o.index > 0) {
      b.check(o.lock_state == state_of(o.index), "state between judgements", c, o.index);
    }
  }

  int distinct[4] = {0, 0, 0, 0};
  int checked[4] = {0, 0, 0, 0};
  int64_t integrator = 0;
  for (uint32_t n = 6; n < 92; n++) {
    auto x = h.model_jobs.find({1, n});
    auto cur = h.rtl_outputs.find({1, n});
    auto prv = h.rtl_outputs.find({1, n - 1});
    if (x == h.model_jobs.end() || cur == h.rtl_outputs.end() || prv == h.rtl_outputs.end()) {
      b.fail("job outputs missing", c, n, "");
      continue;
    }
    const int state = state_of(n);
    const int64_t acquire = gain(x->second.fdd, cfg.freq[0]);
    const int64_t track = gain(x->second.fdd, cfg.freq[1]);
    int64_t step = 0;
    if (state == 0) {
      step = acquire;
    } else if (state == 3) {
      step = track;
    } else if (!kCoherent) {
      step = gain(x->second.vq, cfg.freq[1]);
    }
    if (acquire != track) distinct[state]++;
    checked[state]++;
    char buf[160];
    std::snprintf(buf, sizeof buf, "state %d: frequency step %08x expected %08x", state,
                  uint32_t(cur->second.freq - prv->second.freq), uint32_t(step));
    b.check(cur->second.freq - prv->second.freq == uint32_t(step), "frequency loop", c, n, buf);

    const int64_t delta = clampv(gain(x->second.ted, cfg.timing[state == 2 ? 1 : 0]), -65536, 65536);
    b.check(cur->second.delta == sext(uint64_t(delta), 20), "timing gain", c, n);

    int64_t phase_step = 0;
    if (state == 0) integrator = 0;
    if (kCoherent && state != 0) {
      if (state != 2) integrator = sat(integrator + gain(x->second.ped, cfg.phase_int[0]), 32);
      phase_step = gain(x->second.ped, cfg.phase[state == 2 ? 1 : 0]) + integrator;
    }
    b.check(cur->second.phase - prv->second.phase == uint32_t(phase_step), "phase loop", c, n);
  }
  for (int state : {0, 3, 1, 2}) {
    b.check(checked[state] >= 14, "jobs checked in each state", c, uint32_t(checked[state]));
    b.check(distinct[state] >= 8, "acquisition and tracking gains differ", c, uint32_t(distinct[state]));
  }
  r.add(b.name_, b.failures_ == 0, b.checks_);
}

// loss of lock from tracking, plain and through a false lock
void test_loss(Result &r, uint64_t seed) {
  Bench b(seed, "loss");
  b.reset();
  const unsigned c = 11;
  Cfg cfg = base_cfg();
  cfg.freq_th = 1000;
  cfg.timing_th = 5000;
  cfg.phase_th = 1000;
  cfg.ted_mask = 1;
  cfg.ped_mask = 2;
  cfg.monitor_pulse = 1;
  cfg.jump = 1000;
  Stim quiet = quiet_stim();
  quiet.noise = 2;
  quiet.ontime[1] = Cx{30000, -8000};
  quiet.late[1] = Cx{6000, 2000};
  quiet.early[1] = Cx{-6000, -2000};
  Stim late = quiet;
  late.late[0] = Cx{30000, 0};
  Stim rotated = quiet;
  rotated.ontime[1] = Cx{8000, 30000};
  Stim noise = quiet;
  noise.noise = 60000;
  noise.ontime[1] = Cx{};
  noise.random_angles = true;
  b.start(c, cfg, quiet, 60);
  b.schedule_commit(c, 60, cfg, late);
  b.schedule_commit(c, 120, cfg, quiet);
  b.schedule_commit(c, 180, cfg, rotated);
  b.schedule_commit(c, 240, cfg, quiet);
  Cfg falsecfg = cfg;
  falsecfg.band(1000);
  b.schedule_commit(c, 300, falsecfg, quiet);
  b.schedule_commit(c, 360, cfg, quiet);
  b.schedule_commit(c, 420, cfg, noise);
  b.ch_[c].target_jobs = 480;
  b.run(400000);
  b.sweep_ring();
  int timing_loss = 0, phase_loss = 0, false_loss = 0, frequency_loss = 0, locks = 0;
  for (const auto &o : b.ch_[c].observed) {
    locks += o.lock;
    if (o.loss && o.false_lock) false_loss++;
    if (o.loss && !o.false_lock && o.lock_state == 0) frequency_loss++;
    if (o.loss && !o.false_lock && o.lock_state == 1) (o.index < 120 ? timing_loss : phase_loss)++;
  }
  b.check(locks >= (kCoherent ? 4 : 3), "locked after every loss", c, uint32_t(locks));
  b.check(timing_loss == 1, "timing loss", c, uint32_t(timing_loss));
  b.check(!kCoherent || phase_loss == 1, "phase loss", c, uint32_t(phase_loss));
  b.check(false_loss >= 1, "false lock in tracking", c, uint32_t(false_loss));
  b.check(frequency_loss == 1, "frequency loss on noise", c, uint32_t(frequency_loss));
  r.add(b.name_, b.failures_ == 0, b.checks_);
}

// a probe on each detector freezes the monitor and the selected loop
//
// The FDD probe runs on two channels, one held in state 3 by a frequency threshold that no window
// meets and one that has locked, so that the phase loop it must freeze is running on both.
void test_probe(Result &r, uint64_t seed, unsigned select) {
  const char *names[4] = {"probe_ted", "probe_ped", "probe_fdd", "probe_monitor"};
  Bench b(seed, names[select]);
  b.reset();
  Cfg cfg = base_cfg();
  cfg.window = 16;
  cfg.freq_th = select == 2 ? 0x7fffffffu : 0;
  cfg.timing_th = 0xffffffffu;
  cfg.phase_th = 0;
  cfg.ted_mask = 3;
  cfg.ped_mask = 6;
  cfg.monitor_pulse = 2;
  cfg.fdd_pulse = 1;
  cfg.second_order = true;
  Stim s = random_stim(b.rng_);
  s.noise = 3000;
  s.random_angles = false;
  s.ontime[2] = Cx{25000, -12000};

  // the lock walk's channel, which tracks from job 56
  Cfg tracking = cfg;
  tracking.freq_th = 1000;
  tracking.phase_th = 1000;
  tracking.ted_mask = 1;
  tracking.ped_mask = 1;
  tracking.monitor_pulse = 0;
  tracking.fdd_pulse = 2;
  tracking.freq_init = 0x12345678u;
  Stim locked = quiet_stim();
  locked.noise = 4000;
  locked.ontime[0] = Cx{20000, -7000};
  locked.ontime[2] = Cx{15000, 9000};
  locked.mid = Cx{3000, -2000};

  // channel and the lock state that it must read through the probe
  std::vector<std::pair<unsigned, int>> channels = {{7, select == 2 ? 3 : -1}};
  if (select == 2) channels.push_back({8, 2});
  for (const auto &[c, state] : channels) {
    const Cfg &own = state == 2 ? tracking : cfg;
    const Stim &stim = state == 2 ? locked : s;
    b.start(c, own, stim, 70);
    Cfg probe = own;
    probe.probe_enable = true;
    probe.probe_select = select;
    probe.probe_length = 30;
    b.schedule_commit(c, 70, probe, stim);
    Cfg after = probe;
    after.probe_enable = false;
    b.schedule_commit(c, 140, after, stim);
    b.ch_[c].target_jobs = 200;
  }
  b.run(300000);
  b.sweep_ring();

  for (const auto &[c, required] : channels) {
    auto &h = b.ch_[c];
    const Cfg &own = h.model.cfg;
    int probe_jobs = 0, held = 0;
    int64_t last_probe = -1;
    for (const auto &[key, x] : h.model_jobs) {
      auto cur = h.rtl_outputs.find(key);
      auto prv = h.rtl_outputs.find({key.first, key.second - 1});
      const bool observed = x.errors_valid && cur != h.rtl_outputs.end() && prv != h.rtl_outputs.end();

      // integrator implied by the phase step of every job whose phase loop runs
      const bool phase_frozen = x.probe_running_before && (x.probe_select == 1 || x.probe_select == 2);
      if (observed && kCoherent && x.lock_state_before != 0 && !phase_frozen) {
        const int64_t proportional = gain(x.ped, own.phase[x.lock_state_before == 2 ? 1 : 0]);
        const uint32_t implied = cur->second.phase - prv->second.phase - uint32_t(proportional);
        char buf[120];
        std::snprintf(buf, sizeof buf, "implied integrator %08x expected %08x", implied, uint32_t(x.integrator));
        b.check(implied == uint32_t(x.integrator), "phase integrator", c, key.second, buf);
        held += last_probe >= 0 && key.second > last_probe;
      }

      if (!x.probe_running_before || !x.errors_valid) continue;
      probe_jobs++;
      last_probe = key.second;
      if (!observed) continue;
      char buf[160];
      std::snprintf(buf, sizeof buf, "state %d: phase %08x then %08x, frequency %08x then %08x", x.lock_state_before,
                    prv->second.phase, cur->second.phase, prv->second.freq, cur->second.freq);
      if (select == 0) b.check(cur->second.delta == 0, "timing loop frozen", c, key.second);
      if (select == 1 || select == 2)
        b.check(cur->second.phase == prv->second.phase, "phase loop frozen", c, key.second, buf);
      if (select == 2) b.check(cur->second.freq == prv->second.freq, "frequency loop frozen", c, key.second, buf);
    }
    b.check(probe_jobs == 30, "probe covered 30 jobs", c, uint32_t(probe_jobs));
    if (select == 1 || select == 2)
      b.check(!kCoherent || held > 0, "phase integrator after the probe", c, uint32_t(held));
    auto before = h.model_jobs.find({1, 69});
    const int state = before == h.model_jobs.end() ? -1 : before->second.lock_state_after;
    bool loop_running = state >= 0;
    if (select == 1) loop_running = state > 0 || !kCoherent;
    if (select == 2) loop_running = state == required;
    char buf[80];
    std::snprintf(buf, sizeof buf, "state %d before the probe", state);
    b.check(loop_running, "selected loop running before the probe", c, 69, buf);
    int state_before = -1;
    for (const auto &o : h.observed) {
      auto x = h.model_jobs.find({o.context, o.index});
      if (x != h.model_jobs.end() && x->second.probe_running_before) {
        if (state_before >= 0) b.check(o.lock_state == state_before, "monitor frozen", c, o.index);
        b.check(!o.lock && !o.loss && !o.false_lock, "no events while probing", c, o.index);
      }
      state_before = o.lock_state;
    }
  }
  r.add(b.name_, b.failures_ == 0, b.checks_);
}

// phase loop through states 3, 1 and 2 and back to 0: the integrator runs in states 3 and 1, and in
// state 2 only when the loop is second order, a first-order loop still adding the held integrator;
// it is cleared in state 0
void test_phase_loop(Result &r, uint64_t seed, bool second_order) {
  Bench b(seed, second_order ? "second_order" : "first_order_tracking");
  b.reset();
  Cfg cfg = base_cfg();
  cfg.freq_th = 1000;
  cfg.timing_th = 0xffffffffu;
  cfg.phase_th = 1000;
  cfg.second_order = second_order;
  cfg.phase[0] = {20000, 8};
  cfg.phase[1] = {9000, 8};
  cfg.phase_int[0] = {30000, 6};
  cfg.phase_int[1] = {12000, 6};
  cfg.ped_mask = 1;
  Stim s = quiet_stim();
  s.noise = 500;
  s.ontime[0] = Cx{1000, 60000};
  b.start(2, cfg, s, 100);
  Stim settled = s;
  settled.ontime[0] = Cx{60000, 1000};
  b.schedule_commit(2, 100, cfg, settled);
  Cfg deaf = cfg;
  deaf.freq_th = 0x7fffffffu;
  b.schedule_commit(2, 200, deaf, settled);
  b.ch_[2].target_jobs = 270;
  b.run(300000);
  b.sweep_ring();

  auto &h = b.ch_[2];
  int checked[4] = {0, 0, 0, 0};
  int64_t integrator = 0;
  for (uint32_t n = 6; n < 266; n++) {
    auto x = h.model_jobs.find({1, n});
    auto cur = h.rtl_outputs.find({1, n});
    auto prv = h.rtl_outputs.find({1, n - 1});
    if (x == h.model_jobs.end() || cur == h.rtl_outputs.end() || prv == h.rtl_outputs.end()) {
      b.fail("job outputs missing", 2, n, "");
      continue;
    }
    const int state = x->second.lock_state_before;
    const uint32_t step = cur->second.phase - prv->second.phase;
    if (!kCoherent || state == 0) {
      b.check(step == 0, "phase held", 2, n);
      integrator = 0;
      checked[0] += state == 0;
      continue;
    }
    const int g = state == 2 ? 1 : 0;
    if (state != 2 || second_order) integrator = sat(integrator + gain(x->second.ped, cfg.phase_int[g]), 32);
    const uint32_t expect = uint32_t(gain(x->second.ped, cfg.phase[g])) + uint32_t(integrator);
    char buf[120];
    std::snprintf(buf, sizeof buf, "state %d: phase step %08x expected %08x", state, step, expect);
    b.check(step == expect, "second-order phase step", 2, n, buf);
    checked[state]++;
  }
  if (kCoherent) {
    for (int state : {0, 3, 1, 2})
      b.check(checked[state] >= 14, "second-order jobs in each state", 2, uint32_t(checked[state]));
    b.check(integrator != 0, "integrator moved", 2, 0);
  }
  r.add(b.name_, b.failures_ == 0, b.checks_);
}

// a commit without the enable lets a probe finish its own length, and a soft reset ends a probe
// without a result and starts a new context
void test_probe_commits(Result &r, uint64_t seed) {
  Bench b(seed, "probe_commits");
  b.reset();
  const unsigned c = 14;
  Cfg cfg = base_cfg();
  cfg.freq_th = 1000;
  cfg.timing_th = 0xffffffffu;
  cfg.phase_th = 1000;
  cfg.monitor_pulse = 1;
  Stim s = quiet_stim();
  s.noise = 2000;
  s.ontime[0] = Cx{20000, 3000};
  s.ontime[1] = Cx{20000, 5000};
  b.start(c, cfg, s, 70);
  Cfg probe = cfg;
  probe.probe_enable = true;
  probe.probe_select = 0;
  probe.probe_length = 40;
  b.schedule_commit(c, 70, probe, s);
  Cfg plain = cfg;
  plain.probe_select = 2;
  plain.probe_length = 5;
  b.schedule_commit(c, 90, plain, s);
  Cfg again = probe;
  again.probe_select = 3;
  again.probe_length = 50;
  b.schedule_commit(c, 150, again, s);
  b.schedule_soft_reset(c, 170);
  b.ch_[c].target_jobs = 260;
  b.run(400000);
  b.sweep_ring();

  auto &h = b.ch_[c];
  int frozen = 0;
  for (uint32_t n = 70; n < 110; n++) {
    auto cur = h.rtl_outputs.find({1, n});
    if (cur != h.rtl_outputs.end() && cur->second.delta == 0) frozen++;
  }
  b.check(frozen == 40, "timing frozen for the latched 40 jobs", c, uint32_t(frozen));
  auto after = h.rtl_outputs.find({1, 112});
  b.check(after != h.rtl_outputs.end() && after->second.delta != 0, "timing runs after the probe", c, 112);
  b.check(h.model.context == 2 && h.model.outputs.size() == 90, "new context after the soft reset", c,
          uint32_t(h.model.outputs.size()));
  int state_after_reset = -1;
  for (const auto &o : h.observed)
    if (o.context == 2 && o.index == 30) state_after_reset = o.lock_state;
  b.check(state_after_reset == 3, "monitor restarted by the soft reset", c, uint32_t(state_after_reset));
  r.add(b.name_, b.failures_ == 0, b.checks_);
}

// every fall-back row of the state table, driven by threshold commits that keep the context
void test_fall_back(Result &r, uint64_t seed) {
  Bench b(seed, "fall_back");
  b.reset();
  const unsigned c = 6;
  Cfg good = base_cfg();
  good.window = 16;
  good.freq_th = 1000;
  good.timing_th = 0xffffffffu;
  good.phase_th = 1000;
  good.ted_mask = 1;
  good.ped_mask = 1;
  good.monitor_pulse = 1;
  good.jump = 2000;
  Stim s = quiet_stim();
  s.noise = 3;
  s.ontime[0] = Cx{20000, 3000};
  s.ontime[1] = Cx{20000, 5000};
  s.late[1] = Cx{9000, -3000};
  s.early[1] = Cx{-9000, 3000};
  Cfg phase_bad = good;
  phase_bad.phase_th = 0x7fffffffu;
  Cfg timing_bad = good;
  timing_bad.timing_th = 0;
  Cfg frequency_bad = good;
  frequency_bad.freq_th = 0x7fffffffu;
  Cfg false_lock = good;
  false_lock.band(1000);

  // commit job, configuration
  const std::vector<std::pair<uint64_t, Cfg>> commits = {
      {70, phase_bad},  {100, timing_bad},    {130, good}, {160, timing_bad},    {190, frequency_bad}, {240, good},
      {290, frequency_bad}, {320, good}, {350, frequency_bad}, {380, good}, {440, false_lock}, {500, phase_bad},
      {530, false_lock}};
  b.start(c, good, s, 70);
  for (const auto &[at, cfg] : commits) b.schedule_commit(c, at, cfg, s);
  b.ch_[c].target_jobs = 560;
  b.run(600000);
  b.sweep_ring();

  // judged job, state after, lock, loss, re-seed
  struct Step {
    uint32_t job;
    int state;
    bool lock, loss, reseed;
  };
  std::vector<Step> expect = {{24, 3, 0, 0, 0},  {40, 1, 0, 0, 0},  {56, 2, 1, 0, 0},  {94, 1, 0, 1, 0},
                              {124, 1, 0, 0, 0}, {154, 2, 1, 0, 0}, {184, 1, 0, 1, 0}, {214, 0, 0, 0, 0},
                              {230, 3, 0, 0, 0}, {264, 1, 0, 0, 0}, {280, 2, 1, 0, 0}, {314, 0, 0, 1, 0},
                              {344, 3, 0, 0, 0}, {374, 3, 0, 0, 0}, {404, 1, 0, 0, 0}, {420, 2, 1, 0, 0},
                              {464, 1, 0, 1, 1}, {489, 1, 0, 0, 1}, {524, 3, 0, 0, 0}, {554, 3, 0, 0, 1}};
  if (!kCoherent) {
    // phase good always holds, so tracking lasts until the timing commit
    expect[3] = {94, 2, 0, 0, 0};
    expect[4] = {124, 1, 0, 1, 0};
    expect[18] = {524, 2, 1, 0, 0};
    expect[19] = {554, 1, 0, 1, 1};
  }
  auto &h = b.ch_[c];
  int state = 0;
  size_t next = 0;
  for (const auto &o : h.observed) {
    if (o.index < 6) continue;
    const bool change = o.lock_state != state || o.lock || o.loss || o.false_lock;
    if (next < expect.size() && o.index == expect[next].job) {
      const Step &e = expect[next++];
      char buf[160];
      std::snprintf(buf, sizeof buf, "state %d lock %d loss %d re-seed %d, expected %d %d %d %d", o.lock_state, o.lock,
                    o.loss, o.false_lock, e.state, e.lock, e.loss, e.reseed);
      b.check(o.lock_state == e.state && o.lock == e.lock && o.loss == e.loss && o.false_lock == e.reseed,
              "judgement", c, o.index, buf);
    } else {
      b.check(!change, "no change between judgements", c, o.index);
    }
    state = o.lock_state;
  }
  b.check(next == expect.size(), "every judgement seen", c, uint32_t(next));
  r.add(b.name_, b.failures_ == 0, b.checks_);
}

// full-scale gains saturate the 32-bit gain output and the timing clamp
void test_gain_saturation(Result &r, uint64_t seed) {
  Bench b(seed, "gain_saturation");
  b.reset();
  Cfg cfg = base_cfg();
  for (Gain *pair : {cfg.timing, cfg.freq, cfg.phase, cfg.phase_int}) {
    pair[0] = {0xffff, 0};
    pair[1] = {0xffff, 1};
  }
  cfg.second_order = true;
  cfg.freq_th = 0;
  cfg.timing_th = 0xffffffffu;
  cfg.phase_th = 0;
  cfg.ted_mask = 15;
  cfg.ped_mask = 15;
  Stim s;
  s.noise = 131071;
  s.random_angles = false;
  s.ontime[0] = Cx{131071, 0};
  b.start(9, cfg, s, 150);
  b.run(300000);
  b.sweep_ring();
  int saturated = 0;
  int phase_jobs = 0;
  for (const auto &[key, x] : b.ch_[9].model_jobs) {
    saturated += x.gain_saturated;
    phase_jobs += x.errors_valid && x.lock_state_before != 0;
  }
  b.check(saturated > 50, "gains saturated", 9, uint32_t(saturated));
  b.check(phase_jobs > 20, "jobs past frequency acquisition", 9, uint32_t(phase_jobs));
  r.add(b.name_, b.failures_ == 0, b.checks_);
}

// schedule checks

// counted jobs of the whole schedule, its last step included
uint64_t schedule_jobs(const Cfg &c) {
  uint64_t jobs = 0;
  for (unsigned k = 0; k <= c.steps; k++) jobs += uint64_t(std::max(1u, c.step_length)) << (k * c.length_shift);
  return jobs;
}

// first state 3 of a context, counted job c being job 8 + c
uint32_t schedule_end(const Cfg &c) {
  const uint64_t windows = std::max<uint64_t>(1, (schedule_jobs(c) + c.window - 1) / c.window);
  return uint32_t(8 + windows * c.window);
}

Cfg schedule_cfg(unsigned steps, unsigned step_shift, unsigned length_shift, unsigned step_length) {
  Cfg c = base_cfg();
  c.freq_th = 0x7fffffffu;
  c.timing_th = 0xffffffffu;
  c.freq[0] = {40000, 10};
  c.fdd_pulse = 1;
  c.steps = steps;
  c.step_shift = step_shift;
  c.length_shift = length_shift;
  c.step_length = step_length;
  return c;
}

Stim schedule_stim() {
  Stim s = quiet_stim();
  s.noise = 3000;
  s.mid = Cx{20000, -9000};
  s.ontime[1] = Cx{25000, 12000};
  s.early[1] = Cx{-4000, 6000};
  s.late[1] = Cx{7000, -2000};
  return s;
}

// first job of the context whose write-back shows the state
int first_state(const Bench::Chan &h, uint32_t context, int state, uint32_t from = 0) {
  for (const auto &o : h.observed)
    if (o.context == context && o.index >= from && o.lock_state == state) return int(o.index);
  return -1;
}

// every step reached in state 0, with frequency errors to scale
void check_steps(Bench &b, unsigned c, uint32_t context, const Cfg &cfg) {
  const auto &h = b.ch_[c];
  unsigned highest = 0;
  int moved = 0;
  for (const auto &[key, x] : h.model_jobs) {
    if (key.first != context || x.lock_state_before != 0) continue;
    highest = std::max(highest, x.step_before);
    moved += x.errors_valid && x.fdd != 0;
  }
  b.check(highest == cfg.steps, "every step run in state 0", c, highest);
  b.check(moved > 10, "frequency errors in state 0", c, uint32_t(moved));
}

// steps 0, 1 and 7, step shifts 0 to 3 and lengths 0, 1 and a few hundred, with acquisition shifts
// of 12 and 29 that reach the cap of 31
void test_schedule(Result &r, uint64_t seed) {
  Bench b(seed, "freq_schedule");
  b.reset();
  std::vector<Cfg> cfgs = {schedule_cfg(0, 3, 2, 300), schedule_cfg(1, 3, 0, 250), schedule_cfg(7, 3, 0, 1),
                           schedule_cfg(7, 3, 0, 0),   schedule_cfg(4, 0, 2, 1),   schedule_cfg(3, 2, 2, 1),
                           schedule_cfg(1, 3, 0, 32),  schedule_cfg(2, 1, 1, 60),  schedule_cfg(7, 1, 0, 0)};
  cfgs[2].freq[0].shift = 12;
  cfgs[3].freq[0].shift = 29;
  for (unsigned c = 0; c < cfgs.size(); c++) b.start(c, cfgs[c], schedule_stim(), 540);
  b.run(400000);
  b.sweep_ring();
  for (unsigned c = 0; c < cfgs.size(); c++) {
    const int end = first_state(b.ch_[c], 1, 3);
    char buf[80];
    std::snprintf(buf, sizeof buf, "first state 3 at job %d, expected %u", end, schedule_end(cfgs[c]));
    b.check(end == int(schedule_end(cfgs[c])), "end of state 0", c, uint32_t(end), buf);
    check_steps(b, c, 1, cfgs[c]);
  }
  int capped = 0;
  for (const auto &[key, x] : b.ch_[3].model_jobs) capped += x.lock_state_before == 0 && x.step_before > 0;
  b.check(capped > 5, "jobs at the capped shift", 3, uint32_t(capped));
  r.add(b.name_, b.failures_ == 0, b.checks_);
}

// commits and a context start in the middle of the schedule, a loss from tracking that runs the
// schedule again, and probes started during it
void test_schedule_commits(Result &r, uint64_t seed) {
  Bench b(seed, "schedule_commits");
  b.reset();
  const Cfg base = schedule_cfg(7, 2, 0, 40);
  const Stim s = schedule_stim();
  for (unsigned c = 0; c < 6; c++) b.start(c, base, s, 100);

  Cfg keep = base;
  keep.timing[0].mant = 1234;
  b.schedule_commit(0, 100, keep, s);
  Cfg fewer = base;
  fewer.steps = 1;
  b.schedule_commit(1, 100, fewer, s);
  b.schedule_soft_reset(2, 100);
  Cfg moved = base;
  moved.sps = 0x5000;
  b.schedule_commit(3, 100, moved, s);
  Cfg probe = base;
  probe.probe_enable = true;
  probe.probe_length = 30;
  probe.probe_select = 3;
  b.schedule_commit(4, 100, probe, s);
  probe.probe_select = 2;
  b.schedule_commit(5, 100, probe, s);

  Cfg open = schedule_cfg(2, 3, 0, 20);
  open.freq_th = 0x80000000u;
  open.phase_th = 0x80000000u;
  b.start(6, open, s, 100);
  Cfg deaf = open;
  deaf.freq_th = 0x7fffffffu;
  b.schedule_commit(6, 120, deaf, s);
  for (unsigned c = 0; c < 7; c++) b.ch_[c].target_jobs = 260;
  b.run(400000);
  b.sweep_ring();

  auto step_at = [&](unsigned c, uint32_t context, uint32_t n) {
    auto x = b.ch_[c].model_jobs.find({context, n});
    return x == b.ch_[c].model_jobs.end() ? -1 : int(x->second.step_before);
  };

  // step 2 starts at job 89 and has counted 11 jobs by the commit. The other 29 are counted from
  // job 109, or from job 139 after a probe, because the probe holds the hold-off as well.
  b.check(step_at(0, 1, 100) == 2 && step_at(0, 1, 137) == 2 && step_at(0, 1, 138) == 3, "commit keeps the step",
          0, 138);
  b.check(step_at(1, 1, 100) == 1 && first_state(b.ch_[1], 1, 3) == 140, "fewer steps limit the step", 1,
          uint32_t(first_state(b.ch_[1], 1, 3)));
  b.check(step_at(2, 2, 9) == 0 && step_at(2, 2, 49) == 1, "soft reset restarts the schedule", 2, 49);
  b.check(step_at(3, 2, 9) == 0 && step_at(3, 2, 49) == 1, "new context restarts the schedule", 3, 49);
  b.check(step_at(4, 1, 167) == 2 && step_at(4, 1, 168) == 3, "probe holds the step", 4, 168);

  // state 0 ends at job 72, lock at 104, loss at 144 and the second schedule ends at 208
  const auto &h = b.ch_[6];
  const int lock = first_state(h, 1, 2);
  const int loss = first_state(h, 1, 0, 80);
  b.check(lock == 104, "lock after the schedule", 6, uint32_t(lock));
  b.check(loss == 144 && step_at(6, 1, 145) == 0 && step_at(6, 1, 165) == 1 && step_at(6, 1, 185) == 2,
          "loss runs the schedule again", 6, uint32_t(loss));
  b.check(first_state(h, 1, 3, 145) == 208, "second schedule ends", 6, uint32_t(first_state(h, 1, 3, 145)));
  r.add(b.name_, b.failures_ == 0, b.checks_);
}

// A commit keeps the step and its count, so a channel at the last of seven one-job steps is moved
// into a last step of the longest lengths that FREQ_SCHEDULE allows. Channel 0 takes 2^15 << 21 jobs,
// which a step count of fewer than 37 bits wraps to zero, and channel 1 takes 65,535 << 21. The count
// itself cannot be loaded, so neither step gets near the end of its count.
void test_long_step(Result &r, uint64_t seed) {
  Bench b(seed, "long_step");
  b.reset();
  const Stim s = schedule_stim();
  const Cfg shortest = schedule_cfg(7, 3, 0, 1);
  const std::array<unsigned, 2> lengths = {0x8000, 0xffff};
  for (unsigned c = 0; c < lengths.size(); c++) {
    b.start(c, shortest, s, 16);
    b.schedule_commit(c, 16, schedule_cfg(7, 3, 3, lengths[c]), s);
    b.ch_[c].target_jobs = 120;
  }
  b.run(400000);
  b.sweep_ring();

  for (unsigned c = 0; c < lengths.size(); c++) {
    const auto &h = b.ch_[c];
    const uint64_t last = h.model.step_jobs(7);
    auto at_commit = h.model_jobs.find({1, 16});
    b.check(last == uint64_t(lengths[c]) << 21, "length of the last step", c, 7);
    b.check(at_commit != h.model_jobs.end() && at_commit->second.step_before == 7 && !h.model.schedule_complete(),
            "last step entered before the commit", c, 16);
    int judged = 0;
    for (const auto &[key, x] : h.model_jobs) judged += x.judged;
    b.check(judged >= 4, "windows judged in the last step", c, uint32_t(judged));
    const int left = first_state(h, 1, 3);
    char buf[80];
    std::snprintf(buf, sizeof buf, "state 3 at job %d in a step of %llu jobs", left, (unsigned long long)last);
    b.check(left < 0, "longest step holds state 0", c, uint32_t(left), buf);
  }
  r.add(b.name_, b.failures_ == 0, b.checks_);
}

// monitor sums of the judged windows on a channel of fixed inputs, from the model alone
std::vector<JobExpect> judged_windows(const Cfg &cfg, const Stim &stim, uint32_t jobs) {
  ChannelModel m;
  m.commit(cfg, true);
  std::deque<ProbeExpect> probes;
  std::vector<JobExpect> out;
  MfOut fixed{};
  for (int p = 0; p < kPulses; p++) {
    fixed.ontime[p] = stim.ontime[p];
    fixed.early[p] = stim.early[p];
    fixed.late[p] = stim.late[p];
  }
  fixed.mid = stim.mid;
  for (uint32_t n = 0; n < jobs; n++) {
    const JobExpect x = m.job(0, n, n >= 5 ? fixed : MfOut{}, n >= 6 ? fixed : MfOut{}, stim.angle, Cx{}, 8, probes);
    if (x.judged) out.push_back(x);
  }
  return out;
}

// the band with the monitor sum of the state 3 window on each edge and beyond it, bands with
// false_high <= false_low, and long windows whose sums pass 2^31 on either side
void test_false_band(Result &r, uint64_t seed) {
  Bench b(seed, "false_band");
  b.reset();
  Cfg cfg = base_cfg();
  cfg.freq_th = 0x7fffffffu;
  cfg.timing_th = 0xffffffffu;
  cfg.ted_mask = 0;
  cfg.monitor_pulse = 1;
  cfg.jump = 3000;
  Stim up = quiet_stim();
  up.ontime[1] = Cx{20000, 5000};
  up.late[1] = Cx{9000, -3000};
  up.early[1] = Cx{-9000, 3000};
  Stim down = up;
  std::swap(down.late[1], down.early[1]);
  const int64_t high = judged_windows(cfg, up, 41).at(1).monitor_sum;
  const int64_t low = judged_windows(cfg, down, 41).at(1).monitor_sum;
  b.check(high > 0 && low < 0, "monitor sums of either sign", 0, 0);

  struct Edge {
    const Stim *stim;
    int64_t high, low;
    bool reseed;
  };
  const int64_t off_high = 0x7fffffff, off_low = -0x80000000LL;
  const std::vector<Edge> edges = {{&up, high, off_low, true},      {&up, high + 1, off_low, false},
                                   {&up, high - 1, off_low, true},  {&down, off_high, low, true},
                                   {&down, off_high, low - 1, false}, {&down, off_high, low + 1, true},
                                   {&up, 0, 0, true},               {&down, -5, 5, true}};
  for (unsigned c = 0; c < edges.size(); c++) {
    Cfg e = cfg;
    e.false_high = uint32_t(edges[c].high);
    e.false_low = uint32_t(edges[c].low);
    b.start(c, e, *edges[c].stim, 60);
  }

  // the window is widened by a commit in state 3, so that state 0 stays short
  Stim full = quiet_stim();
  full.ontime[1] = Cx{131071, 131071};
  full.late[1] = Cx{131071, 131071};
  full.early[1] = Cx{-131072, -131072};
  Stim negative = full;
  std::swap(negative.late[1], negative.early[1]);
  Cfg wide = cfg;
  wide.window = 2100;
  for (unsigned c : {14u, 15u}) {
    b.start(c, cfg, c == 14 ? full : negative, 25);
    b.schedule_commit(c, 25, wide, c == 14 ? full : negative);
    b.ch_[c].target_jobs = 25 + 9 + 2100 + 4;
  }
  b.run(2000000);
  b.sweep_ring();

  for (unsigned c = 0; c < edges.size(); c++) {
    auto x = b.ch_[c].model_jobs.find({1, 40});
    const bool judged = x != b.ch_[c].model_jobs.end() && x->second.judged;
    b.check(judged && x->second.false_lock == edges[c].reseed, "band edge", c, 40);
  }
  for (unsigned c : {14u, 15u}) {
    auto x = b.ch_[c].model_jobs.find({1, 25 + 9 + 2100 - 1});
    const bool beyond = x != b.ch_[c].model_jobs.end() && x->second.judged &&
                        (c == 14 ? x->second.monitor_sum > 0x7fffffffLL : x->second.monitor_sum < -0x80000000LL);
    b.check(beyond && x->second.false_lock, "sum beyond 32 bits", c, 25 + 9 + 2100 - 1);
  }
  r.add(b.name_, b.failures_ == 0, b.checks_);
}

// runs of false-lock windows in tracking for reseed_windows 0 to 3, lowered by clean windows and
// broken by windows that are not frequency good, and a probe started during a run
void test_reseed_run(Result &r, uint64_t seed) {
  Bench b(seed, "reseed_run");
  b.reset();
  Cfg cfg = base_cfg();
  cfg.freq_th = 100000;
  cfg.timing_th = 0xffffffffu;
  cfg.phase_th = 0x80000000u;
  cfg.ted_mask = 0;
  cfg.monitor_pulse = 0;
  cfg.band(50000);
  cfg.jump = 2500;
  Stim clean = quiet_stim();
  clean.ontime[0] = Cx{30000, 0};
  Stim false_lock = clean;
  false_lock.late[0] = Cx{9000, 0};
  false_lock.early[0] = Cx{-9000, 0};
  Stim weak = clean;
  weak.ontime[0] = Cx{3000, 0};

  // job, stimulus
  const std::vector<std::pair<uint64_t, const Stim *>> timeline = {
      {58, &false_lock}, {74, &clean}, {90, &false_lock}, {122, &clean}, {138, &false_lock}, {175, &clean},
      {230, &false_lock}, {260, &weak}, {300, &clean}, {355, &false_lock}, {450, &clean}};
  for (unsigned c = 0; c < 5; c++) {
    Cfg e = cfg;
    e.reseed_windows = c < 4 ? c : 3;
    b.start(c, e, clean, 500);
    for (const auto &[at, stim] : timeline) b.schedule_stimulus(c, at, *stim);
  }
  Cfg probe = cfg;
  probe.reseed_windows = 3;
  probe.probe_enable = true;
  probe.probe_select = 3;
  probe.probe_length = 20;
  auto &actions = b.ch_[4].actions;
  auto at = std::find_if(actions.begin(), actions.end(), [](const Action &a) { return a.at_jobs > 80; });
  actions.insert(at, Action{80, probe, false_lock});
  b.run(600000);
  b.sweep_ring();

  for (unsigned c = 0; c < 5; c++) {
    const unsigned windows = c == 0 ? 1 : (c < 4 ? c : 3);
    int reseeds = 0, held = 0, clean_break = 0, frequency_break = 0;
    for (const auto &[key, x] : b.ch_[c].model_jobs) {
      if (!x.judged || x.lock_state_before != 2) continue;
      if (x.false_lock) {
        reseeds++;
        b.check(x.run_before + 1 == windows, "re-seed after the run", c, key.second);
      }
      held += x.run_after > 0;
      clean_break += x.run_before > 0 && x.run_after + 1 == x.run_before && x.lock_state_after == 2;
      frequency_break += x.run_before > 0 && x.lock_state_after == 0;
    }
    b.check(reseeds >= (c < 4 ? 2 : 1), "re-seeds from tracking", c, uint32_t(reseeds));
    if (windows > 1) b.check(held >= 2, "false-lock windows held in tracking", c, uint32_t(held));
    if (windows > 1 && c < 4) b.check(clean_break >= 1, "run lowered by a clean window", c, uint32_t(clean_break));
    if (c == 3) b.check(frequency_break >= 1, "run broken by frequency", c, uint32_t(frequency_break));
  }

  // the probe commit clears a run of one window
  const auto &jobs = b.ch_[4].model_jobs;
  auto before = jobs.find({1, 72});
  auto after = std::find_if(jobs.lower_bound({1, 81}), jobs.end(), [](const auto &j) { return j.second.judged; });
  b.check(before != jobs.end() && before->second.run_after == 1 && after != jobs.end() &&
              after->second.run_before == 0 && after->second.run_after == 1,
          "probe commit clears the run", 4, after == jobs.end() ? 0 : after->first.second);
  r.add(b.name_, b.failures_ == 0, b.checks_);
}

// A channel never frequency good is re-seeded and falls from state 3 to state 0 after refine_windows
// windows, then runs the schedule again. refine_windows 0 holds it in state 3, a commit restarts the
// run, and a channel that is never timing good falls from state 1.
void test_refine_limit(Result &r, uint64_t seed) {
  Bench b(seed, "refine_limit");
  b.reset();
  const unsigned limits[6] = {0, 1, 2, 15, 3, 4};
  const uint64_t jobs = 24 + 16 * (2 * 15 + 2) + 40;
  for (unsigned c = 0; c < 6; c++) {
    Cfg cfg = schedule_cfg(1, 3, 0, 5);
    cfg.refine_windows = limits[c];
    if (c == 5) {
      cfg.freq_th = 0x80000000u;
      cfg.timing_th = 0;
    }
    b.start(c, cfg, schedule_stim(), c == 5 ? 120 : jobs);
    if (c == 4) b.schedule_commit(c, 60, cfg, schedule_stim());
  }
  b.run(800000);
  b.sweep_ring();

  auto reseeded = [](const Bench::Chan &h, int job) {
    for (const auto &o : h.observed)
      if (o.context == 1 && int(o.index) == job) return o.false_lock;
    return false;
  };
  char buf[120];
  for (unsigned c = 0; c < 4; c++) {
    const Bench::Chan &h = b.ch_[c];
    const unsigned limit = limits[c];
    const int refine = first_state(h, 1, 3);
    std::snprintf(buf, sizeof buf, "first state 3 at job %d, expected 24", refine);
    b.check(refine == 24, "end of state 0", c, uint32_t(refine), buf);
    const int fall = first_state(h, 1, 0, 25);
    if (limit == 0) {
      std::snprintf(buf, sizeof buf, "state 0 at job %d, expected none", fall);
      b.check(fall < 0, "Q 0 holds state 3", c, uint32_t(fall), buf);
      unsigned held = 0;
      int reseeds = 0;
      for (const auto &[key, x] : h.model_jobs) {
        held = std::max(held, x.refine_after);
        reseeds += x.false_lock;
      }
      b.check(held == 15, "q saturates at 15", c, held);
      b.check(reseeds == 0, "Q 0 never re-seeds", c, uint32_t(reseeds));
      continue;
    }

    // the re-seed at the fall holds off 9 jobs before the window of state 0
    const int expected = int(24 + 16 * limit);
    std::snprintf(buf, sizeof buf, "state 0 at job %d, expected %d", fall, expected);
    b.check(fall == expected, "fall after Q windows", c, uint32_t(fall), buf);
    b.check(reseeded(h, expected), "re-seed at the fall", c, uint32_t(expected));
    const int again = first_state(h, 1, 3, uint32_t(expected + 1));
    std::snprintf(buf, sizeof buf, "state 3 again at job %d, expected %d", again, expected + 25);
    b.check(again == expected + 25, "schedule run again", c, uint32_t(again), buf);
    const int second = first_state(h, 1, 0, uint32_t(expected + 26));
    const int second_expected = expected + 25 + 16 * int(limit);
    std::snprintf(buf, sizeof buf, "state 0 again at job %d, expected %d", second, second_expected);
    b.check(second == second_expected, "second fall after Q windows", c, uint32_t(second), buf);
    unsigned restarted = 0;
    bool cleared = false;
    for (const auto &[key, x] : h.model_jobs) {
      if (x.index == uint32_t(expected + 1)) cleared = x.step_before == 0 && x.lock_state_before == 0;
      if (x.index > uint32_t(expected) && x.index <= uint32_t(expected + 25) && x.lock_state_before == 0)
        restarted = std::max(restarted, x.step_before);
    }
    b.check(cleared, "fall clears the step", c, uint32_t(expected + 1));
    b.check(restarted == 1, "every step run again", c, restarted);
    b.check(h.observed.size() == jobs, "every job written back", c, uint32_t(h.observed.size()));
  }

  // the commit at job 60 clears a run of two, so the fall comes three windows after the hold-off
  int fall = first_state(b.ch_[4], 1, 0, 25);
  std::snprintf(buf, sizeof buf, "state 0 at job %d, expected 116", fall);
  b.check(fall == 116, "commit restarts the run", 4, uint32_t(fall), buf);

  // 3 -> 1 at job 40, then state 1 until the limit
  const int timing_bad = first_state(b.ch_[5], 1, 1);
  std::snprintf(buf, sizeof buf, "state 1 at job %d, expected 40", timing_bad);
  b.check(timing_bad == 40, "state 1 never timing good", 5, uint32_t(timing_bad), buf);
  fall = first_state(b.ch_[5], 1, 0, 25);
  std::snprintf(buf, sizeof buf, "state 0 at job %d, expected 88", fall);
  b.check(fall == 88, "fall from state 1", 5, uint32_t(fall), buf);
  b.check(reseeded(b.ch_[5], 88), "re-seed at the fall from state 1", 5, 88);
  r.add(b.name_, b.failures_ == 0, b.checks_);
}

// floor runs in states 3 and 1: F from 0 to 3 on windows alternating about the floor, the floor
// against the frequency-good row, the refinement limit and a state 1 window, and a commit, a soft
// reset and a probe in the middle of a run
void test_floor_run(Result &r, uint64_t seed) {
  Bench b(seed, "floor_run");
  b.reset();
  Cfg cfg = base_cfg();
  cfg.freq_th = 0x7fffffffu;
  cfg.timing_th = 0xffffffffu;
  cfg.ted_mask = 0;
  cfg.monitor_pulse = 0;
  cfg.jump = 2000;
  Stim strong = quiet_stim();
  strong.noise = 2;
  strong.ontime[0] = Cx{30000, 0};
  Stim weak = strong;
  weak.ontime[0] = Cx{3000, 0};
  const int64_t high = judged_windows(cfg, strong, 41).at(1).reference_sum;
  const int64_t low = judged_windows(cfg, weak, 41).at(1).reference_sum;
  b.check(high > low + 1000, "window sums apart", 0, 0);
  cfg.ref_floor = uint32_t(int32_t((high + low) / 2));

  // job, stimulus
  const std::vector<std::pair<uint64_t, const Stim *>> timeline = {
      {40, &strong}, {72, &weak},  {88, &strong}, {104, &weak},  {120, &strong}, {136, &weak},
      {170, &strong}, {186, &weak}, {202, &strong}, {218, &weak}, {330, &strong}, {380, &weak}};
  for (unsigned c = 0; c < 4; c++) {
    Cfg e = cfg;
    e.floor_windows = c;
    b.start(c, e, weak, 460);
    for (const auto &[at, stim] : timeline) b.schedule_stimulus(c, at, *stim);
  }

  // frequency good in state 3 and a floor of 2 in state 1
  Cfg passing = cfg;
  passing.freq_th = 0x80000000u;
  passing.timing_th = 0;
  passing.ref_floor = 0x7fffffffu;
  passing.floor_windows = 2;
  b.start(4, passing, weak, 200);

  // the refinement limit on the window that also reaches the floor
  Cfg limited = cfg;
  limited.ref_floor = 0x7fffffffu;
  limited.floor_windows = 2;
  limited.refine_windows = 2;
  b.start(5, limited, weak, 200);

  // the limit and the floor on the same window of state 1, then the limit alone in state 3
  Cfg both = passing;
  both.refine_windows = 2;
  b.start(9, both, weak, 120);

  // false lock from job 41, so that only the windows of state 1 show it
  Cfg banded = cfg;
  banded.freq_th = 0x80000000u;
  banded.phase_th = 0x7fffffffu;
  banded.ref_floor = 0x7fffffffu;
  banded.floor_windows = 1;
  banded.band(50000);
  Stim false_lock = strong;
  false_lock.late[0] = Cx{9000, 0};
  false_lock.early[0] = Cx{-9000, 0};
  b.start(10, banded, strong, 140);
  b.schedule_stimulus(10, 41, false_lock);

  // a commit, a soft reset and a probe at job 60, with f at 2 of 3
  Cfg three = cfg;
  three.ref_floor = 0x7fffffffu;
  three.floor_windows = 3;
  Cfg probe = three;
  probe.probe_enable = true;
  probe.probe_select = 3;
  probe.probe_length = 20;
  for (unsigned c = 6; c < 9; c++) {
    b.start(c, three, weak, 200);
    if (c == 6) b.schedule_commit(c, 60, three, weak);
    if (c == 7) b.schedule_soft_reset(c, 60);
    if (c == 8) b.schedule_commit(c, 60, probe, weak);
  }
  b.run(800000);
  b.sweep_ring();

  for (unsigned c = 0; c < 4; c++) {
    int floor_reseeds = 0, down = 0, above = 0, saturated = 0, other = 0;
    for (const auto &[key, x] : b.ch_[c].model_jobs) {
      if (!x.judged) continue;
      if (x.false_lock && x.lock_state_before == 3 && x.lock_state_after == 3) {
        floor_reseeds++;
        b.check(x.below_floor && x.floor_before + 1 == c, "re-seed at the end of the floor run", c, key.second);
      } else if (x.false_lock || x.loss || x.lock) {
        other++;
      }
      down += x.floor_before > 0 && x.floor_after + 1 == x.floor_before;
      above += x.lock_state_before == 3 && !x.below_floor;
      saturated += x.floor_after == 3;
    }
    b.check(other == 0, "no other event", c, uint32_t(other));
    b.check(above >= 3, "windows above the floor", c, uint32_t(above));
    if (c == 0) {
      b.check(floor_reseeds == 0, "F 0 never re-seeds", c, uint32_t(floor_reseeds));
      b.check(saturated >= 1, "f saturates at 3", c, uint32_t(saturated));
    } else {
      b.check(floor_reseeds >= 2, "re-seeds from the floor", c, uint32_t(floor_reseeds));
    }
    if (c >= 2) b.check(down >= 1, "f counted down", c, uint32_t(down));
  }

  // channel 4 passes from state 3 to 1 on frequency good and is re-seeded into state 3 from state 1
  int from_one = 0, up_three = 0;
  for (const auto &[key, x] : b.ch_[4].model_jobs) {
    if (!x.judged) continue;
    if (x.lock_state_before == 3) {
      up_three += x.lock_state_after == 1 && !x.false_lock && x.floor_after == 1;
      b.check(!x.false_lock, "frequency good before the floor", 4, key.second);
    }
    if (x.lock_state_before == 1 && x.false_lock) {
      from_one++;
      b.check(x.lock_state_after == 3 && x.floor_before == 1, "floor re-seed from state 1", 4, key.second);
    }
  }
  b.check(up_three >= 2 && from_one >= 2, "floor runs through state 1", 4, uint32_t(from_one));

  // channel 5 falls to state 0 on the limit and is never re-seeded into state 3
  int falls = 0;
  for (const auto &[key, x] : b.ch_[5].model_jobs) {
    if (!x.judged || !x.false_lock) continue;
    b.check(x.lock_state_after == 0 && x.floor_before == 1, "limit before the floor", 5, key.second);
    falls++;
  }
  b.check(falls >= 2, "falls on the limit", 5, uint32_t(falls));

  // channel 9: 3 to 1 at job 40, re-seeded into state 3 by the floor at job 56, and into state 0 at job 81
  const auto &limit_jobs = b.ch_[9].model_jobs;
  auto at = [&](uint32_t job) { return limit_jobs.find({1, job}); };
  b.check(at(40) != limit_jobs.end() && at(40)->second.lock_state_after == 1, "state 1 at job 40", 9, 40);
  b.check(at(56) != limit_jobs.end() && at(56)->second.false_lock && at(56)->second.lock_state_after == 3 &&
              at(56)->second.refine_after == 2,
          "floor before the limit in state 1", 9, 56);
  b.check(at(81) != limit_jobs.end() && at(81)->second.false_lock && at(81)->second.lock_state_after == 0,
          "limit in state 3 after the floor re-seed", 9, 81);

  // channel 10 stays in state 1, re-seeded on the false-lock row ahead of the floor
  int held_one = 0;
  for (const auto &[key, x] : b.ch_[10].model_jobs) {
    if (!x.judged || x.lock_state_before != 1) continue;
    b.check(x.false_lock && x.lock_state_after == 1, "false lock before the floor in state 1", 10, key.second);
    held_one++;
  }
  auto entry = b.ch_[10].model_jobs.find({1, 40});
  b.check(entry != b.ch_[10].model_jobs.end() && entry->second.lock_state_after == 1 && entry->second.below_floor,
          "frequency good before the floor in state 3", 10, 40);
  b.check(held_one >= 3, "false-lock re-seeds in state 1", 10, uint32_t(held_one));

  // f at 2 before job 60, cleared by each action, and three windows more to the re-seed
  for (unsigned c = 6; c < 9; c++) {
    const auto &jobs = b.ch_[c].model_jobs;
    auto before = jobs.find({1, 56});
    b.check(before != jobs.end() && before->second.judged && before->second.floor_after == 2 &&
                !before->second.false_lock,
            "f 2 before the action", c, 56);
    const uint32_t context = c == 7 ? 2 : 1;
    const uint32_t from = c == 7 ? 0 : 60;
    std::vector<const JobExpect *> windows;
    for (auto it = jobs.lower_bound({context, from}); it != jobs.end() && it->first.first == context; ++it)
      if (it->second.judged && it->second.lock_state_before == 3) windows.push_back(&it->second);
    const bool cleared = windows.size() >= 3 && windows[0]->floor_before == 0 && !windows[0]->false_lock &&
                         !windows[1]->false_lock && windows[2]->false_lock && windows[2]->floor_before == 2;
    b.check(cleared, "action clears f", c, windows.empty() ? 0 : windows[0]->index);
  }
  const int resumed = first_state(b.ch_[6], 1, 3, 61);
  b.check(resumed == 61, "commit keeps state 3", 6, uint32_t(resumed));
  for (const auto &o : b.ch_[6].observed)
    if (o.context == 1 && o.index > 60 && o.false_lock) {
      b.check(o.index == 60 + 9 + 3 * 16 - 1, "re-seed three windows after the commit", 6, o.index);
      break;
    }
  r.add(b.name_, b.failures_ == 0, b.checks_);
}

// loss runs in tracking for B from 0 to 3, with runs ended by frequency-bad and by timing- or phase-bad
// windows, and a commit, a soft reset and a probe in the middle of a run
void test_loss_run(Result &r, uint64_t seed) {
  Bench b(seed, "loss_run");
  b.reset();
  Cfg cfg = base_cfg();
  cfg.freq_th = 1000;
  cfg.timing_th = 5000;
  cfg.phase_th = 1000;
  cfg.ted_mask = 1;
  cfg.ped_mask = 2;
  cfg.monitor_pulse = 1;
  cfg.jump = 1000;
  cfg.steps = 1;
  cfg.step_length = 4;
  Stim quiet = quiet_stim();
  quiet.noise = 2;
  quiet.ontime[1] = Cx{30000, -8000};
  quiet.late[1] = Cx{6000, 2000};
  quiet.early[1] = Cx{-6000, -2000};
  Stim late = quiet;
  late.late[0] = Cx{30000, 0};
  Stim deaf = quiet;
  deaf.ontime[1] = Cx{};
  Stim rotated = quiet;
  rotated.ontime[1] = Cx{8000, 30000};

  // job, stimulus
  const std::vector<std::pair<uint64_t, const Stim *>> timeline = {
      {80, &late},  {96, &quiet},  {150, &late},    {182, &quiet}, {250, &deaf},  {266, &late},
      {290, &quiet}, {360, &late}, {376, &deaf},    {408, &quiet}, {480, &rotated}, {528, &quiet},
      {600, &late}, {616, &quiet}, {632, &late},    {648, &quiet}, {700, &deaf},  {780, &quiet}};
  for (unsigned c = 0; c < 4; c++) {
    Cfg e = cfg;
    e.loss_windows = c;
    b.start(c, e, quiet, 840);
    for (const auto &[at, stim] : timeline) b.schedule_stimulus(c, at, *stim);
  }

  // every window bad from job 70, with an action at job 100
  Cfg three = cfg;
  three.loss_windows = 3;
  Cfg probe = three;
  probe.probe_enable = true;
  probe.probe_select = 1;
  probe.probe_length = 20;
  for (unsigned c = 4; c < 7; c++) {
    b.start(c, three, quiet, 260);
    b.schedule_stimulus(c, 70, deaf);
    if (c == 4) b.schedule_commit(c, 100, three, deaf);
    if (c == 5) b.schedule_soft_reset(c, 100);
    if (c == 6) b.schedule_commit(c, 100, probe, deaf);
  }
  b.run(1500000);
  b.sweep_ring();

  int to_zero = 0, to_one = 0;
  for (unsigned c = 0; c < 4; c++) {
    const unsigned length = c == 0 ? 1 : c;
    int losses = 0, held = 0, down = 0, restarted = 0;
    const auto &jobs = b.ch_[c].model_jobs;
    for (auto it = jobs.begin(); it != jobs.end(); ++it) {
      const JobExpect &x = it->second;
      if (!x.judged || x.lock_state_before != 2) continue;
      if (x.loss) {
        losses++;
        b.check(x.bad && x.loss_before + 1 == length, "loss at the end of the run", c, x.index);
        const bool frequency_bad = x.reference_sum < int64_t(int32_t(cfg.freq_th));
        b.check(x.lock_state_after == (frequency_bad ? 0 : 1), "last window chooses the state", c, x.index);
        (frequency_bad ? to_zero : to_one)++;
        auto next = std::next(it);
        if (next != jobs.end()) {
          const bool cleared = next->second.step_before == 0;
          restarted += frequency_bad && cleared;
          b.check(frequency_bad || x.step_before == next->second.step_before, "schedule kept", c, x.index);
        }
      } else {
        b.check(x.lock_state_after == 2 && (!x.bad || x.loss_before + 1 < length), "held in tracking", c, x.index);
        held += x.loss_after > 0;
        down += x.loss_before > 0 && !x.bad;
      }
    }
    b.check(losses >= 2, "losses", c, uint32_t(losses));
    if (length > 1) b.check(held >= 2, "bad windows held in tracking", c, uint32_t(held));
    if (length > 1) b.check(down >= 1, "run counted down", c, uint32_t(down));
    b.check(restarted >= 1, "schedule restarted after a frequency loss", c, uint32_t(restarted));
  }
  b.check(to_zero >= 4 && to_one >= 4, "losses into states 0 and 1", 0, uint32_t(to_zero));

  // b cleared by each action, then a loss after three bad windows
  for (unsigned c = 4; c < 7; c++) {
    const auto &jobs = b.ch_[c].model_jobs;
    unsigned highest = 0;
    for (auto it = jobs.lower_bound({1, 0}); it != jobs.lower_bound({1, 100}); ++it)
      highest = std::max(highest, it->second.loss_after);
    b.check(highest >= 1, "b counted before the action", c, highest);
    const uint32_t context = c == 5 ? 2 : 1;
    const uint32_t from = c == 5 ? 0 : 100;
    std::vector<const JobExpect *> windows;
    for (auto it = jobs.lower_bound({context, from}); it != jobs.end() && it->first.first == context; ++it)
      if (it->second.judged && it->second.lock_state_before == 2) windows.push_back(&it->second);
    if (c == 5) {
      b.check(windows.empty(), "soft reset leaves tracking", c, 0);
      continue;
    }
    const bool cleared = windows.size() >= 3 && windows[0]->loss_before == 0 && !windows[0]->loss &&
                         !windows[1]->loss && windows[2]->loss && windows[2]->loss_before == 2;
    b.check(cleared, "action clears b", c, windows.empty() ? 0 : windows[0]->index);
  }
  r.add(b.name_, b.failures_ == 0, b.checks_);
}

struct Coverage {
  int locks = 0, losses = 0, reseeds = 0, probe_jobs = 0, step_jobs = 0, held_windows = 0, refine_falls = 0;
  int floor_reseeds = 0, bad_held = 0;
} coverage;

RunCover runs;

// goals of the steered channels, taken in turn: R, B and F from 0 to 3
constexpr unsigned kGoals = 12;
unsigned next_goal = 0;

// A steered channel keeps the random gains, rates and masks of the FDD of its configuration, with one
// pulse each for the monitor, the TED and the PED so that the four sums move apart, and a fixed
// start-state reference so that the noncoherent TED keeps its sign.
void steer_channel(Bench &b, unsigned c, unsigned goal, uint64_t jobs) {
  auto &rng = b.rng_;
  auto s = std::make_unique<Steer>();
  s->goal = int(goal / 4);
  std::array<unsigned, kPulses> pulses{0, 1, 2, 3};
  std::shuffle(pulses.begin(), pulses.end(), rng);
  s->m = pulses[0];
  s->t = pulses[1];
  s->p = pulses[2];
  const unsigned spare = pulses[3];

  Cfg cfg = random_cfg(rng);
  cfg.monitor_pulse = s->m;
  cfg.ted_mask = (1u << s->t) | (rng() & 1 ? 1u << spare : 0);
  cfg.ped_mask = (1u << s->p) | (rng() & 1 ? 1u << spare : 0);
  cfg.window = 16 + rng() % 8;
  cfg.steps = rng() % 2;
  cfg.step_length = rng() % 9;
  cfg.length_shift = rng() % 2;
  cfg.refine_windows = rng() & 1 ? 0 : 15;
  cfg.reseed_windows = rng() & 3;
  cfg.loss_windows = rng() & 3;
  cfg.floor_windows = rng() & 3;
  const unsigned value = goal % 4;
  if (s->goal == 0) cfg.reseed_windows = value;
  if (s->goal == 1) cfg.loss_windows = value;
  if (s->goal == 2) {
    cfg.floor_windows = value;
    cfg.refine_windows = 0;
  }
  if (old_rules) {
    cfg.floor_windows = 0;
    cfg.loss_windows &= 1;
  }
  cfg.probe_enable = false;

  Stim base = random_stim(rng);
  const int64_t noise[4] = {0, 30, 100, 300};
  base.noise = noise[rng() % 4];
  base.random_angles = false;
  base.ontime[spare] = base.early[spare] = base.late[spare] = Cx{};
  base.fixed_ref = true;
  const int64_t ref = 16384 + int64_t(rng() % 16384);
  base.ref = Cx{rng() & 1 ? ref : -ref, int64_t(rng() % 65536) - 32768};
  s->base = base;

  bool apart = false;
  for (int attempt = 0; attempt < 8 && !apart; attempt++) {
    s->amplitude[kStrong] = 31000 + int64_t(rng() % 1500);
    s->amplitude[kMedium] = 15000 + int64_t(rng() % 2000);
    s->amplitude[kWeak] = 1500 + int64_t(rng() % 1000);
    s->phase_amplitude = 10000 + int64_t(rng() % 20000);
    s->false_step = (30000 + int64_t(rng() % 30000)) * (rng() & 1 ? 1 : -1);
    s->timing_step = (10000 + int64_t(rng() % 20000)) * (rng() & 1 ? 1 : -1);
    apart = calibrate(*s, cfg, b.weight_[cfg.profile], rng());
  }
  b.check(apart, "template sums apart", c, 0);
  b.start(c, cfg, s->shaped(Template{}), jobs);
  b.ch_[c].steer = std::move(s);
}

// channels at full load with random configurations and commits; eight
// channels run every channel at the minimum spacing. The first steered channels take their window
// stimulus and mid-run commits from the model's lock state toward the runs of their goal.
void test_random(Result &r, uint64_t seed, unsigned channels, bool long_latency, unsigned steered = 0) {
  Bench b(seed, (long_latency ? "random_long_latency_" : "random_") + std::to_string(channels));
  if (long_latency) {
    b.mf_latency_ = 96;
    b.vit_latency_ = 20;
  }
  b.reset();
  for (unsigned c = 0; c < channels; c++) {
    if (c < steered) {
      steer_channel(b, c, next_goal++ % kGoals, 400);
      continue;
    }
    Cfg cfg = random_cfg(b.rng_);
    Stim s = random_stim(b.rng_);
    b.start(c, cfg, s, 400);
    uint64_t at = 0;
    for (int k = 0; k < 5; k++) {
      at += 30 + b.rng_() % 40;
      Cfg next = cfg;
      switch (b.rng_() % 3) {
        case 0: next = random_cfg(b.rng_); break;
        case 1:
          next.timing[0].mant = b.rng_() & 0xffff;
          random_lock_fields(next, b.rng_);
          next.probe_enable = b.rng_() & 1;
          next.probe_select = b.rng_() & 3;
          next.probe_length = b.rng_() % 40;
          break;
        default:
          next.probe_enable = true;
          next.probe_select = b.rng_() & 3;
          next.probe_length = b.rng_() % 40;
          break;
      }
      b.schedule_commit(c, at, next, random_stim(b.rng_));
      cfg = next;
    }
  }
  b.run(2000000);
  b.sweep_ring();
  int locks = 0, losses = 0, reseeds = 0, probe_jobs = 0, step_jobs = 0, held = 0, falls = 0;
  int floor_reseeds = 0, bad_held = 0;
  for (unsigned c = 0; c < channels; c++) {
    runs.add(b.ch_[c].cover);
    for (const auto &[key, x] : b.ch_[c].model_jobs) {
      locks += x.lock;
      losses += x.loss;
      reseeds += x.false_lock;
      probe_jobs += x.probe_running_before;
      step_jobs += x.lock_state_before == 0 && x.step_before > 0;
      held += x.run_after > 0;
      falls += x.judged && x.false_lock && x.lock_state_after == 0;
      floor_reseeds += x.judged && x.false_lock && x.lock_state_after == 3 && x.below_floor && x.floor_before > 0;
      bad_held += x.loss_after > 0;
    }
  }
  std::printf("  locks %d losses %d re-seeds %d probe jobs %d step jobs %d held windows %d refinement falls %d "
              "floor re-seeds after a run %d bad windows held %d tight reads %d\n",
              locks, losses, reseeds, probe_jobs, step_jobs, held, falls, floor_reseeds, bad_held, b.tight_reads_);
  coverage.locks += locks;
  coverage.losses += losses;
  coverage.reseeds += reseeds;
  coverage.probe_jobs += probe_jobs;
  coverage.step_jobs += step_jobs;
  coverage.held_windows += held;
  coverage.refine_falls += falls;
  coverage.floor_reseeds += floor_reseeds;
  coverage.bad_held += bad_held;
  if (long_latency) b.check(b.tight_reads_ > 50, "reads right after the write-back of job n - 3", 0, 0);
  r.add(b.name_ + " (mf " + std::to_string(b.mf_latency_) + ", vit " + std::to_string(b.vit_latency_) + ")",
        b.failures_ == 0, b.checks_);
}

}  // namespace

int main(int argc, char **argv) {
  uint64_t seed = 1;
  for (int k = 1; k < argc; k++) {
    const std::string a = argv[k];
    if (a.rfind("--seed=", 0) == 0) seed = std::stoull(a.substr(7));
    if (a.rfind("--print=", 0) == 0) print_limit = std::stoi(a.substr(8));
    if (a == "--model-only") model_only = true;
    if (a == "--old-rules") old_rules = true;
  }
  Verilated::commandArgs(argc, argv);
  Result r;
  test_false_lock(r, seed);
  test_commit_holdoff(r, seed + 1);
  test_lock_walk(r, seed + 9);
  for (unsigned sel = 0; sel < 4; sel++) test_probe(r, seed + 2 + sel, sel);
  test_phase_loop(r, seed + 6, true);
  test_phase_loop(r, seed + 11, false);
  test_probe_commits(r, seed + 12);
  test_fall_back(r, seed + 10);
  test_gain_saturation(r, seed + 7);
  test_loss(r, seed + 8);
  test_schedule(r, seed + 13);
  test_schedule_commits(r, seed + 14);
  test_long_step(r, seed + 20);
  test_false_band(r, seed + 15);
  test_reseed_run(r, seed + 16);
  test_refine_limit(r, seed + 17);
  if (!old_rules) {
    test_floor_run(r, seed + 18);
    test_loss_run(r, seed + 19);
  }
  for (uint64_t k = 0; k < 6; k++) test_random(r, seed + 100 + k, kChannels, false, 10);
  for (uint64_t k = 0; k < 4; k++) test_random(r, seed + 200 + k, 8, false, 4);
  test_random(r, seed + 300, 4, true);
  test_random(r, seed + 301, 8, true);
  std::printf("random totals: locks %d losses %d re-seeds %d probe jobs %d step jobs %d held windows %d refinement "
              "falls %d floor re-seeds after a run %d bad windows held %d\n",
              coverage.locks, coverage.losses, coverage.reseeds, coverage.probe_jobs, coverage.step_jobs,
              coverage.held_windows, coverage.refine_falls, coverage.floor_reseeds, coverage.bad_held);
  r.add("random event coverage", coverage.locks > 0 && coverage.losses > 0 && coverage.reseeds > 0 &&
                                     coverage.probe_jobs > 0 && coverage.step_jobs > 0 && coverage.refine_falls > 0 &&
                                     (old_rules || coverage.floor_reseeds > 0),
        1);

  // every run bin on every seed, old_rules leaving out the floor and the loss runs beyond one window
  int missed = 0;
  std::string counts;
  for (const auto &[name, count, old] : runs.bins()) {
    if (old_rules && !old) continue;
    counts += (counts.empty() ? "" : ", ") + name + " " + std::to_string(count);
    if (count == 0) {
      std::printf("  run bin missed: %s\n", name.c_str());
      missed++;
    }
  }
  std::printf("random runs: %s\n", counts.c_str());
  r.add("random run coverage (" + std::to_string(missed) + " bins missed)", missed == 0, 1);
  if (model_only) std::printf("model only, the RTL was not checked\n");
  std::printf("%d passed, %d failed\n", r.passed, r.failed);
  return r.failed == 0 ? 0 : 1;
}
