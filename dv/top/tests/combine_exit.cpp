// Repeat combining at the edges of a field: exit, self-test and a lone receiving channel

#include "tests/combine_common.h"
#include "tests/selftest_common.h"

namespace qf::combine {
namespace {

constexpr unsigned kDepth = 4;
constexpr double kStrongEbN0 = 12.0;

unsigned completions(Harness& tb, int channel) {
  const uint32_t crc = tb.apb_read(QF_FR_CRC_OFFSET(channel));
  return field(crc, QF_FR_CRC_OK_MASK, QF_FR_CRC_OK_LSB) + field(crc, QF_FR_CRC_FAIL_MASK, QF_FR_CRC_FAIL_LSB);
}

// The framers coast over up to two repeats after the field ends. A coasted repeat delivers no
// combined copy, so no record may mark a repeat that was not on air. At 12 dB the noise after the
// field is far enough below the sync's level that the fade rule ends the coasted capture. At 6.2 dB
// it is not, and coasted captures can complete.
QF_TEST(combine_exit) {
  const double offset = static_cast<double>(tb.args().value("offset_hz", 3000));
  const bool weak = tb.args().value("weak", 0) != 0;
  const double ebn0 = weak ? weak_ebn0_db() : kStrongEbN0;
  constexpr int kTelegrams = 5;
  Scene scene = noisy_scene(tb.rng(), offset, ebn0);
  end_after(scene, kTelegrams);
  tb.checker().progress("%d telegrams at %.2f dB, offset %+.0f Hz, depth %u", kTelegrams, ebn0, offset, kDepth);
  start(tb, scene, kDepth);

  // Run to the field end, then three telegram periods beyond it
  Watch watch(tb, scene);
  const double field_off = scene.generator->field_off_ns();
  watch.run_to(flow::ns_to_cycle(field_off), "field");
  report_channels(tb, "at the field end");
  const auto at_end = report_comb(tb, "at the field end");
  std::array<unsigned, kChannels> done_at_end{};
  for (int c = 0; c < kChannels; ++c) done_at_end[c] = completions(tb, c);
  watch.finish(3 * flow::kTelegramCycles + kDrainCycles);
  report_channels(tb, "three telegrams later");
  const auto later = report_comb(tb, "three telegrams later");
  for (int c = 0; c < kChannels; ++c)
    tb.checker().progress("channel %d: %u captures completed and %u combined copies delivered after the field end", c,
                          completions(tb, c) - done_at_end[c], later[c].combined - at_end[c].combined);

  // Every record marks a repeat whose sync word came before the field end
  const auto records = watch.telegrams();
  for (const Entry* entry : records) {
    const Record& record = entry->record;
    const double stamp_ns = double(static_cast<int64_t>(record.fused_stamp()) + scene.time_offset) * kTickNs;
    tb.checker().check(entry->from.repeat < kTelegrams && stamp_ns < field_off,
                       "record %u: stamped at repeat %lld, %.0f ns after the field ended", record.sequence(),
                       static_cast<long long>(entry->from.repeat), stamp_ns - field_off);
  }

  // At 12 dB the telegrams after acquisition all leave records
  tb.checker().check(!records.empty(), "no telegram accepted");
  for (int64_t k = 1; k < kTelegrams && !weak; ++k)
    tb.checker().check(watch.at_repeat(k) != nullptr, "telegram %lld has no record", static_cast<long long>(k));
  watch.check_depth_limit(kDepth);
  watch.check_combined_counts(later);
  check_no_content_fault(tb, "three telegrams later");
}

// Three 180 degree steps inside one channel's sync word at 6.2 dB, each a differential error, so
// the confirmed framer coasts over that repeat. Its single copy goes to the voter even where the
// accumulation would give a valid combined copy.
QF_TEST(combine_coast) {
  const double offset = static_cast<double>(tb.args().value("offset_hz", 4000));
  const int channel = static_cast<int>(tb.args().value("channel", 0));
  constexpr int kTelegrams = 6;
  constexpr int64_t kCoasted = 3;
  constexpr int kStepBits[] = {4, 14, 24};
  constexpr double kStepInBit = 0.125;
  Scene scene = noisy_scene(tb.rng(), offset, weak_ebn0_db());
  end_after(scene, kTelegrams);
  const double period = flow::bit_period_ns(offset);
  for (int bit : kStepBits)
    scene.setup.channel[channel].phase_steps_ns.push_back(bit_ns(scene, sync_bit(kCoasted) + bit) + kStepInBit * period);
  tb.checker().progress("channel %d: steps at sync bits 4, 14 and 24 of telegram %lld, %.2f dB, offset %+.0f Hz, "
                        "depth %u",
                        channel, static_cast<long long>(kCoasted), weak_ebn0_db(), offset, kDepth);
  start(tb, scene, kDepth, true);

  // Read the channel around the coasted repeat
  Watch watch(tb, scene);
  watch.run_to(gap_cycle(scene, kCoasted - 1), "field");
  const GapRead before = read_gap(tb, "before the coasted repeat");
  const uint32_t frame_before = tb.apb_read(QF_FR_STATUS_OFFSET(channel));
  watch.run_to(gap_cycle(scene, kCoasted), "field");
  const GapRead after = read_gap(tb, "after the coasted repeat");
  const uint32_t frame_after = tb.apb_read(QF_FR_STATUS_OFFSET(channel));
  watch.finish();
  report_channels(tb, "after the field");

  // The framer was confirmed and completed a capture without a sync word
  const unsigned state = field(frame_before, QF_FR_STATUS_STATE_MASK, QF_FR_STATUS_STATE_LSB);
  const unsigned syncs = field(frame_after, QF_FR_STATUS_SYNC_MASK, QF_FR_STATUS_SYNC_LSB) -
                         field(frame_before, QF_FR_STATUS_SYNC_MASK, QF_FR_STATUS_SYNC_LSB);
  const Delivered copy = delivered(before, after, channel);
  tb.checker().progress("channel %d: framer state %u before, %u syncs found, copy %s, accumulation depth %u", channel,
                        state, syncs, delivered_text(copy), after.comb[channel].depth);
  tb.checker().check(state == 2 && syncs == 0 && copy != Delivered::None,
                     "channel %d: state %u, %u syncs and copy %s, the scene needs a coasted capture at a confirmed "
                     "phase",
                     channel, state, syncs, delivered_text(copy));
  tb.checker().check(copy != Delivered::Combined, "channel %d: combined copy delivered for a coasted repeat", channel);

  // The record of that repeat shows a coasted single copy
  const Entry* entry = watch.at_repeat(kCoasted);
  if (entry && ((entry->record.member() | entry->record.outlier()) >> channel & 1u))
    tb.checker().check(entry->record.sync_errors(channel) == 3 && entry->record.depth(channel) == 1,
                       "record %u: channel %d sync errors %u depth %u, expected a coasted single copy",
                       entry->record.sequence(), channel, entry->record.sync_errors(channel),
                       entry->record.depth(channel));
  else
    tb.checker().progress("telegram %lld left no record with channel %d", static_cast<long long>(kCoasted), channel);
  watch.check_depth_limit(kDepth);
  check_no_content_fault(tb, "after the field");
}

// A self-test of three copies at depth 4. The injector holds no channel open, so combining never
// forms a copy of the test telegram, and nothing follows the self-test's own records.
QF_TEST(combine_selftest) {
  tb.set_cycle_limit(12'000'000);
  selftest::reset_with_coupler(tb, selftest::coupler_setup(tb.args().seed + 51));
  flow::set_combining(tb, kDepth);
  flow::Invariants invariants(tb);
  tlm::SelfTestConfig config;
  config.quiet_time = 64;
  config.repeat_count = 3;
  selftest::configure(tb, config);
  const tlm::Telegram injected = tlm::selftest_telegram(config);
  tb.checker().progress("self-test of %d copies, header 0x%04X", config.copies(), injected.header());

  // Run the self-test to its end and take its records
  selftest::start_capture(tb);
  selftest::request(tb);
  tb.checker().check(selftest::wait_send(tb, 400000, "waiting for the quiet time"), "no self-test sent");
  const uint64_t end = selftest::wait_end(tb, tlm::dac_cycles(config) + selftest::kSettleCycles + 100000);
  tb.checker().progress("self-test ended at cycle %llu", ull(end));
  flow::drain(tb, 200000);
  const std::vector<Record> during = flow::collect(tb, invariants);
  const size_t copies = selftest::check_selftest_records(tb, during, injected, 7);
  tb.checker().check(copies == size_t(config.copies()), "%zu self-test records, %d copies sent", copies,
                     config.copies());
  for (const Record& record : during) {
    for (int c = 0; c < kChannels; ++c)
      tb.checker().check(record.depth(c) == 1, "record %u: channel %d depth %u, expected a single copy",
                         record.sequence(), c, record.depth(c));
    tb.checker().check(record.combined() == 0, "record %u: combined %s during a self-test", record.sequence(),
                       mask_text(record.combined()).c_str());
  }
  const selftest::Status result = selftest::read_status(tb);
  tb.checker().check(result.last_pass == 7 && result.last_fail == 0 && !result.last_aborted,
                     "self-test result pass %s fail %s aborted %d, expected every channel passing",
                     mask_text(result.last_pass).c_str(), mask_text(result.last_fail).c_str(), result.last_aborted);

  // Nothing follows in three telegram periods
  flow::run(tb, 3 * flow::kTelegramCycles, "after the self-test");
  flow::drain(tb, 200000);
  const std::vector<Record> after = flow::collect(tb, invariants);
  tb.checker().check(after.empty(), "%zu records after the self-test ended", after.size());
  const uint32_t fault = read_fault(tb, "after the self-test");
  tb.checker().check(fault == 0, "FAULT 0x%08X after the self-test", fault);
  const uint32_t irq = tb.apb_read(QF_IRQ_STATUS_OFFSET);
  tb.checker().check(!(irq & QF_IRQ_STATUS_SELFTEST_OUTSIDE_MASK), "self-test telegram reported outside the self-test");

  // The test telegram was never combined
  const auto status = report_comb(tb, "after the self-test");
  for (int c = 0; c < kChannels; ++c)
    tb.checker().check(status[c].combined == 0 && status[c].steps == 0 && status[c].corrections == 0,
                       "channel %d: %u combined copies, %u steps, %u corrections of the test telegram", c,
                       status[c].combined, status[c].steps, status[c].corrections);
}

// One channel disabled and another turned to noise in mid-passage. From the fault on only one
// enabled channel receives, so no later repeat may leave a record.
QF_TEST(combine_lone) {
  const double offset = static_cast<double>(tb.args().value("offset_hz", -2000));
  const int disabled = static_cast<int>(tb.args().value("disabled", 2));
  const int faulted = static_cast<int>(tb.args().value("faulted", 1));
  constexpr int kTelegrams = 7;
  constexpr int64_t kFaultTelegram = 3;
  constexpr int kFaultBit = 400;
  Scene scene = noisy_scene(tb.rng(), offset, kStrongEbN0);
  end_after(scene, kTelegrams);
  scene.setup.channel[faulted].fault = stim::Fault::NoiseOnly;
  scene.setup.channel[faulted].fault_start_ns = bit_ns(scene, sync_bit(kFaultTelegram) + kFaultBit);
  const unsigned enabled = 7u & ~(1u << disabled);
  tb.checker().progress("channel %d disabled, channel %d noise only from bit %d of telegram %lld, %.0f dB, depth %u",
                        disabled, faulted, kFaultBit, static_cast<long long>(kFaultTelegram), kStrongEbN0, kDepth);

  // Apply the channel mask with the combiner configuration, before the field
  scene.start(tb);
  tb.reset();
  write_reg(tb, QF_CHAN_ENABLE_OFFSET, enabled << QF_CHAN_ENABLE_MASK_LSB);
  flow::set_combining(tb, kDepth);
  scene.time_offset = flow::measure_time_offset(tb);

  Watch watch(tb, scene);
  watch.run_to(gap_cycle(scene, kFaultTelegram), "before the fault");
  const auto at_fault = report_comb(tb, "after the faulted telegram");
  watch.finish();
  report_channels(tb, "after the field");
  const auto status = report_comb(tb, "after the field");
  tb.checker().progress("channel %d: %u combined copies after the faulted telegram", faulted,
                        status[faulted].combined - at_fault[faulted].combined);

  // Records need two receiving enabled channels, so none marks a repeat after the faulted one
  const auto records = watch.telegrams();
  for (const Entry* entry : records) {
    const Record& record = entry->record;
    const unsigned joined = record.member() | record.outlier();
    tb.checker().check((joined & ~enabled) == 0, "record %u: disabled channel joined (%s)", record.sequence(),
                       mask_text(joined).c_str());
    tb.checker().check(entry->from.repeat <= kFaultTelegram,
                       "record %u at repeat %lld, vouched by channel %d alone with channel %d on noise since telegram "
                       "%lld (agree %s, depths %u/%u/%u)",
                       record.sequence(), static_cast<long long>(entry->from.repeat), 3 - disabled - faulted, faulted,
                       static_cast<long long>(kFaultTelegram), mask_text(record.agree()).c_str(), record.depth(0),
                       record.depth(1), record.depth(2));
    if (entry->from.repeat == kFaultTelegram)
      tb.checker().progress("record %u holds the faulted telegram, channel %d depth %u", record.sequence(), faulted,
                            record.depth(faulted));
  }
  for (int64_t k = 1; k < kFaultTelegram; ++k)
    tb.checker().check(watch.at_repeat(k) != nullptr, "telegram %lld before the fault has no record",
                       static_cast<long long>(k));
  watch.check_depth_limit(kDepth);
  check_no_content_fault(tb, "after the field");
}

}  // namespace
}  // namespace qf::combine
