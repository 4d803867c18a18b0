#include "pg_float_model.h"

#include <algorithm>
#include <cmath>
#include <fstream>
#include <sstream>
#include <stdexcept>

namespace pg {

namespace {

constexpr double kPi = 3.14159265358979323846;

Complex rotate(Complex v, int angle) {
  double a = -kPi / 8.0 * static_cast<double>(angle & 15);
  return v * Complex(std::cos(a), std::sin(a));
}

double wrap_cycles(double x) { return x - std::floor(x); }

std::string trim(const std::string& s) {
  size_t a = s.find_first_not_of(" \t\r\n");
  if (a == std::string::npos) return "";
  size_t b = s.find_last_not_of(" \t\r\n");
  return s.substr(a, b - a + 1);
}

}  // namespace

FloatProfile load_float_profile(const std::string& path) {
  std::ifstream in(path);
  if (!in) throw std::runtime_error("cannot open profile " + path);
  std::array<uint32_t, 256> words{};
  std::array<bool, 256> written{};
  std::string raw;
  int number = 0;
  while (std::getline(in, raw)) {
    ++number;
    std::string line = trim(raw);
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string offset_text, data_text, extra;
    if (!(fields >> offset_text >> data_text) || (fields >> extra))
      throw std::runtime_error(path + ":" + std::to_string(number) + ": unparsed line");
    size_t used = 0;
    unsigned long offset = std::stoul(offset_text, &used, 16);
    if (used != offset_text.size() || offset % 4 || offset >= 0x400)
      throw std::runtime_error(path + ":" + std::to_string(number) + ": bad offset");
    unsigned long data = std::stoul(data_text, &used, 16);
    if (used != data_text.size() || data > 0xFFFFFFFFul)
      throw std::runtime_error(path + ":" + std::to_string(number) + ": bad data");
    words[offset / 4] = static_cast<uint32_t>(data);
    written[offset / 4] = true;
  }
  if (!written[0]) throw std::runtime_error(path + ": no header");

  FloatProfile p;
  p.bits_per_symbol = static_cast<int>(words[0] & 3);
  p.states = static_cast<int>((words[0] >> 2) & 31);
  p.tilt_step = static_cast<int>((words[0] >> 8) & 15);
  p.coherence_weight = static_cast<double>((words[0] >> 12) & 31) / 8.0;
  for (int pulse = 0; pulse < 4; ++pulse) {
    for (int t = 0; t < 20; ++t) {
      uint32_t w = words[1 + 10 * pulse + t / 2];
      auto half = static_cast<int16_t>((t & 1) ? (w >> 16) : (w & 0xFFFF));
      p.taps[pulse][t] = static_cast<double>(half);
    }
  }
  for (int e = 0; e < 16; ++e) {
    for (int j = 0; j < 4; ++j) {
      uint32_t w = words[64 + 4 * e + j];
      FloatBranch& b = p.table[e][j];
      b.start = static_cast<int>(w & 15);
      b.symbol = static_cast<int>((w >> 4) & 3);
      for (int pulse = 0; pulse < 4; ++pulse)
        b.angle[pulse] = static_cast<int>((w >> (8 + 4 * pulse)) & 15);
    }
  }
  return p;
}

std::string check_float_profile(const FloatProfile& p) {
  if (p.bits_per_symbol < 1 || p.bits_per_symbol > 2) return "bits per symbol out of range";
  if (p.states < 1 || p.states > 16) return "number of states out of range";
  int order = 1 << p.bits_per_symbol;
  std::array<std::array<bool, 16>, 16> step{};
  for (int e = 0; e < p.states; ++e) {
    for (int j = 0; j < order; ++j) {
      const FloatBranch& b = p.table[e][j];
      if (b.start >= p.states) return "start state out of range";
      if (b.symbol >= order) return "symbol out of range";
      for (int k = 0; k < j; ++k) {
        if (p.table[e][k].start == b.start && p.table[e][k].symbol == b.symbol)
          return "repeated branch into state " + std::to_string(e);
      }
      step[b.start][e] = true;
    }
  }

  // every state reaches every other within four symbols
  for (int s = 0; s < p.states; ++s) {
    std::array<bool, 16> frontier{}, reach{};
    frontier[s] = true;
    for (int k = 0; k < 4; ++k) {
      std::array<bool, 16> next{};
      for (int a = 0; a < p.states; ++a)
        if (frontier[a])
          for (int e = 0; e < p.states; ++e)
            if (step[a][e]) next[e] = true;
      frontier = next;
      for (int e = 0; e < p.states; ++e) reach[e] = reach[e] || next[e];
    }
    for (int e = 0; e < p.states; ++e)
      if (!reach[e]) return "state " + std::to_string(s) + " does not reach " + std::to_string(e);
  }
  return "";
}

LoopSettings::LoopSettings(const std::string& path) : path_(path) {
  std::ifstream in(path);
  if (!in) throw std::runtime_error("cannot open loop file " + path);
  std::string raw;
  int number = 0;
  while (std::getline(in, raw)) {
    ++number;
    std::string line = trim(raw);
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string key, value, extra;
    if (!(fields >> key >> value) || (fields >> extra))
      throw std::runtime_error(path + ":" + std::to_string(number) + ": unparsed line");
    values_[key] = value;
  }
}

std::string LoopSettings::text(const std::string& key) const {
  auto it = values_.find(key);
  if (it == values_.end()) throw std::runtime_error(path_ + ": missing key " + key);
  return it->second;
}

double LoopSettings::number(const std::string& key) const {
  std::string value = text(key);
  size_t used = 0;
  double result;
  if (value.size() > 2 && value[0] == '0' && (value[1] == 'x' || value[1] == 'X'))
    result = static_cast<double>(std::stoull(value, &used, 16));
  else
    result = std::stod(value, &used);
  if (used != value.size()) throw std::runtime_error(path_ + ": bad value for " + key);
  return result;
}

FloatConfig float_config(const LoopSettings& loop, int sps, bool second_order, bool coherent) {
  FloatConfig c;
  c.coherent = coherent;
  c.sps = sps;
  c.detect_mask = static_cast<unsigned>(loop.number(!coherent && loop.has("detect_mask_nc") ? "detect_mask_nc" : "detect_mask"));
  c.ted_mask = static_cast<unsigned>(loop.number(!coherent && loop.has("ted_mask_nc") ? "ted_mask_nc" : "ted_mask"));
  c.ped_mask = static_cast<unsigned>(loop.number("ped_mask"));
  c.fdd_pulse = static_cast<int>(loop.number("fdd_pulse"));
  c.monitor_pulse = static_cast<int>(loop.number("monitor_pulse"));
  c.phase_second_order = second_order;

  const std::string suffix = "_sps" + std::to_string(sps);
  const std::string timing = coherent ? "gamma_timing_" : "gamma_timing_nc_";
  const std::string freq = coherent ? "gamma_freq_" : "gamma_freq_nc_";
  const double word = 4294967296.0;
  const char* stages[] = {"acq", "trk"};
  for (int g = 0; g < 2; ++g) {
    const std::string stage = stages[g];
    c.timing_gain[g] = loop.number(timing + stage + suffix) / 65536.0;
    c.freq_gain[g] = loop.number(freq + stage + suffix) / word;
    const bool integral = g == 0 || second_order;
    c.phase_gain[g] = loop.number((integral ? "gamma_phase2_" : "gamma_phase_") + stage) / word;
    c.phint_gain[g] = integral ? loop.number("gamma_phint2_" + stage) / word : 0.0;
  }

  // register values, the frequency, phase and false-lock thresholds read as signed
  const std::string build = coherent ? "" : "_nc";
  auto as_signed = [](double value) { return value >= 2147483648.0 ? value - 4294967296.0 : value; };
  c.lock_window = static_cast<int>(loop.number("lock_window" + build));
  c.freq_threshold = as_signed(loop.number("threshold_freq" + build));
  c.timing_threshold = loop.number("threshold_timing" + build);
  c.phase_threshold = as_signed(loop.number("threshold_phase" + build));

  // files written before the signed band carry the magnitude threshold only
  if (loop.has("threshold_false_high" + build)) {
    c.false_high = as_signed(loop.number("threshold_false_high" + build));
    c.false_low = as_signed(loop.number("threshold_false_low" + build));
  } else {
    double magnitude = loop.number("threshold_false" + build);
    c.false_high = magnitude >= 2147483647.0 ? 2147483647.0 : magnitude;
    c.false_low = magnitude >= 2147483647.0 ? -2147483648.0 : -magnitude;
  }
  const std::string reseed = "reseed_windows" + build;
  c.reseed_windows = loop.has(reseed) ? static_cast<int>(loop.number(reseed)) : 1;
  if (c.reseed_windows < 0 || c.reseed_windows > 3) throw std::runtime_error("reseed_windows out of range");
  const std::string refine = "refine_windows" + build;
  c.refine_windows = loop.has(refine) ? static_cast<int>(loop.number(refine)) : 0;
  if (c.refine_windows < 0 || c.refine_windows > 15) throw std::runtime_error("refine_windows out of range");

  // files without the floor and loss keys keep both rules at their reset behaviour
  const std::string floor = "ref_floor" + build;
  c.ref_floor = loop.has(floor) ? as_signed(loop.number(floor)) : -2147483648.0;
  const std::string floor_run = "floor_windows" + build;
  c.floor_windows = loop.has(floor_run) ? static_cast<int>(loop.number(floor_run)) : 0;
  if (c.floor_windows < 0 || c.floor_windows > 3) throw std::runtime_error("floor_windows out of range");
  const std::string loss = "loss_windows" + build;
  c.loss_windows = loop.has(loss) ? static_cast<int>(loop.number(loss)) : 1;
  if (c.loss_windows < 0 || c.loss_windows > 3) throw std::runtime_error("loss_windows out of range");

  const std::string schedule_key = "freq_schedule" + build;
  auto schedule = static_cast<uint32_t>(loop.has(schedule_key) ? loop.number(schedule_key) : 0.0);
  c.freq_steps = static_cast<int>(schedule & 7);
  c.freq_step_shift = static_cast<int>(schedule >> 4 & 3);
  c.freq_length_shift = static_cast<int>(schedule >> 8 & 3);
  c.freq_step_length = static_cast<int>(schedule >> 16);
  auto acq_register = static_cast<uint32_t>(loop.number((coherent ? "gain_freq_acq" : "gain_freq_nc_acq") + suffix));
  c.freq_acq_shift = static_cast<int>(acq_register >> 16 & 31);

  const std::string jump = "reseed_jump_nc" + suffix;
  c.reseed_jump = loop.number(!coherent && loop.has(jump) ? jump : "reseed_jump") / 65536.0;
  return c;
}

FloatModel::FloatModel(const FloatProfile& profile, const FloatConfig& config)
    : profile_(profile),
      config_(config),
      order_(1 << profile.bits_per_symbol),
      step_(config.sps / 4.0) {}

uint64_t FloatModel::step_length(int k) const {
  return static_cast<uint64_t>(std::max(config_.freq_step_length, 1)) << (k * config_.freq_length_shift);
}

bool FloatModel::schedule_complete() const {
  return schedule_step_ >= config_.freq_steps && schedule_count_ >= step_length(schedule_step_);
}

void FloatModel::push(double i, double q) {
  input_.emplace_back(i, q);
  run_jobs();
}

int FloatModel::tilt(int64_t symbol) const {
  int64_t low = ((symbol % 16) + 16) % 16;
  return static_cast<int>((16 - (low * profile_.tilt_step) % 16) % 16);
}

Complex FloatModel::derotated(int64_t k) const {
  if (k < 0) return {};
  return derotated_[static_cast<size_t>(k)];
}

Complex FloatModel::line(int64_t k) const {
  if (k < 0) return {};
  return line_[static_cast<size_t>(k)];
}

void FloatModel::run_jobs() {
  for (;;) {
    uint64_t n = job_;
    double delta = n >= 3 ? loop_[n - 3].delta : 0.0;
    double position = n == 0 ? 0.0 : position_ + 4.0 * step_ + delta;
    auto highest = static_cast<int64_t>(std::floor(position + 3.0 * step_)) + 2;
    if (static_cast<int64_t>(input_.size()) <= highest) return;
    run_job(position, highest);
  }
}

FloatModel::Outputs FloatModel::filter(int64_t symbol) const {
  Outputs out;
  auto correlate = [&](int pulse, int offset) {
    Complex acc{};
    int64_t base = 4 * symbol + offset;
    for (int t = 0; t < 20; ++t) acc += profile_.taps[pulse][t] * line(base + t);
    return acc / 65536.0;
  };
  for (int p = 0; p < 4; ++p) {
    out.ontime[p] = correlate(p, 0);
    out.early[p] = correlate(p, -1);
    out.late[p] = correlate(p, 1);
  }
  out.mid = correlate(config_.fdd_pulse, 2);
  return out;
}

void FloatModel::run_job(double position, int64_t highest) {
  const uint64_t n = job_;
  const LoopOut applied = n >= 3 ? loop_[n - 3] : LoopOut{0.0, config_.freq_init, 0.0};

  // timing estimate and slips
  tau_ += applied.delta;
  if (tau_ >= 4.0 * step_) {
    tau_ -= 4.0 * step_;
    ++slips_;
  } else if (tau_ < -4.0 * step_) {
    tau_ += 4.0 * step_;
    ++slips_;
  }

  // derotation
  for (int64_t k = highest_ + 1; k <= highest; ++k) {
    double angle = 2.0 * kPi * (phi_ + applied.theta);
    derotated_.push_back(input_[static_cast<size_t>(k)] * Complex(std::cos(angle), -std::sin(angle)));
    phi_ = wrap_cycles(phi_ + applied.nu);
  }
  highest_ = highest;
  position_ = position;

  // farrow, cubic lagrange through y[b-1] .. y[b+2]
  for (int j = 0; j < 4; ++j) {
    double p = position + j * step_;
    double base = std::floor(p);
    double mu = p - base;
    auto b = static_cast<int64_t>(base);
    Complex xm = derotated(b - 1), x0 = derotated(b), x1 = derotated(b + 1), x2 = derotated(b + 2);
    Complex d3 = -xm + 3.0 * x0 - 3.0 * x1 + x2;
    Complex d2 = 3.0 * xm - 6.0 * x0 + 3.0 * x1;
    Complex d1 = -2.0 * xm - 3.0 * x0 + 6.0 * x1 - x2;
    Complex d0 = 6.0 * x0;
    line_.push_back((((d3 * mu + d2) * mu + d1) * mu + d0) / 6.0);
  }

  bool errors_valid = false;
  double e_ted = 0.0, e_ped = 0.0, e_fdd = 0.0, e_mon = 0.0, v_q = 0.0;
  double c_ref = 0.0, c_phase = 0.0;

  if (n >= 5) {
    const int64_t i = static_cast<int64_t>(n) - 5;
    Outputs fresh = filter(i);

    // add-compare-select
    const int shift = tilt(i);
    std::array<double, 16> metric{};
    std::array<uint64_t, 16> survivor{};
    std::array<int, 16> winner{};
    std::array<Complex, 16> reference{};
    std::array<Complex, 16> start_reference{};
    for (int e = 0; e < profile_.states; ++e) {
      double best = 0.0;
      int w = -1;
      Complex best_r{};
      for (int j = 0; j < order_; ++j) {
        const FloatBranch& br = profile_.table[e][j];
        Complex y{};
        for (int p = 0; p < 4; ++p)
          if (config_.detect_mask >> p & 1) y += rotate(fresh.ontime[p], br.angle[p] + shift);
        Complex r = y / 16.0;
        double lam = config_.coherent ? y.real() : (std::conj(reference_[br.start]) * r).real() / 32768.0;
        double cand = metric_[br.start] + lam;
        if (w < 0 || cand > best) {
          best = cand;
          w = j;
          best_r = r;
        }
      }
      const FloatBranch& br = profile_.table[e][w];
      metric[e] = best;
      survivor[e] = (survivor_[br.start] << 2) | static_cast<uint64_t>(br.symbol);
      winner[e] = w;
      reference[e] = reference_[br.start] + (best_r - reference_[br.start]) / 8.0;
      start_reference[e] = reference_[br.start];
    }
    int best_state = 0;
    for (int e = 1; e < profile_.states; ++e)
      if (metric[e] > metric[best_state]) best_state = e;

    // depth-one branch of the best path, with the predecessor index before this update
    int depth_state = profile_.table[best_state][winner[best_state]].start;
    const FloatBranch& depth = profile_.table[depth_state][winner_[depth_state]];
    std::array<int, 4> angle{};
    for (int p = 0; p < 4; ++p) angle[p] = (depth.angle[p] + tilt(i - 1)) & 15;

    Complex depth_reference = start_reference_[depth_state];

    // keep metrics bounded, the shift does not change any comparison
    double top = metric[best_state];
    for (int e = 0; e < profile_.states; ++e) metric[e] -= top;
    metric_ = metric;
    survivor_ = survivor;
    winner_ = winner;
    reference_ = reference;
    start_reference_ = start_reference;

    if (i >= 31) decisions_.push_back({static_cast<uint64_t>(i - 31), static_cast<int>(survivor[best_state] >> 62 & 3)});

    if (n >= 6) {
      errors_valid = true;
      Complex slope{}, correlation{};
      for (int p = 0; p < 4; ++p) {
        Complex dl = previous_.late[p] - previous_.early[p];
        if (config_.ted_mask >> p & 1) slope += rotate(dl, angle[p]);
        if (config_.coherent && (config_.ped_mask >> p & 1)) correlation += rotate(previous_.ontime[p], angle[p]);
      }
      e_ted = config_.coherent ? slope.real() : (std::conj(depth_reference) * slope).real() / 32768.0;
      e_ped = correlation.imag();
      c_phase = std::clamp(std::fabs(correlation.real()) - profile_.coherence_weight * std::fabs(correlation.imag()),
                           -8388608.0, 8388607.0);

      int f = config_.fdd_pulse;
      Complex x0 = previous_.mid;
      Complex d0 = fresh.early[f] - previous_.late[f];
      Complex x1 = fresh.ontime[f];
      Complex d1 = fresh.late[f] - fresh.early[f];
      e_fdd = (std::conj(x0) * d0 + std::conj(x1) * d1).imag() / 65536.0;

      // monitor ted and reference coherence, both against the reference before its update
      int m = config_.monitor_pulse;
      Complex dy = rotate(previous_.late[m] - previous_.early[m], angle[m]);
      Complex y = rotate(previous_.ontime[m], angle[m]);
      e_mon = (std::conj(monitor_ref_) * dy).real() / 65536.0;
      Complex v = std::conj(monitor_ref_) * y / 65536.0;
      v_q = std::clamp(v.imag(), -8388608.0, 8388607.0);
      c_ref = std::clamp(v.real() - profile_.coherence_weight * std::fabs(v.imag()), -8388608.0, 8388607.0);
      monitor_ref_ += (y - monitor_ref_) / 8.0;
    }
    previous_ = fresh;
  }

  // lock monitor
  const int state = lock_;
  const int step = schedule_step_;
  bool reseed = false;
  if (holdoff_ > 0) {
    --holdoff_;
  } else if (errors_valid) {
    sum_reference_ += c_ref;
    sum_timing_ += e_ted;
    sum_phase_ += c_phase;
    sum_monitor_ += e_mon;

    // frequency schedule
    if (lock_ == 0 && !schedule_complete()) {
      ++schedule_count_;
      if (schedule_count_ >= step_length(schedule_step_) && schedule_step_ < config_.freq_steps) {
        ++schedule_step_;
        schedule_count_ = 0;
      }
    }

    if (++count_ >= config_.lock_window) {
      bool frequency_good = sum_reference_ >= config_.freq_threshold;
      bool phase_good = !config_.coherent || sum_phase_ >= config_.phase_threshold;
      bool timing_good = std::fabs(sum_timing_) < config_.timing_threshold;
      bool false_lock =
          (sum_monitor_ >= config_.false_high || sum_monitor_ <= config_.false_low) && timing_good;
      const bool below_floor = sum_reference_ <= config_.ref_floor;
      const bool bad = !frequency_good || !timing_good || !phase_good;
      const int needed = std::max(config_.reseed_windows, 1);
      const bool at_limit = config_.refine_windows != 0 && refine_run_ + 1 >= config_.refine_windows;
      const bool floor_run_out = config_.floor_windows != 0 && floor_run_ + 1 >= config_.floor_windows;
      const bool loss_run_out = loss_run_ + 1 >= std::max(config_.loss_windows, 1);
      int run = 0;
      int floor_run = 0;
      int loss_run = 0;
      if (lock_ == 0) {
        if (schedule_complete()) lock_ = 3;
      } else if (lock_ == 3) {
        if (at_limit) {
          reseed = true;
          lock_ = 0;
        } else if (false_lock) {
          reseed = true;
        } else if (frequency_good) {
          lock_ = 1;
        } else if (below_floor && floor_run_out) {
          reseed = true;
          ++floor_reseeds_;
        }
      } else if (lock_ == 1) {
        if (false_lock) {
          reseed = true;
        } else if (below_floor && floor_run_out) {
          reseed = true;
          ++floor_reseeds_;
          lock_ = 3;
        } else if (!frequency_good) {
          lock_ = 0;
        } else if (timing_good && phase_good) {
          lock_ = 2;
          ++lock_events_;
        } else if (at_limit) {
          reseed = true;
          lock_ = 0;
        } else if (!phase_good) {
          lock_ = 3;
        }
      } else {
        if (false_lock && false_run_ + 1 >= needed) {
          reseed = true;
          ++loss_events_;
          lock_ = 1;
        } else if (bad && loss_run_out) {
          ++loss_events_;
          lock_ = frequency_good ? 1 : 0;
        } else {
          run = false_lock ? false_run_ + 1 : std::max(false_run_ - 1, 0);
          loss_run = bad ? loss_run_ + 1 : std::max(loss_run_ - 1, 0);
        }
      }
      false_run_ = run;
      loss_run_ = loss_run;
      const bool refining = (state == 3 || state == 1) && (lock_ == 3 || lock_ == 1);
      refine_run_ = refining ? std::min(refine_run_ + 1, 15) : 0;
      if (refining && !reseed)
        floor_run = below_floor ? std::min(floor_run_ + 1, 3) : std::max(floor_run_ - 1, 0);
      floor_run_ = floor_run;
      if (lock_ == 0 && state != 0) {
        schedule_step_ = 0;
        schedule_count_ = 0;
      }
      if (reseed) {
        ++false_locks_;
        holdoff_ = 9;
      }
      window_sums_.push_back({n, state, sum_reference_, sum_timing_, sum_phase_, sum_monitor_});
      count_ = 0;
      sum_reference_ = sum_timing_ = sum_phase_ = sum_monitor_ = 0.0;
    }
  }

  // loop filters with the lock state before this update
  LoopOut previous = n >= 1 ? loop_[n - 1] : LoopOut{0.0, config_.freq_init, 0.0};
  LoopOut out{0.0, previous.nu, previous.theta};
  if (errors_valid) {
    int g = state == 2 ? 1 : 0;
    out.delta = std::clamp(config_.timing_gain[g] * e_ted, -1.0, 1.0);

    // state 0 steps the acquisition gain down by the schedule, the register shift saturating at 31
    double freq_gain = config_.freq_gain[1];
    if (state == 0) {
      int shift = std::min(31, config_.freq_acq_shift + step * config_.freq_step_shift) - config_.freq_acq_shift;
      freq_gain = std::ldexp(config_.freq_gain[0], -shift);
    }

    // in states 1 and 2 the coherent build holds the word and the noncoherent build steers on vq
    if (state == 0 || state == 3)
      out.nu = wrap_cycles(previous.nu + freq_gain * e_fdd + 0.5) - 0.5;
    else if (!config_.coherent)
      out.nu = wrap_cycles(previous.nu + config_.freq_gain[1] * v_q + 0.5) - 0.5;
    // second order during acquisition, in tracking a first-order loop keeps adding its integrator
    if (state != 0 && config_.coherent) {
      if (state != 2 || config_.phase_second_order)
        integrator_ = std::clamp(integrator_ + config_.phint_gain[g] * e_ped, -0.5, 0.5);
      out.theta = wrap_cycles(previous.theta + config_.phase_gain[g] * e_ped + integrator_);
    }
  }
  if (state == 0) integrator_ = 0.0;
  if (reseed) out.delta += config_.reseed_jump;
  loop_.push_back(out);

  double theta = out.theta > 0.5 ? out.theta - 1.0 : out.theta;
  traces_.push_back({n, tau_, out.nu * config_.sps, 2.0 * kPi * theta, integrator_, lock_,
                     errors_valid, e_ted, e_ped, e_fdd, e_mon, v_q, c_ref, c_phase, schedule_step_});
  ++job_;
}

}  // namespace pg
