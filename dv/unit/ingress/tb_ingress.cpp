#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_ingress.h"
#include "verilated.h"

namespace {

constexpr int kChannels = 16;
constexpr int kPartition = 256;
constexpr int kWordSamples = 8;
constexpr int kQueueWords = 16;
constexpr int kReadSamples = 16;
constexpr int kReadLatency = 4;
constexpr int kMaxCount = 13;

struct Stimulus {
  bool valid = false;
  int channel = 0;
  uint32_t data = 0;
  uint32_t accept = 0xffff;
  uint32_t flush = 0;
  bool read = false;
  int read_channel = 0;
  int read_count = 0;
};

struct PendingRead {
  uint64_t due;
  uint32_t expected[kReadSamples];
};

template <class Wide>
uint32_t field(const Wide& wide, int lsb, int width) {
  uint32_t value = 0;
  for (int bit = 0; bit < width; ++bit) {
    const int position = lsb + bit;
    if ((wide[position / 32] >> (position % 32)) & 1U) value |= 1U << bit;
  }
  return value;
}

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : dut_(new Vtb_ingress(context)) {
    dut_->clk = 0;
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->eval();
  }

  ~Bench() { dut_->final(); }

  // reference state
  std::deque<uint32_t> held[kChannels];
  int staged[kChannels] = {};
  uint64_t drops[kChannels] = {};
  uint64_t cycle = 0;
  int peak_queue = 0;
  int failures = 0;
  bool tready_low_outside_reset = false;
  uint64_t last_read = 0;
  int read_channel_history[kReadLatency] = {-1, -1, -1, -1};

  uint32_t sched_level(int channel) const { return field(dut_->fifo_sched_level, 9 * channel, 9); }
  uint32_t regs_level(int channel) const { return field(dut_->fifo_regs_level, 9 * channel, 9); }
  bool tready() const { return dut_->s_axis_tready; }
  bool tready_expected() const { return sync_count_ >= 2; }

  bool read_in_flight(int channel) const {
    for (int index = 0; index < kReadLatency; ++index) {
      if (read_channel_history[index] == channel) return true;
    }
    return false;
  }

  bool can_read() const { return cycle >= last_read + 4 || last_read == 0; }

  void fail(const std::string& what) {
    ++failures;
    if (failures <= 20) std::printf("cycle %llu: %s\n", static_cast<unsigned long long>(cycle), what.c_str());
  }

  void assert_reset() {
    dut_->rst_n = 0;
    dut_->eval();
    sync_count_ = 0;
    clear_model();
  }

  void release_reset() {
    dut_->rst_n = 1;
    dut_->eval();
  }

  void step(const Stimulus& stimulus) {
    dut_->s_axis_tvalid = stimulus.valid;
    dut_->s_axis_tid = stimulus.channel;
    dut_->s_axis_tdata = stimulus.data;
    dut_->regs_ingress_accept = stimulus.accept;
    dut_->regs_ingress_flush = stimulus.flush;
    dut_->front_fifo_read_valid = stimulus.read;
    dut_->front_fifo_read_request = (stimulus.read_channel << 9) | stimulus.read_count;
    dut_->eval();

    check_outputs();
    if (dut_->reset_sync_n) {
      update_model(stimulus);
    } else {
      clear_model();
    }
    beat_previous_ = stimulus.valid && dut_->s_axis_tready;
    beat_channel_ = stimulus.channel;
    beat_data_ = stimulus.data;
    for (int index = kReadLatency - 1; index > 0; --index) {
      read_channel_history[index] = read_channel_history[index - 1];
    }
    read_channel_history[0] = stimulus.read ? stimulus.read_channel : -1;
    if (stimulus.read) last_read = cycle;
    if (static_cast<int>(dut_->queue_count) > peak_queue) peak_queue = dut_->queue_count;

    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
    if (dut_->rst_n && sync_count_ < 2) ++sync_count_;
    ++cycle;
  }

  void idle(int cycles, uint32_t accept = 0xffff) {
    Stimulus stimulus;
    stimulus.accept = accept;
    for (int index = 0; index < cycles; ++index) step(stimulus);
  }

  // samples still staged or queued, checked after the queue has drained
  void check_drained() {
    for (int channel = 0; channel < kChannels; ++channel) {
      const uint32_t expected = static_cast<uint32_t>(held[channel].size()) - staged[channel];
      if (sched_level(channel) != expected) {
        fail("channel " + std::to_string(channel) + " macro level " +
             std::to_string(sched_level(channel)) + " after drain, expected " +
             std::to_string(expected));
      }
    }
  }

