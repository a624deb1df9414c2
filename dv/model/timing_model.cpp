// Symbol timing stimulus and double-precision model

#include "timing_model.h"

#include <algorithm>
#include <cmath>

#include "frontend_fir_coef.h"

namespace qf {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kTicksPerSample = 40.0;
constexpr double kNominalCarrierHz = 4.0e6;
constexpr double kGateAmplitudes = 8.0;

double normal_cdf(double x) { return 0.5 * std::erfc(-x / std::sqrt(2.0)); }

}  // namespace

TimingStimulus::TimingStimulus(const TimingStimulusConfig& config, const ChainConstants& chain)
    : config_(config), chain_(chain), rng_(config.seed) {
  double scale = 1.0 + config.offset_hz / kNominalCarrierHz;
  carrier_period_ = 80.0 / scale;
  bit_period_ = 8.0 * carrier_period_;

  // Real white noise over the ADC Nyquist band for the given Eb/N0
  double eb_n0 = std::pow(10.0, config.eb_n0_db / 10.0);
  adc_sigma_ = config.noise ? config.amplitude * 4.0 / std::sqrt(eb_n0) : 0.0;
  double gain = 0.0;
  for (int tap = 0; tap < kFirTaps / 2; ++tap) gain += 2.0 * kFirHalf[tap];
  fir_scale_ = 2.0 / gain;
  history_.assign(kFirTaps, 0.0);

  // Draw the preamble and random data, then the differential polarity
  bits_.resize(config.total_bits);
  polarity_.resize(config.total_bits);
  std::mt19937_64 data_rng(config.seed * 7919 + 17);
  int sign = 1;
  for (long bit = 0; bit < config.total_bits; ++bit) {
    int data = config.zero_data ? 0 : static_cast<int>(data_rng() & 1);
    bits_[bit] = bit < config.preamble_bits ? 1 : data;
    if (bits_[bit]) sign = -sign;
    polarity_[bit] = sign;
  }
}

long TimingStimulus::nearest_boundary(double antenna_time) const {
  return std::lround((antenna_time - config_.first_boundary) / bit_period_);
}

int TimingStimulus::bit_value(long bit) const {
  if (bit < 0 || bit >= config_.total_bits) return 0;
  return bits_[bit];
}

int TimingStimulus::polarity(long bit) const {
  if (bit < 0 || bit >= config_.total_bits) return 0;
  if (config_.fade_bit >= 0 && bit >= config_.fade_bit) return 0;
  return polarity_[bit];
}

double TimingStimulus::envelope(double antenna_time) const {
  long centre = static_cast<long>(std::floor((antenna_time - config_.first_boundary) / bit_period_));
  double sum = 0.0;
  for (long bit = centre - 3; bit <= centre + 3; ++bit) {
    int sign = polarity(bit);
    if (sign == 0) continue;
    double rise = normal_cdf((antenna_time - boundary_time(bit)) / config_.edge_sigma);
    double fall = normal_cdf((antenna_time - boundary_time(bit + 1)) / config_.edge_sigma);
    sum += sign * (rise - fall);
  }
  return sum;
}

