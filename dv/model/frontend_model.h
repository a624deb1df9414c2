// Channel front-end reference model

#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>

#include "frontend_fir_coef.h"

namespace qf {

// Floor division by a power of two, independent of how the compiler shifts negatives
inline int64_t floor_shift(int64_t value, int bits) {
  const int64_t divisor = int64_t{1} << bits;
  return value >= 0 ? value / divisor : -((-value + divisor - 1) / divisor);
}

inline int64_t round_shift(int64_t value, int bits) {
  return floor_shift(value + (int64_t{1} << (bits - 1)), bits);
}

struct FrontendSample {
  int16_t i = 0;
  int16_t q = 0;
  bool saturated = false;
};

// Accepted ADC samples in, one I/Q output for every fourth sample
class FrontendModel {
 public:
  static constexpr int kDcFrac = 18;
  static constexpr int kOutLsb = 15;
  static constexpr int64_t kSqrtHalf = 11585;
  static constexpr int kSqrtHalfFrac = 14;
  static constexpr int kWordShift = 16;
  static constexpr int kOutShift = 9;

  FrontendModel() { reset(); }

  void reset() {
    estimate_ = 0;
    count_ = 0;
    history_.fill(0);
    history_q_.fill(0);
  }

  // Push one accepted 12-bit sample; returns true and fills out when an output is due
  bool push(int adc, unsigned dc_shift, unsigned gain, FrontendSample* out) {
    const int64_t sample = sign_extend12(adc);

    // Remove the DC estimate
    const int64_t error = (sample << kDcFrac) - estimate_;
    const int64_t corrected = floor_shift(error, kOutLsb);
    estimate_ += floor_shift(error, static_cast<int>(dc_shift));

    // Mix by exp(-j*pi*k/4)
    const int64_t scaled = round_shift(corrected * kSqrtHalf, kSqrtHalfFrac);
    int64_t re = 0;
    int64_t im = 0;
    switch (count_ % 8) {
      case 0: re = corrected; im = 0; break;
      case 1: re = scaled; im = -scaled; break;
      case 2: re = 0; im = -corrected; break;
      case 3: re = -scaled; im = -scaled; break;
      case 4: re = -corrected; im = 0; break;
      case 5: re = -scaled; im = scaled; break;
      case 6: re = 0; im = corrected; break;
      default: re = scaled; im = scaled; break;
    }
    for (int m = kFirTaps - 1; m > 0; --m) {
      history_[m] = history_[m - 1];
      history_q_[m] = history_q_[m - 1];
    }
    history_[0] = re;
    history_q_[0] = im;
    const bool due = (count_ % 4) == 3;
    ++count_;
    if (!due) return false;

    // Filter, round, apply the gain and saturate
    int64_t acc_i = 0;
    int64_t acc_q = 0;
    for (int m = 0; m < kFirTaps; ++m) {
      const int64_t coef = kFirHalf[m < kFirTaps / 2 ? m : kFirTaps - 1 - m];
      acc_i += coef * history_[m];
      acc_q += coef * history_q_[m];
    }
    out->saturated = false;
    out->i = finish(acc_i, gain, &out->saturated);
    out->q = finish(acc_q, gain, &out->saturated);
    return true;
  }

 private:
  static int64_t sign_extend12(int adc) {
    const int64_t value = adc & 0xfff;
    return value >= 0x800 ? value - 0x1000 : value;
  }

  static int16_t finish(int64_t acc, unsigned gain, bool* saturated) {
    const int64_t word = round_shift(acc, kWordShift);
    const int64_t gained = round_shift(word * static_cast<int64_t>(gain), kOutShift);
    const int64_t limited = std::clamp<int64_t>(gained, -32768, 32767);
    if (limited != gained) *saturated = true;
    return static_cast<int16_t>(limited);
  }

  int64_t estimate_ = 0;
  uint64_t count_ = 0;
  std::array<int64_t, kFirTaps> history_{};
  std::array<int64_t, kFirTaps> history_q_{};
};

struct AdcWindowResult {
  uint16_t stuck_mask = 0;
  bool frozen = false;
  uint16_t clip_count = 0;
  bool clip_fault = false;
};

// Window statistics over 4,096 accepted samples
class AdcMonitorModel {
 public:
  static constexpr int kWindow = 4096;

  AdcMonitorModel() { reset(); }

  void reset() {
    count_ = 0;
    start();
  }

  // Push one accepted sample; returns true and fills out at the end of a window
  bool push(int adc, unsigned clip_limit, AdcWindowResult* out) {
    const int code = adc & 0xfff;
    const int value = code >= 0x800 ? code - 0x1000 : code;
    low_ = std::min(low_, value);
    high_ = std::max(high_, value);
    ones_ |= code;
    zeros_ |= ~code & 0xfff;
    if (value == -2048 || value == 2047) ++clip_;
    if (++count_ < kWindow) return false;

    // Judge the finished window
    const int span = high_ - low_;
    const int changed = ones_ & zeros_;
    out->stuck_mask = 0;
    for (int b = 0; b < 11; ++b) {
      if (!(changed >> b & 1) && span >= (1 << (b + 1))) out->stuck_mask |= 1u << b;
    }
    if (!(changed >> 11 & 1) && span >= 1024) out->stuck_mask |= 1u << 11;
    out->frozen = changed == 0;
    out->clip_count = static_cast<uint16_t>(clip_);
    out->clip_fault = clip_ > static_cast<int>(clip_limit);
    count_ = 0;
    start();
    return true;
  }

 private:
  void start() {
    low_ = 2047;
    high_ = -2048;
    ones_ = 0;
    zeros_ = 0;
    clip_ = 0;
  }

  int count_ = 0;
  int low_ = 0;
  int high_ = 0;
  int ones_ = 0;
  int zeros_ = 0;
  int clip_ = 0;
};

}  // namespace qf
