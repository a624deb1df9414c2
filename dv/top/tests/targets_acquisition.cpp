// Acquisition target

#include <string>

#include "targets_common.h"

using namespace qf;
using namespace qf::targets;

// Carrier lock, timing lock and the first sync within 96 bit periods of onset, 25 passages per part
QF_TEST(targets_acquisition) {
  const int passages = 25;
  tb.set_ready_probability(0.7);
  std::mt19937_64 rng(tb.args().seed * 1000 + 300 + tb.args().part);
  int acquired = 0;
  std::array<int, kChannels> channel_acquired{};
  std::vector<double> carrier_bits;
  std::vector<double> timing_bits;

  for (int passage = 0; passage < passages; ++passage) {
    double offset = std::uniform_real_distribution<double>(-5000.0, 5000.0)(rng);
    stim::Setup setup = base_setup(rng, 10.0, offset);

    stim::Generator generator(setup);
    attach(tb, generator);
    tb.reset();
    tb.records().clear();
    configure_delays(tb, setup);
    int64_t time_lag = time_offset(tb);
    double onset = generator.field_on_ns() / kTickNs;
    double bit = generator.bit_period_ns() / kTickNs;

    // Poll the lock flags every eighth of a bit up to the limit
    std::array<double, kChannels> carrier_at;
    std::array<double, kChannels> timing_at;
    carrier_at.fill(1e9);
    timing_at.fill(1e9);
    uint64_t poll_end = static_cast<uint64_t>(onset + (kAcquisitionBits + 64) * bit);
    uint64_t end = static_cast<uint64_t>((generator.sync_ns(1) + 40 * generator.bit_period_ns()) / kTickNs);
    tb.set_cycle_limit(tb.total_cycles() + end + 100000);
    while (tb.cycle() < poll_end) {
      tb.step(80);
      for (int c = 0; c < kChannels; ++c) {
        ChannelStatus status = read_status(tb, c);
        double when = (static_cast<double>(tb.cycle()) - onset) / bit;
        if (status.carrier_lock && carrier_at[c] > 1e8) carrier_at[c] = when;
        if (status.timing_lock && timing_at[c] > 1e8) timing_at[c] = when;
      }
    }

    // The first telegram record must carry telegram 0 from every channel
    Record record;
    bool found = false;
    while (!found && tb.cycle() < end) {
      if (!tb.wait_record(record, end - tb.cycle())) break;
      found = record.is_telegram();
    }
    int64_t telegram = -1;
    if (found) stamp_error_ns(generator, record.fused_stamp(), time_lag, &telegram);

    // Show the framer and voter counts of a missed passage
    if (!found || telegram != 0) {
      for (int c = 0; c < kChannels; ++c) {
        uint32_t counts = tb.apb_read(QF_FR_CRC_OFFSET(c));
        ChannelStatus status = read_status(tb, c);
        tb.checker().progress("passage %d channel %d: frame state %u, syncs %u, CRC ok %u, CRC failed %u", passage, c,
                              status.frame_state, status.syncs, (counts & QF_FR_CRC_OK_MASK) >> QF_FR_CRC_OK_LSB,
                              (counts & QF_FR_CRC_FAIL_MASK) >> QF_FR_CRC_FAIL_LSB);
      }
      uint32_t votes = tb.apb_read(QF_VOTE_COUNT_OFFSET);
      tb.checker().progress("passage %d: votes accepted %u, rejected %u, lost %u, cycle %llu of %llu, fault word 0x%08X, "
                            "healthy mask %u", passage, votes & 0xFFFF, votes >> 16,
                            tb.apb_read(QF_VOTE_LOST_OFFSET) & 0xFFFF, static_cast<unsigned long long>(tb.cycle()),
                            static_cast<unsigned long long>(end), tb.apb_read(QF_FAULT_OFFSET),
                            (tb.apb_read(QF_MON_STATUS_OFFSET) & QF_MON_STATUS_HEALTHY_MASK) >>
                                QF_MON_STATUS_HEALTHY_LSB);
    }
    bool passage_ok = found && telegram == 0;
    for (int c = 0; c < kChannels; ++c) {
      bool member = found && telegram == 0 && (record.member() >> c & 1);
      bool ok = member && carrier_at[c] <= kAcquisitionBits && timing_at[c] <= kAcquisitionBits;
      channel_acquired[c] += ok;
      passage_ok = passage_ok && ok;
      carrier_bits.push_back(carrier_at[c]);
      timing_bits.push_back(timing_at[c]);
    }
    acquired += passage_ok;
    auto when = [](double bits) { return bits > 1e8 ? std::string("none") : std::to_string(std::lround(bits)); };
    tb.checker().progress("passage %d: offset %+.0f Hz, carrier lock at %s/%s/%s bits, timing lock at %s/%s/%s bits, "
                          "first telegram %lld members %u: %s",
                          passage, offset, when(carrier_at[0]).c_str(), when(carrier_at[1]).c_str(),
                          when(carrier_at[2]).c_str(), when(timing_at[0]).c_str(), when(timing_at[1]).c_str(),
                          when(timing_at[2]).c_str(), static_cast<long long>(telegram), found ? record.member() : 0u,
                          passage_ok ? "acquired" : "missed");
    tb.set_adc_source(nullptr);
  }

  // Report and judge
  double share = static_cast<double>(acquired) / passages;
  tb.checker().progress("acquired in %d of %d passages (%.1f%%, target %.0f%%), per channel %d/%d/%d", acquired, passages,
                        100.0 * share, 100.0 * kAcquisitionShare, channel_acquired[0], channel_acquired[1],
                        channel_acquired[2]);
  tb.checker().progress("95th percentile lock time: carrier %.1f bits, timing %.1f bits", percentile(carrier_bits, 0.95),
                        percentile(timing_bits, 0.95));
  tb.checker().progress("acquisition-sum part=%d passages=%d acquired=%d channel0=%d channel1=%d channel2=%d",
                        tb.args().part, passages, acquired, channel_acquired[0], channel_acquired[1],
                        channel_acquired[2]);
  tb.checker().check(share >= kAcquisitionShare, "acquisition in %.1f%% of passages, below %.0f%%", 100.0 * share,
                     100.0 * kAcquisitionShare);
}
