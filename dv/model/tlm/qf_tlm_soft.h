// Soft bits of a telegram stream

#pragma once

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <random>
#include <vector>

#include "tlm/qf_tlm_telegram.h"

namespace qf::tlm {

// Levels are kept within +-32,767, the symmetric range of the symbol timing's soft bit
constexpr int kSoftLimit = 32767;

// Noise deviation of a soft bit of the given amplitude at an Eb/N0 in dB
inline double noise_sigma(double amplitude, double ebn0_db) {
  return amplitude / std::sqrt(2.0 * std::pow(10.0, ebn0_db / 10.0));
}

// Coherent levels of the differential code: the carrier sign turns at every 1, the reference adds its
// 180 degree ambiguity, and Gaussian noise is added before the level is limited
class SoftSource {
 public:
  explicit SoftSource(uint64_t seed = 1) : rng_(seed) {}

  void set_amplitude(double amplitude) { amplitude_ = amplitude; }
  void set_sigma(double sigma) { sigma_ = sigma; }
  void set_ebn0(double ebn0_db) { sigma_ = noise_sigma(amplitude_, ebn0_db); }
  void set_polarity(int polarity) { polarity_ = polarity < 0 ? -1 : 1; }
  int polarity() const { return polarity_; }

  // Invert the reference from the next bit on, as a 180 degree slip does
  void slip() { polarity_ = -polarity_; }

  int16_t next(uint8_t bit) {
    if (bit & 1u) sign_ = -sign_;
    double level = polarity_ * sign_ * amplitude_;
    if (sigma_ > 0) level += sigma_ * normal_(rng_);
    return limit(std::lround(level));
  }

  std::vector<int16_t> levels(const Bits& bits) {
    std::vector<int16_t> out;
    out.reserve(bits.size());
    for (uint8_t bit : bits) out.push_back(next(bit));
    return out;
  }

  // Noise alone, with no carrier
  int16_t noise() { return limit(std::lround(sigma_ * normal_(rng_))); }

  std::mt19937_64& rng() { return rng_; }

  static int16_t limit(long value) {
    return static_cast<int16_t>(std::clamp<long>(value, -kSoftLimit, kSoftLimit));
  }

 private:
  std::mt19937_64 rng_;
  std::normal_distribution<double> normal_{0.0, 1.0};
  double amplitude_ = 8000.0;
  double sigma_ = 0.0;
  int polarity_ = 1;
  int sign_ = 1;
};

}  // namespace qf::tlm
