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
  settings.freq_clamp = carrier_freq_word(6000.0);
  return settings;
}

uint32_t carrier_freq_word(double offset_hz) {
  return static_cast<uint32_t>(std::llround(2.0 * offset_hz / kSampleRate * 4294967296.0));
}

void CarrierModel::reset() {
  restart();
  phase_ = 0.0;
  lock_loss_count_ = 0;
}

void CarrierModel::restart() {
  freq_ = 0.0;
  lock_count_ = 0;
  lock_sum_ = 0.0;
  enter_run_ = 0;
  exit_run_ = 0;
  held_windows_ = 0;
  lock_ = false;
  tracking_ = false;
  lock_metric_ = 0.0;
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

  out.lock = lock_;
  out.tracking = tracking_;
  out.lock_metric = lock_metric_;
  return out;
}

SlipSettings slip_reset_settings() { return SlipSettings{}; }

void SlipDetector::reset() {
  for (Bit& bit : bits_) bit = Bit{};
  started_ = 0;
  noise_ = 0.0;
  level_ = 0.0;
  statistic_ = 0.0;
  decided_ = false;
}

double SlipDetector::test() const {
  const Bit& held = bits_[0];
  double turn = std::arg(bits_[1].unit + bits_[2].unit) / 2.0;
  Complex rotation = std::polar(1.0, -turn);
  double largest = 0.0;
  double previous = 0.0;
  for (int split = 1; split < kPairs; ++split) {
    double before = 0.0;
    double after = 0.0;
    for (int p = 0; p < kPairs; ++p) {
      if (p < split) {
        before += held.pairs[p].real();
      } else {
        after += (held.pairs[p] * rotation).real();
      }
    }
    double margin = (before * after < 0.0) ? std::min(std::fabs(before), std::fabs(after)) : 0.0;
    largest = std::max(largest, previous + margin);
    previous = margin;
  }
  return largest / (held.noise / 16.0);
}

bool SlipDetector::step(Complex derotated, double error_cycles, bool first, bool armed) {
  bool slip = false;
  decided_ = false;

  // The error of a bit's first sample arrives before the bit is closed, so it counts with the
  // bit before, as in the hardware
  bits_[2].unit += std::polar(1.0, 2.0 * kPi * error_cycles);
  if (first) {
    bool ready = started_ >= 3 && bits_[0].armed && bits_[0].above_floor && bits_[1].armed &&
                 bits_[2].armed && bits_[0].samples >= kSamplesPerBit - 1 &&
                 bits_[0].samples <= kSamplesPerBit + 1;
    if (ready) {
      statistic_ = test();
      decided_ = true;
      slip = statistic_ > 2.0 * settings_.thresh;
    }
    bits_[0] = bits_[1];
    bits_[1] = bits_[2];
    bits_[2] = Bit{};
    bits_[2].noise = noise_;
    bits_[2].armed = armed;
    bits_[2].above_floor = level_ * 16.0 >= settings_.snr_floor * noise_;
    started_ = std::min(started_ + 1, 3);
  }
  Bit& bit = bits_[2];
  if (bit.samples <= kSamplesPerBit + 1) bit.pairs[std::min(bit.samples / 2, kPairs - 1)] += derotated;
  ++bit.samples;
  bit.armed = bit.armed && armed;

  // Track the mean |Im| and |Re| over about 2^window bits
  double rate = std::ldexp(1.0, -(settings_.window_log2 + 4));
  noise_ += (std::fabs(derotated.imag()) - noise_) * rate;
  level_ += (std::fabs(derotated.real()) - level_) * rate;
  return slip;
}

double likelihood_gain(double amplitude, double noise_sigma) {
  return 0.2 * amplitude / (noise_sigma * noise_sigma / 2.0);
}

void SlipLikelihood::reset() {
  for (Bit& bit : bits_) bit = Bit{};
  started_ = 0;
  statistic_ = 0.0;
}

namespace {

double log_cosh(double x) {
  double magnitude = std::fabs(x);
  return magnitude + std::log1p(std::exp(-2.0 * magnitude)) - std::log(2.0);
}

}  // namespace

double SlipLikelihood::decide() const {
  Complex squared(0.0, 0.0);
  for (int b = 1; b < 3; ++b) {
    for (const Complex& sample : bits_[b].samples) squared += sample * sample;
  }
  Complex rotation = std::polar(1.0, -std::arg(squared) / 2.0);
  const std::vector<Complex>& held = bits_[0].samples;
  int count = static_cast<int>(held.size());
  double total_before = 0.0;
  double total_after = 0.0;
  for (const Complex& sample : held) total_after += (sample * rotation).real();

  // Sum the two likelihoods over the splits relative to the first split's larger term
  double slip_sum = 0.0;
  double keep_sum = 0.0;
  double reference = 0.0;
  for (int split = 1; split < count; ++split) {
    total_before += held[split - 1].real();
    total_after -= (held[split - 1] * rotation).real();
    double slip = log_cosh(settings_.gain * (total_before - total_after));
    double keep = log_cosh(settings_.gain * (total_before + total_after));
    if (split == 1) reference = std::max(slip, keep);
    slip_sum += std::exp(slip - reference);
    keep_sum += std::exp(keep - reference);
  }
  return std::log(slip_sum) - std::log(keep_sum);
}

bool SlipLikelihood::step(Complex derotated, bool first, bool armed) {
  bool decided = false;
  if (first) {
    int count = static_cast<int>(bits_[0].samples.size());
    bool ready = started_ >= 3 && bits_[0].armed && bits_[1].armed && bits_[2].armed &&
                 count >= kSamplesPerBit - 1 && count <= kSamplesPerBit + 1;
    if (ready) {
      statistic_ = decide();
      decided = true;
    }
    bits_[0] = std::move(bits_[1]);
    bits_[1] = std::move(bits_[2]);
    bits_[2] = Bit{};
    bits_[2].armed = true;
    started_ = std::min(started_ + 1, 3);
  }
  bits_[2].samples.push_back(derotated);
  bits_[2].armed = bits_[2].armed && armed;
  return decided;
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

double BasebandSource::bit_samples() const {
  return 8.0 * kSampleRate / (kCarrierHz + settings_.offset_hz);
}

double BasebandSource::bit_position() const {
  double elapsed = (sample_ - onset_cycles_) * (kCarrierHz + settings_.offset_hz) / kSampleRate;
  return (elapsed / 8.0 - std::floor(elapsed / 8.0)) * bit_samples();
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
