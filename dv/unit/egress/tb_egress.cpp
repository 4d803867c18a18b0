#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vpg_egress.h"
#include "verilated.h"

namespace {

constexpr int kChannels = 16;
constexpr int kQueueBeats = 48;
constexpr int kMaxInFlight = 3;
constexpr int kSlotCycles = 4;
constexpr int kDecisionDelay = 24;
constexpr int kWriteBackDelay = 40;

struct Beat {
  uint32_t data;
  uint32_t count;
  uint32_t first;
};

// reference packer of one channel
struct Packer {
  int bits_per_symbol = 1;
  uint32_t symbol = 0;
  uint32_t word = 0;
  uint32_t count = 0;
  uint32_t first = 0;
  std::deque<Beat> expected;

  int capacity() const { return 32 / bits_per_symbol; }

  void add(uint32_t number, uint32_t value) {
    if (count == 0) {
      first = number;
      word = 0;
    }
    word |= (value & ((1U << bits_per_symbol) - 1)) << (count * bits_per_symbol);
    ++count;
    if (static_cast<int>(count) == capacity()) {
      expected.push_back({word, count, first});
      count = 0;
    }
  }

  void flush() {
    if (count != 0) expected.push_back({word, count, first});
    count = 0;
  }
};

struct Inputs {
  bool decision_valid = false;
  int channel = 0;
  uint32_t symbol = 0;
  uint32_t value = 0;
  int bits_per_symbol = 1;
  uint32_t flush_request = 0;
  uint32_t discard = 0;
  uint32_t in_flight = 0;
  bool tready = true;
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : dut_(new Vpg_egress(context)) {
    dut_->clk = 0;
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->eval();
    Inputs idle;
    for (int index = 0; index < 3; ++index) step(idle);
    dut_->rst_n = 1;
    dut_->eval();
  }

  ~Bench() { dut_->final(); }

  Packer packer[kChannels];
  uint32_t done = 0;
  uint64_t cycle = 0;
  uint64_t beats = 0;
  uint64_t decisions = 0;
  uint64_t discarded = 0;
  uint64_t partial_flushes = 0;
  int failures = 0;
  int min_free = kQueueBeats;

  uint32_t free_entries() const { return dut_->egress_sched_free; }

  void fail(const std::string& what) {
    ++failures;
    if (failures <= 20) {
      std::printf("cycle %llu: %s\n", static_cast<unsigned long long>(cycle), what.c_str());
    }
  }

  void step(const Inputs& inputs) {
    dut_->vit_egress_valid = inputs.decision_valid;
    dut_->vit_egress_decision = (static_cast<uint64_t>(inputs.channel) << 36) |
                                (static_cast<uint64_t>(inputs.symbol) << 4) |
                                (static_cast<uint64_t>(inputs.value & 3U) << 2) |
                                static_cast<uint64_t>(inputs.bits_per_symbol & 3);
    dut_->regs_egress_flush_request = inputs.flush_request;
    dut_->regs_egress_discard = inputs.discard;
    dut_->sched_egress_in_flight_total = inputs.in_flight;
    dut_->m_axis_tready = inputs.tready;
    dut_->eval();

    if (dut_->rst_n) check(inputs);

    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    ++cycle;
  }

  // a decision reaches the packer one cycle after it is presented
  void present(const Inputs& inputs) {
    if (previous_valid_) {
      Packer& target = packer[previous_channel_];
      if ((inputs.discard >> previous_channel_) & 1U) {
        ++discarded;
      } else {
        target.add(previous_symbol_, previous_value_);
        ++decisions;
      }
    }
    for (int channel = 0; channel < kChannels; ++channel) {
      if ((inputs.discard >> channel) & 1U) packer[channel].count = 0;
    }
    previous_valid_ = inputs.decision_valid;
    previous_channel_ = inputs.channel;
    previous_symbol_ = inputs.symbol;
    previous_value_ = inputs.value;
  }

  bool drained() const {
    for (const Packer& channel : packer) {
      if (!channel.expected.empty()) return false;
    }
    return true;
  }