 private:
  void clear_model() {
    for (int channel = 0; channel < kChannels; ++channel) {
      held[channel].clear();
      staged[channel] = 0;
    }
    pending_.clear();
    drop_expected_ = 0;
    beat_previous_ = false;
    for (int& entry : read_channel_history) entry = -1;
  }

  void check_outputs() {
    if (dut_->s_axis_tready != tready_expected()) {
      fail("tready " + std::to_string(dut_->s_axis_tready) + " expected " +
           std::to_string(tready_expected()));
    }
    if (dut_->rst_n && sync_count_ >= 2 && !dut_->s_axis_tready) tready_low_outside_reset = true;
    if (!dut_->reset_sync_n) return;

    for (int channel = 0; channel < kChannels; ++channel) {
      const uint32_t held_count = static_cast<uint32_t>(held[channel].size());
      if (regs_level(channel) != held_count) {
        fail("channel " + std::to_string(channel) + " regs level " +
             std::to_string(regs_level(channel)) + " expected " + std::to_string(held_count));
      }
      const int32_t unwritten = static_cast<int32_t>(held_count) - staged[channel] -
                                static_cast<int32_t>(sched_level(channel));
      if (unwritten < 0 || unwritten % kWordSamples != 0 ||
          unwritten > kQueueWords * kWordSamples) {
        fail("channel " + std::to_string(channel) + " macro level " +
             std::to_string(sched_level(channel)) + " inconsistent with " +
             std::to_string(held_count) + " held");
      }
    }

    if (dut_->ingress_regs_drop != drop_expected_) {
      fail("drop vector " + std::to_string(dut_->ingress_regs_drop) + " expected " +
           std::to_string(drop_expected_));
    }

    const bool due = !pending_.empty() && pending_.front().due == cycle;
    if (dut_->fifo_front_data_valid != due) {
      fail("read data valid " + std::to_string(dut_->fifo_front_data_valid) + " expected " +
           std::to_string(due));
    }
    if (due) {
      for (int sample = 0; sample < kReadSamples; ++sample) {
        const uint32_t actual = dut_->fifo_front_data[sample];
        if (actual != pending_.front().expected[sample]) {
          char text[128];
          std::snprintf(text, sizeof text, "read sample %d is %08x, expected %08x", sample, actual,
                        pending_.front().expected[sample]);
          fail(text);
        }
      }
      pending_.pop_front();
    }
  }

  void update_model(const Stimulus& stimulus) {
    uint32_t drop = 0;
    if (beat_previous_) {
      const int channel = beat_channel_;
      const bool accepted = ((stimulus.accept >> channel) & 1U) &&
                            !((stimulus.flush >> channel) & 1U) &&
                            static_cast<int>(held[channel].size()) < kPartition;
      if (accepted) {
        held[channel].push_back(beat_data_);
        staged[channel] = (staged[channel] + 1) % kWordSamples;
      } else {
        drop |= 1U << channel;
        ++drops[channel];
      }
    }
    for (int channel = 0; channel < kChannels; ++channel) {
      if ((stimulus.flush >> channel) & 1U) {
        held[channel].clear();
        staged[channel] = 0;
      }
    }
    if (stimulus.read) {
      const int channel = stimulus.read_channel;
      const uint32_t level = sched_level(channel);
      if (static_cast<uint32_t>(stimulus.read_count) > level) fail("stimulus reads beyond level");
      PendingRead read;
      read.due = cycle + kReadLatency;
      for (int sample = 0; sample < kReadSamples; ++sample) {
        read.expected[sample] =
            static_cast<uint32_t>(sample) < level ? held[channel][sample] : 0U;
      }
      pending_.push_back(read);
      for (int sample = 0; sample < stimulus.read_count; ++sample) held[channel].pop_front();
    }
    drop_expected_ = drop;
  }

  std::unique_ptr<Vtb_ingress> dut_;
  std::deque<PendingRead> pending_;
  uint32_t drop_expected_ = 0;
  bool beat_previous_ = false;
  int beat_channel_ = 0;
  uint32_t beat_data_ = 0;
  int sync_count_ = 0;
};

int passed = 0;
int failed = 0;

