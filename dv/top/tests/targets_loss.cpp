// Implementation loss target

#include "targets_common.h"

using namespace qf;
using namespace qf::targets;

// One channel at 1.0 dB above the DE-BPSK Eb/N0 for Pb = 1e-2, the other two clean so that
// telegrams are accepted and the record's disagreeing-bit count gives the noisy copy's payload errors.
// Each channel's 50,000 bits are split over three parts.
QF_TEST(targets_loss) {
  const int noisy = tb.args().part % kChannels;
  const long long bits_needed = (50000 + 2) / 3;
  // The disagreeing-bit count covers the payload and the received CRC
  const long long kCopyBits = stim::kPayloadBits + 32;
  double theory = debpsk_ebn0_db(kLossTargetPb);
  double ebn0 = theory + kLossMarginDb;
  double offset = (tb.args().part / kChannels + noisy) % 2 ? -5000.0 : 5000.0;
  tb.set_ready_probability(0.7);
  std::mt19937_64 rng(tb.args().seed * 1000 + 200 + tb.args().part);
  stim::Setup setup = base_setup(rng, ebn0, offset);
  for (int c = 0; c < kChannels; ++c) {
    if (c != noisy) setup.channel[c].noise = false;
  }
  tb.checker().progress("channel %d at %.2f dB (theory %.2f dB plus %.1f dB), offset %+.0f Hz", noisy, ebn0, theory,
                        kLossMarginDb, offset);

  tb.reset();
  configure_delays(tb, setup);
  int64_t time_lag = time_offset(tb);
  stim::Generator generator(setup);
  attach(tb, generator);

  // Count payload errors of the noisy channel in every record it joined
  long long bits = 0;
  long long errors = 0;
  int copies = 0;
  int crc_failed = 0;
  int records = 0;
  uint64_t end = static_cast<uint64_t>((generator.sync_ns(48) + 40 * generator.bit_period_ns()) / kTickNs);
  tb.set_cycle_limit(tb.total_cycles() + end + 100000);
  while (bits < bits_needed && tb.cycle() < end) {
    Record record;
    if (!tb.wait_record(record, end - tb.cycle())) break;
    if (!record.is_telegram()) continue;
    ++records;
    int64_t telegram = 0;
    stamp_error_ns(generator, record.fused_stamp(), time_lag, &telegram);
    tb.checker().check(record.payload() == generator.payload_of(telegram), "telegram %lld: accepted payload differs",
                       static_cast<long long>(telegram));
    bool joined = (record.member() | record.outlier()) >> noisy & 1;
    double noisy_error = joined ? stamp_error_ns(generator, record.channel_stamp(noisy), time_lag, nullptr) / kTickNs : 0.0;
    tb.checker().progress("telegram %lld: member %u outlier %u crc_ok %u, noisy channel %s, stamp error %+.1f ticks, "
                          "%u disagreeing bits",
                          static_cast<long long>(telegram), record.member(), record.outlier(), record.crc_ok(),
                          joined ? "joined" : "absent", noisy_error, record.disagree(noisy));
    if (!(record.member() >> noisy & 1)) continue;
    ++copies;
    if (!(record.crc_ok() >> noisy & 1)) ++crc_failed;
    bits += kCopyBits;
    errors += record.disagree(noisy);
    if (copies % 10 == 0)
      tb.checker().progress("%d copies, %lld bits, Pb %.3e", copies, bits, static_cast<double>(errors) / bits);
  }

  // Show where the noisy channel's copies went
  uint32_t frame = tb.apb_read(QF_FR_STATUS_OFFSET(noisy));
  uint32_t crc = tb.apb_read(QF_FR_CRC_OFFSET(noisy));
  tb.checker().progress("noisy channel framer: state %u, %u syncs, %u CRC-valid, %u CRC-failed; voter lost %u, outliers %u",
                        (frame & QF_FR_STATUS_STATE_MASK) >> QF_FR_STATUS_STATE_LSB,
                        (frame & QF_FR_STATUS_SYNC_MASK) >> QF_FR_STATUS_SYNC_LSB,
                        (crc & QF_FR_CRC_OK_MASK) >> QF_FR_CRC_OK_LSB, (crc & QF_FR_CRC_FAIL_MASK) >> QF_FR_CRC_FAIL_LSB,
                        (tb.apb_read(QF_VOTE_LOST_OFFSET) & QF_VOTE_LOST_COUNT_MASK) >> QF_VOTE_LOST_COUNT_LSB,
                        (tb.apb_read(QF_VOTE_CLASS_OFFSET) & QF_VOTE_CLASS_OUTLIER_MASK) >> QF_VOTE_CLASS_OUTLIER_LSB);

  // Lock must hold through the run
  ChannelStatus status = read_status(tb, noisy);
  double pb = bits ? static_cast<double>(errors) / bits : 1.0;
  tb.checker().progress("Pb %.3e (%lld errors in %lld bits) in %d copies (%d CRC failures, %d records), target %.0e at %.2f dB",
                        pb, errors, bits, copies, crc_failed, records, kLossTargetPb, ebn0);
  tb.checker().progress("carrier lock losses %u, slips %u, timing lock losses %u", status.carrier_losses, status.slips,
                        status.timing_losses);
  tb.checker().check(bits >= bits_needed, "only %lld of %lld bits measured", bits, bits_needed);
  tb.checker().check(pb <= kLossTargetPb, "Pb %.3e above %.0e", pb, kLossTargetPb);
  tb.checker().check(status.carrier_losses == 0 && status.slips == 0 && status.timing_losses == 0,
                     "false lock loss or slip on channel %d", noisy);
}
