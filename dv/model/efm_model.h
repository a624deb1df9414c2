// Conventional second-order error-feedback modulator

#pragma once

#include <cstdint>

namespace qf::dsm {

constexpr int kSplitBits = 12;
constexpr int32_t kResidualMask = (1 << kSplitBits) - 1;
constexpr int kOutputMin = -8;
constexpr int kOutputMax = 7;
constexpr int kUnitOffset = 8;
constexpr int kUnits = 15;

// Largest sine peak that keeps the output in range, from the output-range and input-scaling
// relations of Complexity and Power Reduction in Digital Delta-Sigma Modulators, Sections 3.4 and 3.5
constexpr int32_t kMaxInput = 6 * (1 << kSplitBits) - 1;

// Loop filter H(z) = 2z^-1 - z^-2 on the l-bit residual, output floor(v / 2^l)
class Efm {
 public:
  void reset() {
    e1_ = 0;
    e2_ = 0;
  }

  int step(int32_t x) {
    const int32_t v = x + 2 * e1_ - e2_;
    const int32_t y = floor_shift(v);
    e2_ = e1_;
    e1_ = v & kResidualMask;
    return y;
  }

  int32_t residual(int delay) const { return delay == 1 ? e1_ : e2_; }

 private:
  static int32_t floor_shift(int32_t v) { return v >= 0 ? v >> kSplitBits : -((-v + kResidualMask) >> kSplitBits); }

  int32_t e1_ = 0;
  int32_t e2_ = 0;
};

}  // namespace qf::dsm