void report(const char* name, bool ok, const std::string& detail) {
  std::printf("%-28s %s  %s\n", name, ok ? "pass" : "FAIL", detail.c_str());
  if (ok) {
    ++passed;
  } else {
    ++failed;
  }
}

void reset(Bench& bench) {
  bench.assert_reset();
  bench.idle(3);
  bench.release_reset();
  bench.idle(2);
}

uint32_t next_sample(std::mt19937& random) { return random(); }

// fill every channel by the given number of samples, channels interleaved
void fill(Bench& bench, std::mt19937& random, int samples_per_channel) {
  for (int round = 0; round < samples_per_channel; ++round) {
    for (int channel = 0; channel < kChannels; ++channel) {
      Stimulus stimulus;
      stimulus.valid = true;
      stimulus.channel = channel;
      stimulus.data = next_sample(random);
      bench.step(stimulus);
    }
  }
}

// read one sample of a channel each slot so that the head stays in word 0 with a nonzero
// offset, which makes every read take two cycles of bank 0
void add_slot_read(Bench& bench, Stimulus& stimulus, int& read_channel) {
  if (bench.can_read() && bench.sched_level(read_channel) >= 1) {
    stimulus.read = true;
    stimulus.read_channel = read_channel;
    stimulus.read_count = 1;
    read_channel = (read_channel + 1) % kChannels;
  }
}

bool test_aligned_burst(std::mt19937& random) {
  VerilatedContext context;
  context.randReset(2);
  Bench bench(&context);
  bool ok = true;
  int peak = 0;
  for (int phase = 0; phase < 4; ++phase) {
    reset(bench);
    fill(bench, random, 4 * kWordSamples);
    bench.idle(40);
    int read_channel = 0;
    for (int slot = 0; slot < 4 * kChannels; ++slot) {
      Stimulus stimulus;
      add_slot_read(bench, stimulus, read_channel);
      bench.step(stimulus);
    }
    fill(bench, random, kWordSamples - 1);
    bench.idle(phase);
    bench.peak_queue = 0;
    for (int lead = 0; lead < 8; ++lead) {
      Stimulus stimulus;
      add_slot_read(bench, stimulus, read_channel);
      bench.step(stimulus);
    }
    for (int channel = 0; channel < kChannels; ++channel) {
      Stimulus stimulus;
      stimulus.valid = true;
      stimulus.channel = channel;
      stimulus.data = next_sample(random);
      add_slot_read(bench, stimulus, read_channel);
      bench.step(stimulus);
    }
    for (int tail = 0; tail < 64; ++tail) {
      Stimulus stimulus;
      add_slot_read(bench, stimulus, read_channel);
      bench.step(stimulus);
    }
    bench.idle(8);
    bench.check_drained();
    peak = std::max(peak, bench.peak_queue);
    for (int channel = 0; channel < kChannels; ++channel) ok = ok && bench.drops[channel] == 0;
  }
  ok = ok && bench.failures == 0 && !bench.tready_low_outside_reset && peak <= kQueueWords;
  report("aligned_burst", ok, "peak write queue " + std::to_string(peak) + " words");
  return ok;
}

bool test_overflow(std::mt19937& random) {
  VerilatedContext context;
  context.randReset(2);
  Bench bench(&context);
  reset(bench);
  constexpr int kFull = 5;
  constexpr int kSent = 300;
  int sent = 0;
  int read_channel = 0;
  while (sent < kSent) {
    Stimulus stimulus;
    stimulus.valid = true;
    if (random() % 4 == 0) {
      stimulus.channel = kFull;
      ++sent;
    } else {
      do {
        stimulus.channel = random() % kChannels;
      } while (stimulus.channel == kFull);
    }
    stimulus.data = next_sample(random);
    if (bench.can_read()) {
      for (int attempt = 0; attempt < kChannels; ++attempt) {
        read_channel = (read_channel + 1) % kChannels;
        if (read_channel != kFull && bench.sched_level(read_channel) >= kMaxCount) {
          stimulus.read = true;
          stimulus.read_channel = read_channel;
          stimulus.read_count = kMaxCount;
          break;
        }
      }
    }
    bench.step(stimulus);
  }
  bench.idle(40);
  bench.check_drained();
  bool ok = bench.failures == 0 && bench.drops[kFull] == kSent - kPartition;
  for (int channel = 0; channel < kChannels; ++channel) {
    if (channel != kFull) ok = ok && bench.drops[channel] == 0;
  }
  ok = ok && bench.regs_level(kFull) == kPartition && bench.sched_level(kFull) == kPartition;
  report("overflow_one_partition", ok,
         "dropped " + std::to_string(bench.drops[kFull]) + " of " + std::to_string(kSent));
  return ok;
}