RefSample TimingStimulus::next(double last_capture_time) {
  // Sample the ADC for the four new inputs of output n
  for (int offset = 3; offset >= 0; --offset) {
    long index = 4 * sample_ + 3 - offset;
    double capture = last_capture_time - 10.0 * offset;
    double level = envelope(capture - (config_.envelope_delay < 0.0 ? config_.group_delay : config_.envelope_delay));
    double carrier = 2.0 * kPi * (capture - config_.phase_delay - config_.first_boundary) / carrier_period_;
    double adc = config_.amplitude * level * std::sin(carrier) + adc_sigma_ * gauss_(rng_);
    history_[index % kFirTaps] = adc * std::polar(1.0, -kPi * (index % 8) / 4.0);
  }

  // Filter and decimate as the front end does, with unit gain for the carrier
  std::complex<double> sample = 0.0;
  for (int tap = 0; tap < kFirTaps; ++tap) {
    long index = 4 * sample_ + 3 - tap;
    if (index < 0) break;
    int half = tap < kFirTaps / 2 ? tap : kFirTaps - 1 - tap;
    sample += static_cast<double>(kFirHalf[half]) * history_[index % kFirTaps];
  }
  sample *= fir_scale_;
  double centre_time = last_capture_time - 5.0 * (chain_.fir_taps - 1);
  ++sample_;

  // Derotate by the halved reference of a squaring loop, then update the loop
  double reference = 0.5 * pll_phase2_;
  std::complex<double> derotated = sample * std::polar(1.0, -reference);
  std::complex<double> squared = sample * sample * std::polar(1.0, -pll_phase2_);
  double error = std::abs(squared) > 0.0 ? std::arg(squared) : 0.0;
  pll_integ_ += config_.pll_ki * error;
  pll_phase2_ += config_.pll_kp * error + pll_integ_;

  RefSample out;
  out.real = derotated.real();
  out.i = static_cast<int16_t>(std::clamp(std::lround(derotated.real()), -32768L, 32767L));
  out.q = static_cast<int16_t>(std::clamp(std::lround(derotated.imag()), -32768L, 32767L));
  double turns = reference / (2.0 * kPi);
  turns -= std::floor(turns);
  out.phase = static_cast<uint16_t>(std::lround(turns * 65536.0) & 0xFFFF);
  out.phase_rad = out.phase * 2.0 * kPi / 65536.0;
  out.centre_time = centre_time;
  return out;
}

double TimingModel::refine(double phase_rad, double centre_time, double coarse_units) const {
  // Candidates lie where the ADC carrier phase, less the delay difference, is 0 mod pi
  double constant = 0.5 + (3.0 - 0.5 * (config_.fir_taps - 1)) / 4.0;
  double grid = (config_.analog_delay - config_.phase_delay) / kTicksPerSample - phase_rad / kPi - constant;
  double coarse = coarse_units / 16.0 + config_.crossing_offset / kTicksPerSample;
  double candidate = grid + std::round(coarse - grid);
  return centre_time + kTicksPerSample * candidate;
}

void TimingModel::open_window(bool confirm) {
  move_ = MoveWindow();
  move_.confirm = confirm;
  move_bits_ = 0;
  crossing_sum_ = 0.0;
  window_log2_ = confirm ? config_.confirm_window_log2 : config_.move_window_log2;
  window_margin_ = config_.move_margin;
}

void TimingModel::release() {
  slaved_ = false;
  confirmed_ = false;
  move_pending_ = 0;
}

void TimingModel::set_delays(double analog_delay, double phase_delay, double crossing_offset) {
  config_.analog_delay = analog_delay;
  config_.phase_delay = phase_delay;
  config_.crossing_offset = crossing_offset;
  resnap_ = slaved_;
}

bool TimingModel::reversal_agrees() const {
  double position = std::fmod(std::arg(reversal_sum_) * 128.0 / kPi - 64.0 + 768.0, 256.0);
  if (position >= 128.0) position -= 256.0;
  return std::abs(reversal_sum_) >= config_.acquire_thresh && std::fabs(position) <= config_.assist_align;
}

