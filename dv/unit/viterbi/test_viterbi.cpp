#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <algorithm>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vtb_viterbi.h"
#include "verilated.h"
#include "viterbi_model.h"

#ifndef COHERENT_BUILD
#define COHERENT_BUILD 1
#endif

namespace {

constexpr bool kCoherent = COHERENT_BUILD != 0;
// the noncoherent references start at zero and can take some tens of symbols to settle on
// the sent path, so those decisions are not compared with the sent symbols
constexpr int64_t kAcquisitionSymbols = kCoherent ? 0 : 64;

using vit::Complex;
using vit::Profile;

constexpr int kMfMax = 131071;
constexpr int kMfMin = -131072;
constexpr int kChannelSpacing = 32;
constexpr int kDrainCycles = 48;

enum class Stimulus { kUniform, kExtreme, kSignal, kSmall };

struct ExpectedDet {
  int channel;
  int64_t index;
  bool check_branch;
  vit::DepthOne branch;
  uint64_t issue_cycle;
};

struct ExpectedDecision {
  int channel;
  int64_t symbol;
  int value;
  int bits_per_symbol;
};

struct ChannelState {
  bool active = false;
  vit::ChannelConfig cfg;
  vit::Channel model;
  int64_t next_index = 0;
  int64_t last_issue = -1000;
  int64_t resume_cycle = 0;
  bool restarting = false;
  Stimulus stimulus = Stimulus::kUniform;
  int path_state = 0;
  int amplitude = 0;
  int noise = 0;
  bool check_symbols = false;
  std::deque<int> sent_symbols;
};

template <std::size_t N>
void set_field(VlWide<N>& word, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; b++) {
    int pos = lsb + b;
    uint32_t mask = 1u << (pos % 32);
    if ((value >> b) & 1) {
      word[pos / 32] |= mask;
    } else {
      word[pos / 32] &= ~mask;
    }
  }
}