bool test_flush(std::mt19937& random) {
  VerilatedContext context;
  context.randReset(2);
  Bench bench(&context);
  reset(bench);
  bool ok = true;

  // words in the macro, the queue and staging when the flush arrives
  fill(bench, random, 2 * kWordSamples);
  bench.idle(40);
  fill(bench, random, kWordSamples - 1);
  int read_channel = 8;
  constexpr int kTarget = 3;
  for (int channel = 0; channel < kChannels; ++channel) {
    Stimulus stimulus;
    stimulus.valid = true;
    stimulus.channel = channel;
    stimulus.data = next_sample(random);
    if (channel == kTarget + 2) stimulus.flush = 1U << kTarget;
    add_slot_read(bench, stimulus, read_channel);
    if (stimulus.read && stimulus.read_channel == kTarget) stimulus.read = false;
    bench.step(stimulus);
  }
  bench.idle(1);
  ok = ok && bench.regs_level(kTarget) == 0 && bench.sched_level(kTarget) == 0;
  bench.idle(40);
  ok = ok && bench.sched_level(kTarget) == 0;

  // staged samples only
  constexpr int kStagedOnly = 11;
  for (int sample = 0; sample < 5; ++sample) {
    Stimulus stimulus;
    stimulus.valid = true;
    stimulus.channel = kStagedOnly;
    stimulus.data = next_sample(random);
    bench.step(stimulus);
  }
  bench.idle(1);
  Stimulus flush;
  flush.flush = 1U << kStagedOnly;
  bench.step(flush);
  ok = ok && bench.regs_level(kStagedOnly) == 0;

  // fresh samples after the flush read back in order
  for (int sample = 0; sample < 40; ++sample) {
    Stimulus stimulus;
    stimulus.valid = true;
    stimulus.channel = (sample % 2) ? kTarget : kStagedOnly;
    stimulus.data = next_sample(random);
    bench.step(stimulus);
  }
  bench.idle(40);
  for (int channel : {kTarget, kStagedOnly}) {
    for (int read = 0; read < 2; ++read) {
      while (!bench.can_read()) bench.idle(1);
      Stimulus stimulus;
      stimulus.read = true;
      stimulus.read_channel = channel;
      stimulus.read_count = std::min<int>(kMaxCount, bench.sched_level(channel));
      bench.step(stimulus);
    }
  }
  bench.idle(10);
  bench.check_drained();
  ok = ok && bench.failures == 0;
  report("flush", ok, "macro, queued and staged words discarded");
  return ok;
}

// A soft reset closes the channel's accept until the flush cycle, in which STATUS first reads
// reset done. The beat transferred just before that cycle meets the flush and is dropped, the
// beat transferred in it is the first sample of the new partition.
bool test_flush_boundary(std::mt19937& random) {
  VerilatedContext context;
  context.randReset(2);
  Bench bench(&context);
  reset(bench);
  constexpr int kChannel = 9;
  constexpr int kOld = 15;
  constexpr int kPending = 3;
  constexpr int kNew = 21;
  const uint32_t closed = 0xffffU & ~(1U << kChannel);

  Stimulus beat;
  beat.valid = true;
  beat.channel = kChannel;
  for (int sample = 0; sample < kOld; ++sample) {
    beat.data = next_sample(random);
    bench.step(beat);
  }

  // beats while the reset is pending, the last one in the cycle before the flush
  for (int sample = 0; sample < kPending; ++sample) {
    beat.data = next_sample(random);
    beat.accept = sample == 0 ? 0xffffU : closed;
    bench.step(beat);
  }

  std::vector<uint32_t> fresh;
  for (int sample = 0; sample < kNew; ++sample) {
    beat.data = next_sample(random);
    beat.accept = 0xffffU;
    beat.flush = sample == 0 ? 1U << kChannel : 0U;
    fresh.push_back(beat.data);
    bench.step(beat);
  }
  bench.idle(40);

  bool ok = bench.drops[kChannel] == kPending && bench.regs_level(kChannel) == kNew &&
            bench.held[kChannel].size() == static_cast<size_t>(kNew) &&
            bench.held[kChannel].front() == fresh.front();
  Stimulus read;
  read.read = true;
  read.read_channel = kChannel;
  read.read_count = kMaxCount;
  bench.step(read);
  bench.idle(10);
  bench.check_drained();
  ok = ok && bench.failures == 0 && bench.regs_level(kChannel) == kNew - kMaxCount;
  report("flush_boundary", ok,
         std::to_string(bench.drops[kChannel]) + " dropped, level " +
             std::to_string(bench.regs_level(kChannel)) + " after one read");
  return ok;
}

