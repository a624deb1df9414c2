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
  bool zero_data = false;  // every bit after the preamble a zero, which sends no reversal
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
  int kp_trk_shift = 4;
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

  // Strobe slaved to the carrier reference while the carrier loop is locked
  bool slave = false;
  int confirm_window_log2 = 5;
  int move_window_log2 = 7;
  int move_margin = 8;  // 1/64 running amplitude per counted reversal

  // Departure limits in units, 0 for none. Only the two-bit limit is built, the others are study
  // options that the hardware does not have.
  double departure_limit = 4.0;  // over the running bit and the bit before it
  double drift_limit = 0.0;      // since confirmation, against the rate held at confirmation
  double slow_limit = 0.0;       // leaked by 2^-slow_shift per sample
  int slow_shift = 10;

  // Watch of a confirmed candidate. The sums with a floor at zero are built, the blocks of
  // 2^watch_log2 counted reversals are a study option that the hardware does not have.
  int watch_rule = 1;     // 0 none, 1 sums with a floor, 2 blocks
  int watch_log2 = 5;     // limit of a sum in quarter running amplitudes, 2^n (block length with blocks)
  int watch_margin = 0;   // 1/64 running amplitude per counted reversal

  // Exit on far crossings per exit window instead of two bad quality windows
  bool far_exit = false;
  int exit_window_log2 = 8;
  double exit_far = 16.0;
  int exit_thresh = 180;
};

struct MoveWindow {
  double late_score = 0.0;  // gate values against the reversals
  double early_score = 0.0;
  double amplitude_sum = 0.0;  // running amplitude at each counted reversal
  int reversals = 0;
  bool confirm = false;  // confirmation window, decided on the mean crossing error
  double crossing_mean = 0.0;  // units, confirmation windows only
  int crossings = 0;
  int direction = 0;  // +1 strobe moved later, -1 earlier
  bool positive = false;  // the gate sums confirmed the candidate in this window
};

struct ModelBit {
  double boundary_time = 0.0;
  double level = 0.0;
  bool lock = false;  // timing lock and a confirmed candidate when the stamp was formed
};

// Symbol timing in double precision, same steps as the RTL without quantization
class TimingModel {
 public:
  explicit TimingModel(const TimingModelConfig& config) : config_(config) {}

  // Take one derotated sample; returns true with a bit when one is dumped
  bool step(double real, double imag, double phase_rad, double centre_time, ModelBit* bit) {
    return step(real, imag, phase_rad, centre_time, bit, false);
  }
  // As above, with the carrier loop's lock, which slaves the strobe when enabled
  bool step(double real, double imag, double phase_rad, double centre_time, ModelBit* bit, bool carrier_lock);

  // Displace the strobe by the given units at the next sample, as a fault would
  void displace(double units) { displace_ += units; }
  // Change the delays or the crossing offset from the next sample on
  void set_delays(double analog_delay, double phase_delay, double crossing_offset);
  bool slaved() const { return slaved_; }
  bool confirmed() const { return confirmed_; }
  int gate_withdrawals() const { return gate_withdrawals_; }
  int move_withdrawals() const { return move_withdrawals_; }
  int departure_withdrawals() const { return departure_withdrawals_; }
  int watch_withdrawals() const { return watch_withdrawals_; }
  int moves() const { return moves_; }
  int slavings() const { return slavings_; }
  double bit_phase() const { return phase_; }
  // Move windows closed since the last call
  std::vector<MoveWindow> take_move_windows() {
    std::vector<MoveWindow> taken;
    taken.swap(move_windows_);
    return taken;
  }

  bool lock() const { return lock_; }
  double quality() const { return quality_; }
  double coarse_time() const { return coarse_time_; }
  bool acquiring() const { return hist_mode_; }
  double reversal_magnitude() const { return std::abs(reversal_sum_); }
  int handovers() const { return handovers_; }
  // Boundary of the reversal sum against the bit phase, in units within half a bit either way
  double reversal_position() const {
    double position = std::fmod(std::arg(reversal_last_) * 128.0 / 3.14159265358979323846 - 64.0 + 768.0, 256.0);
    return position >= 128.0 ? position - 256.0 : position;
  }

 private:
  bool reversal_agrees() const;
  void open_window(bool confirm);
  void release();
  double refine(double phase_rad, double centre_time, double coarse_units) const;

  TimingModelConfig config_;
  bool have_prev_ = false;
  double prev_ = 0.0;
  double amp_ = 0.0;
  double phase_ = 0.0;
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

  bool slaved_ = false;
  bool confirmed_ = false;
  bool resnap_ = false;
  double departure_ = 0.0;         // reference departure from its mean rate over the running bit
  double departure_before_ = 0.0;  // and over the bit before it
  double drift_ = 0.0;             // reference drift since confirmation against the held rate
  double held_rate_ = 0.0;
  double slow_departure_ = 0.0;    // departure from the mean rate with a leak
  int gate_withdrawals_ = 0;
  int move_withdrawals_ = 0;
  int departure_withdrawals_ = 0;
  int watch_withdrawals_ = 0;
  bool watch_pending_ = false;  // a watch withdrawal opens a confirmation window at the next sample
  double watch_late_ = 0.0;
  double watch_early_ = 0.0;
  double watch_amplitude_ = 0.0;
  int watch_reversals_ = 0;
  bool start_locked_ = false;
  int slavings_ = 0;
  double rate_ = 0.0;
  double displace_ = 0.0;
  int move_pending_ = 0;
  int moves_ = 0;
  int move_bits_ = 0;
  int window_log2_ = 0;  // length and margin of the open move window
  int window_margin_ = 0;
  MoveWindow move_ = {};
  double crossing_sum_ = 0.0;
  double soft_before_ = 0.0;
  double gate_samples_[4] = {};  // real parts of samples b-2 to b+1 around the last strobe b
  int gate_fill_ = -1;           // samples taken since the strobe, -1 when no gate is open
  double gate_fraction_ = 0.0;
  double gate_new_ = 0.0;  // interpolated half a sample after the boundary
  double gate_old_ = 0.0;  // and half a sample before it
  bool gate_ready_ = false;
  double history_real_[2] = {};
  std::vector<MoveWindow> move_windows_;
  int exit_bits_ = 0;
  int exit_far_count_ = 0;
};

}  // namespace qf
