#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

namespace pg {

enum class FrequencyPulse { rec, rc, gaussian };

struct CpmSettings {
  int bits_per_symbol = 1;
  double h = 0.5;
  FrequencyPulse pulse = FrequencyPulse::gaussian;
  int length = 4;
  double bt = 0.25;

  // receiver view of the channel
  uint16_t sps = 0x4000;           // UQ4.12
  double rate_offset_ppm = 0.0;    // transmitted symbol rate above nominal
  double timing_offset = 0.0;      // symbols of delay
  double phase_offset = 0.0;       // radians
  double freq_offset = 0.0;        // cycles per nominal symbol
  bool noise = false;
  double es_n0_db = 100.0;
  double amplitude = 8192.0;
  uint64_t seed = 1;
};

struct IqSample {
  int16_t i;
  int16_t q;
};

class Xoshiro256 {
 public:
  explicit Xoshiro256(uint64_t seed);
  uint64_t next();
  double uniform();
  double gaussian();

 private:
  uint64_t state_[4];
  bool have_spare_ = false;
  double spare_ = 0.0;
};

class CpmModulator {
 public:
  explicit CpmModulator(const CpmSettings& settings);

  IqSample next();
  std::vector<IqSample> generate(std::size_t count);

  double samples_per_symbol() const { return samples_per_symbol_; }
  double noise_sigma() const { return noise_sigma_; }
  double phase_response(double t) const;
  int modulation_order() const { return order_; }

  // transmitted symbols u = 0..M-1, symbol 0 first
  const std::vector<int>& symbols() const { return symbols_; }
  uint64_t sample_count() const { return sample_index_; }

 private:
  double raw_gauss(double t) const;

  CpmSettings settings_;
  int order_;
  double samples_per_symbol_;
  double symbol_step_;
  double noise_sigma_;
  double gauss_k_ = 0.0;
  double gauss_base_ = 0.0;
  double gauss_area_ = 1.0;

  Xoshiro256 symbol_source_;
  Xoshiro256 noise_source_;
  std::vector<int> symbols_;
  int64_t settled_ = 0;        // symbols whose phase is fully accumulated
  double settled_phase_ = 0.0; // radians
  uint64_t sample_index_ = 0;
};

}  // namespace pg
