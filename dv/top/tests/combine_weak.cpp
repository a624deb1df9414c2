// Repeat combining at the loss requirement's level and on a false sync

#include "tests/combine_common.h"

namespace qf::combine {
namespace {

// Six telegrams at 6.2 dB on every channel, where a single copy is almost never CRC-valid, still
// leave accepted records, and combined copies alone vouch for at least one of them
QF_TEST(combine_weak) {
  const double offset = static_cast<double>(tb.args().value("offset_hz", 5000));
  constexpr unsigned kDepth = 4;
  constexpr int kTelegrams = 6;
  Scene scene = noisy_scene(tb.rng(), offset, weak_ebn0_db());
  end_after(scene, kTelegrams);
  tb.checker().progress("%d telegrams at %.2f dB on every channel, offset %+.0f Hz, depth %u", kTelegrams,
                        weak_ebn0_db(), offset, kDepth);
  start(tb, scene, kDepth);

  Watch watch(tb, scene);
  watch.finish();
  report_channels(tb, "after the field");
  const auto status = report_comb(tb, "after the field");

  // Count the records that combined copies alone carry
  const auto records = watch.telegrams();
  int combined_only = 0;
  for (const Entry* entry : records) {
    const Record& record = entry->record;
    const unsigned valid = record.agree() & record.crc_ok();
    bool deep = true;
    for (int c = 0; c < kChannels; ++c)
      if (valid >> c & 1u) deep = deep && record.depth(c) >= 2;
    if (deep) ++combined_only;
  }
  tb.checker().progress("%zu telegram records, %d carried by combined copies alone", records.size(), combined_only);
  tb.checker().check(!records.empty(), "no telegram accepted from %d telegrams at %.2f dB", kTelegrams, weak_ebn0_db());
  tb.checker().check(combined_only >= 1, "no record whose agreeing copies all have a depth of 2 or more");
  watch.check_depth_limit(kDepth);
  watch.check_combined_counts(status);
  check_no_content_fault(tb, "after the field");
}

// Entry mid-telegram ahead of a sync-like pattern in the data. Each of the first D captures at the
// false phase fails, the D-th sets the ignored position, and the true sync of the next telegram is
// found, so the escape takes at most D + 1 telegram periods from the first false capture.
QF_TEST(combine_false_sync) {
  constexpr unsigned kDepth = 4;
  constexpr int kFalseBit = 500;  // air bit of the pattern in its telegram
  constexpr int kTelegrams = kDepth + 3;
  Scene scene = Scene::clean(tb.rng(), 2500.0);
  tlm::Telegram telegram = flow::to_tlm(scene.setup.telegrams[0]);
  tlm::plant_bits(telegram, kFalseBit, tlm::kSyncWord ^ 0x00100000u, tlm::kSyncBits);
  scene.setup.telegrams[0] = flow::to_stim(telegram);
  scene.setup.field_on_ns = bit_ns(scene, stim::kPreambleBits + 200) + 0.5 * flow::bit_period_ns(2500.0);
  end_after(scene, kTelegrams);
  start(tb, scene, kDepth);

  // Expect the first capture on the pattern of telegram 0 and the first record at telegram D + 1
  const int64_t false_position = sync_bit(0) + kFalseBit + tlm::kSyncBits - 1;
  const int64_t first_true = kDepth + 1;
  tb.checker().progress("false sync at bit %lld, first true telegram expected at %lld, field to telegram %d",
                        static_cast<long long>(false_position), static_cast<long long>(first_true), kTelegrams - 1);

  // Read the combiner between telegram D + 1 and the next start
  Watch watch(tb, scene);
  watch.run_to(gap_cycle(scene, first_true), "false phase");
  const auto gap = report_comb(tb, "after the first true telegram");
  for (int c = 0; c < kChannels; ++c) {
    std::array<unsigned, kCauses> want{};
    want[0] = 1;
    tb.checker().check(gap[c].depth == 1 && !gap[c].flip && gap[c].combined == 0 && gap[c].steps == 0 &&
                           gap[c].corrections == 0 && gap[c].restarts == want,
                       "channel %d after the first true telegram: depth %u flip %d, %u combined, %u steps, restarts "
                       "%s, expected a written repeat after one frame restart",
                       c, gap[c].depth, gap[c].flip, gap[c].combined, gap[c].steps, restart_text(gap[c]).c_str());
  }
  watch.finish();

  // The false captures are rejected and every true telegram from D + 1 on is accepted
  const uint32_t counts = tb.apb_read(QF_VOTE_COUNT_OFFSET);
  const unsigned accepted = field(counts, QF_VOTE_COUNT_ACCEPTED_MASK, QF_VOTE_COUNT_ACCEPTED_LSB);
  const unsigned rejected = field(counts, QF_VOTE_COUNT_REJECTED_MASK, QF_VOTE_COUNT_REJECTED_LSB);
  const auto records = watch.telegrams();
  tb.checker().progress("%u accepted, %u rejected, %zu telegram records", accepted, rejected, records.size());
  tb.checker().check(rejected == kDepth, "%u groups rejected, expected the %u false captures", rejected, kDepth);
  tb.checker().check(accepted == records.size(), "%u accepted, %zu records", accepted, records.size());
  for (int64_t k = first_true; k < kTelegrams; ++k)
    tb.checker().check(watch.at_repeat(k) != nullptr, "telegram %lld has no record", static_cast<long long>(k));
  if (!tb.checker().check(!records.empty(), "no telegram accepted")) return;

  // Escape within D + 1 telegram periods of the first false capture
  const Entry& first = *records.front();
  const int64_t escape = sync_bit(first.from.repeat) + tlm::kSyncBits - 1 - false_position;
  tb.checker().progress("first record at telegram %lld, its sync %lld bits after the first false capture",
                        static_cast<long long>(first.from.repeat), static_cast<long long>(escape));
  tb.checker().check(first.from.repeat == first_true, "first record at telegram %lld, expected %lld",
                     static_cast<long long>(first.from.repeat), static_cast<long long>(first_true));
  tb.checker().check(escape <= int64_t(stim::kTelegramBits) * (kDepth + 1),
                     "true sync found %lld bits after the first false capture, limit %d",
                     static_cast<long long>(escape), stim::kTelegramBits * (kDepth + 1));

  // Compare every record with the framer model at depth D, whose single copies carry a clean scene
  scene.decide_all(scene.generator->field_off_ns());
  tlm::FramerRules rules;
  rules.comb.depth = kDepth;
  rules.ignore_needs_rival = true;
  const tlm::Prediction prediction = scene.predict({}, rules);
  const auto votes = prediction.accepted();
  std::vector<Record> all;
  for (const Entry& entry : watch.entries()) all.push_back(entry.record);
  flow::Compare compare;
  flow::compare_telegrams(tb, scene, all, votes, {}, compare);
  flow::check_all_delivered(tb, votes, compare);
  tb.checker().check(prediction.votes.size() - votes.size() == kDepth, "model rejects %zu groups, expected %u",
                     prediction.votes.size() - votes.size(), kDepth);
}

}  // namespace
}  // namespace qf::combine
