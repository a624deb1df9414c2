// Channel stimulus generator

#pragma once

#include <array>
#include <complex>
#include <cstdint>
#include <deque>
#include <random>
#include <vector>

namespace qf::stim {

constexpr double kTickNs = 3.125;
constexpr double kCarrierHz = 4.0e6;
constexpr int kCarrierCyclesPerBit = 8;
constexpr int kPreambleBits = 56;
constexpr int kTelegramBits = 1024;
constexpr int kPayloadBits = 960;
constexpr int kPayloadWords = 15;
constexpr uint32_t kSyncWord = 0xCF74284Fu;
constexpr int kAdcMax = 2047;
constexpr int kAdcMin = -2048;

// Telegram content

// Payload word j holds P[959-64j : 896-64j], so the header is in bits 63:48 of word 0
using Payload = std::array<uint64_t, kPayloadWords>;

uint32_t crc32_msb_first(const uint8_t* bytes, size_t count);
uint32_t payload_crc(const Payload& payload);
Payload random_payload(std::mt19937_64& rng, bool self_test = false);
uint16_t payload_header(const Payload& payload);
int payload_bit(const Payload& payload, int index_from_first_sent);
// The 1,024 bits of a telegram in the order sent
std::vector<uint8_t> telegram_bits(const Payload& payload);
int hamming_distance(uint32_t a, uint32_t b);

// Analog path of one channel as a rational transfer function with distinct poles

class AnalogPath {
 public:
  // Butterworth low-pass normalized to unit gain at the carrier
  static AnalogPath butterworth(int order, double cutoff_hz);
  // The low-pass in cascade with a resonant winding tuned to the carrier
  static AnalogPath butterworth_with_winding(int order, double cutoff_hz, double quality);
  static AnalogPath identity();

  std::complex<double> response(double frequency_hz) const;
  double group_delay_ns(double frequency_hz) const;
  double phase_delay_ns(double frequency_hz) const;
  // Time from a reversal at the input to the zero crossing of the output's in-phase envelope,
  // taken against the steady carrier phase before the reversal
  double crossing_delay_ns(double frequency_hz) const;

  bool direct() const { return poles_.empty(); }
  const std::vector<std::complex<double>>& poles() const { return poles_; }
  const std::vector<std::complex<double>>& residues() const { return residues_; }
  double slowest_decay() const;  // smallest |Re p| in 1/ns

 private:
  std::vector<std::complex<double>> poles_;      // in 1/ns
  std::vector<std::complex<double>> residues_;   // partial fractions of H(s), s in 1/ns
  int numerator_order_ = 0;
  double numerator_gain_ = 1.0;
  void finish();
};

// Carrier phase ramp, linear over its duration. A ramp of the transponder moves the bit boundaries
// with it, as the phase noise does, while a ramp of one channel's carrier leaves them in place.
struct PhaseRamp {
  double start_ns = 0.0;         // transmitter time
  double duration_ns = 0.0;
  double degrees = 0.0;
};

// Channel faults applied at the ADC

enum class Fault { None, StuckBit, FrozenWord, NoiseOnly, Overdrive, NoSignal };

struct ChannelSetup {
  double amplitude = 1000.0;     // carrier amplitude in ADC codes at the plateau
  double delay_ns = 0.0;         // pure delay of the path
  double dc_offset = 0.0;        // ADC codes
  bool noise = true;
  double ebn0_db = 12.0;         // referred to the amplitude above
  double floor_rms = 0.0;        // the ADC's own noise in codes, on whether or not `noise` is set
  Fault fault = Fault::None;
  double fault_start_ns = 0.0;   // fault applies from this time
  int stuck_bit = 0;
  int stuck_value = 1;
  double overdrive = 4.0;        // amplitude factor for Fault::Overdrive
  std::vector<double> phase_steps_ns;  // 180 degree steps of this channel's carrier (transmitter time)
  std::vector<PhaseRamp> carrier_ramps;  // ramps of this channel's carrier alone, the boundaries stay
};

struct Setup {
  double carrier_offset_hz = 0.0;
  double linewidth_hz = 0.0;     // phase noise as a Wiener process of this Lorentzian width
  std::vector<PhaseRamp> phase_ramps;  // common to the three channels
  double start_ns = 1000.0;      // first bit of the preamble at the antenna plane
  double field_on_ns = -1.0;     // field onset, below start_ns means at start_ns
  double field_off_ns = -1.0;    // field end, negative means never
  double speed_kmh = 0.0;        // above zero applies the passage profile from onset
  bool preamble = true;
  std::vector<Payload> telegrams;  // repeated in turn after the preamble
  std::array<ChannelSetup, 3> channel;
  std::array<AnalogPath, 3> path = {AnalogPath::butterworth(4, 11.0e6), AnalogPath::butterworth(4, 11.0e6),
                                    AnalogPath::butterworth(4, 11.0e6)};
  uint64_t seed = 1;
};

// Noise variance per sample for a carrier of amplitude A at the given Eb/N0
double noise_variance(double amplitude, double ebn0_db);

class Generator {
 public:
  explicit Generator(const Setup& setup);

