#include "pg_model.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>

namespace pg {

int64_t rnd(int64_t x, int s) {
  if (s <= 0) return x;
  return (x + (int64_t(1) << (s - 1))) >> s;
}

int64_t sat(int64_t x, int w) {
  const int64_t hi = (int64_t(1) << (w - 1)) - 1;
  const int64_t lo = -(int64_t(1) << (w - 1));
  return x > hi ? hi : (x < lo ? lo : x);
}

int64_t wrap(int64_t x, int w) {
  const uint64_t mask = (uint64_t(1) << w) - 1;
  uint64_t low = uint64_t(x) & mask;
  if (low >> (w - 1)) return int64_t(low) - (int64_t(1) << w);
  return int64_t(low);
}

int64_t clamp(int64_t x, int64_t lo, int64_t hi) { return x > hi ? hi : (x < lo ? lo : x); }

bool beats(int64_t a, int64_t b) { return wrap(a - b, 16) > 0; }

namespace {

struct SineTable {
  std::array<int16_t, 1024> cos_value{};
  std::array<int16_t, 1024> sin_value{};
  SineTable() {
    const double pi = std::acos(-1.0);
    for (unsigned a = 0; a < 1024; ++a) {
      cos_value[a] = int16_t(std::round(32767.0 * std::cos(2.0 * pi * a / 1024.0)));
      sin_value[a] = int16_t(std::round(32767.0 * std::sin(2.0 * pi * a / 1024.0)));
    }
  }
};

const SineTable &sine_table() {
  static const SineTable table;
  return table;
}

const int64_t kProjCos[8] = {16384, 15137, 11585, 6270, 0, -6270, -11585, -15137};
const int64_t kProjSin[8] = {0, 6270, 11585, 15137, 16384, 15137, 11585, 6270};

int64_t mod(int64_t x, int64_t m) {
  int64_t r = x % m;
  return r < 0 ? r + m : r;
}

}  // namespace

int16_t cos_entry(unsigned address) { return sine_table().cos_value[address & 1023]; }
int16_t sin_entry(unsigned address) { return sine_table().sin_value[address & 1023]; }

unsigned sine_address(uint32_t angle) { return (((angle >> 21) + 1) >> 1) & 1023; }

Cplx derotate(Cplx r, uint32_t angle) {
  const unsigned address = sine_address(angle);
  const int64_t c = cos_entry(address);
  const int64_t s = sin_entry(address);
  return {sat(rnd(r.i * c + r.q * s, 15), 16), sat(rnd(r.q * c - r.i * s, 15), 16)};
}

int64_t proj(int64_t vi, int64_t vq, unsigned angle) {
  angle &= 15;
  if (angle >= 8) return -proj(vi, vq, angle - 8);
  return rnd(vi * kProjCos[angle] + vq * kProjSin[angle], 14);
}

unsigned tilt(int64_t symbol, unsigned tilt_step) {
  return unsigned(mod(-mod(symbol, 16) * int64_t(tilt_step), 16));
}

int64_t farrow(int64_t xm, int64_t x0, int64_t x1, int64_t x2, uint32_t mu) {
  const int64_t d3 = -xm + 3 * x0 - 3 * x1 + x2;
  const int64_t d2 = 3 * xm - 6 * x0 + 3 * x1;
  const int64_t d1 = -2 * xm - 3 * x0 + 6 * x1 - x2;
  const int64_t d0 = 6 * x0;
  const int64_t m = mu & 0xFFFF;
  const int64_t h2 = ((d3 * m) >> 16) + d2;
  const int64_t h1 = ((h2 * m) >> 16) + d1;
  const int64_t h0 = ((h1 * m) >> 16) + d0;
  return sat(rnd(h0 * 10923, 16), 16);
}

int64_t loop_gain(int64_t error, uint32_t gain_register) {
  const int64_t mantissa = gain_register & 0xFFFF;
  const int shift = (gain_register >> 16) & 31;
  return sat(rnd(error * mantissa, shift), 32);
}

int64_t reference_coherence(const Cplx &reference, int64_t yi, int64_t yq, unsigned weight) {
  const int64_t vi = rnd(reference.i * yi + reference.q * yq, 16);
  const int64_t vq = rnd(reference.i * yq - reference.q * yi, 16);
  return sat(vi - ((int64_t(weight) * std::abs(vq)) >> 3), 24);
}

int64_t quadrature_correlation(const Cplx &reference, int64_t yi, int64_t yq) {
  return sat(rnd(reference.i * yq - reference.q * yi, 16), 24);
}

int64_t phase_coherence(int64_t ci, int64_t cq, unsigned weight) {
  return sat(std::abs(ci) - ((int64_t(weight) * std::abs(cq)) >> 3), 24);
}

LockConditions lock_conditions(bool coherent, const WindowSums &sums, const Config &config) {
  const auto signed_threshold = [&](unsigned index) { return int64_t(int32_t(config.reg[index])); };
  const auto unsigned_threshold = [&](unsigned index) { return int64_t(uint64_t(config.reg[index])); };
  LockConditions c;
  c.frequency_good = sums.reference >= signed_threshold(REG_FREQ_THRESHOLD);
  c.phase_good = !coherent || sums.phase >= signed_threshold(REG_PHASE_THRESHOLD);
  c.timing_good = std::abs(sums.timing) < unsigned_threshold(REG_TIMING_THRESHOLD);
  const bool high = sums.monitor >= signed_threshold(REG_FALSE_HIGH);
  const bool low = sums.monitor <= signed_threshold(REG_FALSE_LOW);
  c.false_lock = (high || low) && c.timing_good;
  c.below_floor = sums.reference <= signed_threshold(REG_REF_FLOOR);
  return c;
}

namespace {

Judgement judge_window(unsigned state, const LockConditions &c, bool schedule_complete, const Runs &runs,
                       unsigned reseed_windows, unsigned refine_windows, unsigned floor_windows,
                       unsigned loss_windows) {
  Judgement j;
  j.state = state;
  const unsigned windows = reseed_windows ? reseed_windows : 1;
  const unsigned losses = loss_windows ? loss_windows : 1;
  const bool at_limit = refine_windows != 0 && runs.refine + 1 >= refine_windows;
  const bool at_floor = floor_windows != 0 && c.below_floor && runs.floor + 1 >= floor_windows;
  const bool bad = !c.frequency_good || !c.timing_good || !c.phase_good;
  const bool lost = runs.loss + 1 >= losses;
  switch (state) {
    case 0:
      if (schedule_complete) j.state = 3;
      break;
    case 3:
      if (at_limit) {
        j.reseed = true;
        j.state = 0;
      } else if (c.false_lock) {
        j.reseed = true;
      } else if (c.frequency_good) {
        j.state = 1;
      } else if (at_floor) {
        j.reseed = true;
      }
      break;
    case 1:
      if (c.false_lock) {
        j.reseed = true;
      } else if (at_floor) {
        j.reseed = true;
        j.state = 3;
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
      break;
    case 2:
      if (c.false_lock && runs.reseed + 1 >= windows) {
        j.reseed = true;
        j.loss = true;
        j.state = 1;
      } else if (!c.frequency_good && lost) {
        j.loss = true;
        j.state = 0;
      } else if (bad && lost) {
        j.loss = true;
        j.state = 1;
      }
      break;
  }

  // runs after the window
  const auto down = [](unsigned run) { return run ? run - 1 : 0; };
  const bool tracking = state == 2 && j.state == 2;
  j.run = tracking ? (c.false_lock ? runs.reseed + 1 : down(runs.reseed)) : 0;
  j.loss_run = tracking ? (bad ? runs.loss + 1 : down(runs.loss)) : 0;
  const auto refining = [](unsigned s) { return s == 3 || s == 1; };
  const bool refined = refining(state) && refining(j.state);
  j.refine_run = refined ? std::min(15u, runs.refine + 1) : 0;
  j.floor_run = refined && !j.reseed ? (c.below_floor ? std::min(3u, runs.floor + 1) : down(runs.floor)) : 0;
  return j;
}

}  // namespace

Judgement judge(unsigned state, const LockConditions &c, bool schedule_complete, unsigned run,
                unsigned reseed_windows, unsigned refine_run, unsigned refine_windows) {
  Runs runs;
  runs.reseed = run;
  runs.refine = refine_run;
  return judge_window(state, c, schedule_complete, runs, reseed_windows, refine_windows, 0, 1);
}

Judgement judge(unsigned state, const LockConditions &c, bool schedule_complete, const Runs &runs,
                const Config &config) {
  return judge_window(state, c, schedule_complete, runs, config.reseed_windows(), config.refine_windows(),
                      config.floor_windows(), config.loss_windows());
}

uint32_t scheduled_gain(uint32_t gain_register, unsigned step, unsigned step_shift) {
  const unsigned shift = std::min(31u, ((gain_register >> 16) & 31) + step * step_shift);
  return (gain_register & 0xFFFF) | (shift << 16);
}

int16_t Profile::tap(unsigned pulse, unsigned t) const {
  const uint32_t word = words[1 + 10 * pulse + t / 2];
  return int16_t((t & 1) ? (word >> 16) : (word & 0xFFFF));
}

Branch Profile::branch(unsigned end_state, unsigned predecessor) const {
  const uint32_t word = words[64 + 4 * end_state + predecessor];
  Branch branch;
  branch.start = word & 15;
  branch.symbol = (word >> 4) & 3;
  for (unsigned p = 0; p < 4; ++p) branch.angle[p] = (word >> (8 + 4 * p)) & 15;
  return branch;
}

void Profile::write(uint32_t byte_offset, uint32_t data) { words[(byte_offset >> 2) & 255] = data; }

std::string Profile::check() const {
  if (bps() < 1 || bps() > 2) return "bits per symbol";
  if (states() < 1 || states() > 16) return "number of states";
  const unsigned branches = 1u << bps();
  for (unsigned e = 0; e < states(); ++e)
    for (unsigned j = 0; j < branches; ++j) {
      Branch b = branch(e, j);
      if (b.start >= states()) return "start state";
      if (b.symbol >= branches) return "symbol";
    }
  return "";
}

uint32_t register_mask(unsigned index) {
  static const std::array<uint32_t, CONFIG_REGISTERS> mask = {
      0x0F1FFFF7u, 0x0000FFFFu, 0x0000FFFFu, 0xFFFFFFFFu, 0x001FFFFFu, 0x001FFFFFu, 0x001FFFFFu,
      0x001FFFFFu, 0x001FFFFFu, 0x001FFFFFu, 0x001FFFFFu, 0x001FFFFFu, 0x03FFFFFFu, 0xFFFFFFFFu,
      0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0x0007FFFFu, 0xFFFF0007u, 0xFFFFFFFFu, 0xFFFF0337u,
      0xFFFFFFFFu};
  return index < CONFIG_REGISTERS ? mask[index] : 0;
}

uint32_t register_reset(unsigned index) {
  switch (index) {
    case REG_SPS:
      return 0x4000;
    case REG_LOCK_WINDOW:
      return 64;
    case REG_FREQ_THRESHOLD:
    case REG_PHASE_THRESHOLD:
    case REG_FALSE_HIGH:
      return 0x7FFFFFFFu;
    case REG_FALSE_LOW:
    case REG_REF_FLOOR:
      return 0x80000000u;
    default:
      return 0;
  }
}

Config::Config() {
  for (unsigned r = 0; r < CONFIG_REGISTERS; ++r) reg[r] = register_reset(r);
}

bool Config::starts_context(const Config &before) const {
  if (!enable()) return false;
  if (!before.enable()) return true;
  const uint32_t context_fields = 0x000F'FFF6u;
  return ((reg[REG_CTRL] ^ before.reg[REG_CTRL]) & context_fields) || symrate() != before.symrate() ||
         sps() != before.sps();
}

unsigned Config::refusal(uint32_t other_symbol_load, uint32_t other_input_load, uint32_t header) const {
  if (!enable()) return 0;
  if (symrate() < 50 || symrate() > 10000) return 3;
  if (sps() < 0x4000 || sps() > 0x8000) return 4;
  const unsigned pulses = ted_mask() | (1u << fdd_pulse()) | (1u << monitor_pulse());
  if (__builtin_popcount(pulses) > 3) return 5;
  if (reseed_jump() > 8 * sps()) return 6;
  if (lock_window() < 16) return 7;
  const unsigned bps = header & 3;
  const unsigned states = (header >> 2) & 31;
  if (bps < 1 || bps > 2 || states < 1 || states > 16) return 8;
  if (other_symbol_load + symrate() > 128000) return 1;
  if (other_input_load + input_rate() > 512000) return 2;
  return 0;
}

ChannelModel::ChannelModel(bool coherent, const Config &config, const Profile &profile, bool start)
    : coherent_(coherent), config_(config), profile_(profile) {
  bps_ = profile_.bps();
  states_ = profile_.states();
  branches_ = 1u << bps_;
  step_ = 4 * int64_t(config_.sps());
  nu_ = config_.freq_init();
  if (start && config_.probe_enable()) start_probe();
}

void ChannelModel::push(int16_t i, int16_t q) { input_.push_back({i, q}); }

int64_t ChannelModel::position_of(uint64_t job) const {
  if (job == 0) return 0;
  const int64_t delta = job >= 3 ? loop_out_[job - 3].delta : 0;
  return position_ + 4 * step_ + delta;
}

bool ChannelModel::ready() const {
  const int64_t high = ((position_of(job_) + 3 * step_) >> 16) + 2;
  return int64_t(input_.size()) > high;
}

Cplx ChannelModel::derotated(int64_t index) const {
  return index < 0 ? Cplx{} : rotated_[size_t(index)];
}

Cplx ChannelModel::line(int64_t index) const { return index < 0 ? Cplx{} : line_[size_t(index)]; }

Cplx ChannelModel::filter(unsigned pulse, int64_t symbol, int offset) const {
  Cplx acc;
  for (unsigned t = 0; t < 20; ++t) {
    const Cplx z = line(4 * symbol + offset + t);
    const int64_t g = profile_.tap(pulse, t);
    acc.i += g * z.i;
    acc.q += g * z.q;
  }
  return {sat(rnd(acc.i, 16), 18), sat(rnd(acc.q, 16), 18)};
}

void ChannelModel::matched_filters(int64_t symbol, FilterOutputs &out) const {
  const unsigned fdd = 1u << config_.fdd_pulse();
  const unsigned mon = 1u << config_.monitor_pulse();
  const unsigned ontime = config_.detect_mask() | config_.ped_mask() | fdd | mon;
  const unsigned early_late = config_.ted_mask() | fdd | mon;
  out = FilterOutputs{};
  for (unsigned p = 0; p < 4; ++p) {
    if (ontime & (1u << p)) out.ontime[p] = filter(p, symbol, 0);
    if (early_late & (1u << p)) {
      out.early[p] = filter(p, symbol, -1);
      out.late[p] = filter(p, symbol, 1);
    }
  }
  out.mid = filter(config_.fdd_pulse(), symbol, 2);
}

void ChannelModel::viterbi(int64_t symbol, const FilterOutputs &fresh, JobTrace &job_trace) {
  const unsigned detect = config_.detect_mask();
  const unsigned t_now = tilt(symbol, profile_.tilt_step());
  std::array<int64_t, 16> pm_next{};
  std::array<int64_t, 16> pm_exact_next{};
  std::array<int64_t, 4> bm_of{};
  std::array<uint64_t, 16> survivor_next{};
  std::array<unsigned, 16> winner_next{};
  std::array<Cplx, 16> ref_next{};
  std::array<Cplx, 16> start_ref_next{};

  for (unsigned e = 0; e < states_; ++e) {
    std::array<int64_t, 4> cand{};
    std::array<Cplx, 4> reduced{};
    std::array<Branch, 4> branch{};
    for (unsigned j = 0; j < branches_; ++j) {
      branch[j] = profile_.branch(e, j);
      int64_t bm;
      if (coherent_) {
        int64_t lam = 0;
        for (unsigned p = 0; p < 4; ++p)
          if (detect & (1u << p))
            lam += proj(fresh.ontime[p].i, fresh.ontime[p].q, branch[j].angle[p] + t_now);
        bm = clamp(rnd(lam, int(config_.bm_shift())), -3276, 3276);
      } else {
        int64_t yi = 0, yq = 0;
        for (unsigned p = 0; p < 4; ++p)
          if (detect & (1u << p)) {
            const unsigned a = (branch[j].angle[p] + t_now) & 15;
            yi += proj(fresh.ontime[p].i, fresh.ontime[p].q, a);
            yq += proj(fresh.ontime[p].i, fresh.ontime[p].q, (a + 4) & 15);
          }
        reduced[j] = {sat(rnd(yi, 4), 16), sat(rnd(yq, 4), 16)};
        const Cplx &qs = ref_[branch[j].start];
        const int64_t lam = qs.i * reduced[j].i + qs.q * reduced[j].q;
        bm = clamp(rnd(lam, 15 + int(config_.bm_shift())), -3276, 3276);
      }
      job_trace.metrics[e][j] = bm;
      bm_of[j] = bm;
      cand[j] = wrap(pm_[branch[j].start] + bm, 16);
    }

    unsigned w = 0;
    bool found = false;
    for (unsigned j = 0; j < branches_ && !found; ++j) {
      bool beaten = false;
      for (unsigned k = 0; k < branches_; ++k)
        if (k != j && pg::beats(cand[k], cand[j])) beaten = true;
      if (!beaten) {
        w = j;
        found = true;
      }
    }
    if (!found) spread_violation_ = true;

    const unsigned s = branch[w].start;
    pm_next[e] = cand[w];
    pm_exact_next[e] = pm_exact_[s] + bm_of[w];
    survivor_next[e] = (survivor_[s] << 2) | branch[w].symbol;
    winner_next[e] = w;
    if (!coherent_) {
      const Cplx &q = ref_[s];
      ref_next[e] = {sat(q.i + rnd(reduced[w].i - q.i, 3), 16), sat(q.q + rnd(reduced[w].q - q.q, 3), 16)};
      start_ref_next[e] = q;
    }
  }

  unsigned best = 0;
  bool found = false;
  for (unsigned e = 0; e < states_ && !found; ++e) {
    bool beaten = false;
    for (unsigned k = 0; k < states_; ++k)
      if (k != e && pg::beats(pm_next[k], pm_next[e])) beaten = true;
    if (!beaten) {
      best = e;
      found = true;
    }
  }
  if (!found) spread_violation_ = true;
  int64_t low = pm_exact_next[0], high = pm_exact_next[0];
  for (unsigned e = 1; e < states_; ++e) {
    low = std::min(low, pm_exact_next[e]);
    high = std::max(high, pm_exact_next[e]);
  }
  max_spread_ = std::max(max_spread_, high - low);
  if (high - low > 32767) spread_violation_ = true;
  for (unsigned e = 0; e < states_; ++e) pm_exact_next[e] -= low;

  // depth one uses the predecessor index stored before this update
  const unsigned depth_state = profile_.branch(best, winner_next[best]).start;
  const Branch depth_branch = profile_.branch(depth_state, winner_[depth_state]);
  const unsigned t_before = tilt(symbol - 1, profile_.tilt_step());
  for (unsigned p = 0; p < 4; ++p) depth_one_[p] = (depth_branch.angle[p] + t_before) & 15;
  depth_one_ref_ = start_ref_[depth_state];

  pm_ = pm_next;
  pm_exact_ = pm_exact_next;
  survivor_ = survivor_next;
  winner_ = winner_next;
  ref_ = ref_next;
  start_ref_ = start_ref_next;

  job_trace.best_state = best;
  job_trace.depth_one_angle = depth_one_;
  if (symbol >= 31) {
    const uint8_t decision = uint8_t(survivor_[best] >> 62) & uint8_t(branches_ - 1);
    job_trace.decision = decision;
    emit(decision);
  }
}

Errors ChannelModel::detectors(const FilterOutputs &fresh) {
  Errors err;
  const FilterOutputs &prev = previous_;
  auto late_minus_early = [&](unsigned p) {
    return Cplx{prev.late[p].i - prev.early[p].i, prev.late[p].q - prev.early[p].q};
  };

  int64_t dyi = 0, dyq = 0, ted = 0;
  for (unsigned p = 0; p < 4; ++p)
    if (config_.ted_mask() & (1u << p)) {
      const Cplx dl = late_minus_early(p);
      ted += proj(dl.i, dl.q, depth_one_[p]);
      dyi += proj(dl.i, dl.q, depth_one_[p]);
      dyq += proj(dl.i, dl.q, (depth_one_[p] + 4) & 15);
    }
  if (coherent_) {
    err.ted = sat(ted, 24);
    int64_t ped = 0;
    for (unsigned p = 0; p < 4; ++p)
      if (config_.ped_mask() & (1u << p))
        ped += proj(prev.ontime[p].i, prev.ontime[p].q, (depth_one_[p] + 4) & 15);
    err.ped = sat(ped, 24);
  } else {
    err.ted = sat(rnd(depth_one_ref_.i * dyi + depth_one_ref_.q * dyq, 15), 24);
    err.ped = 0;
  }

  const unsigned f = config_.fdd_pulse();
  const Cplx x0 = prev.mid;
  const Cplx d0{fresh.early[f].i - prev.late[f].i, fresh.early[f].q - prev.late[f].q};
  const Cplx x1 = fresh.ontime[f];
  const Cplx d1{fresh.late[f].i - fresh.early[f].i, fresh.late[f].q - fresh.early[f].q};
  err.fdd = sat(rnd(x0.i * d0.q - x0.q * d0.i + x1.i * d1.q - x1.q * d1.i, 16), 24);

  const unsigned m = config_.monitor_pulse();
  const unsigned am = depth_one_[m];
  const Cplx dl = late_minus_early(m);
  const int64_t mdyi = proj(dl.i, dl.q, am);
  const int64_t mdyq = proj(dl.i, dl.q, (am + 4) & 15);
  const int64_t yi = proj(prev.ontime[m].i, prev.ontime[m].q, am);
  const int64_t yq = proj(prev.ontime[m].i, prev.ontime[m].q, (am + 4) & 15);
  err.monitor = sat(rnd(monitor_ref_.i * mdyi + monitor_ref_.q * mdyq, 16), 24);
  const unsigned weight = profile_.coherence_weight();
  err.c_ref = reference_coherence(monitor_ref_, yi, yq, weight);
  err.vq = quadrature_correlation(monitor_ref_, yi, yq);
  if (coherent_) {
    int64_t ci = 0, cq = 0;
    for (unsigned p = 0; p < 4; ++p)
      if (config_.ped_mask() & (1u << p)) {
        ci += proj(prev.ontime[p].i, prev.ontime[p].q, depth_one_[p]);
        cq += proj(prev.ontime[p].i, prev.ontime[p].q, (depth_one_[p] + 4) & 15);
      }
    err.c_phase = phase_coherence(ci, cq, weight);
  }
  monitor_ref_ = {sat(monitor_ref_.i + rnd(yi - monitor_ref_.i, 3), 20),
                  sat(monitor_ref_.q + rnd(yq - monitor_ref_.q, 3), 20)};
  return err;
}

bool ChannelModel::monitor(const Errors &errors, bool valid, JobTrace &job_trace) {
  if (probe_running_) return false;
  if (holdoff_ != 0) {
    --holdoff_;
    return false;
  }
  if (!valid) return false;
  sums_.reference = sat(sums_.reference + errors.c_ref, 40);
  sums_.timing = sat(sums_.timing + errors.ted, 40);
  sums_.phase = sat(sums_.phase + errors.c_phase, 40);
  sums_.monitor = sat(sums_.monitor + errors.monitor, 40);

  // frequency schedule
  if (lock_ == 0) {
    if (!schedule_complete()) ++step_count_;
    if (step_index_ < config_.freq_steps() && step_count_ >= config_.freq_step_jobs(step_index_)) {
      ++step_index_;
      step_count_ = 0;
    }
  }

  if (++window_count_ < config_.lock_window()) return false;
  job_trace.judged = true;
  job_trace.window = sums_;
  job_trace.conditions = lock_conditions(coherent_, sums_, config_);
  sums_ = WindowSums{};
  window_count_ = 0;
  const Runs runs{false_run_, refine_run_, floor_run_, loss_run_};
  const Judgement result = judge(lock_, job_trace.conditions, schedule_complete(), runs, config_);
  if (result.state == 0 && lock_ != 0) {
    step_index_ = 0;
    step_count_ = 0;
  }
  lock_ = result.state;
  false_run_ = result.run;
  refine_run_ = result.refine_run;
  floor_run_ = result.floor_run;
  loss_run_ = result.loss_run;
  locks_ += result.lock;
  losses_ += result.loss;
  if (result.reseed) {
    ++false_locks_;
    holdoff_ = 9;
  }
  return result.reseed;
}

LoopOutputs ChannelModel::loops(unsigned lock, unsigned step, const Errors &errors, bool valid, bool reseed) {
  if (lock == 0) integrator_ = 0;
  LoopOutputs out;
  out.nu = nu_;
  out.theta = theta_;
  if (!valid) return out;

  const auto gain = [&](unsigned acquire_reg, int64_t e) {
    if (acquire_reg == REG_GAIN_FREQ_ACQ && lock == 0)
      return loop_gain(e, scheduled_gain(config_.reg[REG_GAIN_FREQ_ACQ], step, config_.freq_step_shift()));
    const bool tracking = acquire_reg == REG_GAIN_FREQ_ACQ ? lock != 0 : lock == 2;
    return loop_gain(e, config_.reg[tracking ? acquire_reg + 1 : acquire_reg]);
  };
  const bool probing = probe_running_;
  const unsigned probe = probe_select_;

  if (!(probing && probe == 0)) {
    out.delta = clamp(gain(REG_GAIN_TIMING_ACQ, errors.ted), -65536, 65536);
    if (reseed) out.delta += config_.reseed_jump();
  }
  // the noncoherent build holds the frequency on the monitor quadrature correlation from state 1 on
  if (!(probing && probe == 2)) {
    if (lock == 0 || lock == 3)
      nu_ = uint32_t(uint64_t(nu_) + uint64_t(gain(REG_GAIN_FREQ_ACQ, errors.fdd)));
    else if (!coherent_)
      nu_ = uint32_t(uint64_t(nu_) + uint64_t(gain(REG_GAIN_FREQ_ACQ, errors.vq)));
  }

  // the phase loop is second order in states 3 and 1, and first order in state 2 holds the integrator
  if (coherent_ && lock != 0 && !(probing && (probe == 1 || probe == 2))) {
    if (lock != 2 || config_.second_order())
      integrator_ = sat(integrator_ + gain(REG_GAIN_PHINT_ACQ, errors.ped), 32);
    theta_ = uint32_t(uint64_t(theta_) + uint64_t(gain(REG_GAIN_PHASE_ACQ, errors.ped)) + uint64_t(integrator_));
  }
  out.nu = nu_;
  out.theta = theta_;
  return out;
}

void ChannelModel::emit(uint8_t decision) {
  const uint32_t symbol = uint32_t(decisions_.size());
  decisions_.push_back(decision);
  if (partial_.count == 0) {
    partial_.first = symbol;
    partial_.data = 0;
  }
  partial_.data |= uint32_t(decision) << (partial_.count * bps_);
  if (++partial_.count == 32 / bps_) {
    beats_.push_back(partial_);
    partial_ = Beat{};
  }
}

void ChannelModel::flush() {
  if (partial_.count) beats_.push_back(partial_);
  partial_ = Beat{};
}

void ChannelModel::start_probe() {
  probe_select_ = config_.probe_select();
  probe_length_ = config_.probe_length();
  probe_running_ = true;
  probe_done_ = false;
  probe_sum_ = 0;
  probe_added_ = 0;
  if (probe_length_ == 0) {
    probe_running_ = false;
    probe_done_ = true;
  }
}

bool ChannelModel::schedule_complete() const {
  return step_index_ >= config_.freq_steps() && step_count_ >= config_.freq_step_jobs(step_index_);
}

void ChannelModel::commit(const Config &config) {
  config_ = config;
  holdoff_ = 9;
  sums_ = WindowSums{};
  window_count_ = 0;
  step_index_ = std::min(step_index_, config_.freq_steps());
  false_run_ = 0;
  refine_run_ = 0;
  floor_run_ = 0;
  loss_run_ = 0;
  if (config_.probe_enable()) start_probe();
}

bool ChannelModel::step() {
  if (!ready()) return false;
  const uint64_t n = job_;
  JobTrace job_trace;
  job_trace.job = n;

  // front end
  const LoopOutputs apply = n >= 3 ? loop_out_[n - 3] : LoopOutputs{0, config_.freq_init(), 0};
  const int64_t position = position_of(n);
  tau_ += apply.delta;
  if (tau_ >= 4 * step_) {
    tau_ -= 4 * step_;
    ++slips_;
    job_trace.slip = 1;
  } else if (tau_ < -4 * step_) {
    tau_ += 4 * step_;
    ++slips_;
    job_trace.slip = -1;
  }
  job_trace.tau = tau_;
  const int64_t high = ((position + 3 * step_) >> 16) + 2;
  for (int64_t k = h_prev_ + 1; k <= high; ++k) {
    rotated_.push_back(derotate(input_[size_t(k)], phi_ + apply.theta));
    phi_ += apply.nu;
  }
  job_trace.samples_read = unsigned(high - h_prev_);
  job_trace.position = position;
  h_prev_ = high;
  h_.push_back(high);
  position_ = position;
  for (unsigned j = 0; j < 4; ++j) {
    const int64_t pj = position + j * step_;
    const int64_t b = pj >> 16;
    const uint32_t mu = uint32_t(pj & 0xFFFF);
    const Cplx xm = derotated(b - 1), x0 = derotated(b), x1 = derotated(b + 1), x2 = derotated(b + 2);
    const Cplx z{farrow(xm.i, x0.i, x1.i, x2.i, mu), farrow(xm.q, x0.q, x1.q, x2.q, mu)};
    line_.push_back(z);
    job_trace.line[j] = z;
  }

  // filters, trellis and detectors
  FilterOutputs fresh{};
  Errors errors{};
  const bool valid = n >= 6;
  if (n >= 5) {
    matched_filters(int64_t(n) - 5, fresh);
    viterbi(int64_t(n) - 5, fresh, job_trace);
    if (valid) errors = detectors(fresh);
    previous_ = fresh;
  }
  job_trace.filters = fresh;
  job_trace.errors = errors;
  job_trace.errors_valid = valid;

  // monitor, loops and probe
  const unsigned lock = lock_;
  const unsigned step = step_index_;
  const uint64_t count = step_count_;
  const unsigned run = false_run_;
  const unsigned refine = refine_run_;
  const unsigned floor = floor_run_;
  const unsigned loss = loss_run_;
  const bool probing = probe_running_;
  const bool reseed = monitor(errors, valid, job_trace);
  const LoopOutputs out = loops(lock, step, errors, valid, reseed);
  loop_out_.push_back(out);
  if (probing && valid) {
    const int64_t selected[4] = {errors.ted, errors.ped, errors.fdd, errors.monitor};
    probe_sum_ = wrap(probe_sum_ + selected[probe_select_], 48);
    if (++probe_added_ >= probe_length_) {
      probe_running_ = false;
      probe_done_ = true;
    }
  }

  job_trace.lock_state = lock;
  job_trace.schedule_step = step;
  job_trace.step_count = count;
  job_trace.false_run = run;
  job_trace.refine_run = refine;
  job_trace.floor_run = floor;
  job_trace.loss_run = loss;
  job_trace.reseed = reseed;
  job_trace.loop = out;
  if (trace_on_) trace_.push_back(job_trace);
  ++job_;
  return true;
}

unsigned ChannelModel::run() {
  unsigned count = 0;
  while (step()) ++count;
  return count;
}

}  // namespace pg
