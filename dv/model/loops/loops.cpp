// Double-precision model of the carrier and timing loops

#include "loops/loops.h"

#include "frontend_fir_coef.h"

#include <algorithm>
#include <cmath>
#include <numeric>
#include <utility>

namespace qf::loops {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kIqRate = 8.0e6;
constexpr int kSamplesPerBit = 16;

double wrap_half(double value, double period) {
  return value - period * std::round(value / period);
}

}  // namespace

ChannelLoops::ChannelLoops(const LoopConfig& config) : config_(config) {
  // Blackman-windowed sinc at the cutoff, unit gain at DC
  int n = config_.fir_taps;
  double cutoff = config_.fir_cutoff_hz / 32.0e6;
  for (int m = 0; m < n; ++m) {
    double x = m - (n - 1) / 2.0;
    double sinc = x == 0.0 ? 2.0 * cutoff : std::sin(2.0 * kPi * cutoff * x) / (kPi * x);
    double window = 0.42 - 0.5 * std::cos(2.0 * kPi * m / (n - 1)) + 0.08 * std::cos(4.0 * kPi * m / (n - 1));
    taps_.push_back(sinc * window);
  }
  if (config_.rtl_fir) {
    config_.fir_taps = kFirTaps;
    taps_.assign(kFirTaps, 0.0);
    for (int m = 0; m < kFirTaps / 2; ++m) taps_[m] = taps_[kFirTaps - 1 - m] = kFirHalf[m];
  }
  double sum = std::accumulate(taps_.begin(), taps_.end(), 0.0);
  for (double& tap : taps_) tap /= sum;
}

double ChannelLoops::frequency_hz() const { return freq2_ / 2.0 / (2.0 * kPi) * kIqRate; }

void ChannelLoops::adc(int code) {
  // Remove DC and mix by exp(-j pi k / 4)
  double x = code - dc_;
  dc_ += (code - dc_) * std::ldexp(1.0, -config_.dc_shift);
  std::complex<double> mixed = x * std::polar(1.0, -kPi * static_cast<double>(adc_count_ % 8) / 4.0);
  history_.push_front(mixed);
  if (static_cast<int>(history_.size()) > config_.fir_taps) history_.pop_back();

  // Filter and keep every fourth output
  if (adc_count_ % 4 == 3 && static_cast<int>(history_.size()) == config_.fir_taps) {
    std::complex<double> y = 0.0;
    for (int m = 0; m < config_.fir_taps; ++m) y += taps_[m] * history_[m];
    iq(y);
  }
  ++adc_count_;
}

void ChannelLoops::iq(std::complex<double> z) {
  carrier(z);
  if (++sample_in_bit_ == kSamplesPerBit) {
    sample_in_bit_ = 0;
    bit_end();
  }
  ++iq_count_;
}

void ChannelLoops::carrier(std::complex<double> z) {
  // Derotate by the halved reference, then update the loop on the doubled phase
  std::complex<double> derotated = z * std::polar(1.0, -theta2_ / 2.0);
  double error = std::arg(z * z * std::polar(1.0, -theta2_));
  int kp = cr_tracking_ ? config_.cr_kp_trk_shift : config_.cr_kp_acq_shift;
  int ki = cr_tracking_ ? config_.cr_ki_trk_shift : config_.cr_ki_acq_shift;
  freq2_ += std::ldexp(error, -ki);
  theta2_ += freq2_ + std::ldexp(error, -kp);
  cr_bit_sum_ += std::cos(error);
  ++cr_bit_count_;
  timing(derotated.real());
}

void ChannelLoops::timing(double real) {
  amplitude_ += (std::abs(real) - amplitude_) / 64.0;
  double previous = previous_real_;
  previous_real_ = real;
  if (!((previous < 0.0) != (real < 0.0)) || std::abs(real - previous) < config_.st_step_fraction * 2.0 * amplitude_)
    return;

  // Place the crossing between the two samples, as a phase within the bit
  double position = static_cast<double>(iq_count_) - 1.0 + previous / (previous - real);
  double phase = std::fmod(position, kSamplesPerBit);
  if (!st_acquired_) {
    // Collect crossings only once the carrier is locked, so the histogram sees the real boundaries
    if (config_.st_wait_for_carrier && !cr_locked_) return;
    first_crossings_.push_back(phase);
    if (static_cast<int>(first_crossings_.size()) < config_.st_hist_crossings) return;

    // Take the fullest histogram bin and average the crossings around it
    std::array<int, kSamplesPerBit> bins{};
    for (double p : first_crossings_) ++bins[static_cast<int>(p) % kSamplesPerBit];
    int best = static_cast<int>(std::max_element(bins.begin(), bins.end()) - bins.begin());
    double centre = best + 0.5;
    double sum = 0.0;
    int count = 0;
    for (double p : first_crossings_) {
      double offset = wrap_half(p - centre, kSamplesPerBit);
      if (std::abs(offset) <= 1.5) {
        sum += offset;
        ++count;
      }
    }
    st_phase_ = std::fmod(centre + sum / count + kSamplesPerBit, kSamplesPerBit);
    st_acquired_ = true;
    return;
  }

  // Steer the boundary with crossings inside the window
  double error = wrap_half(phase - st_phase_, kSamplesPerBit);
  if (std::abs(error) <= config_.st_quality_span_samples) {
    window_sum_ += std::abs(error);
    ++window_count_;
    int units = static_cast<int>(std::lround(std::abs(error) * 16.0));
    window_errors_.push_back(static_cast<uint8_t>(units));
    if (st_locked_ && units > config_.exit_far) ++rtl_far_;
  }
  if (std::abs(error) > config_.st_window_samples) return;
  int kp = st_tracking_ ? config_.st_kp_trk_shift : config_.st_kp_acq_shift;
  int ki = st_tracking_ ? config_.st_ki_trk_shift : config_.st_ki_acq_shift;
  st_freq_ += std::ldexp(error, -ki);
  st_phase_ = std::fmod(st_phase_ + std::ldexp(error, -kp) + kSamplesPerBit, kSamplesPerBit);
  st_error_sum_ += std::abs(error);
  ++st_error_count_;
}

