// Implementation loss target

#include <cstdio>
#include <map>
#include <string>

#include "targets_common.h"

using namespace qf;
using namespace qf::targets;

namespace {

constexpr int kLossParts = 9;
constexpr int kPartsPerChannel = kLossParts / kChannels;
constexpr long long kBitsPerChannel = 50000;
// The disagreement count covers the payload and the received CRC
constexpr long long kCopyBits = stim::kPayloadBits + 32;
// Telegrams sent beyond the copies needed, so that lost copies are seen rather than run out of
constexpr int kSpareTelegrams = 8;

struct FramerCounts {
  unsigned state = 0;
  unsigned syncs = 0;
  unsigned crc_ok = 0;
  unsigned crc_fail = 0;
  unsigned lost = 0;

  unsigned completions() const { return crc_ok + crc_fail; }
};

FramerCounts read_counts(Harness& tb, int channel) {
  FramerCounts counts;
  uint32_t frame = tb.apb_read(QF_FR_STATUS_OFFSET(channel));
  uint32_t crc = tb.apb_read(QF_FR_CRC_OFFSET(channel));
  counts.state = (frame & QF_FR_STATUS_STATE_MASK) >> QF_FR_STATUS_STATE_LSB;
  counts.syncs = (frame & QF_FR_STATUS_SYNC_MASK) >> QF_FR_STATUS_SYNC_LSB;
  counts.crc_ok = (crc & QF_FR_CRC_OK_MASK) >> QF_FR_CRC_OK_LSB;
  counts.crc_fail = (crc & QF_FR_CRC_FAIL_MASK) >> QF_FR_CRC_FAIL_LSB;
  counts.lost = (tb.apb_read(QF_VOTE_LOST_OFFSET) & QF_VOTE_LOST_COUNT_MASK) >> QF_VOTE_LOST_COUNT_LSB;
  return counts;
}

const char* state_name(unsigned state) {
  static const char* names[] = {"hunt", "unconfirmed", "confirmed", "state 3"};
  return names[state & 3];
}

}  // namespace

