// Channel stimulus generator

#include "stim/stim.h"

#include <algorithm>
#include <cmath>
#include <stdexcept>

namespace qf::stim {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kPhaseGridNs = 31.25;
constexpr double kContactMetres = 1.0;

double radians_per_ns(double hz) { return 2.0 * kPi * hz * 1e-9; }

}  // namespace

// CRC and telegram layout

uint32_t crc32_msb_first(const uint8_t* bytes, size_t count) {
  uint32_t crc = 0xFFFFFFFFu;
  for (size_t i = 0; i < count; ++i) {
    crc ^= static_cast<uint32_t>(bytes[i]) << 24;
    for (int b = 0; b < 8; ++b) crc = (crc & 0x80000000u) ? (crc << 1) ^ 0x04C11DB7u : crc << 1;
  }
  return crc ^ 0xFFFFFFFFu;
}

uint32_t payload_crc(const Payload& payload) {
  std::array<uint8_t, kPayloadBits / 8> bytes{};
  for (int j = 0; j < kPayloadWords; ++j)
    for (int b = 0; b < 8; ++b) bytes[8 * j + b] = static_cast<uint8_t>(payload[j] >> (56 - 8 * b));
  return crc32_msb_first(bytes.data(), bytes.size());
}

Payload random_payload(std::mt19937_64& rng, bool self_test) {
  Payload payload{};
  for (auto& word : payload) word = rng();

  // Keep the header out of the self-test range unless asked for
  uint64_t top = payload[0] >> 60;
  if (self_test && top != 0xF) payload[0] |= 0xFull << 60;
  if (!self_test && top == 0xF) payload[0] &= ~(1ull << 63);
  return payload;
}

uint16_t payload_header(const Payload& payload) { return static_cast<uint16_t>(payload[0] >> 48); }

int payload_bit(const Payload& payload, int index) {
  return static_cast<int>((payload[index / 64] >> (63 - index % 64)) & 1);
}

std::vector<uint8_t> telegram_bits(const Payload& payload) {
  std::vector<uint8_t> bits;
  bits.reserve(kTelegramBits);
  for (int i = 31; i >= 0; --i) bits.push_back((kSyncWord >> i) & 1);
  for (int i = 0; i < kPayloadBits; ++i) bits.push_back(static_cast<uint8_t>(payload_bit(payload, i)));
  uint32_t crc = payload_crc(payload);
  for (int i = 31; i >= 0; --i) bits.push_back((crc >> i) & 1);
  return bits;
}

int hamming_distance(uint32_t a, uint32_t b) { return __builtin_popcount(a ^ b); }

double noise_variance(double amplitude, double ebn0_db) {
  return amplitude * amplitude / 2.0 * 32.0 / std::pow(10.0, ebn0_db / 10.0);
}

// Analog path

AnalogPath AnalogPath::identity() { return AnalogPath(); }

AnalogPath AnalogPath::butterworth(int order, double cutoff_hz) {
  AnalogPath path;
  double wc = radians_per_ns(cutoff_hz);
  for (int k = 0; k < order; ++k) {
    double angle = kPi * (2.0 * k + order + 1) / (2.0 * order);
    path.poles_.push_back(wc * std::polar(1.0, angle));
  }
  path.numerator_order_ = 0;
  path.numerator_gain_ = 1.0;
  path.finish();
  return path;
}

AnalogPath AnalogPath::butterworth_with_winding(int order, double cutoff_hz, double quality) {
  AnalogPath path = butterworth(order, cutoff_hz);
  double w0 = radians_per_ns(kCarrierHz);
  double sigma = w0 / (2.0 * quality);
  double wd = w0 * std::sqrt(1.0 - 1.0 / (4.0 * quality * quality));
  path.poles_.push_back({-sigma, wd});
  path.poles_.push_back({-sigma, -wd});
  path.numerator_order_ = 1;
  path.numerator_gain_ = 1.0;
  path.finish();
  return path;
}

void AnalogPath::finish() {
  // Normalize to unit gain at the nominal carrier, then expand in partial fractions
  numerator_gain_ = 1.0;
  numerator_gain_ = 1.0 / std::abs(response(kCarrierHz));
  residues_.clear();
  for (size_t k = 0; k < poles_.size(); ++k) {
    std::complex<double> value = numerator_gain_ * std::pow(poles_[k], numerator_order_);
    for (size_t j = 0; j < poles_.size(); ++j)
      if (j != k) value /= poles_[k] - poles_[j];
    residues_.push_back(value);
  }
}