void ChannelLoops::bit_end() {
  // Carrier lock detector on the mean cosine over a sliding window of bits
  cr_bit_means_.push_back(cr_bit_sum_ / std::max(cr_bit_count_, 1));
  cr_bit_sum_ = 0.0;
  cr_bit_count_ = 0;
  if (static_cast<int>(cr_bit_means_.size()) > config_.cr_window_bits) cr_bit_means_.pop_front();
  if (static_cast<int>(cr_bit_means_.size()) == config_.cr_window_bits) {
    double metric = std::accumulate(cr_bit_means_.begin(), cr_bit_means_.end(), 0.0) / config_.cr_window_bits;
    if (!cr_locked_) {
      cr_hold_ = metric > config_.cr_enter ? cr_hold_ + 1 : 0;
      if (cr_hold_ >= config_.cr_enter_hold) {
        cr_locked_ = true;
        cr_hold_ = 0;
        cr_gear_ = 0;
      }
    } else {
      cr_hold_ = metric < config_.cr_exit ? cr_hold_ + 1 : 0;
      if (cr_hold_ >= config_.cr_exit_hold) {
        cr_locked_ = false;
        cr_tracking_ = false;
        cr_hold_ = 0;
      }
    }
  }
  if (cr_locked_ && !cr_tracking_ && ++cr_gear_ >= config_.cr_gear_hold) cr_tracking_ = true;

  // Timing drift and quality over a sliding window of bits
  if (!st_acquired_) return;
  if (++window_bits_ == config_.st_quality_bits) {
    QualityWindow window;
    window.value = window_count_ == 0 ? 65535 : std::min(65535, static_cast<int>(256.0 * window_sum_ / window_count_));
    window.locked = st_locked_;
    window.end_sample = iq_count_;
    window.boundary = st_phase_;
    window.errors.swap(window_errors_);
    quality_windows_.push_back(std::move(window));
    window_sum_ = 0.0;
    window_count_ = 0;
    window_bits_ = 0;
    if (config_.rtl_lock) rtl_window(quality_windows_.back().value);
  }
  if (config_.rtl_lock) {
    rtl_bit();
    return;
  }
  st_phase_ = std::fmod(st_phase_ + st_freq_ + kSamplesPerBit, kSamplesPerBit);
  if (st_error_count_ > 0) st_bit_errors_.push_back(st_error_sum_ / st_error_count_);
  st_error_sum_ = 0.0;
  st_error_count_ = 0;
  if (static_cast<int>(st_bit_errors_.size()) > config_.st_quality_bits) st_bit_errors_.pop_front();
  if (static_cast<int>(st_bit_errors_.size()) < config_.st_quality_bits) return;
  double quality = std::accumulate(st_bit_errors_.begin(), st_bit_errors_.end(), 0.0) / config_.st_quality_bits;
  st_hold_ = quality < config_.st_lock_samples ? st_hold_ + 1 : 0;
  if (!st_locked_ && st_hold_ >= config_.st_lock_hold) {
    st_locked_ = true;
    st_gear_ = 0;
  }
  if (st_locked_ && !st_tracking_ && ++st_gear_ >= config_.st_gear_hold) st_tracking_ = true;
}

void ChannelLoops::rtl_window(int value) {
  if (st_locked_) return;

  if (value < config_.lock_thresh) {
    if (++rtl_good_ >= std::max(config_.lock_hold, 1)) {
      st_locked_ = true;
      rtl_good_ = 0;
      rtl_exit_bits_ = 0;
      rtl_far_ = 0;
      rtl_exit_bad_ = 0;
      st_gear_ = 0;
      lock_entries_.push_back(iq_count_);
    }
    return;
  }

  // Keep the histogram after a bad window that follows a good one or reads below the threshold
  bool restart = rtl_good_ == 0 && value >= config_.reacquire_thresh;
  rtl_good_ = 0;
  if (restart) restart_histogram();
}

void ChannelLoops::rtl_bit() {
  st_phase_ = std::fmod(st_phase_ + st_freq_ + kSamplesPerBit, kSamplesPerBit);
  if (!st_locked_) return;
  if (!st_tracking_ && ++st_gear_ >= config_.st_gear_hold) st_tracking_ = true;
  if (++rtl_exit_bits_ < config_.exit_window_bits) return;
  rtl_exit_bad_ = rtl_far_ >= config_.exit_thresh ? rtl_exit_bad_ + 1 : 0;
  rtl_exit_bits_ = 0;
  rtl_far_ = 0;
  if (rtl_exit_bad_ >= std::max(config_.exit_hold, 1)) {
    st_locked_ = false;
    st_tracking_ = false;
    rtl_exit_bad_ = 0;
    lock_exits_.push_back(iq_count_);
    restart_histogram();
  }
}

void ChannelLoops::restart_histogram() {
  st_acquired_ = false;
  first_crossings_.clear();
  st_freq_ = 0.0;
  window_sum_ = 0.0;
  window_count_ = 0;
  window_bits_ = 0;
  window_errors_.clear();
}

}  // namespace qf::loops
