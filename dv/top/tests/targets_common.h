// Shared helpers of the target tests

#pragma once

#include <algorithm>
#include <cmath>
#include <memory>
#include <vector>

#include "../../../sw/qf_regs.h"
#include "harness/harness.h"
#include "stim/stim.h"

namespace qf::targets {

// Requirement figures
constexpr double kStampRmsNs = 25.0;
constexpr double kNoiseFreeTicks = 1.0;
constexpr double kLossTargetPb = 1e-2;
constexpr double kLossMarginDb = 1.0;
constexpr int kAcquisitionBits = 96;
constexpr double kAcquisitionShare = 0.95;
constexpr double kCentreRmsShare = 0.005;

struct ChannelStatus {
  bool carrier_lock = false;
  bool timing_lock = false;
  unsigned carrier_losses = 0;
  unsigned slips = 0;
  unsigned timing_losses = 0;
  unsigned frame_state = 0;
  unsigned syncs = 0;
};

inline ChannelStatus read_status(Harness& tb, int channel) {
  ChannelStatus status;
  uint32_t cr = tb.apb_read(QF_CR_STATUS_OFFSET(channel));
  uint32_t cr_count = tb.apb_read(QF_CR_COUNT_OFFSET(channel));
  uint32_t st = tb.apb_read(QF_ST_STATUS_OFFSET(channel));
  uint32_t st_count = tb.apb_read(QF_ST_COUNT_OFFSET(channel));
  uint32_t fr = tb.apb_read(QF_FR_STATUS_OFFSET(channel));
  status.carrier_lock = (cr & QF_CR_STATUS_LOCK_MASK) != 0;
  status.timing_lock = (st & QF_ST_STATUS_LOCK_MASK) != 0;
  status.carrier_losses = (cr_count & QF_CR_COUNT_LOCK_LOSS_MASK) >> QF_CR_COUNT_LOCK_LOSS_LSB;
  status.slips = (cr_count & QF_CR_COUNT_SLIP_MASK) >> QF_CR_COUNT_SLIP_LSB;
  status.timing_losses = (st_count & QF_ST_COUNT_LOCK_LOSS_MASK) >> QF_ST_COUNT_LOCK_LOSS_LSB;
  status.frame_state = (fr & QF_FR_STATUS_STATE_MASK) >> QF_FR_STATUS_STATE_LSB;
  status.syncs = (fr & QF_FR_STATUS_SYNC_MASK) >> QF_FR_STATUS_SYNC_LSB;
  return status;
}

// Configure each channel's analog delays and crossing offset from the generator's path and apply them
inline void configure_delays(Harness& tb, const stim::Setup& setup) {
  for (int c = 0; c < kChannels; ++c) {
    const auto& path = setup.path[c];
    double group = path.group_delay_ns(stim::kCarrierHz) + setup.channel[c].delay_ns;
    double phase = path.phase_delay_ns(stim::kCarrierHz) + setup.channel[c].delay_ns;
    double crossing = path.group_delay_ns(stim::kCarrierHz) - path.crossing_delay_ns(stim::kCarrierHz);
    uint32_t analog = static_cast<uint32_t>(std::lround(group / kTickNs)) & 0xFFFF;
    uint32_t phase_ticks = static_cast<uint32_t>(std::lround(phase / kTickNs)) & 0xFFFF;
    uint32_t crossing_ticks = static_cast<uint32_t>(std::lround(crossing / kTickNs)) & 0xFFFF;
    uint32_t value = (analog << QF_CHAN_DELAY_ANALOG_LSB) | (phase_ticks << QF_CHAN_DELAY_PHASE_LSB);
    tb.checker().check(!tb.apb_write(QF_CHAN_DELAY_OFFSET(c), value), "channel %d delay write refused", c);
    tb.checker().check(!tb.apb_write(QF_CHAN_CROSSING_OFFSET(c), crossing_ticks << QF_CHAN_CROSSING_OFFSET_LSB),
                       "channel %d crossing offset write refused", c);
    if (c == 0)
      tb.checker().progress("channel 0 path: group delay %.1f ticks, phase delay %.1f ticks, crossing offset %.1f ticks",
                            group / kTickNs, phase / kTickNs, crossing / kTickNs);
  }
  tb.checker().check(!tb.apb_write(QF_CTRL_OFFSET, QF_CTRL_APPLY_MASK), "apply write refused");
  bool applied = tb.step_until([&] { return (tb.apb_read(QF_CFG_STATUS_OFFSET) & QF_CFG_STATUS_APPLY_PENDING_MASK) == 0; },
                               20000);
  tb.checker().check(applied, "configuration not applied within 20000 cycles");
}

// Cycles by which the block's time lags the testbench count. The time base reads 0 for three
// cycles after reset and then counts from 1, so from cycle 2 on it is two ticks behind.
inline int64_t time_offset(Harness& tb) {
  uint64_t setup = tb.cycle();
  uint32_t time = tb.apb_read(QF_TIME_LO_OFFSET);
  int64_t offset = static_cast<int64_t>(setup) - static_cast<int64_t>(time);
  tb.checker().progress("time base reads %u in cycle %llu", time, static_cast<unsigned long long>(setup));
  tb.checker().check(setup >= 2 && offset == 2, "time base %lld cycles behind the testbench count, expected 2",
                     static_cast<long long>(offset));
  return offset;
}

// Feed the generator's samples to the ADC pins, one tick per cycle
inline void attach(Harness& tb, stim::Generator& generator) {
  tb.set_adc_source([&generator](uint64_t cycle) { return generator.sample(cycle); });
}

// A standard setup: one random telegram repeated, the default low-pass path on every channel
inline stim::Setup base_setup(std::mt19937_64& rng, double ebn0_db, double offset_hz) {
  stim::Setup setup;
  setup.telegrams.push_back(stim::random_payload(rng));
  setup.carrier_offset_hz = offset_hz;
  setup.linewidth_hz = 10.0;
  setup.start_ns = 20000.0 + std::uniform_real_distribution<double>(0.0, 2000.0)(rng);
  setup.seed = rng();
  // Scale the carrier so that the noise peaks stay inside the ADC range. The front end counts
  // full-scale samples, and the safety monitor masks a channel that clips.
  double sigma_per_amplitude = std::sqrt(16.0 / std::pow(10.0, ebn0_db / 10.0));
  double amplitude = (stim::kAdcMax + 1) / (1.0 + 4.5 * sigma_per_amplitude);
  for (int c = 0; c < kChannels; ++c) {
    setup.channel[c].amplitude = amplitude * (1.0 - 0.1 * c);
    setup.channel[c].ebn0_db = ebn0_db;
    setup.channel[c].delay_ns = 5.0 + 3.0 * c;
    setup.channel[c].dc_offset = 3.0 - 2.0 * c;
  }
  return setup;
}

inline double random_offset(std::mt19937_64& rng) { return rng() % 2 ? 5000.0 : -5000.0; }

// Antenna-plane error of a stamp against the nearest true sync boundary, and that telegram's index.
// The offset from time_offset() moves the stamp from block time to testbench time.
inline double stamp_error_ns(const stim::Generator& generator, uint64_t stamp, int64_t offset, int64_t* telegram) {
  double t = static_cast<double>(static_cast<int64_t>(stamp) + offset) * kTickNs;
  double period = generator.bit_period_ns() * stim::kTelegramBits;
  int64_t k = static_cast<int64_t>(std::llround((t - generator.sync_ns(0)) / period));
  if (telegram) *telegram = k;
  return t - generator.sync_ns(k);
}

inline double rms(const std::vector<double>& values) {
  double sum = 0.0;
  for (double v : values) sum += v * v;
  return values.empty() ? 0.0 : std::sqrt(sum / values.size());
}

inline double percentile(std::vector<double> values, double share) {
  if (values.empty()) return 0.0;
  std::sort(values.begin(), values.end());
  size_t index = static_cast<size_t>(std::ceil(share * values.size())) - 1;
  return values[std::min(index, values.size() - 1)];
}

// Theoretical Eb/N0 in dB of differentially encoded coherent BPSK at the given Pb
inline double debpsk_ebn0_db(double pb) {
  auto q = [](double x) { return 0.5 * std::erfc(x / std::sqrt(2.0)); };
  double low = 0.0;
  double high = 20.0;
  for (int i = 0; i < 200; ++i) {
    double mid = 0.5 * (low + high);
    double p = q(std::sqrt(2.0 * std::pow(10.0, mid / 10.0)));
    if (2.0 * p * (1.0 - p) > pb) {
      low = mid;
    } else {
      high = mid;
    }
  }
  return 0.5 * (low + high);
}

}  // namespace qf::targets