std::complex<double> AnalogPath::response(double frequency_hz) const {
  if (poles_.empty()) return 1.0;
  std::complex<double> s(0.0, radians_per_ns(frequency_hz));
  std::complex<double> value = numerator_gain_ * std::pow(s, numerator_order_);
  for (const auto& p : poles_) value /= s - p;
  return value;
}

namespace {

// Sum the phase term by term so it never wraps
double unwrapped_phase(const std::vector<std::complex<double>>& poles, int numerator_order, double frequency_hz) {
  std::complex<double> s(0.0, radians_per_ns(frequency_hz));
  double phase = numerator_order * kPi / 2.0;
  for (const auto& p : poles) phase -= std::arg(s - p);
  return phase;
}

}  // namespace

double AnalogPath::phase_delay_ns(double frequency_hz) const {
  if (poles_.empty()) return 0.0;
  return -unwrapped_phase(poles_, numerator_order_, frequency_hz) / radians_per_ns(frequency_hz);
}

double AnalogPath::group_delay_ns(double frequency_hz) const {
  if (poles_.empty()) return 0.0;
  double df = 100.0;
  double dphi = unwrapped_phase(poles_, numerator_order_, frequency_hz + df) -
                unwrapped_phase(poles_, numerator_order_, frequency_hz - df);
  return -dphi / radians_per_ns(2.0 * df);
}

double AnalogPath::crossing_delay_ns(double frequency_hz) const {
  if (poles_.empty()) return 0.0;
  double w = radians_per_ns(frequency_hz);
  std::complex<double> steady = response(frequency_hz);
  std::complex<double> jw(0.0, w);

  // Step response of H(s + jw) without the slowly decaying terms at twice the carrier, which only a
  // resonance near the carrier's negative image produces
  auto envelope = [&](double t) {
    std::complex<double> step = steady;
    for (size_t k = 0; k < poles_.size(); ++k) {
      if (std::abs(poles_[k].imag() + w) < 0.5 * w && -poles_[k].real() < 0.25 * w) continue;
      step += residues_[k] * std::exp((poles_[k] - jw) * t) / (poles_[k] - jw);
    }
    return std::real((steady - 2.0 * step) * std::conj(steady)) / std::abs(steady);
  };

  // Bracket the first sign change, then bisect
  double low = 0.0;
  double high = 0.5;
  while (envelope(high) > 0.0) {
    low = high;
    high += 0.5;
    if (high > 1e5) throw std::runtime_error("reversal envelope never crosses zero");
  }
  for (int i = 0; i < 60; ++i) {
    double mid = 0.5 * (low + high);
    if (envelope(mid) > 0.0) {
      low = mid;
    } else {
      high = mid;
    }
  }
  return 0.5 * (low + high);
}

double AnalogPath::slowest_decay() const {
  double slowest = 1e9;
  for (const auto& p : poles_) slowest = std::min(slowest, -p.real());
  return slowest;
}

// Generator

Generator::Generator(const Setup& setup)
    : setup_(setup), noise_rng_(setup.seed * 0x9E3779B97F4A7C15ull + 1), phase_rng_(setup.seed * 31 + 7) {
  if (setup_.telegrams.empty()) throw std::invalid_argument("stimulus needs at least one telegram");
  double carrier_hz = kCarrierHz + setup_.carrier_offset_hz;
  omega_ = radians_per_ns(carrier_hz);
  bit_period_ns_ = kCarrierCyclesPerBit / carrier_hz * 1e9;
  if (setup_.linewidth_hz > 0.0) phase_step_sigma_ = std::sqrt(2.0 * kPi * setup_.linewidth_hz * kPhaseGridNs * 1e-9);
  walking_ = phase_step_sigma_ > 0.0 || !setup_.phase_ramps.empty();

  // Place the field window
  field_on_ = std::max(setup_.field_on_ns, setup_.start_ns);
  field_off_ = setup_.field_off_ns >= 0.0 ? setup_.field_off_ns : 1e300;
  if (setup_.speed_kmh > 0.0) field_off_ = field_on_ + contact_ns();

  for (int c = 0; c < 3; ++c) {
    const auto& ch = setup_.channel[c];
    sigma_[c] = ch.noise ? std::sqrt(noise_variance(ch.amplitude, ch.ebn0_db)) : 0.0;
    steady_[c] = setup_.path[c].response(carrier_hz);
    double span = setup_.path[c].direct() ? 0.0 : 32.0 / setup_.path[c].slowest_decay();
    lookback_bits_[c] = static_cast<int>(std::ceil(span / bit_period_ns_)) + 1;
  }
  for (const auto& payload : setup_.telegrams) telegram_bits_.push_back(telegram_bits(payload));
  signs_.push_back(1);
}

