#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vpg_mf_bank_tb.h"
#include "verilated.h"

namespace {

constexpr int kChannels = 16;
constexpr int kProfiles = 4;
constexpr int kPulses = 4;
constexpr int kTaps = 20;
constexpr int kFields = 13;
constexpr int kMidField = 12;
constexpr int kValueBits = 36;
constexpr int kMfBits = 18;
constexpr int kLatency = 17;
constexpr int kSlotCycles = 4;
constexpr int kChannelSpacing = 32;
constexpr int64_t kFirstMfJob = 5;
constexpr int64_t kMfMax = (1 << (kMfBits - 1)) - 1;
constexpr int64_t kMfMin = -(1 << (kMfBits - 1));
constexpr int kMaxReports = 12;

struct Sample {
  int32_t i = 0;
  int32_t q = 0;
};

struct Value {
  int32_t i = 0;
  int32_t q = 0;
  bool operator==(const Value& other) const { return i == other.i && q == other.q; }
};

// field order: on-time 0..3, early 4..7, late 8..11, mid 12
using Outputs = std::array<Value, kFields>;
using Taps = std::array<std::array<int32_t, kTaps>, kPulses>;

struct Config {
  int profile = 0;
  unsigned detect = 0;
  unsigned ted = 0;
  unsigned ped = 0;
  unsigned fdd = 0;
  unsigned monitor = 0;
};

struct Channel {
  bool enabled = false;
  bool started = false;
  int64_t enable_at = 0;
  Config cfg;
  Taps taps{};
  uint32_t next_index = 0;
  std::map<int64_t, Sample> line;
  int64_t last_issue = -1000;
  int sample_style = 0;
  double weight = 1.0;
};

struct Expect {
  int channel = 0;
  uint32_t index = 0;
  uint32_t age = 0;
  int64_t due = 0;
  Outputs fresh{};
  Outputs prev{};
};

int64_t round_shift(int64_t x, int s) { return s == 0 ? x : (x + (int64_t(1) << (s - 1))) >> s; }

int64_t saturate(int64_t x, int w) {
  const int64_t hi = (int64_t(1) << (w - 1)) - 1;
  const int64_t lo = -(int64_t(1) << (w - 1));
  return x > hi ? hi : (x < lo ? lo : x);
}

int popcount4(unsigned m) { return __builtin_popcount(m & 0xF); }

const char* field_name(int f) {
  static const char* names[kFields] = {"ontime0", "ontime1", "ontime2", "ontime3", "early0",
                                       "early1",  "early2",  "early3",  "late0",   "late1",
                                       "late2",   "late3",   "mid"};
  return names[f];
}

// bit offset of a field inside mf_outputs_t
int field_offset(int f) {
  if (f < 4) return 324 + kValueBits * f;
  if (f < 8) return 180 + kValueBits * (f - 4);
  if (f < 12) return 36 + kValueBits * (f - 8);
  return 0;
}

template <typename W>
uint64_t get_bits(const W& words, int offset, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; ++b) {
    const int bit = offset + b;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1u) << b;
  }
  return value;
}