 private:
  void check(const Inputs& inputs) {
    if (static_cast<int>(dut_->egress_sched_free) < min_free) min_free = dut_->egress_sched_free;
    if (held_ && !(dut_->m_axis_tvalid && dut_->m_axis_tdata == held_beat_.data &&
                   dut_->m_axis_tid == held_channel_ &&
                   dut_->m_axis_tuser == (static_cast<uint64_t>(held_beat_.first) << 6 |
                                          held_beat_.count))) {
      fail("output beat changed while stalled");
    }
    held_ = dut_->m_axis_tvalid && !inputs.tready;
    if (held_) {
      held_channel_ = dut_->m_axis_tid;
      held_beat_ = {dut_->m_axis_tdata, static_cast<uint32_t>(dut_->m_axis_tuser & 63U),
                    static_cast<uint32_t>(dut_->m_axis_tuser >> 6)};
    }
    // a completed flush sends whatever the reference still holds
    const uint32_t done_now = dut_->egress_regs_flush_done;
    if (done_now & ~inputs.flush_request) fail("flush done without a request");
    for (int channel = 0; channel < kChannels; ++channel) {
      if ((done_now >> channel) & 1U) {
        if (packer[channel].count != 0) ++partial_flushes;
        packer[channel].flush();
      }
    }
    done = done_now;

    if (dut_->m_axis_tvalid && inputs.tready) {
      const int channel = dut_->m_axis_tid;
      const uint32_t count = dut_->m_axis_tuser & 63U;
      const uint32_t first = static_cast<uint32_t>(dut_->m_axis_tuser >> 6);
      std::deque<Beat>& expected = packer[channel].expected;
      if (expected.empty()) {
        fail("unexpected beat on channel " + std::to_string(channel));
      } else {
        const Beat& beat = expected.front();
        if (beat.data != dut_->m_axis_tdata || beat.count != count || beat.first != first) {
          char text[160];
          std::snprintf(text, sizeof text,
                        "channel %d beat %08x/%u/%u, expected %08x/%u/%u", channel,
                        dut_->m_axis_tdata, count, first, beat.data, beat.count, beat.first);
          fail(text);
        }
        expected.pop_front();
      }
      ++beats;
    }
  }