void random_traffic(Bench& bench, std::mt19937& random, int cycles, bool with_reset,
                    uint64_t& reads, uint64_t& flushes, bool& reset_beat_ok) {
  uint32_t accept = 0xffff;
  int reset_at = with_reset ? cycles / 2 : -1;
  for (int index = 0; index < cycles; ++index) {
    if (index == reset_at) {
      bench.assert_reset();
      const int length = 1 + random() % 3;
      for (int wait = 0; wait < length; ++wait) {
        Stimulus stimulus;
        stimulus.valid = true;
        stimulus.channel = random() % kChannels;
        stimulus.data = next_sample(random);
        bench.step(stimulus);
      }
      bench.release_reset();
      // the third cycle after release is the first with tready high and takes a beat
      int low_cycles = 0;
      while (!bench.tready()) {
        Stimulus stimulus;
        stimulus.valid = true;
        stimulus.channel = random() % kChannels;
        stimulus.data = next_sample(random);
        bench.step(stimulus);
        ++low_cycles;
      }
      Stimulus first;
      first.valid = true;
      first.channel = 7;
      first.data = next_sample(random);
      bench.step(first);
      bench.idle(1);
      reset_beat_ok = low_cycles == 2 && bench.regs_level(7) == 1;
    }
    if (random() % 500 == 0) accept = random() | random();
    Stimulus stimulus;
    stimulus.accept = accept;
    stimulus.valid = random() % 10 != 0;
    stimulus.channel = (random() % 3 == 0) ? random() % 4 : random() % kChannels;
    stimulus.data = next_sample(random);
    if (bench.can_read() && random() % 3 != 0) {
      const int channel = random() % kChannels;
      const int level = bench.sched_level(channel);
      if (level > 0) {
        stimulus.read = true;
        stimulus.read_channel = channel;
        stimulus.read_count = random() % (std::min(kMaxCount, level) + 1);
        ++reads;
      }
    }
    if (random() % 400 == 0) {
      const int channel = random() % kChannels;
      if (!bench.read_in_flight(channel) &&
          !(stimulus.read && stimulus.read_channel == channel)) {
        stimulus.flush = 1U << channel;
        ++flushes;
      }
    }
    bench.step(stimulus);
  }
  bench.idle(40, accept);
  bench.check_drained();
}

bool test_random(std::mt19937& random) {
  VerilatedContext context;
  context.randReset(2);
  Bench bench(&context);
  reset(bench);
  uint64_t reads = 0;
  uint64_t flushes = 0;
  bool unused = true;
  random_traffic(bench, random, 60000, false, reads, flushes, unused);
  uint64_t dropped = 0;
  for (int channel = 0; channel < kChannels; ++channel) dropped += bench.drops[channel];
  const bool ok = bench.failures == 0 && reads > 1000 && flushes > 10 && dropped > 0;
  report("random_reads", ok,
         std::to_string(reads) + " reads, " + std::to_string(flushes) + " flushes, " +
             std::to_string(dropped) + " drops");
  return ok;
}

bool test_reset(std::mt19937& random) {
  VerilatedContext context;
  context.randReset(2);
  Bench bench(&context);
  reset(bench);
  uint64_t reads = 0;
  uint64_t flushes = 0;
  bool reset_beat_ok = false;
  random_traffic(bench, random, 4000, true, reads, flushes, reset_beat_ok);
  const bool ok = bench.failures == 0 && reset_beat_ok;
  report("reset_mid_traffic", ok, "beat taken in the first ready cycle");
  return ok;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  std::mt19937 random(20261);
  test_aligned_burst(random);
  test_overflow(random);
  test_flush(random);
  test_flush_boundary(random);
  test_random(random);
  test_reset(random);
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