double Generator::contact_ns() const {
  if (setup_.speed_kmh <= 0.0) return 0.0;
  return kContactMetres / (setup_.speed_kmh / 3.6) * 1e9;
}

double Generator::centre_ns() const { return field_on_ + contact_ns() / 2.0; }

double Generator::profile(double t_ns) const {
  if (setup_.speed_kmh <= 0.0) return 1.0;

  // Hold the edge values outside the window; the switching events zero the carrier there
  double x = -0.5 + (std::clamp(t_ns, field_on_, field_off_) - field_on_) / contact_ns();
  double distance = std::min(std::abs(x), 0.5);
  if (distance <= 0.25) return 1.0;
  return 1.0 - 0.75 * (distance - 0.25) / 0.25;
}

int Generator::bit_value(int64_t bit) const {
  if (bit < 0) return 0;
  int64_t preamble = setup_.preamble ? kPreambleBits : 0;
  if (bit < preamble) return 1;
  int64_t index = bit - preamble;
  const auto& bits = telegram_bits_[static_cast<size_t>((index / kTelegramBits) % telegram_bits_.size())];
  return bits[static_cast<size_t>(index % kTelegramBits)];
}

const Payload& Generator::payload_of(int64_t telegram) const {
  return setup_.telegrams[static_cast<size_t>(telegram % static_cast<int64_t>(setup_.telegrams.size()))];
}

int64_t Generator::telegram_at(double t_ns) const {
  int64_t bit = bit_at(t_ns);
  int64_t preamble = setup_.preamble ? kPreambleBits : 0;
  if (bit < preamble) return -1;
  return (bit - preamble) / kTelegramBits;
}

int Generator::sign_after(int64_t bit) {
  if (bit < 0) return 1;

  // Extend the differential state
  while (static_cast<int64_t>(signs_.size()) <= bit) {
    int64_t n = static_cast<int64_t>(signs_.size());
    signs_.push_back(static_cast<int8_t>(bit_value(n) ? -signs_.back() : signs_.back()));
  }
  return signs_[static_cast<size_t>(bit)];
}

int Generator::sign_at(int channel, double t_tx) {
  int64_t bit = bit_at(t_tx);
  int sign = sign_after(bit);
  for (double step : setup_.channel[channel].phase_steps_ns)
    if (step <= t_tx) sign = -sign;
  return sign;
}

// Carrier phase noise and the bit boundaries it moves

void Generator::extend_walk(int64_t index) const {
  if (phase_walk_.empty()) {
    phase_walk_.push_back(0.0);
    boundaries_.push_back(setup_.start_ns);
  }
  const double cycle = 2.0 * kPi * kCarrierCyclesPerBit;
  while (phase_base_ + static_cast<int64_t>(phase_walk_.size()) <= index + 1) {
    // Draw the next grid point of the walk
    int64_t k = phase_base_ + static_cast<int64_t>(phase_walk_.size()) - 1;
    double from = phase_walk_.back();
    double to = from + phase_step_sigma_ * phase_normal_(phase_rng_);
    if (!setup_.phase_ramps.empty()) to += ramp_phase(k + 1) - ramp_phase(k);
    phase_walk_.push_back(to);

    // Solve for every boundary in this grid interval, where the total phase is linear in time
    double t0 = setup_.start_ns + k * kPhaseGridNs;
    double theta0 = omega_ * (t0 - setup_.start_ns) + from;
    double slope = omega_ + (to - from) / kPhaseGridNs;
    double theta1 = theta0 + slope * kPhaseGridNs;
    int64_t next = static_cast<int64_t>(boundaries_.size());
    while (next * cycle < theta1) {
      boundaries_.push_back(t0 + (next * cycle - theta0) / slope);
      ++next;
    }
  }
}