  std::unique_ptr<Vpg_egress> dut_;
  bool previous_valid_ = false;
  int previous_channel_ = 0;
  uint32_t previous_symbol_ = 0;
  uint32_t previous_value_ = 0;
  bool held_ = false;
  int held_channel_ = 0;
  Beat held_beat_ = {};
};

int passed = 0;
int failed = 0;

void report(const char* name, bool ok, const std::string& detail) {
  std::printf("%-30s %s  %s\n", name, ok ? "pass" : "FAIL", detail.c_str());
  if (ok) {
    ++passed;
  } else {
    ++failed;
  }
}

// drive one cycle, keeping the reference in step with the packer register
void drive(Bench& bench, const Inputs& inputs) {
  bench.present(inputs);
  bench.step(inputs);
}

Inputs decision(Bench& bench, int channel, std::mt19937& random) {
  Inputs inputs;
  Packer& target = bench.packer[channel];
  inputs.decision_valid = true;
  inputs.channel = channel;
  inputs.symbol = target.symbol++;
  inputs.value = random() & 3U;
  inputs.bits_per_symbol = target.bits_per_symbol;
  return inputs;
}

void drain(Bench& bench, Inputs base, int limit) {
  base.decision_valid = false;
  base.tready = true;
  for (int index = 0; index < limit && !bench.drained(); ++index) drive(bench, base);
  for (int index = 0; index < 4; ++index) drive(bench, base);
}

// stalled output, two free entries, two jobs in flight, a third channel flushes
bool test_review_case(std::mt19937& random) {
  VerilatedContext context;
  context.randReset(2);
  Bench bench(&context);
  constexpr int kFiller = 9;
  constexpr int kFirst = 1;
  constexpr int kSecond = 2;
  constexpr int kFlushing = 6;
  bench.packer[kFiller].bits_per_symbol = 2;
  bench.packer[kFirst].bits_per_symbol = 1;
  bench.packer[kSecond].bits_per_symbol = 2;
  bench.packer[kFlushing].bits_per_symbol = 1;
  Inputs idle;
  idle.tready = false;

  auto send = [&](int channel, int count) {
    for (int index = 0; index < count; ++index) {
      Inputs inputs = decision(bench, channel, random);
      inputs.tready = false;
      drive(bench, inputs);
      for (int gap = 1; gap < kSlotCycles; ++gap) drive(bench, idle);
    }
  };

  // partial words one symbol short of full, and a partial word to flush
  send(kFirst, 31);
  send(kSecond, 15);
  send(kFlushing, 5);
  while (bench.free_entries() > 2) send(kFiller, 1);
  bool ok = bench.free_entries() == 2;

  // two jobs in flight hold the last two entries, so the flush has to wait
  Inputs waiting = idle;
  waiting.in_flight = 2;
  waiting.flush_request = 1U << kFlushing;
  bool early_done = false;
  for (int index = 0; index < 40; ++index) {
    drive(bench, waiting);
    early_done = early_done || bench.done != 0;
  }
  for (int channel : {kFirst, kSecond}) {
    Inputs inputs = decision(bench, channel, random);
    inputs.tready = false;
    inputs.in_flight = 2;
    inputs.flush_request = waiting.flush_request;
    drive(bench, inputs);
    for (int gap = 1; gap < kSlotCycles; ++gap) drive(bench, waiting);
  }
  waiting.in_flight = 0;
  for (int index = 0; index < 40; ++index) {
    drive(bench, waiting);
    early_done = early_done || bench.done != 0;
  }
  ok = ok && bench.free_entries() == 0 && !early_done;

  // released output drains everything, the flushed word last
  Inputs running = waiting;
  bool done_seen = false;
  for (int index = 0; index < 200 && !done_seen; ++index) {
    running.tready = random() % 3 != 0;
    drive(bench, running);
    done_seen = (bench.done >> kFlushing) & 1U;
  }
  running.flush_request = 0;
  drain(bench, running, 200);
  ok = ok && done_seen && bench.drained() && bench.failures == 0;
  report("review_case_flush_under_stall", ok,
         std::to_string(bench.beats) + " beats, flush waited for a free entry");
  return ok;
}

struct Job {
  int channel;
  uint64_t decision_at;
  uint64_t write_back_at;
};

// jobs granted under the output reserve, with flushes, discards and random backpressure
bool test_random(std::mt19937& random, bool with_discard) {
  VerilatedContext context;
  context.randReset(2);
  Bench bench(&context);
  std::deque<Job> jobs;
  int in_flight[kChannels] = {};
  uint64_t last_grant[kChannels] = {};
  uint32_t flush_request = 0;
  uint32_t discard = 0;
  uint64_t discard_until[kChannels] = {};
  uint64_t flushes = 0;
  uint64_t stall_cycles = 0;
  int ready_percent = 90;
  int grant_next = 0;
  for (int channel = 0; channel < kChannels; ++channel) {
    bench.packer[channel].bits_per_symbol = 1 + random() % 2;
  }

  constexpr uint64_t kCycles = 200000;
  for (uint64_t cycle = 0; cycle < kCycles; ++cycle) {
    if (cycle % 2000 == 0) {
      const int choices[] = {0, 5, 30, 60, 95, 100};
      ready_percent = choices[random() % 6];
    }

    Inputs inputs;
    inputs.tready = static_cast<int>(random() % 100) < ready_percent;
    if (!inputs.tready) ++stall_cycles;

    // completed flushes, possibly with a new context
    for (int channel = 0; channel < kChannels; ++channel) {
      if (((bench.done >> channel) & 1U) && ((flush_request >> channel) & 1U)) {
        flush_request &= ~(1U << channel);
        if (random() % 2) {
          bench.packer[channel].bits_per_symbol = 1 + random() % 2;
          bench.packer[channel].symbol = 0;
        }
      }
    }

    // discards
    if (with_discard) {
      for (int channel = 0; channel < kChannels; ++channel) {
        if (((discard >> channel) & 1U) && cycle >= discard_until[channel]) {
          discard &= ~(1U << channel);
        }
      }
      if (random() % 3000 == 0) {
        const int channel = random() % kChannels;
        discard |= 1U << channel;
        discard_until[channel] = cycle + 50 + random() % 200;
      }
    }

    // new flush requests on channels without jobs in flight
    if (random() % 300 == 0) {
      const int channel = random() % kChannels;
      if (in_flight[channel] == 0 && !((flush_request >> channel) & 1U)) {
        flush_request |= 1U << channel;
        ++flushes;
      }
    }

    // retire jobs, then grant at the start of a slot
    while (!jobs.empty() && jobs.front().write_back_at == cycle) {
      --in_flight[jobs.front().channel];
      jobs.pop_front();
    }
    int total = static_cast<int>(jobs.size());
    if (cycle % kSlotCycles == 0 && random() % 8 != 0 &&
        static_cast<int>(bench.free_entries()) > total) {
      for (int attempt = 0; attempt < kChannels; ++attempt) {
        const int channel = (grant_next + attempt) % kChannels;
        if (in_flight[channel] < kMaxInFlight && !((flush_request >> channel) & 1U) &&
            (last_grant[channel] == 0 || cycle >= last_grant[channel] + 8 * kSlotCycles)) {
          jobs.push_back({channel, cycle + kDecisionDelay, cycle + kWriteBackDelay});
          ++in_flight[channel];
          last_grant[channel] = cycle;
          grant_next = (channel + 1) % kChannels;
          ++total;
          break;
        }
      }
    }
    for (const Job& job : jobs) {
      if (job.decision_at == cycle) {
        const Inputs made = decision(bench, job.channel, random);
        inputs.decision_valid = true;
        inputs.channel = made.channel;
        inputs.symbol = made.symbol;
        inputs.value = made.value;
        inputs.bits_per_symbol = made.bits_per_symbol;
      }
    }
    inputs.in_flight = total;
    inputs.flush_request = flush_request;
    inputs.discard = discard;
    drive(bench, inputs);
  }

  Inputs finish;
  for (int index = 0; index < 2000 && flush_request != 0; ++index) {
    flush_request &= ~bench.done;
    finish.flush_request = flush_request;
    drive(bench, finish);
  }
  finish.flush_request = 0;
  drain(bench, finish, 2000);
  const bool ok = bench.failures == 0 && bench.drained() && flush_request == 0 &&
                  bench.partial_flushes > 20 && bench.min_free < kQueueBeats / 4 &&
                  (!with_discard || bench.discarded > 0);
  if (!ok) {
    std::printf("failures %d drained %d flush pending %x min free %d\n", bench.failures,
                bench.drained(), flush_request, bench.min_free);
  }
  report(with_discard ? "random_backpressure_discard" : "random_backpressure_flush", ok,
         std::to_string(bench.beats) + " beats, " + std::to_string(bench.decisions) +
             " decisions, " + std::to_string(bench.partial_flushes) + " partial flushes, " +
             std::to_string(bench.discarded) + " discarded, " + std::to_string(stall_cycles) +
             " stall cycles");
  return ok;
}

bool test_discard(std::mt19937& random) {
  VerilatedContext context;
  context.randReset(2);
  Bench bench(&context);
  constexpr int kTarget = 4;
  constexpr int kNeighbour = 5;
  Inputs idle;
  auto send = [&](int channel, uint32_t discard) {
    Inputs inputs = decision(bench, channel, random);
    inputs.discard = discard;
    drive(bench, inputs);
    Inputs gap = idle;
    gap.discard = discard;
    for (int index = 1; index < kSlotCycles; ++index) drive(bench, gap);
  };
  for (int index = 0; index < 20; ++index) {
    send(kTarget, 0);
    send(kNeighbour, 0);
  }
  for (int index = 0; index < 40; ++index) {
    send(kTarget, 1U << kTarget);
    send(kNeighbour, 1U << kTarget);
  }
  for (int index = 0; index < 40; ++index) {
    send(kTarget, 0);
    send(kNeighbour, 0);
  }
  drain(bench, idle, 200);
  const bool ok = bench.failures == 0 && bench.drained() && bench.discarded == 40 &&
                  bench.packer[kTarget].count == 8;
  report("discard", ok, std::to_string(bench.discarded) + " decisions dropped");
  return ok;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::mt19937 random(7741);
  test_review_case(random);
  test_discard(random);
  test_random(random, false);
  test_random(random, true);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
