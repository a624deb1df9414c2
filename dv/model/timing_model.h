// Symbol timing stimulus and double-precision model

#pragma once

#include <complex>
#include <cstdint>
#include <random>
#include <vector>

namespace qf {

// Package constants that place the derotated samples in time
struct ChainConstants {
  int fir_taps = 0;
  int lat_front_end = 0;
  int lat_carrier = 0;
  int lat_boundary = 0;
};

struct TimingStimulusConfig {
  double amplitude = 8000.0;
  double eb_n0_db = 0.0;
  bool noise = false;
  double offset_hz = 0.0;
  double first_boundary = 0.0;
  double group_delay = 0.0;
  double phase_delay = 0.0;
  double envelope_delay = -1.0;  // delay of the envelope alone, below zero means the group delay
  double edge_sigma = 12.0;
  int preamble_bits = 56;
  long total_bits = 2000;
  long fade_bit = -1;
  double pll_kp = 1.0 / 16.0;
  double pll_ki = 1.0 / 1024.0;
  uint64_t seed = 1;
};

struct RefSample {
  int16_t i = 0;
  int16_t q = 0;
  uint16_t phase = 0;
  double real = 0.0;
  double phase_rad = 0.0;
  double centre_time = 0.0;
};

// Transponder signal after the analog path, front end and a carrier loop
class TimingStimulus {
 public:
  TimingStimulus(const TimingStimulusConfig& config, const ChainConstants& chain);

  // Derotated sample n, given the capture time of ADC sample 4n+3
  RefSample next(double last_capture_time);

  double bit_period() const { return bit_period_; }
  double boundary_time(long bit) const { return config_.first_boundary + bit_period_ * bit; }
  long nearest_boundary(double antenna_time) const;
  int bit_value(long bit) const;

 private:
  double envelope(double antenna_time) const;
  int polarity(long bit) const;

  TimingStimulusConfig config_;
  ChainConstants chain_;
  double bit_period_;
  double carrier_period_;
  double adc_sigma_;
  double fir_scale_;
  std::vector<std::complex<double>> history_;
  std::vector<int> bits_;
  std::vector<int> polarity_;
  std::mt19937_64 rng_;
  std::normal_distribution<double> gauss_{0.0, 1.0};
  long sample_ = 0;
  double pll_phase2_ = 0.0;
  double pll_integ_ = 0.0;
};

struct TimingModelConfig {
  int kp_acq_shift = 2;
  int ki_acq_shift = 11;
  int kp_trk_shift = 4;
  int ki_trk_shift = 13;
  int step_shift = 1;
  int window_half = 24;
  int hist_crossings = 16;
  bool reversal_acquire = true;  // acquire from the reversal detector, else from the crossing histogram
  int acquire_shift = 8;
  double acquire_thresh = 0.1875;  // of the reversal sum's full scale
  bool lock_assist = true;  // one good window declares lock while the reversal estimate agrees
  double assist_align = 16.0;
  int quality_window_log2 = 4;
  int lock_thresh = 256;
  int lock_hold = 2;
  int reacquire_thresh = 0x100;
  int gear_hold = 16;
  double analog_delay = 0.0;
  double phase_delay = 0.0;
  double crossing_offset = 0.0;
  int fir_taps = 0;
  int phase_lag = 1;
};

struct ModelBit {
  double boundary_time = 0.0;
  double level = 0.0;
  bool lock = false;
};

// Symbol timing in double precision, same steps as the RTL without quantization
class TimingModel {
 public:
  explicit TimingModel(const TimingModelConfig& config) : config_(config) {}

  // Take one derotated sample; returns true with a bit when one is dumped
  bool step(double real, double imag, double phase_rad, double centre_time, ModelBit* bit);

  bool lock() const { return lock_; }
  double quality() const { return quality_; }
  double coarse_time() const { return coarse_time_; }
  bool acquiring() const { return hist_mode_; }
  double reversal_magnitude() const { return std::abs(reversal_sum_); }
  int handovers() const { return handovers_; }

 private:
  bool reversal_agrees() const;
  double refine(double phase_rad, double centre_time, double coarse_units) const;

  TimingModelConfig config_;
  bool have_prev_ = false;
  double prev_ = 0.0;
  double amp_ = 0.0;
  double phase_ = 0.0;
  double freq_ = 0.0;
  bool strobe_ = false;
  bool hist_mode_ = true;
  int hist_bins_[16] = {};
  int hist_best_ = 0;
  double hist_pos_ = 0.0;
  int hist_total_ = 0;
  double acc_ = 0.0;
  bool start_valid_ = false;
  double start_time_ = 0.0;
  int window_bits_ = 0;
  int window_crossings_ = 0;
  double window_sum_ = 0.0;
  double quality_ = 65535.0;
  bool lock_ = false;
  bool tracking_ = false;
  int good_ = 0;
  int bad_ = 0;
  int gear_ = 0;
  double coarse_time_ = 0.0;
  double phase_history_[4] = {};
  std::complex<double> delay_line_[8] = {};
  int delay_fill_ = 0;
  std::complex<double> reversal_sum_ = 0.0;
  std::complex<double> reversal_last_ = 0.0;
  int handovers_ = 0;
};

}  // namespace qf