template <typename W>
void set_bits(W&& words, int offset, int width, uint64_t value) {
  for (int b = 0; b < width; ++b) {
    const int bit = offset + b;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1u) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

int32_t sign_extend(uint64_t value, int width) {
  const uint64_t sign = uint64_t(1) << (width - 1);
  return int32_t(int64_t((value ^ sign)) - int64_t(sign));
}

template <typename W>
Outputs decode_outputs(const W& words) {
  Outputs out{};
  for (int f = 0; f < kFields; ++f) {
    out[f].i = sign_extend(get_bits(words, field_offset(f), kMfBits), kMfBits);
    out[f].q = sign_extend(get_bits(words, field_offset(f) + kMfBits, kMfBits), kMfBits);
  }
  return out;
}

// reference filter bank, written from the matched-filter definition
class Model {
 public:
  static Value filter(const Channel& ch, int pulse, int64_t symbol, int offset) {
    int64_t acc_i = 0;
    int64_t acc_q = 0;
    for (int t = 0; t < kTaps; ++t) {
      const int64_t k = 4 * symbol + offset + t;
      Sample z;
      if (k >= 0) {
        auto it = ch.line.find(k);
        if (it == ch.line.end()) {
          std::fprintf(stderr, "model: sample %lld missing\n", static_cast<long long>(k));
          std::exit(2);
        }
        z = it->second;
      }
      acc_i += int64_t(ch.taps[pulse][t]) * z.i;
      acc_q += int64_t(ch.taps[pulse][t]) * z.q;
    }
    return Value{int32_t(saturate(round_shift(acc_i, 16), kMfBits)),
                 int32_t(saturate(round_shift(acc_q, 16), kMfBits))};
  }

  static Outputs symbol_outputs(const Channel& ch, int64_t symbol) {
    Outputs out{};
    const Config& c = ch.cfg;
    const unsigned special = (1u << c.fdd) | (1u << c.monitor);
    const unsigned ontime = c.detect | c.ped | special;
    const unsigned early_late = c.ted | special;
    for (int p = 0; p < kPulses; ++p) {
      if ((ontime >> p) & 1u) out[p] = filter(ch, p, symbol, 0);
      if ((early_late >> p) & 1u) {
        out[4 + p] = filter(ch, p, symbol, -1);
        out[8 + p] = filter(ch, p, symbol, +1);
      }
    }
    out[kMidField] = filter(ch, int(c.fdd), symbol, +2);
    return out;
  }
};

class Bench {
 public:
  Bench(VerilatedContext* context, uint64_t seed, int jobs)
      : context_(context), top_(new Vpg_mf_bank_tb(context)), rng_(seed), jobs_target_(jobs) {}

  int run() {
    init_profiles();
    reset(8);
    int64_t next_allowed = 0;
    double idle_probability = 0.0;
    bool reset_done = false;
    while (jobs_issued_ < jobs_target_ || !expects_.empty()) {
      if (cycle_ % 2000 == 0) {
        const double choices[] = {0.0, 0.0, 0.15, 0.6};
        idle_probability = choices[uniform(0, 3)];
      }
      maybe_rewrite_profile();
      update_enables();

      // one mid-run reset once the pipeline has drained; the line keeps its contents
      if (!reset_done && jobs_issued_ >= jobs_target_ / 2 && expects_.empty()) {
        reset_done = true;
        reset(3);
        for (auto& ch : channels_) ch.started = false;
        next_allowed = cycle_;
        ++coverage_.resets;
        continue;
      }

      bool issue = false;
      int chosen = -1;
      if (jobs_issued_ < jobs_target_ && cycle_ >= next_allowed && !chance(idle_probability)) {
        chosen = pick_channel();
        issue = chosen >= 0;
      }
      top_->front_mf_valid = 0;
      if (issue) {
        issue_job(chosen);
        const int gap = chance(0.7) ? kSlotCycles : kSlotCycles + uniform(1, 9);
        next_allowed = cycle_ + gap;
      }
      tick();
      check_outputs();
      if (cycle_ > 50000000) {
        report("simulation did not finish");
        break;
      }
    }
    drain(kLatency + 8);
    finish_checks();
    std::printf("jobs %d, saturated high %d, low %d, restarts %d, profile rewrites %d, jumps %d, "
                "disables %d, first-symbol jobs %d, eleven-output jobs %d, back-to-back %d, "
                "channel spacing 32: %d, resets %d, cycles %lld\n",
                jobs_issued_, coverage_.saturated_high, coverage_.saturated_low,
                coverage_.restarts, coverage_.rewrites, coverage_.jumps, coverage_.disables,
                coverage_.first_symbol, coverage_.eleven_outputs, coverage_.back_to_back,
                coverage_.tight_channel, coverage_.resets, static_cast<long long>(cycle_));
    std::printf("%d passed, %d failed\n", passed_, failed_);
    top_->final();
    return failed_ == 0 ? 0 : 1;
  }

 private:
  struct Coverage {
    int saturated_high = 0;
    int saturated_low = 0;
    int restarts = 0;
    int rewrites = 0;
    int jumps = 0;
    int disables = 0;
    int first_symbol = 0;
    int eleven_outputs = 0;
    int back_to_back = 0;
    int tight_channel = 0;
    int resets = 0;
  };

  int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < p; }

  void tick() {
    top_->clk = 0;
    top_->eval();
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
    ++cycle_;
  }

  void reset(int cycles) {
    top_->front_mf_valid = 0;
    top_->rst_n = 0;
    for (int k = 0; k < cycles; ++k) tick();
    top_->rst_n = 1;
    tick();
    for (auto& ch : channels_) ch.last_issue = cycle_ - kChannelSpacing;
  }

  void drain(int cycles) {
    top_->front_mf_valid = 0;
    for (int k = 0; k < cycles; ++k) {
      tick();
      check_outputs();
    }
  }

  int32_t random_tap(int style) {
    switch (style) {
      case 0: return uniform(-32768, 32767);
      case 1: return chance(0.5) ? 32767 : -32768;
      case 2: return 32767;
      case 3: return -32768;
      case 4: return uniform(-300, 300);
      default: return chance(0.2) ? uniform(-32768, 32767) : 0;
    }
  }

  void write_profile(int profile) {
    for (int p = 0; p < kPulses; ++p) {
      const int style = uniform(0, 5);
      for (int t = 0; t < kTaps; ++t) {
        profiles_[profile][p][t] = random_tap(style);
        const int offset = ((profile * kPulses + p) * kTaps + t) * 16;
        set_bits(top_->tb_taps, offset, 16, uint16_t(profiles_[profile][p][t]));
      }
    }
  }

  void init_profiles() {
    top_->tb_fill = uint32_t(rng_());
    for (int pr = 0; pr < kProfiles; ++pr) write_profile(pr);
    spare_profile_ = uniform(0, kProfiles - 1);
    for (auto& ch : channels_) {
      ch.weight = chance(0.3) ? 8.0 : (chance(0.5) ? 1.0 : 0.2);
      ch.enabled = chance(0.9);
      ch.enable_at = 0;
    }
  }

  // a profile is rewritten only while no enabled channel or job in flight uses it
  void maybe_rewrite_profile() {
    for (const auto& ch : channels_) {
      const bool in_flight = cycle_ - ch.last_issue <= kLatency + 2;
      if ((ch.enabled || in_flight) && ch.started && ch.cfg.profile == spare_profile_) return;
    }
    write_profile(spare_profile_);
    top_->tb_fill = uint32_t(rng_());
    ++coverage_.rewrites;
    spare_profile_ = uniform(0, kProfiles - 1);
  }

  void update_enables() {
    for (auto& ch : channels_) {
      if (!ch.enabled && cycle_ >= ch.enable_at) {
        ch.enabled = true;
        ch.started = false;
      }
    }
  }

  int pick_channel() {
    double total = 0.0;
    std::vector<int> eligible;
    for (int c = 0; c < kChannels; ++c) {
      if (channels_[c].enabled && cycle_ - channels_[c].last_issue >= kChannelSpacing) {
        eligible.push_back(c);
        total += channels_[c].weight;
      }
    }
    if (eligible.empty()) return -1;
    double roll = std::uniform_real_distribution<double>(0.0, total)(rng_);
    for (int c : eligible) {
      roll -= channels_[c].weight;
      if (roll <= 0.0) return c;
    }
    return eligible.back();
  }

  Config random_config() {
    Config c;
    do {
      c.profile = uniform(0, kProfiles - 1);
    } while (c.profile == spare_profile_);
    auto mask = [&]() -> unsigned {
      const int roll = uniform(0, 5);
      return roll == 0 ? 0u : (roll == 1 ? 0xFu : unsigned(uniform(0, 15)));
    };
    do {
      c.detect = mask();
      c.ted = mask();
      c.ped = mask();
      c.fdd = unsigned(uniform(0, 3));
      c.monitor = unsigned(uniform(0, 3));
    } while (popcount4(c.ted | (1u << c.fdd) | (1u << c.monitor)) > 3);
    return c;
  }

  void apply_config(int c, const Config& cfg) {
    set_bits(&top_->tb_profile, 2 * c, 2, unsigned(cfg.profile));
    set_bits(&top_->tb_fdd_pulse, 2 * c, 2, cfg.fdd);
    set_bits(&top_->tb_monitor_pulse, 2 * c, 2, cfg.monitor);
    auto set_mask = [&](QData& port, unsigned value) {
      port &= ~(QData(0xF) << (4 * c));
      port |= QData(value & 0xF) << (4 * c);
    };
    set_mask(top_->tb_detect_mask, cfg.detect);
    set_mask(top_->tb_ted_mask, cfg.ted);
    set_mask(top_->tb_ped_mask, cfg.ped);
  }

  int32_t random_sample(int style) {
    switch (style) {
      case 0: return uniform(-32768, 32767);
      case 1: return chance(0.5) ? 32767 : -32768;
      case 2: return -32768;
      case 3: return 32767;
      default: return uniform(-64, 64);
    }
  }

  void start_context(int c) {
    Channel& ch = channels_[c];
    if (ch.started) ++coverage_.restarts;
    ch.started = true;
    ch.cfg = random_config();
    ch.taps = profiles_[ch.cfg.profile];
    ch.line.clear();
    ch.next_index = 0;
    ch.sample_style = uniform(0, 4);
    apply_config(c, ch.cfg);
  }

  void issue_job(int c) {
    Channel& ch = channels_[c];
    if (cycle_ - ch.last_issue == kChannelSpacing) ++coverage_.tight_channel;
    if (cycle_ - last_issue_ == kSlotCycles) ++coverage_.back_to_back;
    if (!ch.started || chance(0.03)) start_context(c);

    // a long-running channel: the job number jumps by whole turns of the line
    if (ch.next_index >= 8 && chance(0.004)) {
      const uint64_t room = (uint64_t(1) << 32) - (uint64_t(1) << 20) - ch.next_index;
      const uint64_t turns = std::uniform_int_distribution<uint64_t>(1, room / 8)(rng_);
      std::map<int64_t, Sample> moved;
      for (const auto& entry : ch.line) moved[entry.first + int64_t(32 * turns)] = entry.second;
      ch.line.swap(moved);
      ch.next_index = uint32_t(ch.next_index + 8 * turns);
      ++coverage_.jumps;
    }

    if (chance(0.2)) ch.sample_style = uniform(0, 4);
    const uint32_t n = ch.next_index++;
    for (int j = 0; j < 4; ++j) {
      Sample s{random_sample(ch.sample_style), random_sample(ch.sample_style)};
      ch.line[4 * int64_t(n) + j] = s;
      set_bits(top_->front_mf_samples, 32 * j, 16, uint16_t(s.i));
      set_bits(top_->front_mf_samples, 32 * j + 16, 16, uint16_t(s.q));
    }
    while (!ch.line.empty() && ch.line.begin()->first < 4 * int64_t(n) - 64) {
      ch.line.erase(ch.line.begin());
    }

    Expect e;
    e.channel = c;
    e.index = n;
    e.age = n < 63 ? n : 63;
    e.due = cycle_ + kLatency;
    if (n >= kFirstMfJob) e.fresh = Model::symbol_outputs(ch, int64_t(n) - kFirstMfJob);
    if (n >= kFirstMfJob + 1) e.prev = Model::symbol_outputs(ch, int64_t(n) - kFirstMfJob - 1);
    if (n == kFirstMfJob) ++coverage_.first_symbol;
    const unsigned special = (1u << ch.cfg.fdd) | (1u << ch.cfg.monitor);
    if (n >= kFirstMfJob && popcount4(ch.cfg.detect | ch.cfg.ped | special) +
                                    2 * popcount4(ch.cfg.ted | special) + 1 == 11) {
      ++coverage_.eleven_outputs;
    }
    for (const Value& v : e.fresh) {
      coverage_.saturated_high += (v.i == kMfMax) + (v.q == kMfMax);
      coverage_.saturated_low += (v.i == kMfMin) + (v.q == kMfMin);
    }
    expects_.push_back(e);

    top_->front_mf_valid = 1;
    top_->front_mf_channel = uint8_t(c);
    top_->front_mf_index = n;
    top_->front_mf_age = uint8_t(e.age);
    ch.last_issue = cycle_;
    last_issue_ = cycle_;
    ++jobs_issued_;

    // sometimes the channel is disabled after this job and enabled again later
    if (chance(0.005)) {
      ch.enabled = false;
      ch.enable_at = cycle_ + uniform(200, 3000);
      ++coverage_.disables;
    }
  }

  void report(const std::string& text) {
    ++failed_;
    if (reports_ < kMaxReports) {
      std::printf("FAIL cycle %lld: %s\n", static_cast<long long>(cycle_), text.c_str());
    }
    ++reports_;
  }

  void check_outputs() {
    if (top_->mf_bmu_valid) {
      if (expects_.empty()) {
        report("output strobe without a job");
        return;
      }
      const Expect e = expects_.front();
      expects_.pop_front();
      const Outputs fresh = decode_outputs(top_->mf_bmu_fresh);
      const Outputs prev = decode_outputs(top_->mf_bmu_prev);
      std::string errors;
      char text[256];
      if (cycle_ != e.due) {
        std::snprintf(text, sizeof text, " latency %lld", static_cast<long long>(cycle_ - e.due + kLatency));
        errors += text;
      }
      if (top_->mf_bmu_channel != e.channel || top_->mf_bmu_index != e.index ||
          top_->mf_bmu_age != e.age) {
        std::snprintf(text, sizeof text, " job %u/%u/%u expected %d/%u/%u", top_->mf_bmu_channel,
                      top_->mf_bmu_index, top_->mf_bmu_age, e.channel, e.index, e.age);
        errors += text;
      }
      for (int f = 0; f < kFields; ++f) {
        if (!(fresh[f] == e.fresh[f])) {
          std::snprintf(text, sizeof text, " fresh.%s (%d,%d) expected (%d,%d)", field_name(f),
                        fresh[f].i, fresh[f].q, e.fresh[f].i, e.fresh[f].q);
          errors += text;
        }
        if (!(prev[f] == e.prev[f])) {
          std::snprintf(text, sizeof text, " prev.%s (%d,%d) expected (%d,%d)", field_name(f),
                        prev[f].i, prev[f].q, e.prev[f].i, e.prev[f].q);
          errors += text;
        }
      }
      if (errors.empty()) {
        ++passed_;
      } else {
        char head[96];
        std::snprintf(head, sizeof head, "channel %d job %u:", e.channel, e.index);
        report(head + errors);
      }
    } else if (!expects_.empty() && expects_.front().due <= cycle_) {
      char text[96];
      std::snprintf(text, sizeof text, "missing output of channel %d job %u",
                    expects_.front().channel, expects_.front().index);
      report(text);
      expects_.pop_front();
    }
  }

  void require(bool condition, const char* what) {
    if (condition) {
      ++passed_;
    } else {
      report(std::string("coverage: ") + what);
    }
  }

  void finish_checks() {
    require(expects_.empty(), "every job produced an output");
    require(coverage_.saturated_high > 0, "positive saturation");
    require(coverage_.saturated_low > 0, "negative saturation");
    require(coverage_.restarts > 0, "context restarts");
    require(coverage_.rewrites > 1, "profile rewrites");
    require(coverage_.jumps > 0, "job number jumps");
    require(coverage_.first_symbol > kChannels, "first-symbol jobs");
    require(coverage_.eleven_outputs > 0, "eleven-output jobs");
    require(coverage_.back_to_back > 0, "back-to-back slots");
    require(coverage_.tight_channel > 0, "channel at minimum spacing");
    require(coverage_.resets == 1, "mid-run reset");
  }

  VerilatedContext* context_;
  std::unique_ptr<Vpg_mf_bank_tb> top_;
  std::mt19937_64 rng_;
  int jobs_target_;
  int jobs_issued_ = 0;
  int64_t cycle_ = 0;
  int64_t last_issue_ = -1000;
  std::array<Channel, kChannels> channels_{};
  std::array<Taps, kProfiles> profiles_{};
  int spare_profile_ = 0;
  std::deque<Expect> expects_;
  Coverage coverage_;
  int passed_ = 0;
  int failed_ = 0;
  int reports_ = 0;
};

uint64_t plusarg(VerilatedContext* context, const char* name, uint64_t fallback) {
  const std::string match = context->commandArgsPlusMatch(name);
  const std::string prefix = std::string("+") + name;
  if (match.size() <= prefix.size()) return fallback;
  return std::strtoull(match.c_str() + prefix.size(), nullptr, 0);
}

}  // namespace

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  const uint64_t seed = plusarg(context.get(), "seed=", 1);
  const int jobs = int(plusarg(context.get(), "jobs=", 20000));
  std::printf("seed %llu\n", static_cast<unsigned long long>(seed));
  Bench bench(context.get(), seed, jobs);
  return bench.run();
}