double Generator::ramp_phase(int64_t grid) const {
  double t = setup_.start_ns + static_cast<double>(grid) * kPhaseGridNs;
  double phase = 0.0;
  for (const PhaseRamp& ramp : setup_.phase_ramps) {
    if (t <= ramp.start_ns) continue;
    double share = ramp.duration_ns > 0.0 ? std::min(1.0, (t - ramp.start_ns) / ramp.duration_ns) : 1.0;
    phase += share * ramp.degrees * kPi / 180.0;
  }
  return phase;
}

double Generator::channel_ramp(int channel, double t_tx) const {
  double phase = 0.0;
  for (const PhaseRamp& ramp : setup_.channel[channel].carrier_ramps) {
    if (t_tx <= ramp.start_ns) continue;
    double share = ramp.duration_ns > 0.0 ? std::min(1.0, (t_tx - ramp.start_ns) / ramp.duration_ns) : 1.0;
    phase += share * ramp.degrees * kPi / 180.0;
  }
  return phase;
}

double Generator::phase_noise(double t_tx) const {
  if (!walking_ || t_tx <= setup_.start_ns) return 0.0;
  double position = (t_tx - setup_.start_ns) / kPhaseGridNs;
  int64_t index = static_cast<int64_t>(position);
  extend_walk(index);

  // Keep a window of the walk behind the latest sample. The boundaries found stay.
  while (phase_walk_.size() > 4096 && phase_base_ + 2048 < index) {
    phase_walk_.pop_front();
    ++phase_base_;
  }
  if (index < phase_base_) throw std::logic_error("phase noise queried behind its window");
  double fraction = position - static_cast<double>(index);
  size_t offset = static_cast<size_t>(index - phase_base_);
  return phase_walk_[offset] * (1.0 - fraction) + phase_walk_[offset + 1] * fraction;
}

double Generator::carrier_phase(double t_tx) const {
  return omega_ * (t_tx - setup_.start_ns) + phase_noise(t_tx);
}

double Generator::boundary_ns(int64_t bit) const {
  if (!walking_ || bit <= 0) return setup_.start_ns + bit * bit_period_ns_;

  // Grow the walk until it holds this boundary
  while (static_cast<int64_t>(boundaries_.size()) <= bit) {
    int64_t last = phase_base_ + static_cast<int64_t>(phase_walk_.size()) - 1;
    extend_walk(std::max<int64_t>(last, 0) + 64);
  }
  return boundaries_[static_cast<size_t>(bit)];
}

int64_t Generator::bit_at(double t_ns) const {
  if (!walking_ || t_ns < setup_.start_ns)
    return static_cast<int64_t>(std::floor((t_ns - setup_.start_ns) / bit_period_ns_));

  // Count whole bits of the carrier's own phase
  double position = (t_ns - setup_.start_ns) / kPhaseGridNs;
  int64_t index = static_cast<int64_t>(position);
  extend_walk(index);
  if (index >= phase_base_)
    return static_cast<int64_t>(std::floor(carrier_phase(t_ns) / (2.0 * kPi * kCarrierCyclesPerBit)));
  auto after = std::upper_bound(boundaries_.begin(), boundaries_.end(), t_ns);
  return static_cast<int64_t>(after - boundaries_.begin()) - 1;
}

void Generator::recent_events(int channel, double t_tx, std::vector<Event>& events) {
  events.clear();
  if (setup_.path[channel].direct()) return;
  double horizon = t_tx - lookback_bits_[channel] * bit_period_ns_;
  auto phase_at = [&](double tau) {
    double cycles = (tau - setup_.start_ns) * omega_ / (2.0 * kPi);
    return 2.0 * kPi * (cycles - std::floor(cycles)) + phase_noise(tau) + channel_ramp(channel, tau);
  };

  // Field onset and end
  if (field_on_ <= t_tx && field_on_ > horizon)
    events.push_back({field_on_, static_cast<double>(sign_at(channel, field_on_)), phase_at(field_on_)});
  if (field_off_ <= t_tx && field_off_ > horizon)
    events.push_back({field_off_, -static_cast<double>(sign_at(channel, field_off_ - 1e-6)), phase_at(field_off_)});

  // Reversals at bit boundaries inside the field, each on a positive-going crossing
  int64_t last = bit_at(t_tx);
  for (int64_t n = std::max<int64_t>(1, last - lookback_bits_[channel]); n <= last; ++n) {
    double tau = boundary_ns(n);
    if (tau > t_tx || tau <= horizon || tau <= field_on_ || tau >= field_off_) continue;
    if (!bit_value(n)) continue;
    double before = sign_at(channel, tau - 1e-6);
    events.push_back({tau, -2.0 * before, phase_at(tau)});
  }

  // Phase steps of this channel
  for (double tau : setup_.channel[channel].phase_steps_ns) {
    if (tau > t_tx || tau <= horizon || tau <= field_on_ || tau >= field_off_) continue;
    events.push_back({tau, -2.0 * sign_at(channel, tau - 1e-6), phase_at(tau)});
  }
}

