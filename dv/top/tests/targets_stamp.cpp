// Sync stamp accuracy targets

#include <cstdio>

#include "targets_common.h"

using namespace qf;
using namespace qf::targets;

namespace {

struct StampErrors {
  std::vector<double> fused;
  std::array<std::vector<double>, kChannels> channel;
};

// Check one telegram record against the stimulus and collect its stamp errors
void score_record(Harness& tb, const stim::Generator& generator, int64_t time_lag, const Record& record,
                  unsigned enabled, StampErrors& errors) {
  if (!record.is_telegram()) return;
  int64_t telegram = 0;
  double error = stamp_error_ns(generator, record.fused_stamp(), time_lag, &telegram);
  tb.checker().check(record.payload() == generator.payload_of(telegram), "telegram %lld: payload differs from the one sent",
                     static_cast<long long>(telegram));
  tb.checker().check(record.type() == 1, "telegram %lld: record type %u", static_cast<long long>(telegram), record.type());
  errors.fused.push_back(error);

  // Expect the two enabled channels as members and their mean as the fused stamp
  if (enabled != 0x7) {
    uint64_t low = UINT64_MAX;
    uint64_t high = 0;
    for (int c = 0; c < kChannels; ++c) {
      if (!(enabled >> c & 1u)) continue;
      low = std::min(low, record.channel_stamp(c));
      high = std::max(high, record.channel_stamp(c));
    }
    tb.checker().check(record.member() == enabled && record.outlier() == 0,
                       "telegram %lld: member %u outlier %u with channels %u enabled", static_cast<long long>(telegram),
                       record.member(), record.outlier(), enabled);
    for (int c = 0; c < kChannels; ++c)
      if (!(enabled >> c & 1u))
        tb.checker().check(record.channel_stamp(c) == 0, "telegram %lld: disabled channel %d has stamp %llu",
                           static_cast<long long>(telegram), c, static_cast<unsigned long long>(record.channel_stamp(c)));
    tb.checker().check(record.fused_stamp() == low + (high - low) / 2,
                       "telegram %lld: fused stamp %llu is not the mean of %llu and %llu", static_cast<long long>(telegram),
                       static_cast<unsigned long long>(record.fused_stamp()), static_cast<unsigned long long>(low),
                       static_cast<unsigned long long>(high));
  }

  // Report every copy further than 20 ticks from the truth, with the masks that placed it
  std::array<double, kChannels> channel{};
  bool far = std::abs(error) > 20.0 * kTickNs;
  for (int c = 0; c < kChannels; ++c) {
    if (!(record.member() >> c & 1)) continue;
    channel[c] = stamp_error_ns(generator, record.channel_stamp(c), time_lag, nullptr);
    errors.channel[c].push_back(channel[c]);
    far = far || std::abs(channel[c]) > 20.0 * kTickNs;
  }
  if (far)
    tb.checker().progress("telegram %lld: fused %+.1f ticks, channels %+.1f/%+.1f/%+.1f ticks, member %u agree %u "
                          "crc_ok %u outlier %u, sync errors 0x%02X, disagreeing bits %u/%u/%u",
                          static_cast<long long>(telegram), error / kTickNs, channel[0] / kTickNs,
                          channel[1] / kTickNs, channel[2] / kTickNs, record.member(), record.agree(), record.crc_ok(),
                          record.outlier(), static_cast<unsigned>(record.words.at(1) & 0x3F), record.disagree(0),
                          record.disagree(1), record.disagree(2));
}

// Receive paths the stamp targets run through
enum class Path { LowPass, Winding };

constexpr double kWindingQ = 4.0;

void set_path(stim::Setup& setup, Path path) {
  for (auto& channel_path : setup.path)
    channel_path = path == Path::Winding ? stim::AnalogPath::butterworth_with_winding(4, 11.0e6, kWindingQ)
                                         : stim::AnalogPath::butterworth(4, 11.0e6);
}

const char* path_name(Path path) { return path == Path::Winding ? "low-pass and Q = 4 winding" : "low-pass"; }

// Set the crossing threshold that the specification gives for the path, before the delays apply it
constexpr uint32_t kWindingStepShift = 2;

void set_step_shift(Harness& tb, Path path) {
  if (path != Path::Winding) return;
  uint32_t window = tb.apb_read(QF_ST_WINDOW_OFFSET);
  window = (window & ~QF_ST_WINDOW_STEP_SHIFT_MASK) | (kWindingStepShift << QF_ST_WINDOW_STEP_SHIFT_LSB);
  tb.checker().check(!tb.apb_write(QF_ST_WINDOW_OFFSET, window), "ST_WINDOW write refused");
}

// Fused sync stamp within 25 ns RMS at 12 dB, 5 kHz offset and carrier phase noise, 40 telegrams per part.
// A disabled channel leaves the vote to the other two.
void run_stamp(Harness& tb, Path path, uint64_t salt, int disabled = -1) {
  const int telegrams = 40;
  const unsigned enabled = disabled < 0 ? 0x7u : 0x7u & ~(1u << disabled);
  tb.set_ready_probability(0.7);
  std::mt19937_64 rng(tb.args().seed * 1000 + salt + tb.args().part);
  double offset = tb.args().part % 2 ? -5000.0 : 5000.0;
  stim::Setup setup = base_setup(rng, 12.0, offset);
  set_path(setup, path);
  tb.checker().progress("part %d: %s, 12 dB, offset %+.0f Hz, phase noise %.0f Hz, %d telegrams, channels %u enabled",
                        tb.args().part, path_name(path), offset, setup.linewidth_hz, telegrams, enabled);

  tb.reset();
  set_step_shift(tb, path);
  if (enabled != 0x7u)
    tb.checker().check(!tb.apb_write(QF_CHAN_ENABLE_OFFSET, enabled << QF_CHAN_ENABLE_MASK_LSB),
                       "CHAN_ENABLE write refused");
  configure_delays(tb, setup);
  const unsigned shadow = (tb.apb_read(QF_CHAN_ENABLE_OFFSET) & QF_CHAN_ENABLE_MASK_MASK) >> QF_CHAN_ENABLE_MASK_LSB;
  const bool match = tb.apb_read(QF_CFG_STATUS_OFFSET) & QF_CFG_STATUS_MATCH_MASK;
  tb.checker().check(shadow == enabled && match, "CHAN_ENABLE reads %u with match %d, expected %u applied", shadow, match,
                     enabled);
  int64_t time_lag = time_offset(tb);
  stim::Generator generator(setup);
  attach(tb, generator);

  // Run until the last telegram's record is in, with room for the voter and backpressure
  StampErrors errors;
  uint64_t end = static_cast<uint64_t>((generator.sync_ns(telegrams) + 40 * generator.bit_period_ns()) / kTickNs);
  tb.set_cycle_limit(tb.total_cycles() + end + 100000);
  while (tb.cycle() < end && static_cast<int>(errors.fused.size()) < telegrams) {
    Record record;
    if (!tb.wait_record(record, end - tb.cycle())) break;
    score_record(tb, generator, time_lag, record, enabled, errors);
    if (errors.fused.size() % 10 == 0 && !errors.fused.empty())
      tb.checker().progress("%zu telegrams, fused RMS so far %.2f ns", errors.fused.size(), rms(errors.fused));
  }

  // Report and judge
  double fused = rms(errors.fused);
  tb.checker().progress("fused stamp error RMS %.2f ns over %zu telegrams (target %.0f ns)", fused, errors.fused.size(),
                        kStampRmsNs);
  for (int c = 0; c < kChannels; ++c)
    tb.checker().progress("channel %d stamp error RMS %.2f ns over %zu copies", c, rms(errors.channel[c]),
                          errors.channel[c].size());
  for (int c = 0; c < kChannels; ++c) {
    ChannelStatus status = read_status(tb, c);
    uint32_t crc = tb.apb_read(QF_FR_CRC_OFFSET(c));
    tb.checker().progress("channel %d: carrier lock losses %u, slips %u, timing lock losses %u, syncs %u, CRC ok %u fail %u",
                          c, status.carrier_losses, status.slips, status.timing_losses, status.syncs,
                          (crc & QF_FR_CRC_OK_MASK) >> QF_FR_CRC_OK_LSB, (crc & QF_FR_CRC_FAIL_MASK) >> QF_FR_CRC_FAIL_LSB);
  }
  const uint32_t votes = tb.apb_read(QF_VOTE_COUNT_OFFSET);
  const uint32_t healthy = (tb.apb_read(QF_MON_STATUS_OFFSET) & QF_MON_STATUS_HEALTHY_MASK) >> QF_MON_STATUS_HEALTHY_LSB;
  tb.checker().progress("groups accepted %u, rejected %u, healthy channels %u, fault word 0x%08X",
                        (votes & QF_VOTE_COUNT_ACCEPTED_MASK) >> QF_VOTE_COUNT_ACCEPTED_LSB,
                        (votes & QF_VOTE_COUNT_REJECTED_MASK) >> QF_VOTE_COUNT_REJECTED_LSB, healthy,
                        tb.apb_read(QF_FAULT_OFFSET));
  double mean = 0.0;
  double squares = 0.0;
  for (double e : errors.fused) {
    mean += e;
    squares += e * e;
  }
  if (!errors.fused.empty()) tb.checker().progress("fused stamp mean error %.2f ns", mean / errors.fused.size());
  tb.checker().progress("stamp-sum part=%d telegrams=%zu sum=%.6f squares=%.6f", tb.args().part, errors.fused.size(),
                        mean, squares);
  tb.checker().check(static_cast<int>(errors.fused.size()) >= telegrams, "only %zu of %d telegrams delivered",
                     errors.fused.size(), telegrams);
  tb.checker().check(!errors.fused.empty() && fused <= kStampRmsNs, "fused stamp error RMS %.2f ns above %.0f ns", fused,
                     kStampRmsNs);
}

// Noise-free stamps exact to one tick at sub-sample positions over a whole ADC sample
void run_stamp_exact(Harness& tb, Path path, uint64_t salt) {
  const int positions = 10;
  const double offsets[] = {0.0, 5000.0, -5000.0, 2500.0, -1250.0};
  tb.set_ready_probability(0.7);
  std::mt19937_64 rng(tb.args().seed * 1000 + salt + tb.args().part);
  int worst_position = -1;
  double worst = 0.0;
  int measured = 0;

  for (int i = 0; i < positions; ++i) {
    int position = tb.args().part * positions + i;
    stim::Setup setup = base_setup(rng, 12.0, offsets[position % 5]);
    set_path(setup, path);
    setup.linewidth_hz = 0.0;
    setup.start_ns = 20000.0 + position * (10 * kTickNs / (2 * positions));
    for (int c = 0; c < kChannels; ++c) {
      // Make each path's phase delay a whole number of ticks. The stamp follows the configured phase
      // delay, so its rounding would bias every stamp, while the group delay only picks the candidate.
      setup.channel[c].noise = false;
      setup.channel[c].dc_offset = 0.0;
      double phase = setup.path[c].phase_delay_ns(stim::kCarrierHz);
      setup.channel[c].delay_ns = (std::ceil(phase / kTickNs) + c) * kTickNs - phase;
    }
    tb.checker().progress("position %d: %s, start %.4f ns, offset %+.0f Hz", position, path_name(path), setup.start_ns,
                          setup.carrier_offset_hz);

    tb.reset();
    set_step_shift(tb, path);
    configure_delays(tb, setup);
    int64_t time_lag = time_offset(tb);
    stim::Generator generator(setup);
    attach(tb, generator);

    // Take the first two telegrams
    uint64_t end = static_cast<uint64_t>((generator.sync_ns(2) + 40 * generator.bit_period_ns()) / kTickNs);
    tb.set_cycle_limit(tb.total_cycles() + end + 100000);
    int records = 0;
    while (records < 2) {
      Record record;
      if (!tb.wait_record(record, end > tb.cycle() ? end - tb.cycle() : 1)) break;
      if (!record.is_telegram()) continue;
      ++records;
      int64_t telegram = 0;
      double error = stamp_error_ns(generator, record.fused_stamp(), time_lag, &telegram) / kTickNs;
      tb.checker().check(record.payload() == generator.payload_of(telegram), "position %d: payload differs", position);
      tb.checker().progress("position %d telegram %lld: fused error %+.2f ticks", position,
                            static_cast<long long>(telegram), error);
      tb.checker().check(std::abs(error) <= kNoiseFreeTicks, "position %d telegram %lld: fused error %+.2f ticks",
                         position, static_cast<long long>(telegram), error);
      for (int c = 0; c < kChannels; ++c) {
        double channel_error = stamp_error_ns(generator, record.channel_stamp(c), time_lag, nullptr) / kTickNs;
        tb.checker().check(std::abs(channel_error) <= kNoiseFreeTicks, "position %d channel %d: error %+.2f ticks",
                           position, c, channel_error);
        if (std::abs(channel_error) > worst) {
          worst = std::abs(channel_error);
          worst_position = position;
        }
      }
      if (std::abs(error) > worst) {
        worst = std::abs(error);
        worst_position = position;
      }
      ++measured;
    }
    tb.checker().check(records == 2, "position %d: %d of 2 telegram records", position, records);
  }
  tb.checker().progress("worst noise-free stamp error %.2f ticks at position %d over %d telegrams (target 1 tick)", worst,
                        worst_position, measured);
  tb.checker().progress("exact-sum part=%d telegrams=%d worst=%.4f", tb.args().part, measured, worst);
}

}  // namespace

QF_TEST(targets_stamp) { run_stamp(tb, Path::LowPass, 0); }

QF_TEST(targets_stamp_exact) { run_stamp_exact(tb, Path::LowPass, 500); }

QF_TEST(targets_stamp_winding) { run_stamp(tb, Path::Winding, 700); }

QF_TEST(targets_stamp_winding_exact) { run_stamp_exact(tb, Path::Winding, 900); }

QF_TEST(targets_stamp_winding_masked) { run_stamp(tb, Path::Winding, 1100, tb.args().part % kChannels); }
