#include <cmath>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vpg_front_end_harness.h"
#include "verilated.h"

namespace {

constexpr int kChannels = 16;
constexpr int kSlotCycles = 4;
constexpr int kMinSpacingSlots = 8;
constexpr int kReadSamples = 16;
constexpr int kOutputs = 4;
constexpr int kMaxReports = 8;

// reference arithmetic
int64_t rnd(int64_t x, int s) { return s == 0 ? x : (x + (int64_t{1} << (s - 1))) >> s; }

int64_t sat(int64_t x, int w) {
  const int64_t hi = (int64_t{1} << (w - 1)) - 1;
  const int64_t lo = -(int64_t{1} << (w - 1));
  return x > hi ? hi : (x < lo ? lo : x);
}

uint64_t mix(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

struct Rng {
  uint64_t state;
  explicit Rng(uint64_t seed) : state(seed) {}
  uint64_t next() { return state = mix(state); }
  uint32_t below(uint32_t n) { return static_cast<uint32_t>(next() % n); }
  bool chance(double p) { return (next() >> 11) * (1.0 / 9007199254740992.0) < p; }
};

struct Sample {
  int64_t i = 0;
  int64_t q = 0;
  bool operator==(const Sample &o) const { return i == o.i && q == o.q; }
};

struct SineTables {
  int64_t cos[1024];
  int64_t sin[1024];
  SineTables() {
    const long double pi = std::acos(-1.0L);
    for (int a = 0; a < 1024; ++a) {
      cos[a] = std::llround(32767.0L * std::cos(2.0L * pi * a / 1024.0L));
      sin[a] = std::llround(32767.0L * std::sin(2.0L * pi * a / 1024.0L));
    }
  }
};

const SineTables &tables() {
  static const SineTables t;
  return t;
}

Sample derotate(Sample r, uint32_t angle) {
  const unsigned address = (((angle >> 21) + 1) >> 1) & 1023u;
  const int64_t c = tables().cos[address];
  const int64_t s = tables().sin[address];
  return {sat(rnd(r.i * c + r.q * s, 15), 16), sat(rnd(r.q * c - r.i * s, 15), 16)};
}

int64_t interpolate(int64_t xm, int64_t x0, int64_t x1, int64_t x2, int64_t mu) {
  const int64_t d3 = -xm + 3 * x0 - 3 * x1 + x2;
  const int64_t d2 = 3 * xm - 6 * x0 + 3 * x1;
  const int64_t d1 = -2 * xm - 3 * x0 + 6 * x1 - x2;
  const int64_t d0 = 6 * x0;
  const int64_t h2 = ((d3 * mu) >> 16) + d2;
  const int64_t h1 = ((h2 * mu) >> 16) + d1;
  const int64_t h0 = ((h1 * mu) >> 16) + d0;
  return sat(rnd(h0 * 10923, 16), 16);
}

struct LoopOutput {
  int64_t delta = 0;
  uint32_t freq = 0;
  uint32_t phase = 0;
};

struct JobResult {
  int64_t count = 0;
  Sample out[kOutputs];
  bool slip = false;
  uint32_t phase_after = 0;
  int64_t consumed = 0;
  int64_t reach = 0;
};

// one channel of the front end, written from the bit-true description
class ChannelModel {
 public:
  void start(int64_t stream_base) {
    base_ = stream_base;
    position_ = 0;
    high_ = -1;
    tau_ = 0;
    phase_ = 0;
    derotated_.clear();
  }

  int64_t consumed() const { return high_ + 1; }
  int64_t stream_base() const { return base_; }

  template <typename Input>
  JobResult run(uint64_t n, int64_t step, const LoopOutput &loop, const Input &input) {
    JobResult result;
    position_ = (n == 0) ? 0 : position_ + 4 * step + loop.delta;
    const int64_t high = ((position_ + 3 * step) >> 16) + 2;
    result.count = high - high_;
    result.reach = (position_ >> 16) - 1 - high_;
    for (int64_t k = high_ + 1; k <= high; ++k) {
      derotated_.push_back(derotate(input(base_ + k), phase_ + loop.phase));
      phase_ += loop.freq;
    }
    high_ = high;
    for (int j = 0; j < kOutputs; ++j) {
      const int64_t p = position_ + j * step;
      const int64_t b = p >> 16;
      const int64_t mu = p & 0xFFFF;
      Sample x[4];
      for (int t = 0; t < 4; ++t) {
        const int64_t k = b - 1 + t;
        x[t] = (k < 0) ? Sample{} : derotated_.at(static_cast<size_t>(k));
      }
      result.out[j].i = interpolate(x[0].i, x[1].i, x[2].i, x[3].i, mu);
      result.out[j].q = interpolate(x[0].q, x[1].q, x[2].q, x[3].q, mu);
    }
    tau_ += loop.delta;
    if (tau_ >= 4 * step) {
      tau_ -= 4 * step;
      result.slip = true;
    } else if (tau_ < -4 * step) {
      tau_ += 4 * step;
      result.slip = true;
    }
    result.phase_after = phase_;
    result.consumed = consumed();
    return result;
  }

 private:
  int64_t base_ = 0;
  int64_t position_ = 0;
  int64_t high_ = -1;
  int64_t tau_ = 0;
  uint32_t phase_ = 0;
  std::vector<Sample> derotated_;
};

// test cases
enum class Drift { kNone, kDown, kUp, kRandom };

struct Case {
  std::string name;
  std::vector<int> channels;
  std::vector<uint32_t> sps;
  int jobs_per_channel = 300;
  double idle = 0.0;
  double restart = 0.0;
  Drift drift = Drift::kRandom;
  int64_t drift_step = 0;
  bool jitter = true;
  double clamp_share = 0.0;
  double reseed_share = 0.0;
  bool constant_freq = false;
  uint32_t freq = 0;
  bool random_phase = true;
  double extreme_share = 0.05;
  bool expect_slips = false;
  bool expect_deepest_window = false;
};

struct Pending {
  uint64_t due;
  uint32_t words[kReadSamples];
};

struct Expected {
  int channel;
  uint32_t index;
  uint32_t age;
  Sample out[kOutputs];
};

struct Probe {
  uint64_t cycle;
  int channel;
  uint32_t phase;
  bool directed;
  uint32_t directed_phase;
};

struct ChannelState {
  ChannelModel model;
  uint32_t sps = 0x4000;
  uint32_t freq_init = 0;
  uint32_t next_index = 0;
  uint32_t context = 0;
  int64_t last_slot = -1000;
  int jobs_done = 0;
  int64_t head = 0;
  LoopOutput ring[4];
  std::deque<int64_t> expected_counts;
  bool last_slip = false;
  bool last_slip_seen = false;
  int slips_model = 0;
  int slips_seen = 0;
};

class Bench {
 public:
  Bench(const Case &c, unsigned latency, uint64_t seed)
      : case_(c), latency_(latency), seed_(seed), rng_(seed) {
    top_ = std::make_unique<Vpg_front_end_harness>();
  }

  bool run();

 private:
  void report(const char *format, ...) __attribute__((format(printf, 2, 3)));
  uint32_t stream_word(int channel, int64_t index) const;
  Sample stream_sample(int channel, int64_t index) const;
  LoopOutput loop_output(int channel, uint32_t context, int64_t m) const;
  void drive_config();
  void reset();
  void cycle();
  void issue(int channel);
  void check_assertions();
  int choose_channel(int64_t slot);
  bool channels_done() const;

  Case case_;
  unsigned latency_;
  uint64_t seed_;
  Rng rng_;
  std::unique_ptr<Vpg_front_end_harness> top_;
  ChannelState state_[kChannels];
  uint64_t cycle_ = 0;
  int round_robin_ = 0;
  std::deque<Pending> pending_;
  std::deque<Expected> expected_;
  std::deque<Probe> probes_;
  bool apply_next_ = false;
  LoopOutput apply_value_;
  int errors_ = 0;
  int outputs_checked_ = 0;
  int probes_checked_ = 0;
  int64_t issued_ = 0;
  int64_t reach_min_ = 0;
  uint64_t last_issue_cycle_ = 0;
  uint64_t max_latency_ = 0;
  std::deque<uint64_t> issue_cycles_;
};

void Bench::report(const char *format, ...) {
  ++errors_;
  if (errors_ > kMaxReports) return;
  std::printf("  [%s L=%u cycle %llu] ", case_.name.c_str(), latency_,
              static_cast<unsigned long long>(cycle_));
  va_list args;
  va_start(args, format);
  std::vprintf(format, args);
  va_end(args);
  std::printf("\n");
}

uint32_t Bench::stream_word(int channel, int64_t index) const {
  const uint64_t h = mix(seed_ * 0x100000001B3ull ^ (uint64_t(channel) << 48) ^ uint64_t(index));
  const double unit = (h >> 11) * (1.0 / 9007199254740992.0);
  int32_t i;
  int32_t q;
  if (unit < case_.extreme_share) {
    static const int32_t extremes[] = {32767, -32768, -32767, 0};
    i = extremes[(h >> 3) & 3];
    q = extremes[(h >> 5) & 3];
  } else if (unit < 0.5) {
    i = static_cast<int16_t>(h >> 16);
    q = static_cast<int16_t>(h >> 32);
  } else {
    const double angle = 0.37 * static_cast<double>(index) + channel;
    i = static_cast<int32_t>(std::lround(22000.0 * std::cos(angle))) + static_cast<int8_t>(h >> 40);
    q = static_cast<int32_t>(std::lround(22000.0 * std::sin(angle))) + static_cast<int8_t>(h >> 48);
  }
  return (static_cast<uint32_t>(q & 0xFFFF) << 16) | static_cast<uint32_t>(i & 0xFFFF);
}

Sample Bench::stream_sample(int channel, int64_t index) const {
  const uint32_t word = stream_word(channel, index);
  return {static_cast<int16_t>(word & 0xFFFF), static_cast<int16_t>(word >> 16)};
}

LoopOutput Bench::loop_output(int channel, uint32_t context, int64_t m) const {
  const uint64_t h = mix(mix(seed_ ^ 0xA5A5ull) ^ (uint64_t(channel) << 56) ^
                         (uint64_t(context) << 40) ^ uint64_t(m));
  const uint64_t g = mix(h);
  const double unit = (g >> 11) * (1.0 / 9007199254740992.0);
  const int64_t step = 4 * int64_t(state_[channel].sps);
  const int64_t jitter = case_.jitter ? int64_t(h % 201) - 100 : 0;
  LoopOutput out;
  switch (case_.drift) {
    case Drift::kNone: out.delta = 0; break;
    case Drift::kDown: out.delta = -case_.drift_step + jitter; break;
    case Drift::kUp: out.delta = case_.drift_step + jitter; break;
    case Drift::kRandom: out.delta = int64_t(h % 131073) - 65536; break;
  }
  if (unit < case_.clamp_share) {
    out.delta = ((g >> 3) & 1) ? 65536 : -65536;
  } else if (unit < case_.clamp_share + case_.reseed_share) {
    const int64_t clamp_part = int64_t((g >> 8) % 131073) - 65536;
    const int64_t jump = ((g >> 4) & 1) ? 2 * step : int64_t((g >> 30) % uint64_t(2 * step + 1));
    out.delta = (((g >> 5) & 1) ? 65536 : clamp_part) + jump;
  }
  out.freq = case_.constant_freq ? case_.freq : static_cast<uint32_t>(h >> 32);
  out.phase = case_.random_phase ? static_cast<uint32_t>(g >> 32) : 0;
  return out;
}

void Bench::drive_config() {
  for (int c = 0; c < kChannels; ++c) {
    const uint32_t sps = state_[c].sps;
    top_->cfg_sps[c / 2] = (top_->cfg_sps[c / 2] & ~(0xFFFFu << (16 * (c % 2)))) |
                           (sps << (16 * (c % 2)));
    top_->cfg_freq_init[c] = state_[c].freq_init;
  }
  top_->cfg_other = static_cast<uint32_t>(rng_.next());
}

void Bench::reset() {
  top_->rst_n = 0;
  top_->job_valid = 0;
  top_->data_valid = 0;
  for (int k = 0; k < 5; ++k) {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
  }
  top_->clk = 0;
  top_->eval();
  top_->rst_n = 1;
  check_assertions();
}

bool Bench::channels_done() const {
  for (int c : case_.channels) {
    if (state_[c].jobs_done < case_.jobs_per_channel) return false;
  }
  return true;
}

int Bench::choose_channel(int64_t slot) {
  if (rng_.chance(case_.idle)) return -1;
  const int n = static_cast<int>(case_.channels.size());
  for (int k = 0; k < n; ++k) {
    const int pick = (round_robin_ + k) % n;
    ChannelState &s = state_[case_.channels[pick]];
    if (s.jobs_done < case_.jobs_per_channel && slot - s.last_slot >= kMinSpacingSlots) {
      round_robin_ = (pick + 1) % n;
      return case_.channels[pick];
    }
  }
  return -1;
}

void Bench::issue(int channel) {
  ChannelState &s = state_[channel];
  if (s.next_index > 0 && rng_.chance(case_.restart)) {
    s.next_index = 0;
    ++s.context;
  }
  const uint32_t n = s.next_index;
  if (n == 0) s.model.start(s.model.stream_base() + s.model.consumed());
  LoopOutput loop;
  if (n < 3) {
    loop.freq = s.freq_init;
  } else {
    loop = loop_output(channel, s.context, int64_t(n) - 3);
  }
  const JobResult r = s.model.run(n, 4 * int64_t(s.sps), loop, [&](int64_t k) {
    return stream_sample(channel, k);
  });

  // the previous job's slip must have been seen by now
  if (s.last_slip && !s.last_slip_seen) report("missing slip pulse on channel %d", channel);
  s.last_slip = r.slip;
  s.last_slip_seen = false;
  if (r.slip) ++s.slips_model;
  if (n > 0 && r.reach < reach_min_) reach_min_ = r.reach;
  if (n > 0 && r.reach < -3) report("window of job %u reaches %lld samples back", n, (long long)r.reach);

  Expected e;
  e.channel = channel;
  e.index = n;
  e.age = n < 63 ? n : 63;
  for (int j = 0; j < kOutputs; ++j) e.out[j] = r.out[j];
  expected_.push_back(e);
  s.expected_counts.push_back(r.count);

  Probe p;
  p.cycle = cycle_ + 12;
  p.channel = channel;
  p.phase = r.phase_after;
  p.directed = case_.constant_freq;
  p.directed_phase = static_cast<uint32_t>(uint64_t(r.consumed) * uint64_t(case_.freq));
  probes_.push_back(p);

  top_->job_valid = 1;
  top_->job_channel = channel;
  top_->job_index = n;
  top_->job_age = e.age;
  s.next_index = n + 1;
  ++s.jobs_done;
  ++issued_;
  issue_cycles_.push_back(cycle_);
}

void Bench::cycle() {
  // inputs of this cycle
  top_->job_valid = 0;
  top_->job_channel = rng_.below(16);
  top_->job_index = static_cast<uint32_t>(rng_.next());
  if (cycle_ % kSlotCycles == 0 && !channels_done()) {
    const int64_t slot = int64_t(cycle_ / kSlotCycles);
    const int channel = choose_channel(slot);
    if (channel >= 0) {
      state_[channel].last_slot = slot;
      issue(channel);
    }
  }

  if (apply_next_) {
    top_->apply_delta = static_cast<uint32_t>(apply_value_.delta) & 0xFFFFFu;
    top_->apply_freq = apply_value_.freq;
    top_->apply_phase = apply_value_.phase;
  } else {
    top_->apply_delta = static_cast<uint32_t>(rng_.next()) & 0xFFFFFu;
    top_->apply_freq = static_cast<uint32_t>(rng_.next());
    top_->apply_phase = static_cast<uint32_t>(rng_.next());
  }
  apply_next_ = false;

  top_->data_valid = 0;
  if (!pending_.empty() && pending_.front().due == cycle_) {
    top_->data_valid = 1;
    for (int k = 0; k < kReadSamples; ++k) top_->data_samples[k] = pending_.front().words[k];
    pending_.pop_front();
  } else {
    for (int k = 0; k < kReadSamples; ++k) top_->data_samples[k] = static_cast<uint32_t>(rng_.next());
  }
  if (!probes_.empty() && probes_.front().cycle == cycle_) top_->probe_channel = probes_.front().channel;

  top_->clk = 0;
  top_->eval();
  check_assertions();

  // loop ring, read by the loops at the grant
  if (top_->job_valid) {
    const int c = top_->job_channel;
    ChannelState &s = state_[c];
    const uint32_t n = top_->job_index;
    apply_value_ = s.ring[(n + 1) & 3];
    apply_next_ = true;
    const int64_t older = int64_t(n) - 2;
    if (older >= 0) {
      s.ring[(n + 2) & 3] = loop_output(c, s.context, older);
    } else {
      s.ring[(n + 2) & 3] = {int64_t(int32_t(rng_.next()) >> 12), uint32_t(rng_.next()),
                             uint32_t(rng_.next())};
    }
  }

  // sample FIFO
  if (top_->read_valid) {
    const int c = top_->read_channel;
    ChannelState &s = state_[c];
    const int64_t count = top_->read_count;
    if (s.expected_counts.empty()) {
      report("unexpected sample request on channel %d", c);
    } else {
      if (count != s.expected_counts.front())
        report("channel %d requested %lld samples, expected %lld", c, (long long)count,
               (long long)s.expected_counts.front());
      s.expected_counts.pop_front();
    }
    Pending p;
    p.due = cycle_ + latency_;
    for (int k = 0; k < kReadSamples; ++k) p.words[k] = stream_word(c, s.head + k);
    s.head += count;
    pending_.push_back(p);
  }

  // slips
  for (int c = 0; c < kChannels; ++c) {
    if ((top_->slip >> c) & 1) {
      ChannelState &s = state_[c];
      ++s.slips_seen;
      if (!s.last_slip || s.last_slip_seen) report("unexpected slip pulse on channel %d", c);
      s.last_slip_seen = true;
    }
  }

  // phase context
  if (!probes_.empty() && probes_.front().cycle == cycle_) {
    const Probe p = probes_.front();
    probes_.pop_front();
    if (top_->probe_phase != p.phase)
      report("channel %d phase %08x, expected %08x", p.channel, top_->probe_phase, p.phase);
    if (p.directed && top_->probe_phase != p.directed_phase)
      report("channel %d phase %08x, N*nu gives %08x", p.channel, top_->probe_phase,
             p.directed_phase);
    ++probes_checked_;
  }

  // filter-line samples
  if (top_->mf_valid) {
    if (expected_.empty()) {
      report("unexpected output strobe");
    } else {
      const Expected e = expected_.front();
      expected_.pop_front();
      const uint64_t latency = cycle_ - issue_cycles_.front();
      issue_cycles_.pop_front();
      if (latency > max_latency_) max_latency_ = latency;
      if (int(top_->mf_channel) != e.channel || top_->mf_index != e.index || top_->mf_age != e.age)
        report("output job %d/%u/%u, expected %d/%u/%u", top_->mf_channel, top_->mf_index,
               top_->mf_age, e.channel, e.index, e.age);
      for (int j = 0; j < kOutputs; ++j) {
        const uint32_t word = top_->mf_samples[j];
        const Sample got{static_cast<int16_t>(word & 0xFFFF), static_cast<int16_t>(word >> 16)};
        if (!(got == e.out[j]))
          report("channel %d job %u output %d is (%lld, %lld), expected (%lld, %lld)", e.channel,
                 e.index, j, (long long)got.i, (long long)got.q, (long long)e.out[j].i,
                 (long long)e.out[j].q);
      }
      ++outputs_checked_;
    }
  }

  top_->clk = 1;
  top_->eval();
  ++cycle_;
  check_assertions();
}

void Bench::check_assertions() {
  if (Verilated::gotError() || Verilated::gotFinish()) {
    report("checker assertion failed");
    Verilated::gotError(false);
    Verilated::gotFinish(false);
  }
}

bool Bench::run() {
  for (int c = 0; c < kChannels; ++c) {
    state_[c].freq_init = static_cast<uint32_t>(rng_.next());
    for (auto &entry : state_[c].ring) {
      entry = {int64_t(int32_t(rng_.next()) >> 12), uint32_t(rng_.next()), uint32_t(rng_.next())};
    }
  }
  for (size_t k = 0; k < case_.channels.size(); ++k) {
    state_[case_.channels[k]].sps = case_.sps[k % case_.sps.size()];
  }
  if (case_.constant_freq) {
    for (int c = 0; c < kChannels; ++c) state_[c].freq_init = case_.freq;
  }
  drive_config();
  reset();

  const uint64_t limit = 200000;
  while ((!channels_done() || !expected_.empty() || !probes_.empty()) && cycle_ < limit) cycle();
  for (int k = 0; k < 40; ++k) cycle();
  if (cycle_ >= limit) report("time-out");

  int slips = 0;
  for (int c : case_.channels) {
    const ChannelState &s = state_[c];
    if (s.slips_seen != s.slips_model)
      report("channel %d: %d slips, expected %d", c, s.slips_seen, s.slips_model);
    if (!s.expected_counts.empty()) report("channel %d: requests missing", c);
    slips += s.slips_model;
  }
  if (case_.expect_slips && slips == 0) report("case produced no slips");
  if (case_.expect_deepest_window && reach_min_ != -3) report("window never reached h(n-1) - 3");
  std::printf("%-24s L=%u jobs %lld outputs %d probes %d slips %d reach %lld latency %llu: %s\n",
              case_.name.c_str(), latency_, (long long)issued_, outputs_checked_,
              probes_checked_, slips, (long long)reach_min_, (unsigned long long)max_latency_,
              errors_ == 0 ? "pass" : "FAIL");
  top_->final();
  return errors_ == 0;
}

std::vector<Case> make_cases() {
  std::vector<Case> cases;
  {
    Case c;
    c.name = "stuff_sps4";
    c.channels = {3};
    c.sps = {0x4000};
    c.drift = Drift::kDown;
    c.drift_step = 2500;
    c.expect_slips = true;
    c.expect_deepest_window = true;
    cases.push_back(c);
  }
  {
    Case c;
    c.name = "stuff_sps6";
    c.channels = {5, 9};
    c.sps = {0x6000};
    c.drift = Drift::kDown;
    c.drift_step = 4000;
    c.expect_slips = true;
    cases.push_back(c);
  }
  {
    Case c;
    c.name = "skip_sps5";
    c.channels = {0};
    c.sps = {0x5000};
    c.drift = Drift::kUp;
    c.drift_step = 3500;
    c.expect_slips = true;
    cases.push_back(c);
  }
  {
    Case c;
    c.name = "tau_boundary_up";
    c.channels = {4};
    c.sps = {0x4000};
    c.drift = Drift::kUp;
    c.drift_step = 4096;
    c.jitter = false;
    c.jobs_per_channel = 200;
    c.expect_slips = true;
    cases.push_back(c);
  }
  {
    Case c;
    c.name = "tau_boundary_down";
    c.channels = {13};
    c.sps = {0x8000};
    c.drift = Drift::kDown;
    c.drift_step = 8192;
    c.jitter = false;
    c.jobs_per_channel = 200;
    c.expect_slips = true;
    cases.push_back(c);
  }
  {
    Case c;
    c.name = "random_corrections";
    c.channels = {1, 6, 11, 15};
    c.sps = {0x4000, 0x8000, 0x4E21, 0x7FFF};
    c.drift = Drift::kRandom;
    c.clamp_share = 0.15;
    c.reseed_share = 0.1;
    c.jobs_per_channel = 400;
    c.idle = 0.2;
    c.extreme_share = 0.2;
    c.expect_slips = true;
    cases.push_back(c);
  }
  {
    Case c;
    c.name = "fractional_sps";
    c.channels = {2, 12};
    c.sps = {0x5A3C, 0x6F1B};
    c.drift = Drift::kRandom;
    c.clamp_share = 0.05;
    c.reseed_share = 0.02;
    cases.push_back(c);
  }
  {
    Case c;
    c.name = "nco_wrap";
    c.channels = {7};
    c.sps = {0x4000};
    c.drift = Drift::kNone;
    c.constant_freq = true;
    c.freq = 0x9E3779B9u;
    c.random_phase = false;
    c.jobs_per_channel = 500;
    cases.push_back(c);
  }
  {
    Case c;
    c.name = "interleaved_8";
    c.channels = {0, 2, 4, 6, 8, 10, 12, 14};
    c.sps = {0x4000, 0x8000, 0x5A3C, 0x6000, 0x4001, 0x7C00, 0x6666, 0x5000};
    c.drift = Drift::kRandom;
    c.clamp_share = 0.05;
    c.reseed_share = 0.05;
    c.jobs_per_channel = 250;
    c.expect_slips = true;
    cases.push_back(c);
  }
  {
    Case c;
    c.name = "interleaved_16_restart";
    for (int k = 0; k < kChannels; ++k) c.channels.push_back(k);
    c.sps = {0x4000, 0x8000, 0x5A3C, 0x6000, 0x7000, 0x4800};
    c.drift = Drift::kRandom;
    c.clamp_share = 0.05;
    c.reseed_share = 0.05;
    c.jobs_per_channel = 120;
    c.idle = 0.1;
    c.restart = 0.03;
    cases.push_back(c);
  }
  return cases;
}

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::fatalOnError(false);
  std::vector<unsigned> latencies = {1, 4, 9};
  if (const char *arg = Verilated::commandArgsPlusMatch("latency=")) {
    if (*arg) latencies = {static_cast<unsigned>(std::atoi(arg + std::strlen("+latency=")))};
  }
  int passed = 0;
  int failed = 0;
  uint64_t seed = 0x5EED0001;
  for (unsigned latency : latencies) {
    for (const Case &c : make_cases()) {
      Bench bench(c, latency, ++seed);
      if (bench.run()) {
        ++passed;
      } else {
        ++failed;
      }
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
