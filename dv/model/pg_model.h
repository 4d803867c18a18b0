#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <string>
#include <vector>

namespace pg {

struct Cplx {
  int64_t i = 0;
  int64_t q = 0;
  bool operator==(const Cplx &other) const { return i == other.i && q == other.q; }
};

// operators
int64_t rnd(int64_t x, int s);
int64_t sat(int64_t x, int w);
int64_t wrap(int64_t x, int w);
int64_t clamp(int64_t x, int64_t lo, int64_t hi);
bool beats(int64_t a, int64_t b);

int16_t cos_entry(unsigned address);
int16_t sin_entry(unsigned address);
unsigned sine_address(uint32_t angle);
Cplx derotate(Cplx r, uint32_t angle);
int64_t proj(int64_t vi, int64_t vq, unsigned angle);
unsigned tilt(int64_t symbol, unsigned tilt_step);
int64_t farrow(int64_t xm, int64_t x0, int64_t x1, int64_t x2, uint32_t mu);
int64_t loop_gain(int64_t error, uint32_t gain_register);

struct Branch {
  unsigned start = 0;
  unsigned symbol = 0;
  std::array<unsigned, 4> angle{};
};

struct Profile {
  std::array<uint32_t, 256> words{};

  unsigned bps() const { return words[0] & 3; }
  unsigned states() const { return (words[0] >> 2) & 31; }
  unsigned tilt_step() const { return (words[0] >> 8) & 15; }
  unsigned coherence_weight() const { return (words[0] >> 12) & 31; }
  int16_t tap(unsigned pulse, unsigned t) const;
  Branch branch(unsigned end_state, unsigned predecessor) const;
  void write(uint32_t byte_offset, uint32_t data);
  std::string check() const;
};

enum Register : unsigned {
  REG_CTRL,
  REG_SYMRATE,
  REG_SPS,
  REG_FREQ_INIT,
  REG_GAIN_TIMING_ACQ,
  REG_GAIN_TIMING_TRK,
  REG_GAIN_FREQ_ACQ,
  REG_GAIN_FREQ_TRK,
  REG_GAIN_PHASE_ACQ,
  REG_GAIN_PHASE_TRK,
  REG_GAIN_PHINT_ACQ,
  REG_GAIN_PHINT_TRK,
  REG_LOCK_WINDOW,
  REG_FREQ_THRESHOLD,
  REG_TIMING_THRESHOLD,
  REG_PHASE_THRESHOLD,
  REG_FALSE_HIGH,
  REG_RESEED_JUMP,
  REG_PROBE,
  REG_FALSE_LOW,
  REG_FREQ_SCHEDULE,
  REG_REF_FLOOR,
  CONFIG_REGISTERS
};

// implemented bits and reset value of each configuration register
uint32_t register_mask(unsigned index);
uint32_t register_reset(unsigned index);

// shadow or active configuration of one channel, as register words
struct Config {
  std::array<uint32_t, CONFIG_REGISTERS> reg{};

  Config();
  uint32_t &at_offset(uint32_t offset) { return reg[offset / 4]; }
  // register write as the APB sees it, unused bits dropped
  void write(uint32_t offset, uint32_t data) { reg[offset / 4] = data & register_mask(offset / 4); }

  bool enable() const { return reg[REG_CTRL] & 1; }
  unsigned profile() const { return (reg[REG_CTRL] >> 1) & 3; }
  unsigned detect_mask() const { return (reg[REG_CTRL] >> 4) & 15; }
  unsigned ted_mask() const { return (reg[REG_CTRL] >> 8) & 15; }
  unsigned ped_mask() const { return (reg[REG_CTRL] >> 12) & 15; }
  unsigned fdd_pulse() const { return (reg[REG_CTRL] >> 16) & 3; }
  unsigned monitor_pulse() const { return (reg[REG_CTRL] >> 18) & 3; }
  bool second_order() const { return (reg[REG_CTRL] >> 20) & 1; }
  unsigned bm_shift() const { return (reg[REG_CTRL] >> 24) & 15; }
  uint32_t symrate() const { return reg[REG_SYMRATE] & 0xFFFF; }
  uint32_t sps() const { return reg[REG_SPS] & 0xFFFF; }
  uint32_t freq_init() const { return reg[REG_FREQ_INIT]; }
  uint32_t lock_window() const { return reg[REG_LOCK_WINDOW] & 0xFFFF; }
  unsigned reseed_windows() const { return (reg[REG_LOCK_WINDOW] >> 16) & 3; }
  unsigned reseed_run_length() const { return reseed_windows() ? reseed_windows() : 1; }
  unsigned refine_windows() const { return (reg[REG_LOCK_WINDOW] >> 20) & 15; }
  unsigned floor_windows() const { return (reg[REG_LOCK_WINDOW] >> 18) & 3; }
  unsigned loss_windows() const { return (reg[REG_LOCK_WINDOW] >> 24) & 3; }
  unsigned loss_run_length() const { return loss_windows() ? loss_windows() : 1; }
  int32_t ref_floor() const { return int32_t(reg[REG_REF_FLOOR]); }
  int32_t false_high() const { return int32_t(reg[REG_FALSE_HIGH]); }
  int32_t false_low() const { return int32_t(reg[REG_FALSE_LOW]); }
  uint32_t reseed_jump() const { return reg[REG_RESEED_JUMP] & 0x7FFFF; }
  bool probe_enable() const { return reg[REG_PROBE] & 1; }
  unsigned probe_select() const { return (reg[REG_PROBE] >> 1) & 3; }
  unsigned probe_length() const { return reg[REG_PROBE] >> 16; }
  unsigned freq_steps() const { return reg[REG_FREQ_SCHEDULE] & 7; }
  unsigned freq_step_shift() const { return (reg[REG_FREQ_SCHEDULE] >> 4) & 3; }
  unsigned freq_length_shift() const { return (reg[REG_FREQ_SCHEDULE] >> 8) & 3; }
  uint32_t freq_step_length() const { return reg[REG_FREQ_SCHEDULE] >> 16; }
  uint64_t freq_step_jobs(unsigned step) const {
    return uint64_t(std::max(1u, freq_step_length())) << (step * freq_length_shift());
  }
  uint32_t input_rate() const { return uint32_t((uint64_t(symrate()) * sps()) / 4096); }