// The channel under test runs at 1.0 dB above the DE-BPSK Eb/N0 for Pb = 1e-2 and the other two are
// clean, so they carry the vote and the record's disagreement count gives the noisy copy's bit errors.
QF_TEST(targets_loss) {
  const int part = tb.args().part;
  const int noisy = part % kChannels;
  const long long bits_needed = (kBitsPerChannel + kPartsPerChannel - 1) / kPartsPerChannel;
  const int copies_needed = static_cast<int>((bits_needed + kCopyBits - 1) / kCopyBits);
  // The first telegram is left to acquisition, which has its own target at 10 dB
  const int first_counted = 1;
  const int last_counted = first_counted + copies_needed + kSpareTelegrams - 1;
  double theory = debpsk_ebn0_db(kLossTargetPb);
  double ebn0 = theory + kLossMarginDb;
  double offset = (part / kChannels + noisy) % 2 ? -5000.0 : 5000.0;
  tb.set_ready_probability(0.7);
  std::mt19937_64 rng(tb.args().seed * 1000 + 200 + part);
  stim::Setup setup = base_setup(rng, ebn0, offset);
  for (int c = 0; c < kChannels; ++c) {
    if (c != noisy) setup.channel[c].noise = false;
  }
  // Keep the noisy channel inside the ADC range. At 6.2 dB the noise per sample is about twice the
  // carrier amplitude, so the usual 600 codes would clip in about 8% of samples and raise an ADC fault.
  setup.channel[noisy].amplitude = 250.0;
  tb.checker().progress("part %d: channel %d at %.2f dB (theory %.2f dB plus %.1f dB), offset %+.0f Hz, "
                        "telegrams %d to %d counted until %d copies",
                        part, noisy, ebn0, theory, kLossMarginDb, offset, first_counted, last_counted, copies_needed);

  tb.reset();
  // Turn off the monitor's CRC-failure and missing-copy limits. A channel at Pb = 1e-2 fails almost
  // every CRC, and with the reset limits the monitor would mask it from the vote within a few telegrams.
  uint32_t limits = (QF_MON_LIMIT_ADC_RESET << QF_MON_LIMIT_ADC_LSB) | (QF_MON_LIMIT_LOCK_RESET << QF_MON_LIMIT_LOCK_LSB);
  tb.checker().check(!tb.apb_write(QF_MON_LIMIT_OFFSET, limits), "monitor limit write refused");
  configure_delays(tb, setup);
  tb.checker().progress("monitor limits 0x%08X, fault word 0x%08X after the apply", tb.apb_read(QF_MON_LIMIT_OFFSET),
                        tb.apb_read(QF_FAULT_OFFSET));
  int64_t time_lag = time_offset(tb);
  stim::Generator generator(setup);
  attach(tb, generator);

  // Account for every telegram: joined copies give errors, the others are lost with a cause
  long long bits = 0;
  long long errors = 0;
  int joined = 0;
  int crc_failed = 0;
  int lost = 0;
  int next_telegram = 0;
  std::map<std::string, int> causes;
  FramerCounts before = read_counts(tb, noisy);
  auto lose = [&](int64_t telegram, const std::string& cause) {
    if (telegram < first_counted || telegram > last_counted) return;
    ++lost;
    ++causes[cause];
    tb.checker().progress("telegram %lld: copy of channel %d lost, %s", static_cast<long long>(telegram), noisy,
                          cause.c_str());
  };

  uint64_t end = static_cast<uint64_t>((generator.sync_ns(last_counted + 1) + 40 * generator.bit_period_ns()) / kTickNs);
  tb.set_cycle_limit(tb.total_cycles() + end + 100000);
  while (joined < copies_needed && tb.cycle() < end) {
    Record record;
    if (!tb.wait_record(record, end - tb.cycle())) break;
    if (!record.is_telegram()) continue;
    int64_t telegram = 0;
    stamp_error_ns(generator, record.fused_stamp(), time_lag, &telegram);
    tb.checker().check(record.payload() == generator.payload_of(telegram), "telegram %lld: accepted payload differs",
                       static_cast<long long>(telegram));
    tb.checker().check(telegram >= next_telegram, "telegram %lld delivered twice or out of order",
                       static_cast<long long>(telegram));

    // Telegrams that left no record lose the copy too
    for (int64_t missing = next_telegram; missing < telegram; ++missing) lose(missing, "no record for the telegram");
    next_telegram = static_cast<int>(telegram) + 1;

    FramerCounts after = read_counts(tb, noisy);
    bool member = record.member() >> noisy & 1;
    bool outlier = record.outlier() >> noisy & 1;
    bool counted = telegram >= first_counted && telegram <= last_counted;
    if (member) {
      // An agreeing copy has no errors, and with two members the telegram is only accepted when both agree
      unsigned copy_errors = (record.agree() >> noisy & 1) ? 0u : record.disagree(noisy);
      double error = stamp_error_ns(generator, record.channel_stamp(noisy), time_lag, nullptr) / kTickNs;
      tb.checker().progress("telegram %lld: member %u crc_ok %u, sync errors %u, stamp %+.1f ticks, %u bit errors%s",
                            static_cast<long long>(telegram), record.member(), record.crc_ok(),
                            record.sync_errors(noisy), error, copy_errors, counted ? "" : " (not counted)");
      if (counted) {
        ++joined;
        bits += kCopyBits;
        errors += copy_errors;
        if (!(record.crc_ok() >> noisy & 1)) ++crc_failed;
      }
    } else if (outlier) {
      double error = stamp_error_ns(generator, record.channel_stamp(noisy), time_lag, nullptr) / kTickNs;
      lose(telegram, "outlier with stamp error " + std::to_string(std::lround(error)) + " ticks");
    } else if (after.completions() > before.completions()) {
      unsigned healthy = (tb.apb_read(QF_MON_STATUS_OFFSET) & QF_MON_STATUS_HEALTHY_MASK) >> QF_MON_STATUS_HEALTHY_LSB;
      unsigned faults = (tb.apb_read(QF_FAULT_OFFSET) >> (8 * noisy)) & 0xFF;
      char levels[32];
      std::snprintf(levels, sizeof levels, "0x%08X", tb.apb_read(QF_MON_LEVEL_OFFSET(noisy)));
      lose(telegram, "completed but not joined, voter lost count " + std::to_string(after.lost - before.lost) +
                         ", healthy mask " + std::to_string(healthy) + ", channel fault bits " + std::to_string(faults) +
                         ", monitor levels " + levels);
    } else {
      ChannelStatus locks = read_status(tb, noisy);
      lose(telegram, std::string("no capture, framer in ") + state_name(after.state) + " after " +
                         std::to_string(after.crc_fail - before.crc_fail) + " CRC failures, carrier lock " +
                         std::to_string(locks.carrier_lock) + ", timing lock " + std::to_string(locks.timing_lock) +
                         ", " + std::to_string(after.syncs - before.syncs) + " syncs");
    }
    before = after;
    if (counted && (joined + lost) % 5 == 0)
      tb.checker().progress("%d copies joined, %d lost, %lld bits, Pb %.3e", joined, lost, bits,
                            bits ? static_cast<double>(errors) / bits : 0.0);
  }
  for (int64_t missing = next_telegram; joined < copies_needed && missing <= last_counted; ++missing)
    lose(missing, "no record before the end of the run");

  // Report the raw sums for the total over parts, then judge this part
  ChannelStatus status = read_status(tb, noisy);
  FramerCounts final_counts = read_counts(tb, noisy);
  double pb = bits ? static_cast<double>(errors) / bits : 1.0;
  tb.checker().progress("framer: %s, %u syncs, %u CRC-valid, %u CRC-failed; voter lost %u", state_name(final_counts.state),
                        final_counts.syncs, final_counts.crc_ok, final_counts.crc_fail, final_counts.lost);
  for (const auto& cause : causes) tb.checker().progress("lost copies: %d %s", cause.second, cause.first.c_str());
  tb.checker().progress("carrier lock losses %u, slips %u, timing lock losses %u, channel fault bits 0x%02X",
                        status.carrier_losses, status.slips, status.timing_losses,
                        (tb.apb_read(QF_FAULT_OFFSET) >> (8 * noisy)) & 0xFF);
  tb.checker().progress("loss-sum channel=%d part=%d ebn0=%.2f bits=%lld errors=%lld joined=%d lost=%d crc_failed=%d",
                        noisy, part, ebn0, bits, errors, joined, lost, crc_failed);
  tb.checker().progress("Pb %.3e (%lld errors in %lld bits) over %d joined copies, %d copies lost, target %.0e at %.2f dB",
                        pb, errors, bits, joined, lost, kLossTargetPb, ebn0);
  tb.checker().check(bits >= bits_needed, "only %lld of %lld bits measured", bits, bits_needed);
  tb.checker().check(pb <= kLossTargetPb, "Pb %.3e above %.0e", pb, kLossTargetPb);
  tb.checker().check(status.carrier_losses == 0 && status.slips == 0 && status.timing_losses == 0,
                     "false lock loss or slip on channel %d", noisy);
}
