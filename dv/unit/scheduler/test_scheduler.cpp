#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_scheduler.h"
#include "verilated.h"

namespace {

constexpr int kChannels = 16;
constexpr int kLevelWidth = 9;
constexpr int kSlotCycles = 4;
constexpr int kSpacingCycles = 8 * kSlotCycles;
constexpr int kMaxInFlight = 3;
constexpr uint64_t kCreditOne = 1ull << 24;

template <typename W>
void set_field(W& wide, int lsb, int width, uint32_t value) {
  for (int b = 0; b < width; ++b) {
    const int bit = lsb + b;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1u) {
      wide[bit / 32] |= mask;
    } else {
      wide[bit / 32] &= ~mask;
    }
  }
}

struct Environment {
  std::vector<bool> enable = std::vector<bool>(kChannels, false);
  std::vector<uint32_t> symrate = std::vector<uint32_t>(kChannels, 0);
  std::vector<bool> hold = std::vector<bool>(kChannels, false);
  std::vector<uint32_t> level = std::vector<uint32_t>(kChannels, 200);
  uint32_t egress_free = 31;
  int latency_min = 60;
  int latency_max = 100;
};

struct Stats {
  std::vector<uint64_t> grants = std::vector<uint64_t>(kChannels, 0);
  std::vector<int64_t> last_grant_cycle = std::vector<int64_t>(kChannels, -1000000);
  std::vector<int> in_flight = std::vector<int>(kChannels, 0);
  std::vector<uint32_t> job_index = std::vector<uint32_t>(kChannels, 0);
  int64_t min_spacing = 1000000;
  int max_in_flight = 0;
  int max_total = 0;
  int errors = 0;
};

class Bench {
 public:
  Bench() : top_(std::make_unique<Vtb_scheduler>()) {}

  void reset(Environment& env) {
    env_ = &env;
    top_->rst_n = 0;
    top_->clk = 0;
    drive();
    top_->eval();
    for (int i = 0; i < 4; ++i) tick(false);
    top_->rst_n = 1;
    stats_ = Stats();
    done_queue_.clear();
    cycle_ = 0;
  }

  void drive() {
    uint32_t enable = 0;
    uint32_t hold = 0;
    for (int c = 0; c < kChannels; ++c) {
      enable |= (env_->enable[c] ? 1u : 0u) << c;
      hold |= (env_->hold[c] ? 1u : 0u) << c;
      set_field(top_->symrate, 16 * c, 16, env_->symrate[c]);
      set_field(top_->level, kLevelWidth * c, kLevelWidth, env_->level[c]);
    }
    top_->enable = enable;
    top_->hold = hold;
    top_->egress_free = env_->egress_free;
  }

  // one clock cycle; the environment reacts to the outputs before the edge
  void tick(bool check = true) {
    drive();
    top_->context_start = context_start_;
    context_start_ = 0;
    top_->done_valid = 0;
    top_->done_channel = 0;
    if (!done_queue_.empty() && done_queue_.front().first <= cycle_) {
      const int c = done_queue_.front().second;
      done_queue_.pop_front();
      top_->done_valid = 1;
      top_->done_channel = c;
      stats_.in_flight[c]--;
    }
    top_->eval();
    if (check && top_->job_valid) observe_grant();
    top_->clk = 1;
    top_->eval();
    top_->clk = 0;
    top_->eval();
    ++cycle_;
  }

  void observe_grant() {
    const int c = top_->job_channel;
    const int64_t gap = cycle_ - stats_.last_grant_cycle[c];
    if (gap < stats_.min_spacing) stats_.min_spacing = gap;
    if (gap < kSpacingCycles) {
      report("spacing", c);
    }
    if (!env_->enable[c] || env_->hold[c] || env_->level[c] < 13) {
      report("ineligible channel granted", c);
    }
    if (top_->job_index != stats_.job_index[c]) {
      report("job index", c);
    }
    const uint32_t age = stats_.job_index[c] > 63 ? 63 : stats_.job_index[c];
    if (top_->job_age != age) report("job age", c);
    int total = 0;
    for (int j = 0; j < kChannels; ++j) total += stats_.in_flight[j];
    if (static_cast<uint32_t>(total) >= prev_egress_free_) report("egress reserve", c);
    stats_.job_index[c]++;
    stats_.grants[c]++;
    stats_.last_grant_cycle[c] = cycle_;
    stats_.in_flight[c]++;
    if (stats_.in_flight[c] > kMaxInFlight) report("in flight", c);
    if (stats_.in_flight[c] > stats_.max_in_flight) stats_.max_in_flight = stats_.in_flight[c];
    if (total + 1 > stats_.max_total) stats_.max_total = total + 1;
    const int span = env_->latency_max - env_->latency_min + 1;
    int64_t when = cycle_ + env_->latency_min + static_cast<int>(next_random() % span);
    if (!done_queue_.empty() && when <= done_queue_.back().first) {
      when = done_queue_.back().first + 1;
    }
    done_queue_.push_back({when, c});
  }