  bool starts_context(const Config &before) const;
  // header is word 0 of the selected profile, and the default is in range
  unsigned refusal(uint32_t other_symbol_load, uint32_t other_input_load, uint32_t header = 0x9) const;
};

struct Beat {
  uint32_t data = 0;
  unsigned count = 0;
  uint32_t first = 0;
  bool operator==(const Beat &other) const {
    return data == other.data && count == other.count && first == other.first;
  }
};

struct FilterOutputs {
  std::array<Cplx, 4> ontime{};
  std::array<Cplx, 4> early{};
  std::array<Cplx, 4> late{};
  Cplx mid{};
};

struct Errors {
  int64_t ted = 0;
  int64_t ped = 0;
  int64_t fdd = 0;
  int64_t monitor = 0;
  int64_t c_ref = 0;
  int64_t c_phase = 0;
  int64_t vq = 0;
};

// window sums Sr, St, Sc and Sm of the lock monitor
struct WindowSums {
  int64_t reference = 0;
  int64_t timing = 0;
  int64_t phase = 0;
  int64_t monitor = 0;
};

struct LockConditions {
  bool frequency_good = false;
  bool phase_good = false;
  bool timing_good = false;
  bool false_lock = false;
  bool below_floor = false;
};

// rows that count a run take it as it was before the window
struct Runs {
  unsigned reseed = 0;
  unsigned refine = 0;
  unsigned floor = 0;
  unsigned loss = 0;
};

struct Judgement {
  unsigned state = 0;
  bool lock = false;
  bool loss = false;
  bool reseed = false;
  unsigned run = 0;
  unsigned refine_run = 0;
  unsigned floor_run = 0;
  unsigned loss_run = 0;
};

int64_t reference_coherence(const Cplx &reference, int64_t yi, int64_t yq, unsigned weight);
int64_t quadrature_correlation(const Cplx &reference, int64_t yi, int64_t yq);
int64_t phase_coherence(int64_t ci, int64_t cq, unsigned weight);
LockConditions lock_conditions(bool coherent, const WindowSums &sums, const Config &config);
// reseed_windows is the field as written, so zero counts as one, and refine_windows 0 sets no limit
Judgement judge(unsigned state, const LockConditions &conditions, bool schedule_complete = true, unsigned run = 0,
                unsigned reseed_windows = 1, unsigned refine_run = 0, unsigned refine_windows = 0);
// every run and field of the lock window, floor_windows 0 turns the floor rows off and loss_windows 0 counts as one
Judgement judge(unsigned state, const LockConditions &conditions, bool schedule_complete, const Runs &runs,
                const Config &config);
// acquisition frequency gain with the shift of schedule step k
uint32_t scheduled_gain(uint32_t gain_register, unsigned step, unsigned step_shift);

struct LoopOutputs {
  int64_t delta = 0;
  uint32_t nu = 0;
  uint32_t theta = 0;
};

struct JobTrace {
  uint64_t job = 0;
  int64_t position = 0;
  unsigned samples_read = 0;
  std::array<Cplx, 4> line{};
  FilterOutputs filters{};
  std::array<std::array<int64_t, 4>, 16> metrics{};
  unsigned best_state = 0;
  std::array<unsigned, 4> depth_one_angle{};
  Errors errors{};
  bool errors_valid = false;
  // lock state, schedule step and runs as the job reads them
  unsigned lock_state = 0;
  unsigned schedule_step = 0;
  uint64_t step_count = 0;
  unsigned false_run = 0;
  unsigned refine_run = 0;
  unsigned floor_run = 0;
  unsigned loss_run = 0;
  bool judged = false;
  WindowSums window{};
  LockConditions conditions{};
  bool reseed = false;
  int slip = 0;
  int64_t tau = 0;
  LoopOutputs loop{};
  int decision = -1;
};

class ChannelModel {
 public:
  ChannelModel(bool coherent, const Config &config, const Profile &profile, bool start_probe = false);

