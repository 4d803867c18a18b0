#pragma once

#include <cmath>
#include <cstdint>
#include <memory>
#include <vector>

#include "cpm_modulator.h"
#include "top_bench.h"
#include "top_tests.h"

namespace tb {

constexpr uint32_t kRegIrqChannels = 0x014;
constexpr uint32_t kEventLock = 1u << 2;
constexpr uint32_t kEventLoss = 1u << 3;
constexpr uint32_t kEventFalseLock = 1u << 4;

// modulated carrier with steps of phase and frequency from chosen input samples on
class CarrierSource : public SampleSource {
 public:
  explicit CarrierSource(const pg::CpmSettings &settings) : modulator_(settings) {}

  // a step takes effect from the given sample, counted from the first sample of this source
  void add_phase_step(uint64_t sample, double radians) { steps_.push_back({sample, radians, 0.0}); }
  void add_frequency_step(uint64_t sample, double cycles_per_sample) {
    steps_.push_back({sample, 0.0, cycles_per_sample});
  }

  pg::Cplx next() override {
    for (const Step &step : steps_)
      if (step.sample == index_) {
        phase_ += step.radians;
        frequency_ += step.cycles_per_sample;
      }
    const pg::IqSample sample = modulator_.next();
    ++index_;
    if (phase_ == 0.0 && frequency_ == 0.0) return {sample.i, sample.q};
    const double c = std::cos(phase_), s = std::sin(phase_);
    const double i = sample.i * c - sample.q * s;
    const double q = sample.i * s + sample.q * c;
    phase_ = std::remainder(phase_ + 2.0 * kPi * frequency_, 2.0 * kPi);
    return {limit(i), limit(q)};
  }

  uint64_t produced() const { return index_; }
  const std::vector<int> &symbols() const { return modulator_.symbols(); }

  static constexpr double kPi = 3.14159265358979323846;

 private:
  struct Step {
    uint64_t sample;
    double radians;
    double cycles_per_sample;
  };

  static int64_t limit(double x) {
    const double rounded = std::round(x);
    return rounded > 32767.0 ? 32767 : (rounded < -32768.0 ? -32768 : int64_t(rounded));
  }

  pg::CpmModulator modulator_;
  std::vector<Step> steps_;
  uint64_t index_ = 0;
  double phase_ = 0.0;
  double frequency_ = 0.0;
};

// GMSK at 4 samples per symbol whose seed draws the sign of the carrier offset, a timing offset within
// half a symbol and the carrier phase, as the acquisition runs of the specification do
inline std::shared_ptr<CarrierSource> carrier(uint64_t seed, double es_n0_db, double cycles_per_symbol) {
  pg::Xoshiro256 draw(seed);
  pg::CpmSettings settings;
  settings.sps = 0x4000;
  settings.noise = true;
  settings.es_n0_db = es_n0_db;
  settings.freq_offset = (draw.next() >> 63) ? -cycles_per_symbol : cycles_per_symbol;
  settings.timing_offset = draw.uniform() - 0.5;
  settings.phase_offset = 2.0 * CarrierSource::kPi * draw.uniform();
  settings.seed = seed;
  return std::make_shared<CarrierSource>(settings);
}

struct ChannelEvent {
  unsigned channel;
  uint32_t bits;
  uint32_t job;
  unsigned state;
};

// takes lock, loss and false-lock events through the interrupt and records JOB_COUNT as each is
// serviced, one to three jobs after the job that raised it
class EventWatch {
 public:
  EventWatch(Bench &bench, uint32_t causes) : bench_(bench), causes_(causes) {
    bench_.apb_write(kRegIrqEnable, causes_);
  }

  void run(uint64_t cycles) {
    for (uint64_t k = 0; k < cycles; ++k) {
      bench_.tick();
      if (bench_.irq()) service();
    }
  }

  // runs until the channel shows one of the events after the given job, or the cycles run out
  bool run_until(unsigned channel, uint32_t bits, uint32_t after_job, uint64_t cycles) {
    for (uint64_t k = 0; k < cycles; ++k) {
      bench_.tick();
      if (bench_.irq()) service();
      if (first(channel, bits, after_job) >= 0) return true;
    }
    return false;
  }

  struct Limit {
    unsigned channel;
    const CarrierSource *source;
    uint64_t samples;
  };

  // runs until every listed channel has been fed exactly its number of samples
  void run_samples(std::vector<Limit> limits) {
    while (!limits.empty()) {
      bench_.tick();
      if (bench_.irq()) service();
      for (size_t k = 0; k < limits.size();) {
        if (limits[k].source->produced() < limits[k].samples) {
          ++k;
          continue;
        }
        bench_.pause(limits[k].channel);
        limits.erase(limits.begin() + long(k));
      }
    }
  }

  void service() {
    const uint32_t channels = bench_.apb_read(kRegIrqChannels);
    for (unsigned c = 0; c < kChannels; ++c) {
      if (!((channels >> c) & 1)) continue;
      const uint32_t event = bench_.apb_read(channel_base(c) + kRegEvent) & causes_;
      if (!event) continue;
      const uint32_t job = bench_.apb_read(channel_base(c) + kRegJobCount);
      const uint32_t status = bench_.apb_read(channel_base(c) + kRegStatus);
      bench_.apb_write(channel_base(c) + kRegEvent, event);
      events_.push_back({c, event, job, (status >> 4) & 3});
    }
  }

  int64_t first(unsigned channel, uint32_t bits, uint32_t after_job = 0) const {
    for (const ChannelEvent &event : events_)
      if (event.channel == channel && (event.bits & bits) && event.job > after_job) return event.job;
    return -1;
  }

  unsigned count(unsigned channel, uint32_t bits) const {
    unsigned n = 0;
    for (const ChannelEvent &event : events_) n += event.channel == channel && (event.bits & bits);
    return n;
  }

  const std::vector<ChannelEvent> &events() const { return events_; }

 private:
  Bench &bench_;
  uint32_t causes_;
  std::vector<ChannelEvent> events_;
};

struct DecisionErrors {
  unsigned errors = 0;
  size_t compared = 0;
  int lag = 0;
  double ber = 1.0;
};

// decisions from symbol first on against the transmitted symbols, at the best alignment within two
// symbols plus the channel's timing slips, because every slip moves the symbol count by one
inline DecisionErrors decision_errors(Bench &bench, unsigned channel, const CarrierSource &source, size_t first) {
  const std::vector<uint8_t> received = bench.decisions(channel);
  const std::vector<int> &sent = source.symbols();
  const int reach = 2 + int(bench.apb_read(channel_base(channel) + kRegSlipCount));
  DecisionErrors best;
  for (int lag = -reach; lag <= reach; ++lag) {
    DecisionErrors trial;
    trial.lag = lag;
    for (size_t k = first; k < received.size(); ++k) {
      const int64_t t = int64_t(k) + lag;
      if (t < 0 || t >= int64_t(sent.size())) continue;
      trial.errors += received[k] != sent[size_t(t)];
      ++trial.compared;
    }
    if (trial.compared) trial.ber = double(trial.errors) / double(trial.compared);
    if (trial.compared && (best.compared == 0 || trial.ber < best.ber)) best = trial;
  }
  return best;
}

}  // namespace tb