  void run(int64_t cycles) {
    for (int64_t i = 0; i < cycles; ++i) {
      tick();
      prev_egress_free_ = env_->egress_free;
    }
  }

  void drain() {
    for (int c = 0; c < kChannels; ++c) env_->enable[c] = false;
    run(2000);
  }

  void start_context(int c) {
    context_start_ |= 1u << c;
    stats_.job_index[c] = 0;
  }

  void report(const char* what, int c) {
    if (stats_.errors < 10) {
      std::printf("cycle %lld: %s on channel %d\n", static_cast<long long>(cycle_), what, c);
    }
    stats_.errors++;
  }

  uint32_t next_random() {
    seed_ ^= seed_ << 13;
    seed_ ^= seed_ >> 17;
    seed_ ^= seed_ << 5;
    return seed_;
  }

  Stats& stats() { return stats_; }
  int64_t cycle() const { return cycle_; }
  const Vtb_scheduler& top() const { return *top_; }

 private:
  std::unique_ptr<Vtb_scheduler> top_;
  Environment* env_ = nullptr;
  Stats stats_;
  std::deque<std::pair<int64_t, int>> done_queue_;
  int64_t cycle_ = 0;
  uint32_t context_start_ = 0;
  uint32_t prev_egress_free_ = 31;
  uint32_t seed_ = 0x2545f491u;
};

// credit gained per cycle, in 2^-24 jobs
uint64_t credit_per_cycle(uint32_t symrate) { return (static_cast<uint64_t>(symrate) * 7606) >> 8; }

int passed = 0;
int failed = 0;

void result(const std::string& name, bool ok) {
  std::printf("%s %s\n", ok ? "PASS" : "FAIL", name.c_str());
  if (ok) {
    ++passed;
  } else {
    ++failed;
  }
}

// every channel backlogged; grants must follow the credit of each channel
void test_mixed_rates(Bench& bench) {
  Environment env;
  const uint32_t rates[kChannels] = {10000, 10000, 9000, 8000, 8000, 7000, 6000, 5000,
                                     4000,  3000,  2000, 1500, 1000, 500,  200,  50};
  for (int c = 0; c < kChannels; ++c) {
    env.enable[c] = true;
    env.symrate[c] = rates[c];
  }
  bench.reset(env);
  const int64_t cycles = 1500000;
  bench.run(cycles);
  bool ok = bench.stats().errors == 0;
  for (int c = 0; c < kChannels; ++c) {
    // the rate pipeline starts gaining two cycles after reset
    const double expected =
        static_cast<double>(credit_per_cycle(rates[c])) * (cycles - 2) / kCreditOne;
    const double count = static_cast<double>(bench.stats().grants[c]);
    if (count > expected + 0.5 || count < expected - 4.5) {
      std::printf("channel %d: %.0f grants, expected %.1f\n", c, count, expected);
      ok = false;
    }
  }
  result("mixed rates", ok);
}

// more demand than slots: every slot granted, spacing held
void test_spacing(Bench& bench) {
  Environment env;
  for (int c = 0; c < kChannels; ++c) {
    env.enable[c] = true;
    env.symrate[c] = 10000;
  }
  env.latency_min = 40;
  env.latency_max = 60;
  bench.reset(env);
  const int64_t cycles = 200000;
  bench.run(cycles);
  uint64_t total = 0;
  uint64_t low = ~0ull;
  uint64_t high = 0;
  for (int c = 0; c < kChannels; ++c) {
    total += bench.stats().grants[c];
    if (bench.stats().grants[c] < low) low = bench.stats().grants[c];
    if (bench.stats().grants[c] > high) high = bench.stats().grants[c];
  }
  const bool ok = bench.stats().errors == 0 && total + 32 >= cycles / kSlotCycles &&
                  high - low <= 1 && bench.stats().min_spacing >= kSpacingCycles;
  std::printf("spacing: %llu grants, min spacing %lld cycles, spread %llu\n",
              static_cast<unsigned long long>(total),
              static_cast<long long>(bench.stats().min_spacing),
              static_cast<unsigned long long>(high - low));
  result("full load and spacing", ok);
}

