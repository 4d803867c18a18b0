#include "viterbi_model.h"

#include <algorithm>

namespace vit {

namespace {

constexpr int64_t kCos[8] = {16384, 15137, 11585, 6270, 0, -6270, -11585, -15137};
constexpr int64_t kSin[8] = {0, 6270, 11585, 15137, 16384, 15137, 11585, 6270};

int64_t floor_shift(int64_t x, int s) {
  int64_t d = int64_t{1} << s;
  int64_t q = x / d;
  if ((x % d) != 0 && x < 0) q -= 1;
  return q;
}

int64_t wrap16(int64_t x) {
  int64_t v = x & 0xffff;
  return v >= 0x8000 ? v - 0x10000 : v;
}

bool beats(uint16_t a, uint16_t b) { return wrap16(int64_t{a} - int64_t{b}) > 0; }

}  // namespace

int64_t round_shift(int64_t x, int s) {
  if (s == 0) return x;
  return floor_shift(x + (int64_t{1} << (s - 1)), s);
}

int tilt(int64_t symbol, int tilt_step) {
  int64_t m = ((symbol % 16) + 16) % 16;
  return static_cast<int>((((-m * tilt_step) % 16) + 16) % 16);
}

int64_t projection(const Complex& v, int angle) {
  if (angle >= 8) return -projection(v, angle - 8);
  return round_shift(v.i * kCos[angle] + v.q * kSin[angle], 14);
}

int branch_metric(const Profile& profile, const ChannelConfig& cfg,
                  const std::array<Complex, kPulses>& ontime, int64_t symbol,
                  int end_state, int j) {
  const Branch& b = profile.table[end_state][j];
  int t = tilt(symbol, profile.tilt_step);
  int64_t lambda = 0;
  for (int p = 0; p < kPulses; p++) {
    if ((cfg.detect_mask >> p) & 1) lambda += projection(ontime[p], (b.angle[p] + t) % 16);
  }
  int64_t bm = round_shift(lambda, cfg.bm_shift);
  return static_cast<int>(std::clamp<int64_t>(bm, -kBmLimit, kBmLimit));
}

int64_t saturate(int64_t x, int bits) {
  const int64_t high = (int64_t{1} << (bits - 1)) - 1;
  return std::clamp<int64_t>(x, -high - 1, high);
}

Complex correlation(const Profile& profile, const ChannelConfig& cfg,
                    const std::array<Complex, kPulses>& ontime, int64_t symbol, int end_state,
                    int j) {
  const Branch& b = profile.table[end_state][j];
  int t = tilt(symbol, profile.tilt_step);
  Complex y;
  for (int p = 0; p < kPulses; p++) {
    if ((cfg.detect_mask >> p) & 1) {
      int a = (b.angle[p] + t) % 16;
      y.i += projection(ontime[p], a);
      y.q += projection(ontime[p], (a + 4) % 16);
    }
  }
  return {saturate(round_shift(y.i, 4), kRefBits), saturate(round_shift(y.q, 4), kRefBits)};
}

int noncoherent_metric(const ChannelConfig& cfg, const Complex& ref, const Complex& r) {
  int64_t lambda = ref.i * r.i + ref.q * r.q;
  int64_t bm = round_shift(lambda, 15 + cfg.bm_shift);
  return static_cast<int>(std::clamp<int64_t>(bm, -kBmLimit, kBmLimit));
}

Complex updated_ref(const Complex& ref, const Complex& r) {
  return {saturate(ref.i + round_shift(r.i - ref.i, 3), kRefBits),
          saturate(ref.q + round_shift(r.q - ref.q, 3), kRefBits)};
}

bool reaches_all(const Profile& profile, int steps) {
  int s = profile.num_states;
  int m = profile.branches();
  std::vector<std::vector<bool>> reach(s, std::vector<bool>(s, false));
  for (int a = 0; a < s; a++) reach[a][a] = true;
  for (int step = 0; step < steps; step++) {
    std::vector<std::vector<bool>> next(s, std::vector<bool>(s, false));
    for (int a = 0; a < s; a++)
      for (int e = 0; e < s; e++)
        for (int j = 0; j < m; j++)
          if (reach[a][profile.table[e][j].start]) next[a][e] = true;
    reach = next;
  }
  for (int a = 0; a < s; a++)
    for (int e = 0; e < s; e++)
      if (!reach[a][e]) return false;
  return true;
}

bool Channel::run_job(const Profile& profile, const ChannelConfig& cfg, int64_t n,
                      const std::array<Complex, kPulses>& ontime, JobResult& result) {
  result = JobResult{};
  if (n < kFirstMfJob) return true;
  if (n == kFirstMfJob) context_ = Context{};
  const int64_t i = n - kFirstMfJob;
  const int s = profile.num_states;
  const int m = profile.branches();
  bool ok = true;

  Context next{};
  last_candidate_gap = 0;
  for (int e = 0; e < s; e++) {
    std::array<uint16_t, kBranches> cand{};
    std::array<int64_t, kBranches> exact{};
    std::array<Complex, kBranches> r{};
    for (int j = 0; j < m; j++) {
      const Branch& b = profile.table[e][j];
      int bm = 0;
      if (cfg.coherent) {
        bm = branch_metric(profile, cfg, ontime, i, e, j);
      } else {
        r[j] = correlation(profile, cfg, ontime, i, e, j);
        bm = noncoherent_metric(cfg, context_.ref[b.start], r[j]);
      }
      cand[j] = static_cast<uint16_t>(context_.metric[b.start] + bm);
      exact[j] = context_.exact_metric[b.start] + bm;
    }
    int w = -1;
    for (int j = 0; j < m && w < 0; j++) {
      bool beaten = false;
      for (int k = 0; k < m; k++)
        if (k != j && beats(cand[k], cand[j])) beaten = true;
      if (!beaten) w = j;
    }
    if (w < 0) {
      ok = false;
      w = 0;
    }
    for (int j = 0; j < m; j++)
      for (int k = 0; k < m; k++)
        last_candidate_gap = std::max(last_candidate_gap, exact[j] - exact[k]);
    max_candidate_gap = std::max(max_candidate_gap, last_candidate_gap);
    const Branch& b = profile.table[e][w];
    next.metric[e] = cand[w];
    next.survivor[e] = (context_.survivor[b.start] << 2) | static_cast<uint64_t>(b.symbol);
    next.predecessor[e] = w;
    next.exact_metric[e] = exact[w];
    if (!cfg.coherent) {
      next.ref[e] = updated_ref(context_.ref[b.start], r[w]);
      next.start_ref[e] = context_.ref[b.start];
    }
  }

  int best = -1;
  for (int e = 0; e < s && best < 0; e++) {
    bool beaten = false;
    for (int k = 0; k < s; k++)
      if (k != e && beats(next.metric[k], next.metric[e])) beaten = true;
    if (!beaten) best = e;
  }
  if (best < 0) {
    ok = false;
    best = 0;
  }

  int64_t high = next.exact_metric[0];
  int64_t low = next.exact_metric[0];
  for (int e = 0; e < s; e++) {
    high = std::max(high, next.exact_metric[e]);
    low = std::min(low, next.exact_metric[e]);
    if (static_cast<uint16_t>(next.exact_metric[e]) != next.metric[e]) ok = false;
  }
  last_spread = high - low;
  max_spread = std::max(max_spread, last_spread);

  result.best_state = best;
  if (n >= kFirstDecisionJob) {
    result.has_decision = true;
    result.decision = static_cast<int>(next.survivor[best] >> 62);
  }
  int d = profile.table[best][next.predecessor[best]].start;
  int jd = context_.predecessor[d];
  int t = tilt(i - 1, profile.tilt_step);
  for (int p = 0; p < kPulses; p++)
    result.depth_one.angle[p] = (profile.table[d][jd].angle[p] + t) % 16;
  result.depth_one.symbol = static_cast<int>((next.survivor[best] >> 2) & 3);
  result.depth_one.end_state = d;
  result.depth_one.predecessor = jd;
  result.depth_one.start_ref = context_.start_ref[d];

  context_ = next;
  return ok;
}

}  // namespace vit
