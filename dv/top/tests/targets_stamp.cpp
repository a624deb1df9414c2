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
void score_record(Harness& tb, const stim::Generator& generator, const Record& record, StampErrors& errors,
                  std::vector<int64_t>& seen) {
  if (!record.is_telegram()) return;
  int64_t telegram = 0;
  double error = stamp_error_ns(generator, record.fused_stamp(), &telegram);
  tb.checker().check(record.payload() == generator.payload_of(telegram), "telegram %lld: payload differs from the one sent",
                     static_cast<long long>(telegram));
  tb.checker().check(record.type() == 1, "telegram %lld: record type %u", static_cast<long long>(telegram), record.type());
  errors.fused.push_back(error);
  seen.push_back(telegram);
  for (int c = 0; c < kChannels; ++c) {
    if (!(record.member() >> c & 1)) continue;
    errors.channel[c].push_back(stamp_error_ns(generator, record.channel_stamp(c), nullptr));
  }
}

}  // namespace

// Fused sync stamp within 25 ns RMS at 12 dB and 5 kHz offset, 40 telegrams in each of five parts
QF_TEST(targets_stamp) {
  const int telegrams = 40;
  tb.set_ready_probability(0.7);
  std::mt19937_64 rng(tb.args().seed * 1000 + tb.args().part);
  double offset = tb.args().part % 2 ? -5000.0 : 5000.0;
  stim::Setup setup = base_setup(rng, 12.0, offset);
  tb.checker().progress("part %d: 12 dB, offset %+.0f Hz, %d telegrams", tb.args().part, offset, telegrams);

  tb.reset();
  configure_delays(tb, setup);
  stim::Generator generator(setup);
  attach(tb, generator);

  // Run until the last telegram's record is in, with room for the voter and backpressure
  StampErrors errors;
  std::vector<int64_t> seen;
  uint64_t end = static_cast<uint64_t>((generator.sync_ns(telegrams) + 40 * generator.bit_period_ns()) / kTickNs);
  tb.set_cycle_limit(tb.total_cycles() + end + 100000);
  while (tb.cycle() < end && static_cast<int>(errors.fused.size()) < telegrams) {
    Record record;
    if (!tb.wait_record(record, end - tb.cycle())) break;
    score_record(tb, generator, record, errors, seen);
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
  double mean = 0.0;
  for (double e : errors.fused) mean += e;
  if (!errors.fused.empty()) tb.checker().progress("fused stamp mean error %.2f ns", mean / errors.fused.size());
  tb.checker().check(static_cast<int>(errors.fused.size()) >= telegrams, "only %zu of %d telegrams delivered",
                     errors.fused.size(), telegrams);
  tb.checker().check(!errors.fused.empty() && fused <= kStampRmsNs, "fused stamp error RMS %.2f ns above %.0f ns", fused,
                     kStampRmsNs);
}

// Noise-free stamps exact to one tick at sub-sample positions over a whole ADC sample
QF_TEST(targets_stamp_exact) {
  const int positions = 10;
  const double offsets[] = {0.0, 5000.0, -5000.0, 2500.0, -1250.0};
  tb.set_ready_probability(0.7);
  std::mt19937_64 rng(tb.args().seed * 1000 + 500 + tb.args().part);
  int worst_position = -1;
  double worst = 0.0;
  int measured = 0;

  for (int i = 0; i < positions; ++i) {
    int position = tb.args().part * positions + i;
    stim::Setup setup = base_setup(rng, 12.0, offsets[position % 5]);
    setup.linewidth_hz = 0.0;
    setup.start_ns = 20000.0 + position * (10 * kTickNs / (2 * positions));
    for (int c = 0; c < kChannels; ++c) {
      // Make each path's group delay a whole number of ticks, so the configured delay is exact
      setup.channel[c].noise = false;
      setup.channel[c].dc_offset = 0.0;
      double group = setup.path[c].group_delay_ns(stim::kCarrierHz);
      setup.channel[c].delay_ns = (std::ceil(group / kTickNs) + c) * kTickNs - group;
    }
    tb.checker().progress("position %d: start %.4f ns, offset %+.0f Hz", position, setup.start_ns,
                          setup.carrier_offset_hz);

    tb.reset();
    configure_delays(tb, setup);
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
      double error = stamp_error_ns(generator, record.fused_stamp(), &telegram) / kTickNs;
      tb.checker().check(record.payload() == generator.payload_of(telegram), "position %d: payload differs", position);
      tb.checker().progress("position %d telegram %lld: fused error %+.2f ticks", position,
                            static_cast<long long>(telegram), error);
      tb.checker().check(std::abs(error) <= kNoiseFreeTicks, "position %d telegram %lld: fused error %+.2f ticks",
                         position, static_cast<long long>(telegram), error);
      for (int c = 0; c < kChannels; ++c) {
        double channel_error = stamp_error_ns(generator, record.channel_stamp(c), nullptr) / kTickNs;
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
}
