#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace vit {

constexpr int kPulses = 4;
constexpr int kStates = 16;
constexpr int kBranches = 4;
constexpr int kChannels = 16;
constexpr int kProfiles = 4;
constexpr int kFirstMfJob = 5;
constexpr int kFirstDecisionJob = 36;
constexpr int kBmLimit = 3276;
constexpr int kRefBits = 16;

struct Branch {
  int start = 0;
  int symbol = 0;
  std::array<int, kPulses> angle{};
};

struct Profile {
  int bits_per_symbol = 1;
  int num_states = 4;
  int tilt_step = 0;
  std::array<std::array<Branch, kBranches>, kStates> table{};
  int branches() const { return 1 << bits_per_symbol; }
};

struct ChannelConfig {
  bool coherent = true;
  int profile = 0;
  int detect_mask = 1;
  int bm_shift = 0;
};

struct Complex {
  int64_t i = 0;
  int64_t q = 0;
};

struct DepthOne {
  std::array<int, kPulses> angle{};
  int symbol = 0;
  int end_state = 0;
  int predecessor = 0;
  Complex start_ref;
};

struct JobResult {
  bool has_decision = false;
  int decision = 0;
  DepthOne depth_one;
  int best_state = 0;
};

struct Context {
  std::array<uint16_t, kStates> metric{};
  std::array<uint64_t, kStates> survivor{};
  std::array<int, kStates> predecessor{};
  std::array<int64_t, kStates> exact_metric{};
  std::array<Complex, kStates> ref{};
  std::array<Complex, kStates> start_ref{};
};

int64_t round_shift(int64_t x, int s);
int tilt(int64_t symbol, int tilt_step);
int64_t projection(const Complex& v, int angle);
int branch_metric(const Profile& profile, const ChannelConfig& cfg,
                  const std::array<Complex, kPulses>& ontime, int64_t symbol,
                  int end_state, int j);
// noncoherent branch correlation r(e, j), saturated to 16 bits
Complex correlation(const Profile& profile, const ChannelConfig& cfg,
                    const std::array<Complex, kPulses>& ontime, int64_t symbol, int end_state,
                    int j);
int noncoherent_metric(const ChannelConfig& cfg, const Complex& ref, const Complex& r);
Complex updated_ref(const Complex& ref, const Complex& r);

// true when every state reaches every state in exactly `steps` symbols
bool reaches_all(const Profile& profile, int steps);

class Channel {
 public:
  // runs job n; returns false if the definitions of the winner fail
  bool run_job(const Profile& profile, const ChannelConfig& cfg, int64_t n,
               const std::array<Complex, kPulses>& ontime, JobResult& result);
  int64_t max_spread = 0;
  int64_t max_candidate_gap = 0;
  int64_t last_spread = 0;
  int64_t last_candidate_gap = 0;

 private:
  Context context_;
};

}  // namespace vit