// long write-back latency: three jobs in flight limit the rate
void test_in_flight(Bench& bench) {
  Environment env;
  env.enable[3] = true;
  env.symrate[3] = 10000;
  env.latency_min = 400;
  env.latency_max = 400;
  bench.reset(env);
  const int64_t cycles = 100000;
  bench.run(cycles);
  const double expected = 3.0 * cycles / 404.0;
  const double count = static_cast<double>(bench.stats().grants[3]);
  const bool ok = bench.stats().errors == 0 && bench.stats().max_in_flight == kMaxInFlight &&
                  count <= expected + 3 && count >= expected - 6;
  std::printf("in flight: %.0f grants, expected about %.0f\n", count, expected);
  result("in-flight limit", ok);
}

// the output reserve bounds the jobs in flight over all channels
void test_egress(Bench& bench) {
  Environment env;
  for (int c = 0; c < kChannels; ++c) {
    env.enable[c] = true;
    env.symrate[c] = 8000;
  }
  env.egress_free = 3;
  env.latency_min = 100;
  env.latency_max = 100;
  bench.reset(env);
  bench.run(50000);
  bool ok = bench.stats().errors == 0 && bench.stats().max_total == 3;
  env.egress_free = 0;
  bench.run(400);
  const uint64_t before = bench.stats().grants[0] + bench.stats().grants[5];
  bench.run(5000);
  const uint64_t after = bench.stats().grants[0] + bench.stats().grants[5];
  ok = ok && before == after && bench.stats().errors == 0;
  std::printf("egress: max total in flight %d\n", bench.stats().max_total);
  result("egress reserve", ok);
}

// a slow channel next to eleven full-rate channels gets its own rate
void test_slow_channel(Bench& bench) {
  Environment env;
  for (int c = 0; c < 12; ++c) {
    env.enable[c] = true;
    env.symrate[c] = c == 7 ? 50 : 10000;
  }
  bench.reset(env);
  const int64_t cycles = 3000000;
  bench.run(cycles);
  const double expected = static_cast<double>(credit_per_cycle(50)) * (cycles - 2) / kCreditOne;
  const double count = static_cast<double>(bench.stats().grants[7]);
  const double fast = static_cast<double>(credit_per_cycle(10000)) * (cycles - 2) / kCreditOne;
  bool ok = bench.stats().errors == 0 && count <= expected + 0.5 && count >= expected - 4.5;
  for (int c = 0; c < 12; ++c) {
    if (c != 7 && (bench.stats().grants[c] > fast + 0.5 || bench.stats().grants[c] < fast - 4.5)) {
      std::printf("channel %d: %llu grants, expected %.1f\n", c,
                  static_cast<unsigned long long>(bench.stats().grants[c]), fast);
      ok = false;
    }
  }
  std::printf("slow channel: %.0f grants, expected %.1f, %d errors\n", count, expected, bench.stats().errors);
  result("50 ksym/s beside eleven full-rate channels", ok);
}

// hold, partition level and context start
void test_hold_and_context(Bench& bench) {
  Environment env;
  env.enable[2] = true;
  env.symrate[2] = 10000;
  env.enable[9] = true;
  env.symrate[9] = 10000;
  env.level[9] = 12;
  bench.reset(env);
  bench.run(20000);
  bool ok = bench.stats().grants[9] == 0 && bench.stats().grants[2] > 300;
  env.hold[2] = true;
  bench.run(8);
  const uint64_t held = bench.stats().grants[2];
  bench.run(3000);
  ok = ok && bench.stats().grants[2] == held;
  ok = ok && bench.top().in_flight == 0;
  bench.start_context(2);
  bench.run(1);
  env.hold[2] = false;
  bench.run(5000);
  ok = ok && bench.stats().grants[2] > held + 50 && bench.stats().errors == 0;
  result("hold, level and context start", ok);
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  Verilated::assertOn(true);
  Bench bench;
  test_mixed_rates(bench);
  test_spacing(bench);
  test_in_flight(bench);
  test_egress(bench);
  test_slow_channel(bench);
  test_hold_and_context(bench);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
