// Carrier recovery loop model

#include "carrier_model.h"

#include <algorithm>
#include <cmath>

namespace qf {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kFilterCutoffHz = 1.5e6;
constexpr int kFilterTaps = 31;
constexpr int kPreambleBits = 56;

double wrap_half(double cycles) { return cycles - std::floor(cycles + 0.5); }

}  // namespace

CarrierSettings carrier_reset_settings() {
  CarrierSettings settings;
  settings.kp_acq_shift = 4;
  settings.ki_acq_shift = 9;
  settings.kp_trk_shift = 7;
  settings.ki_trk_shift = 14;
  settings.lock_window_log2 = 4;
  settings.lock_enter_thresh = 0x2000;
  settings.lock_exit_thresh = 0x0800;
  settings.lock_enter_hold = 2;
  settings.lock_exit_hold = 4;
  settings.gear_hold = 1;
  settings.slip_window_log2 = 2;
  settings.freq_clamp = carrier_freq_word(6000.0);
  return settings;
}

uint32_t carrier_freq_word(double offset_hz) {
  return static_cast<uint32_t>(std::llround(2.0 * offset_hz / kSampleRate * 4294967296.0));
}

void CarrierModel::reset() {
  phase_ = 0.0;
  freq_ = 0.0;
  lock_count_ = 0;
  lock_sum_ = 0.0;
  slip_samples_ = 0;
  slip_sum_ = 0.0;
  slip_armed_ = false;
  previous_half_sum_ = 0.0;
  previous_half_armed_ = false;
  enter_run_ = 0;
  exit_run_ = 0;
  held_windows_ = 0;
  lock_ = false;
  tracking_ = false;
  lock_metric_ = 0.0;
  lock_loss_count_ = 0;
  slip_count_ = 0;
}

CarrierOutput CarrierModel::step(Complex sample) {
  CarrierOutput out;

  // Derotate by the halved reference and detect the doubled-phase error
  double reference = phase_ / 2.0;
  out.reference_cycles = reference - std::floor(reference);
  out.derotated = sample * std::polar(1.0, -2.0 * kPi * reference);
  Complex squared = sample * sample * std::polar(1.0, -2.0 * kPi * phase_);
  double error = (squared == Complex(0.0, 0.0)) ? 0.0 : std::arg(squared) / (2.0 * kPi);
  error = wrap_half(error);
  out.error_cycles = error;

  // Update the loop with the gains of the current gear
  int kp = tracking_ ? settings_.kp_trk_shift : settings_.kp_acq_shift;
  int ki = tracking_ ? settings_.ki_trk_shift : settings_.ki_acq_shift;
  double clamp = settings_.freq_clamp / 4294967296.0;
  freq_ = std::clamp(freq_ + std::ldexp(error, -ki), -clamp, clamp);
  phase_ = std::fmod(phase_ + freq_ + std::ldexp(error, -kp) + 4.0, 2.0);

  // Average the cosine over the lock window
  uint64_t lock_length = uint64_t{kSamplesPerBit} << settings_.lock_window_log2;
  lock_sum_ += std::cos(2.0 * kPi * error);
  if (++lock_count_ == lock_length) {
    out.window_end = true;
    lock_metric_ = lock_sum_ / static_cast<double>(lock_length);
    lock_sum_ = 0.0;
    lock_count_ = 0;
    double metric = lock_metric_ * 32768.0;
    if (!lock_) {
      enter_run_ = (metric >= settings_.lock_enter_thresh) ? enter_run_ + 1 : 0;
      if (enter_run_ >= std::max(settings_.lock_enter_hold, 1)) {
        lock_ = true;
        enter_run_ = 0;
        held_windows_ = 0;
        tracking_ = settings_.gear_hold == 0;
      }
    } else {
      exit_run_ = (metric < settings_.lock_exit_thresh) ? exit_run_ + 1 : 0;
      if (exit_run_ >= std::max(settings_.lock_exit_hold, 1)) {
        lock_ = false;
        tracking_ = false;
        exit_run_ = 0;
        ++lock_loss_count_;
        out.lock_loss = true;
      } else if (!tracking_ && ++held_windows_ >= settings_.gear_hold) {
        tracking_ = true;
      }
    }
  }

  // Average the error over the slip window while tracking, once every half window
  uint64_t half_length = (uint64_t{kSamplesPerBit} << settings_.slip_window_log2) / 2;
  if (slip_samples_ == 0) slip_armed_ = tracking_;
  slip_sum_ += error;
  if (++slip_samples_ == half_length) {
    double average = (slip_sum_ + previous_half_sum_) / static_cast<double>(2 * half_length);
    bool armed = slip_armed_ && previous_half_armed_ && tracking_;
    if (armed && std::fabs(average) > 0.25) {
      ++slip_count_;
      out.slip = true;
    }
    previous_half_sum_ = slip_sum_;
    previous_half_armed_ = slip_armed_ && tracking_;
    slip_sum_ = 0.0;
    slip_samples_ = 0;
  }
  if (!tracking_) slip_armed_ = false;

  out.lock = lock_;
  out.tracking = tracking_;
  out.lock_metric = lock_metric_;
  return out;
}

