#include "cpm_modulator.h"

#include <algorithm>
#include <cmath>

namespace pg {

namespace {

constexpr double kPi = 3.14159265358979323846;

uint64_t splitmix64(uint64_t& x) {
  uint64_t z = (x += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

double gauss_antiderivative(double u) {
  double tail = 0.5 * std::erfc(u / std::sqrt(2.0));
  return u * tail - std::exp(-0.5 * u * u) / std::sqrt(2.0 * kPi);
}

int16_t saturate(double v) {
  double r = std::floor(v + 0.5);
  r = std::min(32767.0, std::max(-32768.0, r));
  return static_cast<int16_t>(r);
}

}  // namespace

Xoshiro256::Xoshiro256(uint64_t seed) {
  uint64_t x = seed;
  for (auto& s : state_) s = splitmix64(x);
}

uint64_t Xoshiro256::next() {
  uint64_t result = rotl(state_[1] * 5, 7) * 9;
  uint64_t t = state_[1] << 17;
  state_[2] ^= state_[0];
  state_[3] ^= state_[1];
  state_[1] ^= state_[2];
  state_[0] ^= state_[3];
  state_[2] ^= t;
  state_[3] = rotl(state_[3], 45);
  return result;
}

double Xoshiro256::uniform() { return static_cast<double>(next() >> 11) * 0x1.0p-53; }

double Xoshiro256::gaussian() {
  if (have_spare_) {
    have_spare_ = false;
    return spare_;
  }
  double u1 = 1.0 - uniform();
  double u2 = uniform();
  double radius = std::sqrt(-2.0 * std::log(u1));
  spare_ = radius * std::sin(2.0 * kPi * u2);
  have_spare_ = true;
  return radius * std::cos(2.0 * kPi * u2);
}

CpmModulator::CpmModulator(const CpmSettings& settings)
    : settings_(settings),
      order_(1 << settings.bits_per_symbol),
      symbol_source_(settings.seed),
      noise_source_(settings.seed ^ 0x5A5A5A5A12345678ull) {
  samples_per_symbol_ = settings.sps / 4096.0;
  symbol_step_ = (1.0 + settings.rate_offset_ppm * 1e-6) / samples_per_symbol_;

  // complex noise per sample: Es = A^2 * sps, variance N0 split over I and Q
  double es_n0 = std::pow(10.0, settings.es_n0_db / 10.0);
  double variance = settings.amplitude * settings.amplitude * samples_per_symbol_ / es_n0;
  noise_sigma_ = settings.noise ? std::sqrt(variance / 2.0) : 0.0;

  if (settings.pulse == FrequencyPulse::gaussian) {
    gauss_k_ = 2.0 * kPi * settings.bt / std::sqrt(std::log(2.0));
    gauss_base_ = raw_gauss(0.0);
    gauss_area_ = raw_gauss(settings.length) - gauss_base_;
  }
}

double CpmModulator::raw_gauss(double t) const {
  double centre = settings_.length / 2.0;
  double a = gauss_k_ * (t - centre - 0.5);
  double b = gauss_k_ * (t - centre + 0.5);
  return (gauss_antiderivative(a) - gauss_antiderivative(b)) / (2.0 * gauss_k_);
}

double CpmModulator::phase_response(double t) const {
  double length = settings_.length;
  if (t <= 0.0) return 0.0;
  if (t >= length) return 0.5;
  switch (settings_.pulse) {
    case FrequencyPulse::rec:
      return t / (2.0 * length);
    case FrequencyPulse::rc:
      return t / (2.0 * length) - std::sin(2.0 * kPi * t / length) / (4.0 * kPi);
    case FrequencyPulse::gaussian:
      return 0.5 * (raw_gauss(t) - gauss_base_) / gauss_area_;
  }
  return 0.0;
}

IqSample CpmModulator::next() {
  // transmitter time in symbols
  double t = static_cast<double>(sample_index_) * symbol_step_ - settings_.timing_offset;
  int64_t newest = static_cast<int64_t>(std::floor(t));
  while (static_cast<int64_t>(symbols_.size()) <= newest) {
    symbols_.push_back(static_cast<int>(symbol_source_.next() >> (64 - settings_.bits_per_symbol)));
  }

  // fold symbols whose frequency pulse has ended into the phase state
  int length = settings_.length;
  while (settled_ < static_cast<int64_t>(symbols_.size()) && settled_ + length <= t) {
    int alpha = 2 * symbols_[settled_] - (order_ - 1);
    settled_phase_ = std::fmod(settled_phase_ + kPi * settings_.h * alpha, 2.0 * kPi);
    ++settled_;
  }

  double phase = settled_phase_;
  for (int64_t i = settled_; i <= newest && i < static_cast<int64_t>(symbols_.size()); ++i) {
    int alpha = 2 * symbols_[i] - (order_ - 1);
    phase += 2.0 * kPi * settings_.h * alpha * phase_response(t - static_cast<double>(i));
  }

  double receiver_time = static_cast<double>(sample_index_) / samples_per_symbol_;
  phase += settings_.phase_offset + 2.0 * kPi * std::fmod(settings_.freq_offset * receiver_time, 1.0);

  double vi = settings_.amplitude * std::cos(phase);
  double vq = settings_.amplitude * std::sin(phase);
  if (settings_.noise) {
    vi += noise_sigma_ * noise_source_.gaussian();
    vq += noise_sigma_ * noise_source_.gaussian();
  }
  ++sample_index_;
  return IqSample{saturate(vi), saturate(vq)};
}

std::vector<IqSample> CpmModulator::generate(size_t count) {
  std::vector<IqSample> out;
  out.reserve(count);
  for (size_t k = 0; k < count; ++k) out.push_back(next());
  return out;
}

}  // namespace pg
