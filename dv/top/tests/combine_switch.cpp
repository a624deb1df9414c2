// Repeat combining across a change of the transponder's content

#include <cstdio>
#include <string>
#include <vector>

#include "tests/combine_common.h"

namespace qf::combine {
namespace {

constexpr unsigned kDepth = 4;
constexpr int kRepeatsA = 3;

// Last B repeat, counted from 0, by which B must be accepted. A change of many bits trips the
// content rule at the first B repeat, so the next one is written and B repeat 2 is the first combined
// copy of B alone. A one-bit change can stay within the distance, and then only the depth restart
// clears A, at B repeat D at the latest. Two repeats at 6.2 dB are CRC-valid in about 96 % of cases,
// so a scene with every channel weak misses the bound by chance about once in 200.
int last_repeat_for(bool one_bit) { return one_bit ? int(kDepth) : 2; }

// Content switches from A to B between repeats, at 6.2 dB on every channel or with one channel at
// 12 dB, whose single copies are valid. No record may vouch for content outside its members' own
// repeats, the valid single copy is never blamed for content, and B is accepted within the bound.
QF_TEST(combine_switch) {
  const bool one_bit = tb.args().value("one_bit", 0) != 0;
  const int strong = static_cast<int>(tb.args().value("strong", -1));
  const double offset = static_cast<double>(tb.args().value("offset_hz", -4000));
  const bool want_conflict = tb.args().value("conflict", 0) != 0;
  const int bound = last_repeat_for(one_bit);
  const int telegrams = kRepeatsA + bound + 1;

  // A three times, then B to the field end
  Scene scene = noisy_scene(tb.rng(), offset, weak_ebn0_db());
  if (strong >= 0) set_level(scene, strong, 12.0);
  const stim::Payload a = scene.setup.telegrams[0];
  stim::Payload b = stim::random_payload(tb.rng());
  if (one_bit) {
    b = a;
    b[7] ^= 1ull << 20;
  }
  scene.setup.telegrams.assign(kRepeatsA, a);
  scene.setup.telegrams.resize(telegrams, b);
  end_after(scene, telegrams);
  int changed = 0;
  for (int j = 0; j < stim::kPayloadWords; ++j) changed += __builtin_popcountll(a[j] ^ b[j]);
  const std::string levels =
      strong >= 0 ? "channel " + std::to_string(strong) + " at 12 dB, the others at 6.2 dB" : "every channel at 6.2 dB";
  tb.checker().progress("A in telegrams 0 to %d, B from %d to %d, %d payload bits and CRC 0x%08X to 0x%08X, %s, "
                        "offset %+.0f Hz, depth %u, B expected by telegram %d",
                        kRepeatsA - 1, kRepeatsA, telegrams - 1, changed, stim::payload_crc(a), stim::payload_crc(b),
                        levels.c_str(), offset, kDepth, kRepeatsA + bound);
  start(tb, scene, kDepth, true);

  // Read every channel between repeats
  Watch watch(tb, scene);
  std::vector<GapRead> reads;
  for (int k = 0; k < telegrams; ++k) {
    char when[48];
    std::snprintf(when, sizeof when, "after telegram %d", k);
    watch.run_to(gap_cycle(scene, k), "field");
    reads.push_back(read_gap(tb, when));
  }
  watch.finish();
  const GapRead none{};
  auto copy_of = [&](int k, int c) { return delivered(k ? reads[k - 1] : none, reads[k], c); };

  // A many-bit change puts the first B repeat far above the distance limit. Its combined copy is not
  // delivered, and the content rule restarts every channel whose accumulation held A.
  if (!one_bit) {
    for (int c = 0; c < kChannels; ++c) {
      const unsigned depth = reads[kRepeatsA].comb[c].depth;
      const Delivered first = copy_of(kRepeatsA, c);
      if (depth < 2 || first == Delivered::None || copy_of(kRepeatsA + 1, c) == Delivered::None) {
        tb.checker().progress("channel %d: content restart not judged, depth %u at the first B repeat, copies %s and "
                              "%s",
                              c, depth, delivered_text(first), delivered_text(copy_of(kRepeatsA + 1, c)));
        continue;
      }
      tb.checker().check(first != Delivered::Combined, "channel %d: combined copy delivered at the first B repeat", c);
      tb.checker().check(reads[kRepeatsA + 1].comb[c].depth == 1,
                         "channel %d: depth %u at the second B repeat, expected a restart by the content rule", c,
                         reads[kRepeatsA + 1].comb[c].depth);
    }
  }

  // Count the groups in conflict: a valid single copy against a valid combined copy of other content
  int conflicts = 0;
  for (int k = kRepeatsA; k < telegrams; ++k) {
    unsigned single = 0;
    unsigned merged = 0;
    for (int c = 0; c < kChannels; ++c) {
      const Delivered copy = copy_of(k, c);
      if (copy == Delivered::Single) single |= 1u << c;
      if (copy == Delivered::Combined) merged |= 1u << c;
    }
    // Without a record, two valid copies of one content from healthy channels would have formed one
    const Entry* entry = watch.at_repeat(k);
    const unsigned voters = entry ? entry->record.member() : reads[k].healthy;
    single &= voters;
    merged &= voters;
    bool conflict = single && merged;
    if (entry) {
      const unsigned agree = entry->record.agree();
      conflict = ((single & agree) && (merged & ~agree)) || ((single & ~agree) && (merged & agree));
    }
    conflicts += conflict;
    tb.checker().progress("telegram %d: valid single copies %s, valid combined %s, %s%s", k, mask_text(single).c_str(),
                          mask_text(merged).c_str(), entry ? "record" : "no record", conflict ? ", in conflict" : "");
  }
  tb.checker().progress("%d groups in conflict after the switch", conflicts);
  if (want_conflict)
    tb.checker().check(conflicts > 0, "no group in conflict, so the scene no longer exercises the conflict rule");
  report_channels(tb, "after the field");
  const auto status = report_comb(tb, "after the field");
  const uint32_t votes = tb.apb_read(QF_VOTE_COUNT_OFFSET);
  tb.checker().progress("votes: %u accepted, %u rejected",
                        field(votes, QF_VOTE_COUNT_ACCEPTED_MASK, QF_VOTE_COUNT_ACCEPTED_LSB),
                        field(votes, QF_VOTE_COUNT_REJECTED_MASK, QF_VOTE_COUNT_REJECTED_LSB));

  // Show which copy each record took after the switch
  for (const Entry* entry : watch.telegrams()) {
    const Record& record = entry->record;
    if (entry->from.repeat < kRepeatsA) continue;
    tb.checker().progress("record %u: repeat %lld holds %s, member %s crc_ok %s agree %s combined %s", record.sequence(),
                          static_cast<long long>(entry->from.repeat), entry->from.content < kRepeatsA ? "A" : "B",
                          mask_text(record.member()).c_str(), mask_text(record.crc_ok()).c_str(),
                          mask_text(record.agree()).c_str(), mask_text(record.combined()).c_str());
  }

  // B accepted within the bound
  const Entry* first_b = watch.first_of(kRepeatsA);
  if (tb.checker().check(first_b != nullptr, "B never accepted in %d repeats", telegrams - kRepeatsA)) {
    tb.checker().progress("B first accepted at telegram %lld, B repeat %lld",
                          static_cast<long long>(first_b->from.repeat),
                          static_cast<long long>(first_b->from.repeat - kRepeatsA));
    tb.checker().check(first_b->from.repeat <= kRepeatsA + bound, "B first accepted at B repeat %lld, limit %d",
                       static_cast<long long>(first_b->from.repeat - kRepeatsA), bound);
  }

  // No channel is blamed for content, the valid single copy least of all
  const uint32_t fault = read_fault(tb, "after the field");
  const unsigned blamed = content_faults(fault);
  tb.checker().check(blamed == 0, "content fault on channels %s%s", mask_text(blamed).c_str(),
                     strong >= 0 && (blamed >> strong & 1u) ? ", among them the channel with valid single copies" : "");
  watch.check_depth_limit(kDepth);
  watch.check_combined_counts(status);
}

}  // namespace
}  // namespace qf::combine