  void push(int16_t i, int16_t q);
  bool ready() const;
  bool step();
  unsigned run();
  void commit(const Config &config);
  void flush();
  void start_probe();

  void set_trace(bool on) { trace_on_ = on; }
  const std::vector<JobTrace> &trace() const { return trace_; }

  uint64_t jobs() const { return job_; }
  uint64_t samples_pushed() const { return input_.size(); }
  uint64_t samples_consumed() const { return uint64_t(h_prev_ + 1); }
  int64_t sample_end(uint64_t job) const { return job < h_.size() ? h_[job] : -1; }
  const std::vector<uint8_t> &decisions() const { return decisions_; }
  const std::vector<Beat> &beats() const { return beats_; }
  unsigned lock_state() const { return lock_; }
  unsigned schedule_step() const { return step_index_; }
  uint64_t step_count() const { return step_count_; }
  bool schedule_complete() const;
  unsigned false_run() const { return false_run_; }
  unsigned refine_run() const { return refine_run_; }
  unsigned floor_run() const { return floor_run_; }
  unsigned loss_run() const { return loss_run_; }
  uint64_t slips() const { return slips_; }
  uint64_t locks() const { return locks_; }
  uint64_t losses() const { return losses_; }
  uint64_t false_locks() const { return false_locks_; }
  const WindowSums &window_sums() const { return sums_; }
  bool probe_running() const { return probe_running_; }
  bool probe_done() const { return probe_done_; }
  int64_t probe_sum() const { return probe_sum_; }
  uint32_t nu() const { return nu_; }
  uint32_t theta() const { return theta_; }
  int64_t tau() const { return tau_; }
  bool spread_violation() const { return spread_violation_; }
  int64_t max_spread() const { return max_spread_; }
  const Config &config() const { return config_; }
  int64_t path_metric(unsigned state) const { return pm_[state]; }
  unsigned winner(unsigned state) const { return winner_[state]; }
  Cplx reference(unsigned state) const { return ref_[state]; }
  Cplx rotated(uint64_t index) const { return rotated_[index]; }
  unsigned bps() const { return bps_; }

 private:
  int64_t position_of(uint64_t job) const;
  Cplx line(int64_t index) const;
  Cplx derotated(int64_t index) const;
  Cplx filter(unsigned pulse, int64_t symbol, int offset) const;
  void matched_filters(int64_t symbol, FilterOutputs &out) const;
  void viterbi(int64_t symbol, const FilterOutputs &fresh, JobTrace &job_trace);
  Errors detectors(const FilterOutputs &fresh);
  bool monitor(const Errors &errors, bool valid, JobTrace &job_trace);
  LoopOutputs loops(unsigned lock, unsigned step, const Errors &errors, bool valid, bool reseed);
  void emit(uint8_t decision);

  bool coherent_;
  Config config_;
  Profile profile_;
  unsigned bps_;
  unsigned states_;
  unsigned branches_;
  int64_t step_;
  bool trace_on_ = false;
  std::vector<JobTrace> trace_;

  std::vector<Cplx> input_;
  std::vector<Cplx> rotated_;
  std::vector<Cplx> line_;
  std::vector<int64_t> h_;
  std::vector<LoopOutputs> loop_out_;
  uint64_t job_ = 0;
  uint32_t phi_ = 0;
  int64_t position_ = 0;
  int64_t h_prev_ = -1;
  int64_t tau_ = 0;

  FilterOutputs previous_{};
  std::array<int64_t, 16> pm_{};
  std::array<int64_t, 16> pm_exact_{};
  std::array<uint64_t, 16> survivor_{};
  std::array<unsigned, 16> winner_{};
  std::array<Cplx, 16> ref_{};
  std::array<Cplx, 16> start_ref_{};
  std::array<unsigned, 4> depth_one_{};
  Cplx depth_one_ref_{};
  Cplx monitor_ref_{};

  unsigned lock_ = 0;
  WindowSums sums_{};
  unsigned window_count_ = 0;
  unsigned holdoff_ = 9;
  unsigned step_index_ = 0;
  uint64_t step_count_ = 0;
  unsigned false_run_ = 0;
  unsigned refine_run_ = 0;
  unsigned floor_run_ = 0;
  unsigned loss_run_ = 0;

  uint32_t nu_;
  uint32_t theta_ = 0;
  int64_t integrator_ = 0;

  bool probe_running_ = false;
  bool probe_done_ = false;
  int64_t probe_sum_ = 0;
  unsigned probe_added_ = 0;
  unsigned probe_select_ = 0;
  unsigned probe_length_ = 0;

  uint64_t slips_ = 0, locks_ = 0, losses_ = 0, false_locks_ = 0;
  bool spread_violation_ = false;
  int64_t max_spread_ = 0;

  std::vector<uint8_t> decisions_;
  std::vector<Beat> beats_;
  Beat partial_{};
};

}  // namespace pg
