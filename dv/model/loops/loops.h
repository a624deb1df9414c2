// Double-precision model of the carrier and timing loops

#pragma once

#include <array>
#include <complex>
#include <cstdint>
#include <deque>
#include <vector>

namespace qf::loops {

struct LoopConfig {
  int dc_shift = 10;
  int fir_taps = 76;
  double fir_cutoff_hz = 1.25e6;
  bool rtl_fir = false;  // take the front end's own coefficients instead of the windowed sinc

  // Carrier loop on the doubled phase, gains as powers of two per sample
  int cr_kp_acq_shift = 4;
  int cr_ki_acq_shift = 10;
  int cr_kp_trk_shift = 6;
  int cr_ki_trk_shift = 14;
  int cr_window_bits = 16;
  double cr_enter = 0.5;
  double cr_exit = 0.25;
  int cr_enter_hold = 2;
  int cr_exit_hold = 4;
  int cr_gear_hold = 4;

  // Timing loop on crossing positions, in samples
  int st_kp_acq_shift = 2;
  int st_ki_acq_shift = 8;
  int st_kp_trk_shift = 4;
  int st_ki_trk_shift = 12;
  int st_hist_crossings = 16;
  double st_window_samples = 4.0;
  int st_quality_bits = 16;
  double st_lock_samples = 1.0;
  int st_lock_hold = 4;
  int st_gear_hold = 8;
  double st_step_fraction = 0.25;

  // Quality windows as the RTL forms them: mean |error| of the crossings within the quality
  // span, in 1/256 sample, over windows of 16 bits
  double st_quality_span_samples = 3.0;
  bool st_wait_for_carrier = true;

  // Lock decision of the RTL instead of the model's own detector: entry on quality windows, exit
  // on far crossings per exit window, and a new histogram on each loss
  bool rtl_lock = false;
  int lock_thresh = 256;
  int lock_hold = 2;
  int reacquire_thresh = 256;
  int exit_window_bits = 256;
  int exit_far = 16;  // 1/16 sample
  int exit_thresh = 180;
  int exit_hold = 1;
};

struct QualityWindow {
  int value = 0;      // 1/256 sample, 65535 for a window without a crossing
  bool locked = false;  // model timing lock at the end of the window
  int64_t end_sample = 0;  // I/Q sample count at the end of the window
  double boundary = 0.0;   // boundary phase at the end of the window, samples into the bit
  std::vector<uint8_t> errors;  // |error| of each crossing within the span, in 1/16 sample
};

// One channel from ADC codes to lock decisions, evaluated once per bit for the detectors
class ChannelLoops {
 public:
  explicit ChannelLoops(const LoopConfig& config = LoopConfig());

  // Feed one ADC sample (32 MS/s)
  void adc(int code);

  bool carrier_locked() const { return cr_locked_; }
  bool timing_locked() const { return st_locked_; }
  int64_t iq_samples() const { return iq_count_; }
  double frequency_hz() const;            // carrier offset estimate
  double boundary_phase() const { return st_phase_; }  // samples into the bit, 0 to 16
  const std::vector<QualityWindow>& quality_windows() const { return quality_windows_; }
  // I/Q sample counts at which the RTL lock decision declared and dropped lock
  const std::vector<int64_t>& lock_entries() const { return lock_entries_; }
  const std::vector<int64_t>& lock_exits() const { return lock_exits_; }

 private:
  void iq(std::complex<double> z);
  void carrier(std::complex<double> z);
  void timing(double real);
  void bit_end();
  void rtl_window(int value);
  void rtl_bit();
  void restart_histogram();

  LoopConfig config_;
  std::vector<double> taps_;
  std::deque<std::complex<double>> history_;
  double dc_ = 0.0;
  int64_t adc_count_ = 0;
  int64_t iq_count_ = 0;

  double theta2_ = 0.0;
  double freq2_ = 0.0;
  bool cr_tracking_ = false;
  bool cr_locked_ = false;
  int cr_hold_ = 0;
  int cr_gear_ = 0;
  std::deque<double> cr_bit_means_;
  double cr_bit_sum_ = 0.0;
  int cr_bit_count_ = 0;

  double previous_real_ = 0.0;
  double amplitude_ = 0.0;
  std::vector<double> first_crossings_;
  bool st_acquired_ = false;
  bool st_tracking_ = false;
  bool st_locked_ = false;
  double st_phase_ = 0.0;
  double st_freq_ = 0.0;
  int st_hold_ = 0;
  int st_gear_ = 0;
  double st_error_sum_ = 0.0;
  int st_error_count_ = 0;
  std::deque<double> st_bit_errors_;
  int sample_in_bit_ = 0;

  double window_sum_ = 0.0;
  int window_count_ = 0;
  std::vector<uint8_t> window_errors_;
  int window_bits_ = 0;
  std::vector<QualityWindow> quality_windows_;

  int rtl_good_ = 0;
  int rtl_exit_bits_ = 0;
  int rtl_far_ = 0;
  int rtl_exit_bad_ = 0;
  std::vector<int64_t> lock_entries_;
  std::vector<int64_t> lock_exits_;
};

}  // namespace qf::loops
