// Carrier recovery loop model

#pragma once

#include <complex>
#include <cstdint>
#include <random>
#include <vector>

namespace qf {

using Complex = std::complex<double>;

constexpr double kSampleRate = 8.0e6;
constexpr double kCarrierHz = 4.0e6;
constexpr int kSamplesPerBit = 16;

// Loop settings in the units of the configuration fields
struct CarrierSettings {
  int kp_acq_shift = 4;
  int ki_acq_shift = 10;
  int kp_trk_shift = 6;
  int ki_trk_shift = 14;
  int lock_window_log2 = 4;
  int lock_enter_thresh = 0x4000;
  int lock_exit_thresh = 0x2000;
  int lock_enter_hold = 2;
  int lock_exit_hold = 4;
  int gear_hold = 4;
  uint32_t freq_clamp = 0;
};

// Reset values of the configuration fields
CarrierSettings carrier_reset_settings();

// Doubled tone frequency word for a carrier offset in Hz
uint32_t carrier_freq_word(double offset_hz);

struct CarrierOutput {
  Complex derotated;
  double reference_cycles = 0.0;
  double error_cycles = 0.0;
  bool lock = false;
  bool tracking = false;
  bool lock_loss = false;
  bool window_end = false;
  double lock_metric = 0.0;
};

// Double-precision loop with the same windows, gears and counters as the hardware
class CarrierModel {
 public:
  explicit CarrierModel(const CarrierSettings& settings) : settings_(settings) {}

  void reset();
  // Return to acquisition as the restart input does. The integrator, the lock window and the
  // lock state clear, and the NCO phase and the lock-loss count stay.
  void restart();
  CarrierOutput step(Complex sample);

  bool lock() const { return lock_; }
  bool tracking() const { return tracking_; }
  double lock_metric() const { return lock_metric_; }
  double freq_cycles() const { return freq_; }
  uint64_t lock_loss_count() const { return lock_loss_count_; }
  void set_freq_cycles(double freq) { freq_ = freq; }
  void set_phase_cycles(double doubled_phase) { phase_ = doubled_phase; }

 private:
  CarrierSettings settings_;
  double phase_ = 0.0;
  double freq_ = 0.0;
  uint64_t lock_count_ = 0;
  double lock_sum_ = 0.0;
  int enter_run_ = 0;
  int exit_run_ = 0;
  int held_windows_ = 0;
  bool lock_ = false;
  bool tracking_ = false;
  double lock_metric_ = 0.0;
  uint64_t lock_loss_count_ = 0;
};

// Slip detector settings in the units of the configuration fields (threshold and floor in
// sixteenths of the mean |Im|)
struct SlipSettings {
  int window_log2 = 5;
  int thresh = 102;
  int snr_floor = 38;
};

SlipSettings slip_reset_settings();

// Double-precision model of the hardware slip detector. Each bit is summed in pairs of samples,
// and bit k is tested when bit k+2 ends. The pairs after each split are turned back by half the
// angle of the summed unit vectors of the doubled-phase error over bits k+1 and k+2. The margin of
// a split is the smaller magnitude of its two sides when their signs are opposite, and 0
// otherwise. The bit is flagged when the margins of two neighbouring splits add up to more than
// twice the limit.
class SlipDetector {
 public:
  explicit SlipDetector(const SlipSettings& settings) : settings_(settings) {}

  void reset();

  // Take one derotated sample with its doubled-phase error. first marks the first sample of a
  // bit and armed the carrier and timing lock. Returns true when the bit tested at this sample
  // holds a slip.
  bool step(Complex derotated, double error_cycles, bool first, bool armed);

  double noise_mean() const { return noise_; }
  double level_mean() const { return level_; }
  bool decided() const { return decided_; }

  // Largest sum of two neighbouring margins of the bit last tested, in sixteenths of the noise mean
  double statistic() const { return statistic_; }

 private:
  static constexpr int kPairs = 8;

  struct Bit {
    Complex pairs[kPairs];
    Complex unit;
    double noise = 0.0;
    int samples = 0;
    bool armed = false;
    bool above_floor = false;
  };

  double test() const;

  SlipSettings settings_;
  Bit bits_[3];
  int started_ = 0;
  double noise_ = 0.0;
  double level_ = 0.0;
  double statistic_ = 0.0;
  bool decided_ = false;
};

// Reference slip detector: the likelihood ratio of a slip against no slip, averaged over the
// step position. Bit k is decided when bit k+2 ends. The step angle modulo 180 degrees is half
// the angle of the summed squared samples of bits k+1 and k+2. With B(s) and A(s) the real
// parts of the sums before and after split s, the latter turned back by that angle, the
// statistic is
//   ln sum_s cosh(g (B(s) - A(s))) - ln sum_s cosh(g (B(s) + A(s)))
// over the splits s = 1 to n - 1 of an n-sample bit, where g is the gain below.
struct LikelihoodSettings {
  double gain = 0.0;
  double threshold = 0.0;
};

// Gain for a signal amplitude and a white noise sigma per complex sample before the filter,
// 0.2 of the amplitude over the noise variance per real dimension
double likelihood_gain(double amplitude, double noise_sigma);

class SlipLikelihood {
 public:
  explicit SlipLikelihood(const LikelihoodSettings& settings) : settings_(settings) {}

  void reset();

  // Take one derotated sample. first marks the first sample of a bit and armed the carrier and
  // timing lock. Returns true when a bit has been decided, with its statistic in statistic().
  bool step(Complex derotated, bool first, bool armed);

  double statistic() const { return statistic_; }
  bool slip() const { return statistic_ > settings_.threshold; }

 private:
  struct Bit {
    std::vector<Complex> samples;
    bool armed = false;
  };

  double decide() const;

  LikelihoodSettings settings_;
  Bit bits_[3];
  int started_ = 0;
  double statistic_ = 0.0;
};

// Baseband stimulus as seen at the front-end output
struct SourceSettings {
  double ebn0_db = 10.0;
  double offset_hz = 0.0;
  double phase_rad = 0.0;
  double amplitude = 1.0;
  bool signal_on = true;
  bool noise_on = true;
  uint64_t seed = 1;
};

class BasebandSource {
 public:
  explicit BasebandSource(const SourceSettings& settings);

  Complex next();
  void step_phase(double radians) { phase_step_ += radians; }
  void set_signal(bool on) { settings_.signal_on = on; }
  void set_amplitude(double amplitude) { settings_.amplitude = amplitude; }
  double carrier_phase_rad() const;
  uint64_t samples() const { return sample_; }
  double noise_sigma() const { return noise_sigma_; }
  double filter_power_gain() const { return filter_power_; }
  uint64_t bit_index() const { return bit_index_; }
  // Time from the start of the bit to the next sample, and the bit length, both in samples
  double bit_position() const;
  double bit_samples() const;
  int filter_delay() const { return static_cast<int>(taps_.size() / 2); }

 private:
  SourceSettings settings_;
  std::mt19937_64 rng_;
  std::normal_distribution<double> normal_;
  std::vector<double> taps_;
  std::vector<Complex> history_;
  size_t head_ = 0;
  uint64_t sample_ = 0;
  double noise_sigma_ = 0.0;
  double filter_power_ = 0.0;
  double phase_step_ = 0.0;
  double onset_cycles_ = 0.0;
  uint64_t bit_index_ = 0;
  bool data_flip_ = false;
  bool onset_seen_ = false;
};

// Low-pass filter standing in for the front-end decimation filter
std::vector<double> noise_filter_taps();

}  // namespace qf