  // ADC codes of all three channels for a strobe at the given tick
  std::array<int, 3> sample(uint64_t tick);
  // The analog voltage before noise and quantization, in ADC codes
  double analog(int channel, double t_ns);

  // Truth at the antenna plane, in ns from testbench time zero
  // Boundaries follow the transponder's own carrier, phase noise included, so with phase noise
  // on they wander off the nominal grid of bit_period_ns()
  double bit_period_ns() const { return bit_period_ns_; }
  double boundary_ns(int64_t bit) const;
  int64_t bit_at(double t_ns) const;  // index of the bit on air, boundaries inclusive
  double sync_ns(int64_t telegram) const {
    return boundary_ns((setup_.preamble ? kPreambleBits : 0) + telegram * kTelegramBits);
  }
  double field_on_ns() const { return field_on_; }
  double field_off_ns() const { return field_off_; }
  double centre_ns() const;       // passage centre, x = 0
  double contact_ns() const;      // 1 m over the speed
  double profile(double t_ns) const;  // field amplitude factor at the antenna plane
  int bit_value(int64_t bit) const;   // bit sent at this index, 0 before the first
  int64_t telegram_at(double t_ns) const;  // index of the telegram on air, -1 in the preamble
  const Payload& payload_of(int64_t telegram) const;

  const Setup& setup() const { return setup_; }
  // Add a ramp of one channel's carrier while running. It must start after every sample taken.
  void add_carrier_ramp(int channel, const PhaseRamp& ramp) { setup_.channel[channel].carrier_ramps.push_back(ramp); }
  double noise_sigma(int channel) const { return sigma_[channel]; }

 private:
  int sign_after(int64_t bit);
  int sign_at(int channel, double t_tx);
  double phase_noise(double t_tx) const;
  double ramp_phase(int64_t grid) const;  // summed ramps at a point of the phase grid, in rad
  double carrier_phase(double t_tx) const;  // total phase since the first boundary, in rad
  double channel_ramp(int channel, double t_tx) const;  // the channel's own carrier ramps, in rad
  void extend_walk(int64_t index) const;

  struct Event {
    double time;
    double weight;
    double phase;
  };
  void recent_events(int channel, double t_tx, std::vector<Event>& events);

  Setup setup_;
  double omega_ = 0.0;           // rad per ns
  double bit_period_ns_ = 0.0;
  double field_on_ = 0.0;
  double field_off_ = 0.0;
  std::array<double, 3> sigma_{};
  std::array<std::complex<double>, 3> steady_{};
  std::array<int, 3> lookback_bits_{};
  std::vector<int8_t> signs_;
  std::vector<std::vector<uint8_t>> telegram_bits_;
  std::mt19937_64 noise_rng_;
  std::normal_distribution<double> normal_{0.0, 1.0};

  // Phase walk and the boundaries found so far. They grow on demand from any query, const ones
  // included, and the walk draws from its own generator so the result never depends on query order.
  mutable std::mt19937_64 phase_rng_;
  mutable std::normal_distribution<double> phase_normal_{0.0, 1.0};
  mutable std::deque<double> phase_walk_;
  mutable int64_t phase_base_ = 0;
  mutable std::vector<double> boundaries_;
  double phase_step_sigma_ = 0.0;
  bool walking_ = false;         // phase noise or ramps, so the boundaries leave the nominal grid
  std::array<bool, 3> frozen_valid_{};
  std::array<int, 3> frozen_code_{};
  std::vector<Event> scratch_;
};

}  // namespace qf::stim