bool TimingModel::step(double real, double imag, double phase_rad, double centre_time, ModelBit* bit,
                       bool carrier_lock) {
  bool emitted = false;
  for (int index = 3; index > 0; --index) phase_history_[index] = phase_history_[index - 1];
  phase_history_[0] = phase_rad;

  // Dump the bit at the strobe and stamp the new boundary
  bool stamped = strobe_;
  bool watch_withdrawn = false;
  if (strobe_) {
    if (start_valid_) {
      bit->boundary_time = start_time_;
      bit->level = acc_ / 16.0;
      bit->lock = start_locked_;
      emitted = true;
    }
    // Take the gate of the boundary before this bit when the soft values show a reversal there
    if (slaved_ && gate_ready_ && std::signbit(acc_) != std::signbit(soft_before_)) {
      double new_sign = std::signbit(acc_) ? -1.0 : 1.0;
      double late_term = -gate_new_ * new_sign;
      double early_term = gate_old_ * new_sign;
      bool watching = confirmed_;
      move_.late_score += late_term;
      move_.early_score += early_term;
      move_.amplitude_sum += amp_;
      ++move_.reversals;

      // Confirm the candidate once both sums of a move window are clearly below zero while the
      // reversal estimate lies within two samples, and withdraw it once either is clearly above
      double limit = kGateAmplitudes * amp_;
      bool enough = move_.reversals >= (1 << window_log2_) / 4;
      if (!move_.confirm) {
        if (!confirmed_ && enough && move_.late_score <= -limit && move_.early_score <= -limit &&
            std::fabs(reversal_position()) < 32.0) {
          confirmed_ = true;
          move_.positive = true;
          drift_ = 0.0;
          held_rate_ = rate_;
        } else if (confirmed_ && (move_.late_score >= limit || move_.early_score >= limit)) {
          confirmed_ = false;
          ++gate_withdrawals_;
        }
      }

      // Watch the confirmed candidate from the reversal after the one that confirmed it
      if (watching && confirmed_ && config_.watch_rule != 0) {
        bool withdraw = false;
        if (config_.watch_rule == 1) {
          double margin = config_.watch_margin * amp_ / 64.0;
          watch_late_ = std::max(0.0, watch_late_ + late_term - margin);
          watch_early_ = std::max(0.0, watch_early_ + early_term - margin);
          withdraw = std::max(watch_late_, watch_early_) >= std::ldexp(amp_, config_.watch_log2 - 2);
        } else {
          watch_late_ += late_term;
          watch_early_ += early_term;
          watch_amplitude_ += amp_;
          if (++watch_reversals_ >= (1 << config_.watch_log2)) {
            double threshold = -config_.watch_margin * watch_amplitude_ / 64.0;
            withdraw = std::max(watch_late_, watch_early_) >= threshold;
            watch_late_ = watch_early_ = watch_amplitude_ = 0.0;
            watch_reversals_ = 0;
          }
        }
        if (withdraw) {
          confirmed_ = false;
          ++watch_withdrawals_;
          watch_withdrawn = true;
        }
      }
    }
    gate_ready_ = false;
    gate_fill_ = 0;
    gate_fraction_ = phase_ / 16.0;
    gate_samples_[0] = history_real_[1];
    gate_samples_[1] = history_real_[0];
    gate_samples_[2] = real;
    soft_before_ = acc_;
    acc_ = real;
    start_time_ = refine(phase_history_[config_.phase_lag], centre_time, -phase_);
    start_locked_ = lock_ && (!config_.slave || (slaved_ && confirmed_));
    coarse_time_ = centre_time - phase_ * kTicksPerSample / 16.0;
    start_valid_ = true;
  } else {
    acc_ += real;
  }

  // Interpolate half a sample either side of the boundary once the sample after the strobe is in
  if (gate_fill_ == 1) {
    gate_samples_[3] = real;
    double f = gate_fraction_;
    auto at = [&](double t) {
      double index = t + 2.0;
      int low = static_cast<int>(std::floor(index));
      double weight = index - low;
      return (1.0 - weight) * gate_samples_[low] + weight * gate_samples_[std::min(low + 1, 3)];
    };
    gate_new_ = at(0.5 - f);
    gate_old_ = at(-0.5 - f);
    gate_ready_ = true;
    gate_fill_ = -1;
  } else if (gate_fill_ == 0) {
    gate_fill_ = 1;
  }
  history_real_[1] = history_real_[0];
  history_real_[0] = real;

  // Locate a crossing with a large enough step
  bool crossing = false;
  double error = 0.0;
  if (have_prev_ && std::signbit(real) != std::signbit(prev_) &&
      std::fabs(real - prev_) > amp_ / std::ldexp(1.0, config_.step_shift)) {
    double fraction = std::fabs(prev_) / (std::fabs(prev_) + std::fabs(real));
    double position = phase_ >= 128.0 ? phase_ - 256.0 : phase_;
    error = position + 16.0 * fraction - 16.0;
    crossing = true;
  }
  amp_ += (std::fabs(real) - amp_) / 16.0;
  prev_ = real;
  have_prev_ = true;

  bool counted = crossing && !hist_mode_ && std::fabs(error) <= config_.window_half;
  int kp = tracking_ ? config_.kp_trk_shift : config_.kp_acq_shift;

  // Take the reference step that carries the grid from this sample to the next, and average it as
  // the bit rate. The departure below takes the average before this step.
  int lag = std::max(config_.phase_lag, 1);
  double reference_step = std::remainder(phase_history_[lag - 1] - phase_history_[lag], 2.0 * kPi) * 16.0 / kPi;
  double rate_before = rate_;
  rate_ += (reference_step - rate_) / 256.0;
  double advance = 16.0;
  bool jump = false;
  bool hist_jump = false;

  // Mark reversals half a bit apart and sum their sign against the bit phase. The sum points a
  // quarter bit after the boundary, because the product is negative for the half bit after it.
  std::complex<double> delayed = delay_line_[7];
  for (int index = 7; index > 0; --index) delay_line_[index] = delay_line_[index - 1];
  delay_line_[0] = std::complex<double>(real, imag);
  if (delay_fill_ < 8) {
    ++delay_fill_;
  } else {
    double product = real * delayed.real() + imag * delayed.imag();
    double sign = product < 0.0 ? 1.0 : -1.0;
    double theta = 2.0 * kPi * phase_ / 256.0;
    reversal_sum_ += (sign * std::polar(1.0, theta) - reversal_sum_) * std::ldexp(1.0, -config_.acquire_shift);
  }

  // Decide on the sum as it stood before this sample, as the hardware does
  std::complex<double> settled = reversal_last_;
  reversal_last_ = reversal_sum_;
  bool reversal_ready = std::abs(settled) >= config_.acquire_thresh;

  // Hand over the reversal estimate once it is long enough, or histogram the first crossings
  if (hist_mode_ && config_.reversal_acquire) {
    if (config_.hist_crossings == 0) {
      hist_mode_ = false;
    } else if (reversal_ready) {
      // Hand the estimate to the loop and turn the sum to the new bit phase
      double position = std::fmod(std::arg(settled) * 128.0 / kPi - 64.0 + 512.0, 256.0);
      double magnitude = std::abs(settled);
      bool small = position < 16.0 || position > 240.0;
      // Move to the nearest boundary, forward or back
      advance = position >= 128.0 ? 272.0 - position : 16.0 - position;
      jump = !small;
      hist_mode_ = false;
      ++handovers_;
      reversal_sum_ = std::complex<double>(0.0, magnitude);
      reversal_last_ = reversal_sum_;
      window_bits_ = window_crossings_ = 0;
      window_sum_ = 0.0;
    }
  } else if (hist_mode_) {
    if (config_.hist_crossings == 0) {
      hist_mode_ = false;
    } else if (crossing) {
      double position = std::fmod(error + 256.0, 256.0);
      int bin = static_cast<int>(position / 16.0) & 15;
      if (++hist_bins_[bin] > hist_best_) {
        hist_best_ = hist_bins_[bin];
        hist_pos_ = position;
      }
      if (++hist_total_ >= config_.hist_crossings) {
        advance = 16.0 - hist_pos_;
        jump = true;
        hist_jump = true;
        hist_mode_ = false;
        std::fill(std::begin(hist_bins_), std::end(hist_bins_), 0);
        hist_best_ = 0;
        hist_total_ = 0;
        start_valid_ = false;
        window_bits_ = window_crossings_ = 0;
        window_sum_ = 0.0;
      }
    }
  } else {
    // Slave at carrier lock and timing lock in tracking onto the candidate nearest the present bit
    // phase, and release at the loss of carrier lock
    bool slave_now = config_.slave && carrier_lock && tracking_;
    double snap = 0.0;
    if (slave_now && (!slaved_ || resnap_)) {
      double constant = 0.5 + (3.0 - 0.5 * (config_.fir_taps - 1)) / 4.0;
      double grid = (config_.analog_delay - config_.phase_delay) / kTicksPerSample - phase_history_[lag] / kPi -
                    constant;
      double coarse = -phase_ / 16.0 + config_.crossing_offset / kTicksPerSample;
      double candidate = grid + std::round(coarse - grid);
      snap = 16.0 * (coarse - candidate);
      if (!slaved_) {
        ++slavings_;
        departure_ = departure_before_ = 0.0;
        slow_departure_ = 0.0;
      }
      slaved_ = true;
      confirmed_ = false;
      move_pending_ = 0;
      open_window(true);
    } else if (!(config_.slave && carrier_lock) && slaved_) {
      release();
    }
    resnap_ = false;

    // Open a confirmation window after a withdrawal by the watch
    if (slaved_ && watch_pending_) {
      move_pending_ = 0;
      open_window(true);
    }

    // Withdraw the confirmation when the reference departs from its mean rate, and confirm again
    // from a new confirmation window. The longer sums act only on a confirmed candidate, so that
    // they do not hold the confirmation window open while they decay.
    if (slaved_) {
      departure_ += reference_step - rate_before;
      drift_ += reference_step - held_rate_;
      slow_departure_ += reference_step - rate_before - std::ldexp(slow_departure_, -config_.slow_shift);
      bool departed = config_.departure_limit > 0.0 &&
                      std::fabs(departure_ + departure_before_) >= config_.departure_limit;
      bool drifted = confirmed_ && config_.drift_limit > 0.0 && std::fabs(drift_) >= config_.drift_limit;
      bool slow = confirmed_ && config_.slow_limit > 0.0 && std::fabs(slow_departure_) >= config_.slow_limit;
      if (departed || drifted || slow) {
        departure_withdrawals_ += confirmed_;
        confirmed_ = false;
        move_pending_ = 0;
        open_window(true);
      }
    }

    if (slaved_) {
      // Move by one candidate in the middle of a bit, so that the running bit lasts 17 or 15 samples
      advance = 16.0 + reference_step + snap;
      if (move_pending_ != 0 && phase_ >= 128.0) {
        advance -= 16.0 * move_pending_;
        move_pending_ = 0;
      }
      if (counted) {
        crossing_sum_ += error;
        ++move_.crossings;
      }
    } else {
      // Steer the phase on the crossings at the carrier loop's mean rate
      double prop = counted ? std::ldexp(error, -kp) : 0.0;
      advance = 16.0 - std::clamp(prop - rate_, -15.0, 15.0);
    }
    if (crossing && std::fabs(error) <= 2.0 * config_.window_half) {
      ++window_crossings_;
      window_sum_ += std::fabs(error);
      if (lock_ && std::fabs(error) > config_.exit_far) ++exit_far_count_;
    }
  }
  advance += displace_;
  displace_ = 0.0;

  // Advance the bit phase
  double next = phase_ + advance;
  bool wrapped = next >= 256.0 || next < 0.0;
  bool wrapped_back = next < 0.0;
  bool wrapped_forward = next >= 256.0;
  next = std::fmod(next + 512.0, 256.0);
  if (hist_jump) {
    strobe_ = next < 16.0;
  } else if (jump) {
    // Drop the running bit only when the move goes back across its strobe, and strobe a move past
    // the boundary at once within the first sample
    strobe_ = wrapped_forward;
    if (wrapped_forward) next = std::fmod(next, 16.0);
    if (wrapped_back) start_valid_ = false;
  } else {
    strobe_ = wrapped;
  }
  bool window_strobe = strobe_ && !hist_mode_ && !jump;
  phase_ = next;
  if (strobe_) {
    departure_before_ = departure_;
    departure_ = 0.0;
  }

  // Close a move window. The confirmation window takes the candidate nearest the mean crossing,
  // the later windows move on a clear gate sum.
  if (window_strobe && slaved_ && ++move_bits_ >= (1 << window_log2_)) {
    if (move_.crossings > 0) move_.crossing_mean = crossing_sum_ / move_.crossings;
    if (move_.confirm) {
      if (move_.crossings > 0) {
        if (crossing_sum_ >= 8.0 * move_.crossings) {
          move_.direction = 1;
        } else if (crossing_sum_ <= -8.0 * move_.crossings) {
          move_.direction = -1;
        }
      }
    } else if (move_.reversals >= (1 << window_log2_) / 4) {
      // A window without enough reversals does not move, because with none the margin is zero
      double threshold = window_margin_ * move_.amplitude_sum / 64.0;
      if (move_.late_score >= threshold && move_.late_score > move_.early_score) {
        move_.direction = 1;
      } else if (move_.early_score >= threshold) {
        move_.direction = -1;
      }
    }

    // A move leaves the confirmed candidate, so the new one must be confirmed
    if (move_.direction != 0) {
      move_withdrawals_ += confirmed_;
      confirmed_ = false;
    }
    move_pending_ = move_.direction;
    moves_ += move_.direction != 0;
    move_windows_.push_back(move_);
    open_window(move_.confirm && move_.crossings == 0);
  }

  // Close an exit window and drop lock on too many far crossings
  bool far_loss = false;
  if (config_.far_exit && lock_ && window_strobe && ++exit_bits_ >= (1 << config_.exit_window_log2)) {
    far_loss = exit_far_count_ >= config_.exit_thresh;
    exit_bits_ = 0;
    exit_far_count_ = 0;
  }
  if (!lock_) exit_bits_ = exit_far_count_ = 0;

  // Close a quality window and decide lock
  if (window_strobe && ++window_bits_ >= (1 << config_.quality_window_log2)) {
    quality_ = window_crossings_ == 0 ? 65535.0 : std::min(65535.0, 16.0 * window_sum_ / window_crossings_);
    window_bits_ = window_crossings_ = 0;
    window_sum_ = 0.0;
    bool good = quality_ < config_.lock_thresh;
    int hold = std::max(config_.lock_hold, 1);
    bool reacquire = false;
    if (!lock_) {
      if (good) {
        if (++good_ >= hold || (config_.lock_assist && reversal_agrees())) lock_ = true, good_ = 0, bad_ = 0;
      } else {
        reacquire = good_ == 0 && quality_ >= config_.reacquire_thresh;
        good_ = 0;
      }
    } else if (config_.far_exit) {
      bad_ = 0;
    } else if (!good) {
      if (++bad_ >= 2 * hold) lock_ = false, bad_ = 0, good_ = 0, reacquire = true;
    } else {
      bad_ = 0;
    }
    if (reacquire) hist_mode_ = true;
  }
  if (far_loss) {
    lock_ = false;
    good_ = bad_ = 0;
    hist_mode_ = true;
  }
  if (hist_mode_ && slaved_) release();
  watch_pending_ = watch_withdrawn;
  if (!confirmed_) {
    watch_late_ = watch_early_ = watch_amplitude_ = 0.0;
    watch_reversals_ = 0;
  }
  // Drop the flag of the bit stamped at this sample when its confirmation was withdrawn here
  if (stamped) start_locked_ = start_locked_ && confirmed_;

  if (!lock_) {
    tracking_ = false;
    gear_ = 0;
  } else if (!tracking_) {
    if (gear_ >= config_.gear_hold) {
      tracking_ = true;
    } else if (window_strobe) {
      ++gear_;
    }
  }
  return emitted;
}

}  // namespace qf