std::vector<double> noise_filter_taps() {
  std::vector<double> taps(kFilterTaps);
  double cutoff = kFilterCutoffHz / kSampleRate;
  double sum = 0.0;
  int centre = kFilterTaps / 2;
  for (int n = 0; n < kFilterTaps; ++n) {
    double x = n - centre;
    double sinc = (x == 0.0) ? 2.0 * cutoff : std::sin(2.0 * kPi * cutoff * x) / (kPi * x);
    double window = 0.54 - 0.46 * std::cos(2.0 * kPi * n / (kFilterTaps - 1));
    taps[n] = sinc * window;
    sum += taps[n];
  }
  for (double& tap : taps) tap /= sum;
  return taps;
}

BasebandSource::BasebandSource(const SourceSettings& settings)
    : settings_(settings), rng_(settings.seed), normal_(0.0, 1.0) {
  taps_ = noise_filter_taps();
  history_.assign(taps_.size(), Complex(0.0, 0.0));
  for (double tap : taps_) filter_power_ += tap * tap;

  // White complex noise at 8 MS/s carries 16 A^2 / (Eb/N0) per sample
  double ebn0 = std::pow(10.0, settings_.ebn0_db / 10.0);
  noise_sigma_ = settings_.amplitude * std::sqrt(16.0 / ebn0);
}

double BasebandSource::carrier_phase_rad() const {
  return settings_.phase_rad + 2.0 * kPi * settings_.offset_hz * sample_ / kSampleRate +
         phase_step_;
}

Complex BasebandSource::next() {
  Complex value(0.0, 0.0);

  // Modulate DBPSK bits counted in transponder carrier cycles from onset
  if (settings_.signal_on) {
    double elapsed = 0.0;
    if (!onset_seen_) {
      onset_seen_ = true;
      onset_cycles_ = sample_;
      bit_index_ = 0;
      data_flip_ = true;
    } else {
      elapsed = (sample_ - onset_cycles_) * (kCarrierHz + settings_.offset_hz) / kSampleRate;
      uint64_t bit = static_cast<uint64_t>(elapsed / 8.0);
      while (bit_index_ < bit) {
        ++bit_index_;
        bool one = bit_index_ < kPreambleBits || (rng_() & 1) != 0;
        if (one) data_flip_ = !data_flip_;
      }
    }
    double phase = carrier_phase_rad() + (data_flip_ ? kPi : 0.0);
    value = std::polar(settings_.amplitude, phase);
  } else {
    onset_seen_ = false;
  }

  // Add white noise and low-pass the sum
  if (settings_.noise_on) {
    double scale = noise_sigma_ / std::sqrt(2.0);
    value += Complex(normal_(rng_) * scale, normal_(rng_) * scale);
  }
  history_[head_] = value;
  Complex out(0.0, 0.0);
  size_t index = head_;
  for (double tap : taps_) {
    out += tap * history_[index];
    index = (index == 0) ? history_.size() - 1 : index - 1;
  }
  head_ = (head_ + 1) % history_.size();
  ++sample_;
  return out;
}

}  // namespace qf
