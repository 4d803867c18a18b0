#pragma once

#include <array>
#include <complex>
#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace pg {

using Complex = std::complex<double>;

struct FloatBranch {
  int start = 0;
  int symbol = 0;
  std::array<int, 4> angle{};
};

struct FloatProfile {
  int bits_per_symbol = 1;
  int states = 1;
  int tilt_step = 0;
  double coherence_weight = 0.0;
  std::array<std::array<double, 20>, 4> taps{};
  std::array<std::array<FloatBranch, 4>, 16> table{};
};

// profile files hold APB writes "<offset> <data>" in hex, with '#' comments
FloatProfile load_float_profile(const std::string& path);
std::string check_float_profile(const FloatProfile& profile);

class LoopSettings {
 public:
  explicit LoopSettings(const std::string& path);
  bool has(const std::string& key) const { return values_.count(key) != 0; }
  double number(const std::string& key) const;
  std::string text(const std::string& key) const;

 private:
  std::string path_;
  std::map<std::string, std::string> values_;
};

struct FloatConfig {
  bool coherent = true;
  double sps = 4.0;
  unsigned detect_mask = 1;
  unsigned ted_mask = 1;
  unsigned ped_mask = 1;
  int fdd_pulse = 0;
  int monitor_pulse = 0;
  bool phase_second_order = false;
  double freq_init = 0.0;  // cycles per sample

  // index 0 acquisition, 1 tracking, step sizes per error unit
  std::array<double, 2> timing_gain{};  // input samples
  std::array<double, 2> freq_gain{};    // cycles per sample
  std::array<double, 2> phase_gain{};   // cycles
  std::array<double, 2> phint_gain{};   // cycles

  // window sums and thresholds are in the units of the bit-true model
  int lock_window = 64;
  double freq_threshold = 0.0;
  double timing_threshold = 0.0;
  double phase_threshold = 0.0;
  double false_high = 2147483647.0;
  double false_low = -2147483648.0;
  int reseed_windows = 1;
  int refine_windows = 0;  // 0 sets no limit
  double ref_floor = -2147483648.0;
  int floor_windows = 0;  // 0 turns the floor off
  int loss_windows = 1;
  double reseed_jump = 0.0;  // input samples

  // frequency gain schedule of state 0, FREQ_SCHEDULE fields
  int freq_steps = 0;
  int freq_step_shift = 0;
  int freq_length_shift = 0;
  int freq_step_length = 0;
  int freq_acq_shift = 0;  // shift of the acquisition gain register
};

// acquisition and tracking gains and the lock thresholds of a loop file
FloatConfig float_config(const LoopSettings& loop, int sps, bool second_order, bool coherent = true);

struct FloatDecision {
  uint64_t symbol;
  int value;
};

struct FloatTrace {
  uint64_t job;
  double tau;    // input samples, within one symbol either way
  double freq;   // cycles per symbol
  double phase;       // radians
  double integrator;  // cycles per symbol
  int lock;
  bool errors_valid;
  double ted;
  double ped;
  double fdd;
  double monitor;
  double quadrature;  // vq
  double reference;   // c_ref
  double coherence;   // c_phase
  int step;           // frequency schedule step after the job
};

struct FloatWindow {
  uint64_t job;
  int lock;  // state the window was judged in
  double reference;
  double timing;
  double phase;
  double monitor;
};

class FloatModel {
 public:
  FloatModel(const FloatProfile& profile, const FloatConfig& config);

  void push(double i, double q);

  const std::vector<FloatDecision>& decisions() const { return decisions_; }
  const std::vector<FloatTrace>& traces() const { return traces_; }
  const std::vector<FloatWindow>& windows() const { return window_sums_; }
  uint64_t jobs() const { return job_; }
  int lock_state() const { return lock_; }
  uint64_t slips() const { return slips_; }
  uint64_t lock_events() const { return lock_events_; }
  uint64_t loss_events() const { return loss_events_; }
  uint64_t false_locks() const { return false_locks_; }
  int schedule_step() const { return schedule_step_; }
  int refine_run() const { return refine_run_; }
  uint64_t floor_reseeds() const { return floor_reseeds_; }

 private:
  struct LoopOut {
    double delta;
    double nu;
    double theta;
  };

  struct Outputs {
    std::array<Complex, 4> ontime{};
    std::array<Complex, 4> early{};
    std::array<Complex, 4> late{};
    Complex mid{};
  };

  uint64_t step_length(int k) const;
  bool schedule_complete() const;
  void run_jobs();
  void run_job(double position, int64_t highest);
  Complex derotated(int64_t k) const;
  Complex line(int64_t k) const;
  Outputs filter(int64_t symbol) const;
  int tilt(int64_t symbol) const;

  FloatProfile profile_;
  FloatConfig config_;
  int order_;
  double step_;

  std::vector<Complex> input_;
  std::vector<Complex> derotated_;
  std::vector<Complex> line_;

  uint64_t job_ = 0;
  double position_ = 0.0;
  int64_t highest_ = -1;
  double phi_ = 0.0;
  double tau_ = 0.0;
  std::vector<LoopOut> loop_;

  std::array<double, 16> metric_{};
  std::array<uint64_t, 16> survivor_{};
  std::array<int, 16> winner_{};
  std::array<Complex, 16> reference_{};
  std::array<Complex, 16> start_reference_{};
  Outputs previous_{};
  Complex monitor_ref_{};

  int lock_ = 0;
  int holdoff_ = 9;
  int count_ = 0;
  int schedule_step_ = 0;
  uint64_t schedule_count_ = 0;
  int false_run_ = 0;
  int refine_run_ = 0;
  int floor_run_ = 0;
  int loss_run_ = 0;
  double sum_reference_ = 0.0;
  double sum_timing_ = 0.0;
  double sum_phase_ = 0.0;
  double sum_monitor_ = 0.0;
  double integrator_ = 0.0;

  uint64_t slips_ = 0;
  uint64_t lock_events_ = 0;
  uint64_t loss_events_ = 0;
  uint64_t false_locks_ = 0;
  uint64_t floor_reseeds_ = 0;

  std::vector<FloatDecision> decisions_;
  std::vector<FloatTrace> traces_;
  std::vector<FloatWindow> window_sums_;
};

}  // namespace pg