double Generator::analog(int channel, double t_ns) {
  const auto& ch = setup_.channel[channel];
  double t_tx = t_ns - ch.delay_ns;
  if (t_tx < field_on_) return ch.dc_offset;

  // Steady state of the carrier through the path
  double level = 0.0;
  if (t_tx < field_off_) {
    double cycles = (t_tx - setup_.start_ns) * omega_ / (2.0 * kPi);
    // Take a channel ramp through the path as steady, because it turns the phase over many bits
    double theta = 2.0 * kPi * (cycles - std::floor(cycles)) + phase_noise(t_tx) + channel_ramp(channel, t_tx);
    level = sign_at(channel, t_tx) * std::imag(steady_[channel] * std::polar(1.0, theta));
  }
  if (setup_.path[channel].direct()) return ch.amplitude * profile(t_tx) * level + ch.dc_offset;

  // Transients of recent switching events, evaluated exactly
  recent_events(channel, t_tx, scratch_);
  const auto& poles = setup_.path[channel].poles();
  const auto& residues = setup_.path[channel].residues();
  for (const Event& event : scratch_) {
    std::complex<double> sum = 0.0;
    double age = t_tx - event.time;
    for (size_t k = 0; k < poles.size(); ++k) {
      const auto& p = poles[k];
      sum += residues[k] * (omega_ * std::cos(event.phase) + p * std::sin(event.phase)) / (p * p + omega_ * omega_) *
             std::exp(p * age);
    }
    level += event.weight * sum.real();
  }
  return ch.amplitude * profile(t_tx) * level + ch.dc_offset;
}

std::array<int, 3> Generator::sample(uint64_t tick) {
  double t_ns = static_cast<double>(tick) * kTickNs;
  std::array<int, 3> codes{};
  for (int c = 0; c < 3; ++c) {
    const auto& ch = setup_.channel[c];
    double noise = normal_(noise_rng_) * sigma_[c];

    // Add the ADC's own floor, which keeps a silent input from reading one constant code
    if (ch.floor_rms > 0.0) noise += normal_(noise_rng_) * ch.floor_rms;
    bool faulted = ch.fault != Fault::None && t_ns >= ch.fault_start_ns;

    // Form the analog value with the channel's fault
    double value = 0.0;
    if (faulted && ch.fault == Fault::NoSignal) {
      value = ch.dc_offset;
    } else if (faulted && ch.fault == Fault::NoiseOnly) {
      value = ch.dc_offset + noise;
    } else if (faulted && ch.fault == Fault::Overdrive) {
      value = (analog(c, t_ns) - ch.dc_offset) * ch.overdrive + ch.dc_offset + noise;
    } else {
      value = analog(c, t_ns) + noise;
    }

    // Quantize with saturation
    int code = static_cast<int>(std::lround(value));
    code = std::clamp(code, kAdcMin, kAdcMax);
    if (faulted && ch.fault == Fault::StuckBit) {
      unsigned raw = static_cast<unsigned>(code) & 0xFFFu;
      raw = ch.stuck_value ? (raw | (1u << ch.stuck_bit)) : (raw & ~(1u << ch.stuck_bit));
      code = (raw & 0x800u) ? static_cast<int>(raw) - 4096 : static_cast<int>(raw);
    }
    if (faulted && ch.fault == Fault::FrozenWord) {
      if (!frozen_valid_[c]) {
        frozen_code_[c] = code;
        frozen_valid_[c] = true;
      }
      code = frozen_code_[c];
    }
    codes[c] = code;
  }
  return codes;
}

}  // namespace qf::stim