class Bench {
 public:
  Bench(int argc, char** argv, uint32_t seed) : rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    context_->fatalOnError(false);
    top_ = std::make_unique<Vtb_viterbi>(context_.get());
    clear_inputs();
    top_->rst_n = 0;
    top_->clk = 0;
    top_->eval();
    for (int c = 0; c < 4; c++) tick();
    top_->rst_n = 1;
    for (int c = 0; c < 4; c++) tick();
  }

  ~Bench() { top_->final(); }

  void check(bool condition, const char* what, int channel, int64_t index) {
    if (condition) {
      passed_++;
      return;
    }
    failed_++;
    if (failed_ <= 20) {
      std::printf("mismatch: %s, channel %d, job %lld, cycle %llu\n", what, channel,
                  static_cast<long long>(index), static_cast<unsigned long long>(cycle_));
    }
  }

  void clear_inputs() {
    top_->cfg_write = 0;
    top_->profile_write = 0;
    top_->mf_valid = 0;
  }

  void tick() {
    top_->clk = 1;
    top_->eval();
    cycle_++;
    observe();
    top_->clk = 0;
    top_->eval();
    clear_inputs();
  }

  void observe() {
    if (top_->det_valid) {
      if (det_queue_.empty()) {
        check(false, "unexpected depth-one strobe", top_->det_channel, top_->det_index);
      } else {
        ExpectedDet expected = det_queue_.front();
        det_queue_.pop_front();
        int64_t latency = static_cast<int64_t>(cycle_ - expected.issue_cycle);
        if (latency_ < 0) latency_ = latency;
        check(latency == latency_, "depth-one latency", expected.channel, expected.index);
        bool same_job = top_->det_channel == expected.channel &&
                        static_cast<int64_t>(top_->det_index) == expected.index;
        check(same_job, "depth-one job", expected.channel, expected.index);
        if (expected.check_branch) {
          bool same = top_->det_symbol == expected.branch.symbol &&
                      top_->det_end_state == expected.branch.end_state &&
                      top_->det_predecessor == expected.branch.predecessor;
          for (int p = 0; p < vit::kPulses; p++) {
            same = same && ((top_->det_angle >> (4 * p)) & 15) == expected.branch.angle[p];
          }
          check(same, "depth-one branch", expected.channel, expected.index);
          bool same_ref =
              static_cast<int16_t>(top_->det_start_ref_i) == expected.branch.start_ref.i &&
              static_cast<int16_t>(top_->det_start_ref_q) == expected.branch.start_ref.q;
          check(same_ref, "depth-one start reference", expected.channel, expected.index);
          if (expected.branch.start_ref.i != 0 || expected.branch.start_ref.q != 0) {
            nonzero_refs_++;
          }
        }
      }
    }
    if (top_->egress_valid) {
      if (egress_queue_.empty()) {
        check(false, "unexpected decision", top_->egress_channel, top_->egress_symbol_number);
      } else {
        ExpectedDecision expected = egress_queue_.front();
        egress_queue_.pop_front();
        bool same = top_->egress_channel == expected.channel &&
                    static_cast<int64_t>(top_->egress_symbol_number) == expected.symbol &&
                    top_->egress_value == expected.value &&
                    top_->egress_bits_per_symbol == expected.bits_per_symbol;
        check(same, "decision", expected.channel, expected.symbol);
      }
    }
  }

  int uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  bool chance(double p) { return std::bernoulli_distribution(p)(rng_); }

  Profile random_profile(int num_states, int bits_per_symbol, int tilt_step) {
    Profile p;
    p.num_states = num_states;
    p.bits_per_symbol = bits_per_symbol;
    p.tilt_step = tilt_step;
    const int m = p.branches();
    for (int e = 0; e < vit::kStates; e++) {
      for (int j = 0; j < vit::kBranches; j++) {
        p.table[e][j].start = uniform(0, 15);
        p.table[e][j].symbol = uniform(0, 3);
        for (int q = 0; q < vit::kPulses; q++) p.table[e][j].angle[q] = uniform(0, 15);
      }
    }
    auto fill = [&](auto start_of) {
      for (int e = 0; e < num_states; e++) {
        std::vector<int> order(m);
        for (int j = 0; j < m; j++) order[j] = j;
        std::shuffle(order.begin(), order.end(), rng_);
        for (int j = 0; j < m; j++) {
          p.table[e][j].start = start_of(e, order[j]);
          p.table[e][j].symbol = uniform(0, m - 1);
        }
      }
    };
    std::vector<int> starts(num_states);
    for (int s = 0; s < num_states; s++) starts[s] = s;
    for (int attempt = 0; attempt < 400; attempt++) {
      int shuffled_for = -1;
      fill([&](int e, int j) {
        if (e != shuffled_for) std::shuffle(starts.begin(), starts.end(), rng_);
        shuffled_for = e;
        return starts[j];
      });
      if (vit::reaches_all(p, 4)) return p;
    }
    // shift-register trellis with relabelled states
    int bits = 0;
    while ((1 << bits) < num_states) bits++;
    std::vector<int> label(num_states);
    for (int s = 0; s < num_states; s++) label[s] = s;
    std::shuffle(label.begin(), label.end(), rng_);
    std::vector<int> inverse(num_states);
    for (int s = 0; s < num_states; s++) inverse[label[s]] = s;
    fill([&](int e, int j) {
      int base = inverse[e];
      int start = (base >> bits_per_symbol) | (j << (bits - bits_per_symbol));
      return label[start];
    });
    if (!vit::reaches_all(p, 4)) {
      std::printf("table generation failed for %d states\n", num_states);
      std::exit(2);
    }
    return p;
  }

  Profile gmsk_profile() {
    Profile p;
    p.num_states = 4;
    p.bits_per_symbol = 1;
    p.tilt_step = 4;
    for (int e = 0; e < 4; e++) {
      for (int j = 0; j < 2; j++) {
        vit::Branch& b = p.table[e][j];
        b.start = (e + 4 - j) % 4;
        b.symbol = j;
        b.angle[0] = (4 * b.start + 2 * j) % 16;
        b.angle[1] = (4 * b.start + 4 * j + 1) % 16;
        b.angle[2] = uniform(0, 15);
        b.angle[3] = uniform(0, 15);
      }
    }
    return p;
  }

  void write_profile(int index, const Profile& p) {
    profiles_[index] = p;
    reach_steps_[index] = 4;
    while (reach_steps_[index] > 1 && vit::reaches_all(p, reach_steps_[index] - 1)) {
      reach_steps_[index]--;
    }
    top_->profile_write = 1;
    top_->profile_index = index;
    top_->profile_word = 0;
    top_->profile_data = p.bits_per_symbol | (p.num_states << 2) | (p.tilt_step << 8);
    tick();
    for (int e = 0; e < vit::kStates; e++) {
      for (int j = 0; j < vit::kBranches; j++) {
        const vit::Branch& b = p.table[e][j];
        uint32_t word = b.start | (b.symbol << 4);
        for (int q = 0; q < vit::kPulses; q++) word |= b.angle[q] << (8 + 4 * q);
        top_->profile_write = 1;
        top_->profile_index = index;
        top_->profile_word = 64 + 4 * e + j;
        top_->profile_data = word;
        tick();
      }
    }
  }

  void start_context(int channel, int profile, Stimulus stimulus) {
    ChannelState& ch = channels_[channel];
    ch.active = true;
    ch.restarting = false;
    ch.cfg.coherent = kCoherent;
    ch.cfg.profile = profile;
    ch.cfg.detect_mask = chance(0.05) ? 0 : uniform(1, 15);
    ch.cfg.bm_shift = uniform(0, 15);
    ch.next_index = 0;
    ch.stimulus = stimulus;
    ch.path_state = 0;
    ch.amplitude = uniform(1000, kMfMax);
    ch.noise = uniform(0, 2000);
    ch.check_symbols = false;
    ch.sent_symbols.clear();
    if (stimulus == Stimulus::kSignal && chance(0.5)) ch.cfg.bm_shift = uniform(3, 8);
    // comparisons stay exact only while 2 * (K + 1) * max|bm| < 2^15, so four-symbol
    // tables get branch metrics of at most 2897
    if (reach_steps_[profile] == 4) ch.cfg.bm_shift = std::max(ch.cfg.bm_shift, 8);
    top_->cfg_write = 1;
    top_->cfg_channel = channel;
    top_->cfg_profile = ch.cfg.profile;
    top_->cfg_detect_mask = ch.cfg.detect_mask;
    top_->cfg_bm_shift = ch.cfg.bm_shift;
    tick();
  }

  int random_value(Stimulus stimulus) {
    switch (stimulus) {
      case Stimulus::kExtreme: {
        static const int values[] = {kMfMin, kMfMin + 1, kMfMax, kMfMax - 1, 0, 1, -1};
        return values[uniform(0, 6)];
      }
      case Stimulus::kSmall:
        return uniform(-64, 64);
      default:
        return uniform(kMfMin, kMfMax);
    }
  }

  static int clamp_mf(double x) {
    long v = std::lround(x);
    if (v > kMfMax) v = kMfMax;
    if (v < kMfMin) v = kMfMin;
    return static_cast<int>(v);
  }

  std::array<Complex, vit::kPulses> make_ontime(ChannelState& ch, int64_t n) {
    std::array<Complex, vit::kPulses> ontime{};
    if (ch.stimulus != Stimulus::kSignal || n < vit::kFirstMfJob) {
      Stimulus s = ch.stimulus == Stimulus::kSignal ? Stimulus::kUniform : ch.stimulus;
      for (auto& v : ontime) {
        v.i = random_value(s);
        v.q = random_value(s);
      }
      return ontime;
    }
    const Profile& p = profiles_[ch.cfg.profile];
    std::vector<std::pair<int, int>> choices;
    for (int e = 0; e < p.num_states; e++)
      for (int j = 0; j < p.branches(); j++)
        if (p.table[e][j].start == ch.path_state) choices.push_back({e, j});
    auto [e, j] = choices[uniform(0, static_cast<int>(choices.size()) - 1)];
    const vit::Branch& b = p.table[e][j];
    int t = vit::tilt(n - vit::kFirstMfJob, p.tilt_step);
    for (int q = 0; q < vit::kPulses; q++) {
      double phase = M_PI / 8.0 * ((b.angle[q] + t) % 16);
      double amplitude = (q == 0) ? ch.amplitude : ch.amplitude / (q + 1.5);
      ontime[q].i = clamp_mf(amplitude * std::cos(phase) + uniform(-ch.noise, ch.noise));
      ontime[q].q = clamp_mf(amplitude * std::sin(phase) + uniform(-ch.noise, ch.noise));
    }
    ch.path_state = e;
    ch.sent_symbols.push_back(b.symbol);
    return ontime;
  }

  void issue(int channel) {
    ChannelState& ch = channels_[channel];
    const int64_t n = ch.next_index++;
    std::array<Complex, vit::kPulses> ontime = make_ontime(ch, n);
    const Profile& p = profiles_[ch.cfg.profile];
    vit::JobResult result;
    bool ok = ch.model.run_job(p, ch.cfg, n, ontime, result);
    check(ok, "model comparison definitions", channel, n);
    phase_spread_ = std::max(phase_spread_, ch.model.last_spread);

    top_->mf_valid = 1;
    top_->mf_channel = channel;
    top_->mf_index = static_cast<uint32_t>(n);
    top_->mf_filler = static_cast<uint32_t>(rng_());
    for (int q = 0; q < vit::kPulses; q++) {
      set_field(top_->mf_ontime_i, 18 * q, 18, static_cast<uint64_t>(ontime[q].i));
      set_field(top_->mf_ontime_q, 18 * q, 18, static_cast<uint64_t>(ontime[q].q));
    }
    det_queue_.push_back({channel, n, n >= vit::kFirstMfJob + 1, result.depth_one, cycle_});
    if (result.has_decision) {
      egress_queue_.push_back(
          {channel, n - vit::kFirstDecisionJob, result.decision, p.bits_per_symbol});
      if (ch.check_symbols) {
        int sent = ch.sent_symbols.front();
        ch.sent_symbols.pop_front();
        if (n - vit::kFirstDecisionJob >= kAcquisitionSymbols) {
          check(sent == result.decision, "model decision against sent symbol", channel, n);
        }
      }
    }
    ch.last_issue = static_cast<int64_t>(cycle_);
    jobs_++;
  }

  // one job at most every four cycles, a channel at most every eight slots
  void run(int64_t cycles, double restart_rate, double idle_rate) {
    int64_t end = static_cast<int64_t>(cycle_) + cycles;
    int64_t next_free = static_cast<int64_t>(cycle_);
    while (static_cast<int64_t>(cycle_) < end) {
      int64_t now = static_cast<int64_t>(cycle_);
      for (int c = 0; c < vit::kChannels; c++) {
        ChannelState& ch = channels_[c];
        if (ch.restarting && now >= ch.resume_cycle && now >= next_free) {
          start_context(c, uniform(0, vit::kProfiles - 1), static_cast<Stimulus>(uniform(0, 3)));
          restarts_++;
          now = static_cast<int64_t>(cycle_);
        }
      }
      if (restart_rate > 0 && chance(restart_rate)) {
        int c = uniform(0, vit::kChannels - 1);
        if (channels_[c].active && !channels_[c].restarting && !channels_[c].check_symbols) {
          channels_[c].restarting = true;
          channels_[c].resume_cycle = now + 48 + uniform(0, 40);
        }
      }
      if (now >= next_free && !chance(idle_rate)) {
        std::vector<int> ready;
        for (int c = 0; c < vit::kChannels; c++) {
          const ChannelState& ch = channels_[c];
          if (ch.active && !ch.restarting && now - ch.last_issue >= kChannelSpacing) {
            ready.push_back(c);
          }
        }
        if (!ready.empty()) {
          int pick = ready[uniform(0, static_cast<int>(ready.size()) - 1)];
          issue(pick);
          next_free = now + (chance(0.8) ? 4 : uniform(5, 9));
        }
      }
      tick();
    }
  }

  void drain() {
    for (int c = 0; c < kDrainCycles; c++) tick();
    for (auto& ch : channels_) ch.active = false;
  }

  void random_phase(int phase_cycles) {
    static const int kStateChoices[] = {4, 8, 16};
    for (int p = 0; p < vit::kProfiles; p++) {
      int states = kStateChoices[uniform(0, 2)];
      int bits = uniform(1, 2);
      write_profile(p, random_profile(states, bits, uniform(0, 15)));
    }
    for (int c = 0; c < vit::kChannels; c++) {
      start_context(c, uniform(0, vit::kProfiles - 1), static_cast<Stimulus>(uniform(0, 3)));
    }
    run(phase_cycles, 0.01, 0.1);
    drain();
  }

  void gmsk_phase(int symbols) {
    write_profile(0, gmsk_profile());
    for (int p = 1; p < vit::kProfiles; p++) write_profile(p, random_profile(4, 1, 4));
    for (int c = 0; c < 8; c++) {
      start_context(c, 0, Stimulus::kSignal);
      ChannelState& ch = channels_[c];
      ch.amplitude = kMfMax;
      ch.noise = 0;
      ch.check_symbols = true;
      ch.cfg.detect_mask = 1;
      ch.cfg.bm_shift = 5;
      top_->cfg_write = 1;
      top_->cfg_channel = c;
      top_->cfg_profile = 0;
      top_->cfg_detect_mask = 1;
      top_->cfg_bm_shift = 5;
      tick();
    }
    phase_spread_ = 0;
    run(static_cast<int64_t>(symbols) * kChannelSpacing, 0.0, 0.0);
    std::printf("four-state tilt-4 run: %d symbols on 8 channels, largest spread %lld\n", symbols,
                static_cast<long long>(phase_spread_));
    drain();
  }

  int finish() {
    check(det_queue_.empty(), "depth-one strobes outstanding", -1, -1);
    check(egress_queue_.empty(), "decisions outstanding", -1, -1);
    check(!context_->gotError(), "assertions", -1, -1);
    int64_t spread = 0;
    int64_t gap = 0;
    for (auto& ch : channels_) {
      spread = std::max(spread, ch.model.max_spread);
      gap = std::max(gap, ch.model.max_candidate_gap);
    }
    check(spread <= 32760, "path metric spread", -1, -1);
    // the noncoherent build must exercise its references, and the coherent one keeps them zero
    check(kCoherent ? nonzero_refs_ == 0 : nonzero_refs_ > jobs_ / 2, "start references exercised",
          -1, -1);
    std::printf("%s build, %lld depth-one strobes with a nonzero start reference\n",
                kCoherent ? "coherent" : "noncoherent", static_cast<long long>(nonzero_refs_));
    std::printf("jobs %lld, restarts %d, latency mf_bmu_valid to vit_det_valid %lld cycles\n",
                static_cast<long long>(jobs_), restarts_, static_cast<long long>(latency_));
    std::printf("largest path metric spread %lld, largest candidate gap %lld\n",
                static_cast<long long>(spread), static_cast<long long>(gap));
    std::printf("%d passed, %d failed\n", passed_, failed_);
    return failed_ == 0 ? 0 : 1;
  }

  std::array<ChannelState, vit::kChannels> channels_;

 private:
  std::mt19937 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_viterbi> top_;
  std::array<Profile, vit::kProfiles> profiles_;
  std::array<int, vit::kProfiles> reach_steps_{};
  std::deque<ExpectedDet> det_queue_;
  std::deque<ExpectedDecision> egress_queue_;
  uint64_t cycle_ = 0;
  int64_t latency_ = -1;
  int64_t phase_spread_ = 0;
  int64_t jobs_ = 0;
  int64_t nonzero_refs_ = 0;
  int restarts_ = 0;
  int passed_ = 0;
  int failed_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  uint32_t seed = 1;
  int phases = 4;
  int phase_cycles = 12000;
  int gmsk_symbols = 3000;
  for (int a = 1; a < argc; a++) {
    if (std::strncmp(argv[a], "+seed=", 6) == 0) seed = std::atoi(argv[a] + 6);
    if (std::strncmp(argv[a], "+phases=", 8) == 0) phases = std::atoi(argv[a] + 8);
    if (std::strncmp(argv[a], "+phase_cycles=", 14) == 0) phase_cycles = std::atoi(argv[a] + 14);
    if (std::strncmp(argv[a], "+gmsk_symbols=", 14) == 0) gmsk_symbols = std::atoi(argv[a] + 14);
  }
  Bench bench(argc, argv, seed);
  for (int p = 0; p < phases; p++) bench.random_phase(phase_cycles);
  if (gmsk_symbols > 0) bench.gmsk_phase(gmsk_symbols);
  return bench.finish();
}
