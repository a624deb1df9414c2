// Reference model self-check

#include <algorithm>
#include <cstdint>
#include <cstring>
#include <deque>
#include <functional>
#include <optional>
#include <random>
#include <string>
#include <utility>

#include "framer_model.h"
#include "tb_check.h"
#include "tlm/qf_tlm.h"
#include "tlm/qf_tlm_monitor.h"
#include "tlm/qf_tlm_soft.h"
#include "voter_model.h"

using namespace qf::tlm;

namespace {

constexpr uint64_t kBitTicks = 640;

// Channel bits on an ideal bit grid starting at a given time
ChannelBits grid(const Bits& bits, uint64_t start) {
  ChannelBits channel;
  channel.bits = bits;
  for (size_t k = 0; k < bits.size(); ++k) channel.boundary.push_back(start + k * kBitTicks);
  return channel;
}

void flip(Bits& bits, size_t index) { bits[index] ^= 1u; }

std::vector<FrameDone> frame(const Bits& bits, FramerRules rules = {}) {
  Framer framer(0, rules);
  for (size_t k = 0; k < bits.size(); ++k) framer.push(bits[k], 1000 + k * kBitTicks);
  return framer.done();
}

void test_crc(qf::Checker& checker) {
  const char* text = "123456789";
  const uint32_t from_bytes = crc_of_bytes(reinterpret_cast<const uint8_t*>(text), std::strlen(text));
  checker.check(from_bytes == 0xFC891918u, "CRC of 123456789 is 0x%08X", from_bytes);

  Bits bits;
  for (const char* p = text; *p; ++p) append_bits(bits, static_cast<uint8_t>(*p), 8);
  const uint32_t from_bits = crc_of_bits(bits, 0, bits.size());
  checker.check(from_bits == 0xFC891918u, "bit-serial CRC of 123456789 is 0x%08X", from_bits);

  // Compare the payload CRC with the byte form
  std::mt19937_64 rng(11);
  for (int trial = 0; trial < 20; ++trial) {
    Telegram telegram = make_telegram(static_cast<uint16_t>(rng() & 0x7FFF), rng);
    uint8_t bytes[kPayloadBits / 8];
    for (int j = 0; j < kPayloadWords; ++j)
      for (int b = 0; b < 8; ++b) bytes[8 * j + b] = static_cast<uint8_t>(telegram.payload[j] >> (56 - 8 * b));
    checker.check(crc_of_bytes(bytes, sizeof bytes) == telegram.crc, "payload CRC trial %d", trial);
  }
}

void test_sync(qf::Checker& checker) {
  checker.check(sync_junction_distance() == 13, "junction distance %d, expected 13", sync_junction_distance());
  checker.check(sync_self_distance() == 11, "self distance %d, expected 11", sync_self_distance());

  // Check the air order of a telegram
  std::mt19937_64 rng(3);
  Telegram telegram = make_telegram(0x1234, rng);
  Bits air = telegram.air_bits();
  checker.check(air.size() == static_cast<size_t>(kTelegramBits), "telegram is %zu bits", air.size());
  checker.check(take_bits(air, 0, 32) == kSyncWord, "sync word first");
  checker.check(take_bits(air, 32, 16) == 0x1234, "header follows the sync word");
  checker.check(take_bits(air, 992, 32) == telegram.crc, "CRC last");
  checker.check(telegram.header() == 0x1234 && !telegram.self_test(), "header in bits 63:48 of word 0");
  checker.check(make_telegram(0xF000, rng).self_test() && !make_telegram(0xEFFF, rng).self_test(),
                "self-test header range starts at 0xF000");
}

void test_framer_clean(qf::Checker& checker) {
  std::mt19937_64 rng(5);
  const Telegram telegram = make_telegram(0x0042, rng);
  const Bits air = air_sequence(telegram, 4);
  const auto done = frame(air);
  checker.check(done.size() == 4, "clean stream gives %zu completions, expected 4", done.size());
  for (size_t i = 0; i < done.size(); ++i) {
    checker.check(done[i].index == kPreambleBits + i * kTelegramBits, "completion %zu at bit %llu", i,
                  static_cast<unsigned long long>(done[i].index));
    checker.check(done[i].stamp == 1000 + done[i].index * kBitTicks, "completion %zu stamp", i);
    checker.check(done[i].crc_ok && done[i].copy == telegram, "completion %zu copy", i);
    checker.check(done[i].repeat == (i > 0), "completion %zu repeat %d", i, done[i].repeat);
    checker.check(done[i].sync_errors == 0, "completion %zu sync errors", i);
  }
  if (done.size() == 4) {
    checker.check(done[0].phase == FrameState::Unconfirmed, "first telegram found by the hunt");
    checker.check(done[1].phase == FrameState::Confirmed, "second telegram on the confirmed phase");
  }

  // Accept two sync errors, not three
  Bits two = air;
  flip(two, kPreambleBits + 3);
  flip(two, kPreambleBits + 20);
  auto with_two = frame(two);
  checker.check(!with_two.empty() && with_two[0].index == kPreambleBits && with_two[0].sync_errors == 2,
                "sync with two errors is taken");
  Bits three = two;
  flip(three, kPreambleBits + 30);
  auto with_three = frame(three);
  checker.check(!with_three.empty() && with_three[0].index == kPreambleBits + kTelegramBits,
                "sync with three errors is not taken in hunt");
}

void test_framer_coast(qf::Checker& checker) {
  std::mt19937_64 rng(7);
  const Telegram telegram = make_telegram(0x0101, rng);

  // Coast through two lost syncs on a confirmed phase
  Bits air = air_sequence(telegram, 6);
  for (int t : {2, 3})
    for (int b = 0; b < kSyncBits; b += 4) flip(air, kPreambleBits + t * kTelegramBits + b);
  auto done = frame(air);
  checker.check(done.size() == 6, "coasting keeps %zu of 6 telegrams", done.size());
  if (done.size() == 6) {
    checker.check(done[2].coasted && done[3].coasted && !done[4].coasted, "telegrams 2 and 3 coasted");
    checker.check(done[2].crc_ok && done[3].crc_ok, "coasted copies pass the CRC");
    checker.check(done[2].sync_errors == 3 && done[3].sync_errors == 3, "coasted captures report three sync errors");
  }

  // Lose the phase on a third missing sync
  Bits lost = air_sequence(telegram, 6);
  for (int t : {1, 2, 3})
    for (int b = 0; b < kSyncBits; b += 4) flip(lost, kPreambleBits + t * kTelegramBits + b);
  auto after = frame(lost);
  checker.check(after.size() == 5, "three lost syncs give %zu completions, expected 5", after.size());
  if (after.size() == 5)
    checker.check(after[3].index == kPreambleBits + 4 * kTelegramBits && after[3].phase == FrameState::Unconfirmed,
                  "hunt finds telegram 4 after the third lost sync");

  // Return to hunt after two CRC failures in a row
  Bits failing = air_sequence(telegram, 6);
  flip(failing, kPreambleBits + 2 * kTelegramBits + 100);
  flip(failing, kPreambleBits + 3 * kTelegramBits + 100);
  auto failed = frame(failing);
  checker.check(failed.size() == 6, "CRC failures give %zu completions, expected 6", failed.size());
  if (failed.size() == 6) {
    checker.check(!failed[2].crc_ok && !failed[3].crc_ok && failed[4].crc_ok, "telegrams 2 and 3 fail");
    checker.check(failed[3].phase == FrameState::Confirmed, "first failure keeps the phase");
    checker.check(failed[4].phase == FrameState::Unconfirmed, "second failure returns to hunt");
  }

  // Keep the phase after a single failure
  Bits once = air_sequence(telegram, 4);
  flip(once, kPreambleBits + 2 * kTelegramBits + 500);
  auto single = frame(once);
  checker.check(single.size() == 4 && single[3].phase == FrameState::Confirmed && single[3].crc_ok,
                "one failure keeps the confirmed phase");
}

void test_framer_false_sync(qf::Checker& checker) {
  std::mt19937_64 rng(9);
  Telegram telegram = make_telegram(0x0777, rng);
  plant_bits(telegram, 500, kSyncWord ^ 0x00010000u, kSyncBits);

  // Enter mid-telegram ahead of the planted pattern
  Bits repeated = air_sequence(telegram, 6, 0);
  Bits air(repeated.begin() + 300, repeated.end());
  auto done = frame(air);
  checker.check(!done.empty() && done[0].index == 200 && !done[0].crc_ok && done[0].sync_errors == 1,
                "false sync in the data is taken first");
  bool found = false;
  for (const FrameDone& d : done)
    if (d.crc_ok && d.copy == telegram) {
      found = true;
      checker.check(d.index == 724 + kTelegramBits, "true sync found at bit %llu, expected %d",
                    static_cast<unsigned long long>(d.index), 724 + kTelegramBits);
      break;
    }
  checker.check(found, "true telegram recovered after the false sync");

  // Without the ignore rule the false phase holds the framer
  FramerRules no_ignore;
  no_ignore.ignore_failed_phase = false;
  auto stuck = frame(air, no_ignore);
  bool any_valid = false;
  for (const FrameDone& d : stuck) any_valid |= d.crc_ok;
  checker.check(!any_valid, "false phase captures a framer without the ignore rule");
}

FrameDone done_of(int channel, const Telegram& copy, uint64_t stamp) {
  FrameDone done;
  done.channel = channel;
  done.copy = copy;
  done.stamp = stamp;
  Bits bits = copy.payload_bits();
  done.crc_ok = crc_of_bits(bits, 0, bits.size()) == copy.crc;
  return done;
}

// A completion whose stamp is held whenever it is locked, unless told otherwise
FrameDone locked_done(int channel, const Telegram& copy, uint64_t stamp, bool locked, bool held = true) {
  FrameDone done = done_of(channel, copy, stamp);
  done.stamp_locked = locked;
  done.stamp_held = locked && held;
  return done;
}

void test_voter(qf::Checker& checker) {
  std::mt19937_64 rng(13);
  const Telegram good = make_telegram(0x0100, rng);
  const Telegram other = make_telegram(0x0200, rng);
  Telegram bad_a = good;
  bad_a.payload[3] ^= 1;
  Telegram bad_b = good;
  bad_b.payload[4] ^= 2;
  Telegram bad_c = good;
  bad_c.payload[5] ^= 4;
  Telegram bad_two = good;
  bad_two.payload[7] ^= 0x30;
  VoteRules rules;

  // Three equal copies
  auto three = vote_group({{done_of(0, good, 1000), 0}, {done_of(1, good, 1010), 5}, {done_of(2, good, 990), 9}}, rules);
  checker.check(three.accepted && three.agree == 7 && three.member == 7 && three.crc_ok == 7, "three equal copies");
  checker.check(three.fused == 1000, "median of three is %llu", static_cast<unsigned long long>(three.fused));

  // One failing copy is outvoted and counted
  auto one_bad = vote_group({{done_of(0, good, 1000), 0}, {done_of(1, good, 1003), 0}, {done_of(2, bad_two, 1500), 0}}, rules);
  checker.check(one_bad.accepted && one_bad.agree == 3 && one_bad.crc_ok == 3, "two of three agree");
  checker.check(one_bad.fused == 1001, "mean of two is %llu", static_cast<unsigned long long>(one_bad.fused));
  checker.check(one_bad.disagree[2] == 2 && one_bad.disagree[0] == 0, "disagreeing bits counted");
  auto words = telegram_record(one_bad, 4, {});
  checker.check(words.size() == 25 && words[7] == (2ull << 32), "disagreement in W7 bits 47:32");

  // Valid copies that differ are rejected
  auto split = vote_group({{done_of(0, good, 0), 0}, {done_of(1, other, 0), 0}, {done_of(2, bad_a, 0), 0}}, rules);
  checker.check(!split.accepted, "two different valid copies are rejected");

  // A majority of invalid copies is never accepted
  auto majority = vote_group({{done_of(0, bad_a, 0), 0}, {done_of(1, bad_b, 0), 0}, {done_of(2, bad_c, 0), 0}}, rules);
  checker.check(!majority.accepted && majority.crc_ok == 0, "majority of failing copies is rejected");
  checker.check(majority_of({&bad_a, &bad_b, &bad_c}) == good, "majority of failing copies would pass the CRC");

  // Skew of four bits at -5 kHz joins, a far channel is an outlier
  const uint64_t skew = 2563;
  auto skewed = vote_group({{done_of(0, good, 10000), 0}, {done_of(1, good, 10000 + skew), 0}}, rules);
  checker.check(skewed.accepted && skewed.outlier == 0 && skewed.agree == 3, "four bits of skew join");
  auto far = vote_group({{done_of(0, good, 10000), 0}, {done_of(1, good, 10005), 0}, {done_of(2, good, 13000), 0}}, rules);
  checker.check(far.outlier == 4 && far.member == 3 && far.agree == 3 && far.stamp[2] == 13000,
                "channel beyond the join tolerance is an outlier");

  // Group by the window
  std::vector<Arrival> arrivals = {{done_of(0, good, 0), 100}, {done_of(1, good, 0), 100 + 3839},
                                   {done_of(2, good, 0), 100 + 3840 + 75}};
  auto groups = vote_all(arrivals, rules);
  checker.check(groups.size() == 2 && groups[0].joined == 3 && groups[1].joined == 4, "window closes after 3,840 cycles");
  checker.check(groups.size() == 2 && groups[0].start_cycle == 3940, "vote starts when the window closes");
  rules.enabled = 3;
  groups = vote_all(arrivals, rules);
  checker.check(groups.size() == 1 && groups[0].start_cycle == 3940, "vote starts after every enabled channel joined");

  // Two members: the lower channel's bits are the majority
  auto pair = vote_group({{done_of(0, bad_two, 0), 0}, {done_of(2, good, 0), 0}}, VoteRules{});
  checker.check(!pair.accepted && pair.disagree[0] == 0 && pair.disagree[2] == 2, "two-member disagreement counts");

  // Pre-lock sync stamps leave the fused stamp when a locked agreeing member exists
  auto two_one = vote_group({{locked_done(0, good, 1000, true), 0}, {locked_done(1, good, 1040, false), 0}}, rules);
  checker.check(two_one.accepted && two_one.prelock == 2 && two_one.fused == 1000,
                "two members, one pre-lock 40 off: fused %llu mask %u", static_cast<unsigned long long>(two_one.fused),
                two_one.prelock);
  auto three_one = vote_group({{locked_done(0, good, 1000, true), 0}, {locked_done(1, good, 1040, false), 0},
                               {locked_done(2, good, 1006, true), 0}},
                              rules);
  checker.check(three_one.prelock == 2 && three_one.fused == 1003, "three members, one pre-lock: fused %llu",
                static_cast<unsigned long long>(three_one.fused));
  auto three_two = vote_group({{locked_done(0, good, 1000, false), 0}, {locked_done(1, good, 1012, true), 0},
                               {locked_done(2, good, 1080, false), 0}},
                              rules);
  checker.check(three_two.prelock == 5 && three_two.fused == 1012, "three members, one locked: fused %llu",
                static_cast<unsigned long long>(three_two.fused));
  auto all_pre = vote_group({{locked_done(0, good, 1000, false), 0}, {locked_done(1, good, 1040, false), 0},
                             {locked_done(2, good, 1010, false), 0}},
                            rules);
  checker.check(all_pre.prelock == 7 && all_pre.fused == 1010 && all_pre.stamp_untrusted && all_pre.stamp_apart == 0,
                "all pre-lock: median %llu untrusted %d", static_cast<unsigned long long>(all_pre.fused),
                all_pre.stamp_untrusted);
  auto none_pre = vote_group({{locked_done(0, good, 1000, true), 0}, {locked_done(1, good, 1040, true), 0},
                              {locked_done(2, good, 1010, true), 0}},
                             rules);
  checker.check(none_pre.prelock == 0 && none_pre.prelock_known && none_pre.fused == 1005 &&
                    none_pre.stamp_apart == 2 && !none_pre.stamp_untrusted,
                "none pre-lock, channel 1 a candidate off: fused %llu apart %u",
                static_cast<unsigned long long>(none_pre.fused), none_pre.stamp_apart);
  auto unknown = vote_group({{locked_done(0, good, 1000, true), 0}, {done_of(1, good, 1040), 0}}, rules);
  checker.check(!unknown.prelock_known && !unknown.stamp_known && unknown.fused == 1020,
                "unknown lock flag fuses every agreeing stamp");
  auto pre_outlier = vote_group({{locked_done(0, good, 1000, true), 0}, {locked_done(1, good, 1010, false), 0},
                                 {locked_done(2, good, 3891, false), 0}},
                                rules);
  checker.check(pre_outlier.outlier == 4 && pre_outlier.prelock == 2 && pre_outlier.fused == 1000,
                "pre-lock outlier stays out of the mask");

  // W1 flags every joined pre-lock channel, the outlier included
  checker.check(pre_outlier.joined_prelock == 6 && (telegram_record(pre_outlier, 0, {})[1] >> 8 & 7) == 6,
                "W1 pre-lock bits %u for joined %u", pre_outlier.joined_prelock, pre_outlier.joined);
  auto pair_prelock = vote_group({{locked_done(0, good, 1000, false), 0}, {locked_done(2, good, 1040, true), 0}}, rules);
  checker.check(pair_prelock.prelock == 1 && pair_prelock.joined_prelock == 1 &&
                    (telegram_record(pair_prelock, 0, {})[1] >> 8 & 7) == 1,
                "W1 pre-lock bits with channel 1 absent: %u", pair_prelock.joined_prelock);
  checker.check(!unknown.prelock_known && unknown.joined_prelock == 0, "unknown lock flag leaves W1 unpredicted");

  // Skip a completion that arrives while the group votes
  std::vector<Arrival> late = {{done_of(0, good, 0), 0}, {done_of(1, good, 0), 10}, {done_of(2, good, 0), 60}};
  rules.enabled = 3;
  checker.check(vote_all(late, rules).size() == 1, "completion during the vote is ignored");
}

// One accepted group of three equal copies with the given stamps, lock and hold flags
VoteResult vote_stamps(const std::array<uint64_t, kChannels>& stamps, uint8_t locked, uint8_t held, uint8_t joined = 7,
                       uint64_t tolerance = 16) {
  std::mt19937_64 rng(23);
  const Telegram good = make_telegram(0x0100, rng);
  std::vector<Arrival> group;
  for (int c = 0; c < kChannels; ++c)
    if (joined >> c & 1u) group.push_back({locked_done(c, good, stamps[c], locked >> c & 1u, held >> c & 1u), 0});
  VoteRules rules;
  rules.stamp_tolerance = tolerance;
  return vote_group(group, rules);
}

void test_stamp_comparison(qf::Checker& checker) {
  struct Row {
    const char* what;
    std::array<uint64_t, kChannels> stamps;
    uint8_t locked;
    uint8_t held;
    uint8_t joined;
    uint8_t apart;
    bool untrusted;
    uint64_t fused;
  };
  const uint64_t base = 500000;
  const uint64_t b = base;
  // Worked by hand from the apart and fused-stamp tables at a tolerance of 16 ticks
  const std::vector<Row> rows = {
      {"three locked held, three pairs", {b, b + 4, b + 9}, 7, 7, 7, 0, false, b + 4},
      {"three locked held, two pairs", {b, b + 16, b + 32}, 7, 7, 7, 0, false, b + 16},
      {"three locked held, one pair, channel 2 a candidate late", {b, b + 3, b + 43}, 7, 7, 7, 4, false, b + 1},
      {"three locked held, one pair, channel 0 a candidate early", {b - 40, b + 3, b}, 7, 7, 7, 1, false, b + 1},
      {"three locked held, no pair", {b, b + 40, b + 80}, 7, 7, 7, 7, true, b + 40},
      {"three locked held, tolerance edge", {b, b + 16, b + 33}, 7, 7, 7, 4, false, b + 8},
      {"three locked, one pair, one of the pair held", {b, b + 3, b + 43}, 7, 1, 7, 4, false, b},
      {"three locked, one pair, both of the pair held", {b, b + 3, b + 43}, 7, 3, 7, 4, false, b + 1},
      {"three locked, one pair, only the apart one held", {b, b + 3, b + 43}, 7, 4, 7, 4, true, b + 3},
      {"three locked, three pairs, two held", {b, b + 4, b + 9}, 7, 5, 7, 0, false, b + 4},
      {"three locked, none held, agreeing", {b, b + 4, b + 9}, 7, 0, 7, 0, true, b + 4},
      {"three locked, none held, a candidate off together", {b + 40, b + 43, b + 41}, 7, 0, 7, 0, true, b + 41},
      {"three locked, none held, no pair", {b, b + 40, b + 80}, 7, 0, 7, 7, true, b + 40},
      {"two locked held agreeing, one not locked", {b, b + 40, b + 10}, 5, 5, 7, 0, false, b + 5},
      {"two locked agreeing, one held", {b, b + 10, b + 40}, 3, 1, 7, 0, false, b},
      {"two locked agreeing, none held", {b, b + 10, b + 40}, 3, 0, 7, 0, true, b + 10},
      {"two locked apart, channel 0 held", {b, b + 40, b + 5}, 3, 1, 7, 2, false, b},
      {"two locked apart, channel 1 held", {b, b + 40, b + 5}, 3, 2, 7, 1, false, b + 40},
      {"two locked apart, both held", {b, b + 40, b + 5}, 3, 3, 7, 3, true, b + 5},
      {"two locked apart, none held", {b, b + 40, b + 5}, 3, 0, 7, 3, true, b + 5},
      {"two members locked apart, both held", {b + 40, 0, b}, 5, 5, 5, 5, true, b + 20},
      {"two members locked apart, channel 2 held", {b + 40, 0, b}, 5, 4, 5, 1, false, b},
      {"two members locked agreeing, both held", {b + 16, 0, b}, 5, 5, 5, 0, false, b + 8},
      {"one locked held", {b, b + 40, b + 80}, 2, 2, 7, 0, false, b + 40},
      {"one locked not held", {b, b + 40, b + 80}, 2, 0, 7, 0, true, b + 40},
      {"none locked", {b, b + 40, b + 81}, 0, 0, 7, 0, true, b + 40},
      {"none locked, two members", {b, b + 41, 0}, 0, 0, 3, 0, true, b + 20},
  };
  for (const Row& row : rows) {
    const VoteResult vote = vote_stamps(row.stamps, row.locked, row.held, row.joined);
    checker.check(vote.accepted && vote.stamp_known && vote.stamp_apart == row.apart &&
                      vote.stamp_untrusted == row.untrusted && vote.fused == row.fused,
                  "%s: apart %u untrusted %d fused %+lld, expected %u %d %+lld", row.what, vote.stamp_apart,
                  vote.stamp_untrusted, static_cast<long long>(vote.fused - base), row.apart, row.untrusted,
                  static_cast<long long>(row.fused - base));

    // Header and W1 mark every channel that is not held locked
    const uint8_t not_held = row.joined & ~(row.locked & row.held) & 7u;
    const std::vector<uint64_t> words = telegram_record(vote, 0, {});
    const Header header = Header::unpack(words[0]);
    checker.check(header.stamp_apart == row.apart && bool(header.flags >> kFlagStampUntrusted & 1u) == row.untrusted &&
                      header.prelock == not_held && (words[1] >> 8 & 7) == not_held && header.reserved == 0,
                  "%s: header apart %u flags %u prelock %u W1 %u, expected prelock %u", row.what, header.stamp_apart,
                  header.flags, header.prelock, static_cast<unsigned>(words[1] >> 8 & 7), not_held);

    // The record's own masks give the same fused stamp and allow the comparison's outcome
    checker.check(fuse_telegram(vote.stamp, vote.agree, header.prelock, header.stamp_apart) == row.fused &&
                      stamp_outcomes(vote.stamp, vote.agree, header.prelock, 16).contains(row.apart, row.untrusted),
                  "%s: fused stamp or outcome not found from the record's masks", row.what);
  }

  // A record's masks leave the comparison open only while a member may be locked and not held
  const StampOutcomes open = stamp_outcomes({b, b + 40, b + 5}, 7, 6, 16);
  checker.check(open.outcomes.size() == 2 && open.contains(0, false) && open.contains(2, false),
                "channel 1 in prelock 40 ticks off: %zu outcomes", open.outcomes.size());
  checker.check(stamp_outcomes({b, b + 4, b + 9}, 7, 7, 16).unique() && stamp_outcomes({b, b + 4, b + 9}, 7, 7, 16).contains(0, true),
                "agreeing stamps, none held: one outcome");

  // A wider tolerance joins the candidate-off stamp again
  const VoteResult wide = vote_stamps({base, base + 3, base + 43}, 7, 7, 7, 40);
  checker.check(wide.stamp_apart == 0 && wide.fused == base + 3, "tolerance 40: apart %u", wide.stamp_apart);

  // Distances across the wrap of the time base
  const uint64_t wrap = ~uint64_t(0) - 5;
  const VoteResult wrapped = vote_stamps({wrap, wrap + 10, wrap + 50}, 7, 7);
  checker.check(wrapped.stamp_apart == 4 && !wrapped.stamp_untrusted && wrapped.fused == wrap + 5,
                "stamps across the wrap: apart %u fused %+lld", wrapped.stamp_apart,
                static_cast<long long>(wrapped.fused - wrap));

  // A disagreeing copy keeps its stamp out of the comparison
  std::mt19937_64 rng(29);
  const Telegram good = make_telegram(0x0100, rng);
  Telegram other = good;
  other.payload[2] ^= 8;
  other.seal();
  const VoteResult content = vote_group({{locked_done(0, good, base, true), 0}, {locked_done(1, good, base + 2, true), 0},
                                         {locked_done(2, other, base + 40, true), 0}},
                                        VoteRules{});
  checker.check(content.accepted && content.agree == 3 && content.stamp_apart == 0 && content.fused == base + 1,
                "disagreeing copy a candidate off: agree %u apart %u", content.agree, content.stamp_apart);

  // The unit model's comparison against this one over random stamp sets
  std::mt19937_64 draw(31);
  int differences = 0;
  for (int trial = 0; trial < 20000; ++trial) {
    std::array<uint64_t, kChannels> stamps{};
    const uint64_t start = trial % 5 == 0 ? ~uint64_t(0) - (draw() % 100) : draw() >> 8;
    for (int c = 0; c < kChannels; ++c) stamps[c] = start + draw() % 100 - 50;
    const uint8_t agree = static_cast<uint8_t>(draw() % 8);
    const uint8_t locked = static_cast<uint8_t>(draw() % 8);
    const uint8_t held = static_cast<uint8_t>(draw() % 8);
    const unsigned tolerance = static_cast<unsigned>(draw() % 48);
    const StampCheck model = check_stamps(stamps, agree, locked, held, tolerance);
    const qf::StampComparison unit = qf::compare_stamps(agree, locked, held, stamps, tolerance);
    if (model.apart != unit.apart || model.untrusted != unit.untrusted || model.fused_from != unit.fused_from)
      ++differences;
  }
  checker.check(differences == 0, "%d of 20,000 random stamp sets compared differently by the unit model",
                differences);

  // The unit model's record and counts for the no-pair case
  qf::VoteGroup group;
  group.joined = 7;
  for (int c = 0; c < kChannels; ++c) {
    group.completion[c].crc_ok = true;
    group.completion[c].stamp = base + 40 * c;
    for (int w = 0; w < 15; ++w) group.completion[c].words[w] = good.payload[w];
    group.completion[c].words[15] = uint64_t(good.crc) << 32;
  }
  qf::VoterModel unit;
  const qf::VoteOutcome split = unit.vote(group, 2880, false, 0, 0);
  checker.check(split.accepted && split.stamp_apart == 7 && split.stamp_untrusted && split.record[2] == base + 40 &&
                    (split.record[0] >> 11 & 7) == 7 && (split.record[0] >> 33 & 1) == 1 &&
                    (split.record[0] & 0x7FF) == 0,
                "unit model, no pair: apart %u untrusted %d header 0x%016llx", split.stamp_apart,
                split.stamp_untrusted, static_cast<unsigned long long>(split.record[0]));
  group.completion[1].stamp = base + 3;
  const qf::VoteOutcome one_off = unit.vote(group, 2880, false, 0, 0);
  checker.check(one_off.stamp_apart == 4 && !one_off.stamp_untrusted && one_off.record[2] == base + 1 &&
                    (one_off.record[0] >> 32 & 0x3F) == 0,
                "unit model, channel 2 apart: apart %u fused %+lld", one_off.stamp_apart,
                static_cast<long long>(one_off.record[2] - base));

  // Unit model: one pair, none held, so the apart member counts and nothing is trusted
  for (int c = 0; c < kChannels; ++c) group.completion[c].stamp_held = false;
  const qf::VoteOutcome none_held = unit.vote(group, 2880, false, 0, 0);
  checker.check(none_held.stamp_apart == 4 && none_held.stamp_untrusted && none_held.record[2] == base + 3 &&
                    (none_held.record[0] >> 14 & 7) == 7 && (none_held.record[1] >> 8 & 7) == 7 &&
                    (none_held.record[0] >> 33 & 1) == 1,
                "unit model, none held: apart %u untrusted %d fused %+lld header 0x%016llx", none_held.stamp_apart,
                none_held.stamp_untrusted, static_cast<long long>(none_held.record[2] - base),
                static_cast<unsigned long long>(none_held.record[0]));

  // Unit model: two locked a candidate apart, the held one decides
  group.completion[0].stamp_held = true;
  group.completion[1].stamp = base + 40;
  group.completion[2].stamp_locked = false;
  const qf::VoteOutcome decided = unit.vote(group, 2880, false, 0, 0);
  checker.check(decided.stamp_apart == 2 && !decided.stamp_untrusted && decided.record[2] == base &&
                    (decided.record[0] >> 14 & 7) == 6 && (decided.record[1] >> 8 & 7) == 6 &&
                    (decided.record[0] >> 11 & 7) == 2,
                "unit model, channel 0 held against channel 1: apart %u untrusted %d fused %+lld", decided.stamp_apart,
                decided.stamp_untrusted, static_cast<long long>(decided.record[2] - base));
  checker.check(unit.status().stamp_apart_count == 6 && unit.status().stamp_untrusted_count == 2,
                "unit model counts %u apart %u untrusted", unit.status().stamp_apart_count,
                unit.status().stamp_untrusted_count);
}

// The monitor's stamp count from the voter's apart mask
void test_monitor_stamp(qf::Checker& checker) {
  namespace mon = qf::tlm::mon;
  MonitorModel model;
  MonitorInputs idle;
  auto result = [&](uint8_t apart, bool accepted) {
    MonitorInputs in = idle;
    in.result.valid = true;
    in.result.accepted = accepted;
    in.result.eligible = 7;
    in.result.joined = 7;
    in.result.member = 7;
    in.result.crc_ok = 7;
    in.result.agree = accepted ? 7 : 0;
    in.result.stamp_apart = apart;
    return in;
  };
  auto settle = [&] {
    for (int i = 0; i < 3; ++i) model.clock(idle);
  };
  auto level = [&](int channel) { return model.outputs().level[channel][mon::kCountStamp]; };
  model.clock(idle);

  // At the reset values an apart stamp is no good telegram of its channel, so nothing leaks it
  for (int n = 1; n <= 6; ++n) {
    model.clock(result(4, true));
    model.clock(idle);
    const uint32_t fire = model.last_fire();
    const bool event = model.outputs().ev_fault;
    model.clock(idle);
    model.clock(idle);
    const bool latched = n >= 4;
    checker.check(level(2) == n && bool(model.outputs().fault & mon::chan_bit(2, mon::kStamp)) == latched &&
                      (model.outputs().fault & ~mon::chan_bit(2, mon::kStamp)) == 0 &&
                      model.outputs().healthy == (latched ? 3 : 7) && level(0) == 0 && level(1) == 0,
                  "apart record %d at the reset values: level %u fault %08X healthy %u", n, level(2),
                  model.outputs().fault, model.outputs().healthy);
    checker.check(bool(fire & mon::chan_bit(2, mon::kStamp)) == latched && event == (n == 4),
                  "apart record %d: fired %08X ev_fault %d", n, fire, event);
  }

  // A record with channel 2 kept is its good telegram again and leaks one
  model.clock(result(0, true));
  settle();
  checker.check(level(2) == 5, "a record with channel 2 kept leaks its level to %u", level(2));
  MonitorInputs restart = idle;
  restart.fault_clear = 0xFFFFFFFFu;
  model.clock(restart);
  settle();
  checker.check(model.outputs().fault == 0 && level(2) == 0, "clear after the reset-value run: fault %08X level %u",
                model.outputs().fault, level(2));

  // Without the telegram leak the count reaches the limit
  idle.cfg.leak_telegrams = 0;
  idle.cfg.leak_period = 0;
  for (int n = 1; n <= 3; ++n) {
    model.clock(result(4, true));
    settle();
    checker.check(level(2) == n && model.outputs().fault == 0, "stamp level %u after %d apart records", level(2), n);
  }
  model.clock(result(4, false));
  settle();
  checker.check(level(2) == 3, "rejected group counted: level %u", level(2));
  model.clock(result(4, true));
  settle();
  checker.check(model.outputs().fault == mon::chan_bit(2, mon::kStamp) && model.outputs().healthy == 3,
                "fault %08X healthy %u at the limit", model.outputs().fault, model.outputs().healthy);

  // A clear empties the count
  MonitorInputs clear = idle;
  clear.fault_clear = 0xFFFFFFFFu;
  model.clock(clear);
  settle();
  checker.check(model.outputs().fault == 0 && level(2) == 0 && model.outputs().healthy == 7,
                "clear leaves fault %08X level %u", model.outputs().fault, level(2));

  // No pair: every locked member counts, whatever its open state
  model.clock(result(7, true));
  settle();
  checker.check(level(0) == 1 && level(1) == 1 && level(2) == 1, "no pair counts every channel");

  // Limit 0 turns the rule off
  idle.cfg.stamp_limit = 0;
  for (int n = 0; n < 300; ++n) model.clock(result(2, true));
  settle();
  checker.check(level(1) == 255 && model.outputs().fault == 0, "level %u fault %08X with the rule off", level(1),
                model.outputs().fault);
  checker.check(MonitorModel::healthy_of(mon::chan_bit(1, mon::kStamp)) == 5, "bit 15 makes channel 1 unhealthy");
}

void test_records(qf::Checker& checker) {
  std::mt19937_64 rng(17);
  Header header;
  header.type = kRecTelegram;
  header.length = 25;
  header.sequence = 5;
  header.member = 7;
  header.crc_ok = 7;
  header.agree = 3;
  header.repeat = 1;
  header.outlier = 4;
  checker.check(header.pack() == 0x16400140fd980000ull, "header word 0x%016llx",
                static_cast<unsigned long long>(header.pack()));
  const Header back = Header::unpack(header.pack());
  checker.check(back.sequence == 5 && back.agree == 3 && back.outlier == 4, "header round trip");
  header.prelock = 5;
  checker.check(header.pack() == 0x16400140fd994000ull && Header::unpack(header.pack()).prelock == 5 &&
                    Header::unpack(header.pack()).reserved == 0,
                "prelock in header bits 16:14");

  // Self-test classification by content
  VoteResult vote;
  vote.accepted = true;
  vote.copy = make_telegram(0xF123, rng);
  vote.member = 7;
  auto words = telegram_record(vote, 0xABCD, {7, 99});
  checker.check((words[0] & 0xFFFFFFFF00000000ull) == 0x266af34100000000ull, "self-test header word");
  checker.check(words[10] >> 48 == 0xF123 && words[8] == 7 && words[9] == 99, "payload and odometer words");

  // W1 fields: received CRC, depths of the joined single copies, joined pre-lock channels and sync errors
  vote.copy.crc = 0x89ABCDEF;
  vote.joined = 5;
  vote.joined_prelock = 4;
  vote.sync_errors = {1, 3, 2};
  words = telegram_record(vote, 0, {});
  checker.check(words[1] == 0x89ABCDEF01010421ull, "W1 0x%016llx", static_cast<unsigned long long>(words[1]));
  vote.joined_prelock = 6;
  words = telegram_record(vote, 0, {});
  checker.check(words[1] == 0x89ABCDEF01010421ull, "W1 pre-lock bit of a channel that did not join: 0x%016llx",
                static_cast<unsigned long long>(words[1]));

  // Fill the buffer with no host
  RecordBuffer buffer;
  for (int i = 0; i < 10; ++i) buffer.build(passage_record({}, 0, {}));
  checker.check(buffer.size() == 8 && buffer.lost() == 2 && buffer.overflow(), "two of ten records lost");
  checker.check(buffer.next_sequence() == 10, "dropped records are numbered");
  uint16_t last = 0;
  while (!buffer.empty()) last = Header::unpack(buffer.pop()[0]).sequence;
  checker.check(last == 7, "last stored record is number %u", last);

  // Fused values
  checker.check(fuse({10, 30, 20}, 7) == 20 && fuse({10, 31, 20}, 3) == 20 && fuse({5, 0, 9}, 5) == 7,
                "median of three and mean of two");
  checker.check(fuse_telegram({10, 50, 20}, 7, 2, 0) == 15 && fuse_telegram({10, 50, 20}, 7, 6, 0) == 10 &&
                    fuse_telegram({10, 50, 20}, 7, 7, 0) == 20 && fuse_telegram({10, 50, 20}, 3, 4, 0) == 30 &&
                    fuse_telegram({10, 50, 20}, 7, 0, 2) == 15 && fuse_telegram({10, 50, 20}, 7, 2, 5) == 20,
                "telegram fusion over the held locked agreeing stamps that are kept");

  // Stream rule on a stall
  StreamMonitor monitor;
  checker.check(monitor.sample(0, true, false, 1, false).empty(), "stall starts");
  checker.check(!monitor.sample(1, true, false, 2, true).empty(), "data change while stalled is caught");
  checker.check(monitor.sample(2, true, true, 2, true).empty() && monitor.records().size() == 1, "record closes");
}

void test_pps(qf::Checker& checker) {
  PpsRules rules;
  rules.second = 100000;
  checker.check(rules.window() == 97 && rules.valid_limit() == 4 && rules.error_shift() == 15,
                "window, lock limit and error shift for a 100,000-tick second");

  // Hand-worked loop steps: e = 10 gives integral -320 and d = -320 - 20,480
  PpsSupervisor pps(rules);
  checker.check(pps.edge(5000, 5000) == PpsVerdict::Seed, "first edge seeds");
  checker.check(pps.edge(105010, 105010) == PpsVerdict::Good && pps.increment() == -20800, "good edge, d = %lld",
                static_cast<long long>(pps.increment()));
  checker.check(pps.edge(305010, 305010) == PpsVerdict::Missing && pps.status().missing == 1 &&
                    pps.increment() == -21120,
                "two seconds is one missing pulse, d = %lld", static_cast<long long>(pps.increment()));
  checker.check(pps.edge(355010, 355010) == PpsVerdict::Outlier, "half-second jump is an outlier");
  checker.check(pps.edge(455010, 455010) == PpsVerdict::Outlier, "second outlier of the chain");
  checker.check(pps.edge(555010, 555010) == PpsVerdict::Reseed && pps.status().reseeds == 1 &&
                    pps.status().outliers == 3 && pps.increment() == -640,
                "third outlier re-seeds and still counts, d = %lld", static_cast<long long>(pps.increment()));
  checker.check(pps.edge(655010, 655010) == PpsVerdict::Good, "new phase accepted");
  checker.check(pps.edge(655020, 655020) == PpsVerdict::Outlier, "pulse 10 ticks after the last is an outlier");

  // Holdover 1.5 seconds and 14 cycles after the last accepted pulse
  pps.advance(655010 + 14 + 150000 - 1);
  checker.check(!pps.status().holdover, "no holdover just before 1.5 seconds");
  pps.advance(655010 + 14 + 150000);
  checker.check(pps.status().holdover, "holdover after 1.5 seconds");

  // Lock at the fourth good pulse in a row
  PpsSupervisor locking(rules);
  locking.edge(1000, 1000);
  for (int k = 1; k <= 4; ++k) {
    locking.edge(1000 + k * 100000, 1000 + k * 100000);
    checker.check(locking.status().valid == (k == 4), "valid %d after good pulse %d", locking.status().valid, k);
  }

  // Clear the enable at the decision cycle of a good edge and one cycle later
  for (uint64_t offset : {kPpsDecisionDelay, kPpsDecisionDelay + 1}) {
    PpsSupervisor cut(rules);
    cut.set_enable(105010 + offset, false);
    cut.set_enable(110000, true);
    cut.edge(5000, 5000);
    const bool taken = offset > kPpsDecisionDelay;
    checker.check(cut.edge(105010, 105010) == (taken ? PpsVerdict::Good : PpsVerdict::Dropped) &&
                      cut.increment() == (taken ? -20800 : 0) && cut.integral() == (taken ? -320 : 0),
                  "enable cleared at j + %llu: d %lld, integral %lld", static_cast<unsigned long long>(offset),
                  static_cast<long long>(cut.increment()), static_cast<long long>(cut.integral()));
    checker.check(cut.edge(107000, 107000) == PpsVerdict::Ignored && cut.status().outliers == 0,
                  "edge ignored while disabled");
    checker.check(cut.edge(205010, 205010) == PpsVerdict::Seed && cut.increment() == (taken ? -320 : 0),
                  "first edge after enabling seeds, d = %lld", static_cast<long long>(cut.increment()));
  }

  // Clearing the enable drops the lock and forgets the reference
  locking.set_enable(500000, false);
  locking.set_enable(550000, true);
  locking.advance(500000);
  checker.check(!locking.status().valid, "valid %d after the enable is cleared", locking.status().valid);
  checker.check(locking.edge(501000, 501000) == PpsVerdict::Ignored &&
                    locking.edge(601000, 601000) == PpsVerdict::Seed,
                "edge ignored while disabled, and the first after enabling seeds");

  // Time holds zero for three cycles after reset
  TimeCount count;
  count.run_to(3, 0);
  checker.check(count.time() == 1, "time %llu in cycle 3", static_cast<unsigned long long>(count.time()));
  count.run_to(2 + 1000000, kIncrementLimit);
  // 1 + 999,999 x (1 + 4,294,967 / 2^32) = 1,000,999.99
  checker.check(count.time() == 1000999, "time %llu after a million cycles at +1000 ppm",
                static_cast<unsigned long long>(count.time()));
}

// Chain ends and the 14-cycle rule on a 16,384-tick second: W = 16 and s = 17, so e = 3 gives
// integral -384 and d = -24,960, e = -4 gives 512 and 33,280, and e = 2 gives -256 and -16,640
void test_pps_chain(qf::Checker& checker) {
  PpsRules rules;
  rules.second = 16384;
  checker.check(rules.window() == 16 && rules.error_shift() == 17, "window %llu and error shift %d for N = 16,384",
                static_cast<unsigned long long>(rules.window()), rules.error_shift());

  // End a chain with a good pulse, so the next chain needs three fresh outliers
  PpsSupervisor plain(rules);
  plain.edge(1000, 1000);
  checker.check(plain.edge(5096, 5096) == PpsVerdict::Outlier, "quarter-second outlier");
  checker.check(plain.edge(17384, 17384) == PpsVerdict::Good, "good pulse after one outlier");
  checker.check(plain.edge(21480, 21480) == PpsVerdict::Outlier && plain.edge(37864, 37864) == PpsVerdict::Outlier &&
                    plain.status().reseeds == 0,
                "good pulse ended the chain: second and third outlier in its rhythm do not re-seed");
  checker.check(plain.edge(54248, 54248) == PpsVerdict::Reseed && plain.status().outliers == 4 &&
                    plain.status().reseeds == 1,
                "third outlier after the good pulse re-seeds, %u outliers", plain.status().outliers);

  // End a chain with a pulse that counts a missing one
  PpsSupervisor missing(rules);
  missing.edge(1000, 1000);
  missing.edge(5096, 5096);
  checker.check(missing.edge(21480, 21480) == PpsVerdict::Outlier, "second outlier of a chain");
  checker.check(missing.edge(33771, 33771) == PpsVerdict::Missing && missing.increment() == -24960 &&
                    missing.integral() == -384,
                "two seconds and 3 ticks is a missing pulse, d = %lld", static_cast<long long>(missing.increment()));
  checker.check(missing.edge(37864, 37864) == PpsVerdict::Outlier && missing.status().reseeds == 0,
                "outlier one second after the old chain does not re-seed");
  checker.check(missing.edge(54248, 54248) == PpsVerdict::Outlier, "second outlier of the new chain");
  checker.check(missing.edge(70632, 70632) == PpsVerdict::Reseed && missing.increment() == -384 &&
                    missing.status().outliers == 5 && missing.status().missing == 1 && missing.status().reseeds == 1,
                "third of the new chain re-seeds, d = %lld", static_cast<long long>(missing.increment()));

  // Measure the spacing from the last pulse that was not crowded
  PpsSupervisor spacing(rules);
  spacing.edge(1000, 1000);
  checker.check(spacing.edge(17364, 17364) == PpsVerdict::Outlier, "20 ticks early is an outlier");
  checker.check(spacing.edge(17372, 17372) == PpsVerdict::Outlier, "pulse 8 after the outlier is crowded");
  checker.check(spacing.edge(17380, 17380) == PpsVerdict::Good && spacing.increment() == 33280 &&
                    spacing.integral() == 512,
                "pulse 16 after the outlier and 8 after the crowded one is good, d = %lld",
                static_cast<long long>(spacing.increment()));
  checker.check(spacing.edge(17388, 17388) == PpsVerdict::Outlier, "pulse 8 after a good pulse is crowded");
  checker.check(spacing.edge(17400, 17400) == PpsVerdict::Outlier && spacing.status().outliers == 4,
                "pulse 20 after the good pulse and 12 after the crowded one is an ordinary outlier");
  checker.check(spacing.edge(33784, 33784) == PpsVerdict::Outlier, "second of a chain started 20 after the good pulse");
  checker.check(spacing.edge(50168, 50168) == PpsVerdict::Reseed && spacing.status().outliers == 6 &&
                    spacing.status().reseeds == 1 && spacing.increment() == 512,
                "third of that chain re-seeds, d = %lld", static_cast<long long>(spacing.increment()));

  // Keep crowded pulses out of a chain a second apart
  PpsSupervisor between(rules);
  between.edge(1000, 1000);
  between.edge(5096, 5096);
  checker.check(between.edge(5104, 5104) == PpsVerdict::Outlier, "pulse 8 after the first of a chain is crowded");
  checker.check(between.edge(21480, 21480) == PpsVerdict::Outlier, "second of the chain");
  checker.check(between.edge(21490, 21490) == PpsVerdict::Outlier, "pulse 10 after the second is crowded");
  checker.check(between.edge(37864, 37864) == PpsVerdict::Reseed && between.status().outliers == 5 &&
                    between.status().reseeds == 1,
                "third of the chain re-seeds past two crowded pulses, %u outliers", between.status().outliers);
  checker.check(between.edge(54250, 54250) == PpsVerdict::Good && between.increment() == -16640 &&
                    between.integral() == -256,
                "reference moved to the third, next pulse good with e = 2, d = %lld",
                static_cast<long long>(between.increment()));
}

void test_framer_timeout(qf::Checker& checker) {
  std::mt19937_64 rng(23);
  const Telegram telegram = make_telegram(0x0155, rng);
  const Bits air = air_sequence(telegram, 3);

  // Bits stop 300 bits into the second telegram and resume at the start of the third
  const size_t stop = kPreambleBits + kTelegramBits + 300;
  const size_t resume = kPreambleBits + 2 * kTelegramBits - 40;
  Framer framer(0);
  for (size_t k = 0; k < air.size(); ++k) {
    if (k >= stop && k < resume) continue;
    framer.push(air[k], 1000 + k * kBitTicks);
  }
  const auto done = framer.done();
  checker.check(framer.counters().timeout == 1, "%llu time-outs, expected 1",
                static_cast<unsigned long long>(framer.counters().timeout));
  checker.check(framer.counters().crc_fail == 0, "%llu CRC failures after a time-out, expected none",
                static_cast<unsigned long long>(framer.counters().crc_fail));
  // Bits are numbered as they arrive, so the stamp places the third telegram
  checker.check(done.size() == 2 && done[1].stamp == 1000 + (kPreambleBits + 2 * kTelegramBits) * kBitTicks &&
                    done[1].crc_ok,
                "%zu completions, the third telegram found again after the time-out", done.size());

  // A gap of exactly the limit keeps the capture, one cycle more drops it
  FramerRules rules;
  for (uint64_t gap : {rules.bit_timeout, rules.bit_timeout + 1}) {
    Framer gapped(0, rules);
    uint64_t stamp = 1000;
    for (size_t k = 0; k < kPreambleBits + 2 * kTelegramBits; ++k) {
      stamp += (k == kPreambleBits + 500) ? gap : kBitTicks;
      gapped.push(air[k], stamp);
    }
    const bool kept = gap == rules.bit_timeout;
    checker.check(gapped.counters().timeout == (kept ? 0u : 1u) && gapped.counters().crc_ok == (kept ? 2u : 1u) &&
                      gapped.counters().crc_fail == 0,
                  "gap of %llu cycles: %llu time-outs, %llu CRC-valid, %llu CRC-failed",
                  static_cast<unsigned long long>(gap), static_cast<unsigned long long>(gapped.counters().timeout),
                  static_cast<unsigned long long>(gapped.counters().crc_ok),
                  static_cast<unsigned long long>(gapped.counters().crc_fail));
  }

  // Detection restarts after a time-out, so a sync that ends within 32 bits of the restart is not taken
  Framer restarted(0);
  const size_t at_sync = kPreambleBits + 2 * kTelegramBits;
  for (size_t k = 0; k < air.size(); ++k) {
    if (k >= stop && k < at_sync) continue;
    restarted.push(air[k], 1000 + k * kBitTicks);
  }
  checker.check(restarted.done().size() == 1 && restarted.counters().timeout == 1,
                "restart at the sync word: %zu completions, expected only the first", restarted.done().size());

  // Fade: the soft magnitude drops to zero in mid-capture while bits keep coming
  Framer faded(0);
  size_t faded_at = 0;
  for (size_t k = 0; k < air.size(); ++k) {
    const bool gone = k >= stop;
    faded.push(gone ? 0 : air[k], 1000 + k * kBitTicks, gone ? 0 : 9000);
    if (!faded_at && faded.counters().timeout) faded_at = k;
  }
  checker.progress("fade time-out %zu bits after the field dropped", faded_at - stop);
  checker.check(faded.counters().timeout == 1 && faded.counters().crc_fail == 0 && faded.done().size() == 1 &&
                    faded.state() == FrameState::Hunt,
                "fade: %llu time-outs, %llu CRC failures, %zu completions",
                static_cast<unsigned long long>(faded.counters().timeout),
                static_cast<unsigned long long>(faded.counters().crc_fail), faded.done().size());
  checker.check(faded_at - stop == 30, "fade time-out %zu bits after the drop, expected the 31st zero bit",
                faded_at - stop);

  // A stream that ends inside a capture times out once stopped
  Framer ending(0);
  for (size_t k = 0; k < stop; ++k) ending.push(air[k], 1000 + k * kBitTicks);
  checker.check(ending.collecting(), "capture open where the stream ends");
  ending.stop();
  checker.check(!ending.collecting() && ending.counters().timeout == 1 && ending.state() == FrameState::Hunt,
                "stopped stream: %llu time-outs", static_cast<unsigned long long>(ending.counters().timeout));
}

// Hard bits of one channel with the lock flag of each bit, for both framer models. A bit listed in
// `gap_before` comes more than the idle time after the one before it, a restart pulse comes just
// before a bit listed in `restart_before`, and a faded bit has level 0.
struct HeldStream {
  Bits bits;
  std::vector<uint8_t> locked;
  std::vector<uint8_t> faded;
  std::vector<size_t> gap_before;
  std::vector<size_t> restart_before;

  void append(const Bits& more) {
    bits.insert(bits.end(), more.begin(), more.end());
    locked.resize(bits.size(), 1);
    faded.resize(bits.size(), 0);
  }
  void preamble() { append(Bits(kPreambleBits, 1)); }
  size_t size() const { return bits.size(); }
};

struct HeldDone {
  uint64_t index = 0;
  bool coasted = false;
  bool stamp_locked = false;
  std::optional<bool> stamp_held;
};

constexpr int16_t kHeldLevel = 16384;
constexpr int kHeldMagnitude = (kHeldLevel * kHeldLevel) >> 15;

// Stamp every bit, with a gap where the stream has one. The transaction model has no restart
// input, so it takes a restart as the gap that the restart stands for.
std::vector<uint64_t> held_stamps(const HeldStream& stream, bool restart_as_gap) {
  std::vector<uint64_t> stamps(stream.size());
  uint64_t stamp = 1000;
  for (size_t k = 0; k < stream.size(); ++k) {
    const auto listed = [k](const std::vector<size_t>& list) {
      return std::find(list.begin(), list.end(), k) != list.end();
    };
    if (listed(stream.gap_before) || (restart_as_gap && listed(stream.restart_before))) stamp += 3000;
    stamps[k] = stamp + k * kBitTicks;
  }
  return stamps;
}

// Drive the unit-level model with soft levels whose sign turns at every hard 1
std::vector<HeldDone> held_unit(const HeldStream& stream, int watch_log2) {
  qf::FramerModel model;
  model.set_watch_log2(watch_log2);
  const std::vector<uint64_t> stamps = held_stamps(stream, false);
  std::vector<HeldDone> out;
  int sign = 1;
  for (size_t k = 0; k < stream.size(); ++k) {
    const bool restart =
        std::find(stream.restart_before.begin(), stream.restart_before.end(), k) != stream.restart_before.end();
    if (restart || (k > 0 && stamps[k] - stamps[k - 1] > static_cast<uint64_t>(qf::kFramerIdleCycles)))
      model.timeout();
    if (stream.bits[k]) sign = -sign;
    const int16_t level = stream.faded[k] ? 0 : static_cast<int16_t>(sign * kHeldLevel);
    qf::FrameDone done;
    if (model.step(level, stamps[k], stream.locked[k] != 0, 0, &done)) {
      HeldDone d;
      size_t first = 0;
      while (first < stream.size() && stamps[first] != done.stamp) ++first;
      d.index = first;
      d.coasted = done.sync_errors == 3;
      d.stamp_locked = done.stamp_locked;
      d.stamp_held = done.stamp_held;
      out.push_back(d);
    }
  }
  return out;
}

std::vector<HeldDone> held_tlm(const HeldStream& stream, int watch_log2, bool flags = true) {
  FramerRules rules;
  rules.watch_log2 = watch_log2;
  Framer framer(0, rules);
  const std::vector<uint64_t> stamps = held_stamps(stream, true);
  for (size_t k = 0; k < stream.size(); ++k)
    framer.push(stream.bits[k], stamps[k], stream.faded[k] ? 0 : kHeldMagnitude,
                flags ? std::optional<bool>(stream.locked[k] != 0) : std::nullopt);
  std::vector<HeldDone> out;
  for (const FrameDone& done : framer.done()) {
    HeldDone d;
    d.index = done.index;
    d.coasted = done.coasted;
    d.stamp_locked = done.stamp_locked.value_or(false);
    d.stamp_held = done.stamp_held;
    out.push_back(d);
  }
  return out;
}

// Sync word, then 992 bits with a 1 at every `spacing`-th bit after the sync position
Bits spaced_block(int spacing) {
  Bits bits;
  append_bits(bits, kSyncWord, kSyncBits);
  for (int d = 1; d <= kPayloadBits + kCrcBits; ++d) bits.push_back(d % spacing == 0 ? 1 : 0);
  return bits;
}

struct HeldWant {
  uint64_t index;
  std::optional<bool> held;  // not checked when empty
  bool coasted = false;
};

// Check both models against completions worked out by hand
void held_case(qf::Checker& checker, const char* name, const HeldStream& stream, int watch_log2,
               const std::vector<HeldWant>& want) {
  const std::vector<HeldDone> unit = held_unit(stream, watch_log2);
  const std::vector<HeldDone> tlm = held_tlm(stream, watch_log2);
  for (int model = 0; model < 2; ++model) {
    const std::vector<HeldDone>& got = model ? tlm : unit;
    const char* which = model ? "tlm" : "unit";
    if (!checker.check(got.size() == want.size(), "%s, %s model: %zu completions, expected %zu", name, which,
                       got.size(), want.size()))
      continue;
    for (size_t i = 0; i < want.size(); ++i) {
      checker.check(got[i].index == want[i].index && got[i].coasted == want[i].coasted,
                    "%s, %s model: completion %zu at bit %llu coasted %d, expected %llu %d", name, which, i,
                    static_cast<unsigned long long>(got[i].index), got[i].coasted,
                    static_cast<unsigned long long>(want[i].index), want[i].coasted);
      if (!want[i].held) continue;
      checker.check(got[i].stamp_held.has_value() && *got[i].stamp_held == *want[i].held,
                    "%s, %s model: stamp_held %d, expected %d", name, which,
                    got[i].stamp_held ? static_cast<int>(*got[i].stamp_held) : -1, static_cast<int>(*want[i].held));
    }
  }
}

void test_framer_held(qf::Checker& checker) {
  // H = 4 x 2^watch_log2, limited to 1,023
  const int table[16] = {4, 8, 16, 32, 64, 128, 256, 512, 1023, 1023, 1023, 1023, 1023, 1023, 1023, 1023};
  for (int w = 0; w < 16; ++w)
    checker.check(held_reversals(w) == table[w] && qf::hold_reversals(w) == table[w],
                  "watch_log2 %d: H %d and %d, expected %d", w, held_reversals(w), qf::hold_reversals(w), table[w]);
  checker.check(FramerRules{}.watch_log2 == 5 && qf::kWatchLog2Reset == 5 && qf::FramerModel().watch_log2() == 5,
                "watch_log2 defaults to its reset value 5");

  // The sync word holds 17 hard 1s, the 4th at s-26, the 8th at s-21 and the 16th at s-1. The
  // spaced data adds a 1 at every s+4m, so the 32nd is at s+60, the 64th at s+188, the 128th at
  // s+444 and the 256th at s+956, and only 17 + 248 = 265 come before the completion.
  HeldStream spaced;
  spaced.preamble();
  spaced.append(spaced_block(4));
  const uint64_t first = kPreambleBits;
  const uint64_t s = first + kSyncBits - 1;
  auto dropped = [&](std::initializer_list<int64_t> offsets) {
    HeldStream stream = spaced;
    for (int64_t offset : offsets) stream.locked[s + offset] = 0;
    return stream;
  };
  struct Drop {
    int watch_log2;
    int64_t offset;
    bool held;
    const char* name;
  };
  const Drop drops[] = {
      {4, 188, false, "drop at the 64th hard 1"},
      {4, 189, true, "drop after the 64th hard 1"},
      {4, 187, false, "drop before the 64th hard 1"},
      {4, -31, false, "drop at the sync word's first bit"},
      {4, -32, true, "drop on the bit before the sync word"},
      {4, 992, true, "drop at the last CRC bit after the hold"},
      {3, 60, false, "watch_log2 3, drop at the 32nd hard 1"},
      {3, 61, true, "watch_log2 3, drop after the 32nd hard 1"},
      {0, -26, false, "watch_log2 0, drop at the 4th hard 1"},
      {0, -25, true, "watch_log2 0, drop after the 4th hard 1"},
      {1, -21, false, "watch_log2 1, drop at the 8th hard 1"},
      {1, -20, true, "watch_log2 1, drop after the 8th hard 1"},
      {2, -1, false, "watch_log2 2, drop at the 16th hard 1"},
      {2, 0, true, "watch_log2 2, drop at the sync position after the 16th hard 1"},
      {5, 444, false, "watch_log2 5, drop at the 128th hard 1"},
      {5, 445, true, "watch_log2 5, drop after the 128th hard 1"},
      {6, 956, false, "watch_log2 6, drop at the 256th hard 1"},
      {6, 957, true, "watch_log2 6, drop after the 256th hard 1"},
  };
  held_case(checker, "all locked", spaced, 4, {{first, true}});
  for (const Drop& drop : drops)
    held_case(checker, drop.name, dropped({drop.offset}), drop.watch_log2, {{first, drop.held}});
  held_case(checker, "watch_log2 6, all locked", spaced, 6, {{first, true}});
  held_case(checker, "watch_log2 7, too few hard 1s", spaced, 7, {{first, false}});
  held_case(checker, "watch_log2 8, too few hard 1s", spaced, 8, {{first, false}});
  held_case(checker, "watch_log2 15, too few hard 1s", spaced, 15, {{first, false}});

  // Two sync errors move the 4th hard 1 to s-28 (bits s-29 and s-28 set) or to s-24 (bits s-31
  // and s-30 cleared)
  HeldStream early = spaced;
  early.bits[s - 29] = 1;
  early.bits[s - 28] = 1;
  HeldStream late = spaced;
  late.bits[s - 31] = 0;
  late.bits[s - 30] = 0;
  auto with_drop = [&](HeldStream stream, uint64_t bit) {
    stream.locked[bit] = 0;
    return stream;
  };
  held_case(checker, "errored sync, 4th hard 1 at s-28, drop at s-27", with_drop(early, s - 27), 0, {{first, true}});
  held_case(checker, "errored sync, 4th hard 1 at s-28, drop at s-28", with_drop(early, s - 28), 0, {{first, false}});
  held_case(checker, "errored sync, 4th hard 1 at s-24, drop at s-25", with_drop(late, s - 25), 0, {{first, false}});
  held_case(checker, "errored sync, 4th hard 1 at s-24, drop at s-24", with_drop(late, s - 24), 0, {{first, false}});
  held_case(checker, "errored sync, 4th hard 1 at s-24, drop at s-23", with_drop(late, s - 23), 0, {{first, true}});

  // A coasted capture of 1,024 hard 1s less the cleared bits, after a CRC-valid telegram. With one
  // cleared bit the 1,023rd hard 1 is the last CRC bit, s+992, and with none it is s+991.
  std::mt19937_64 rng(29);
  const Telegram telegram = make_telegram(0x0321, rng);
  auto coasting = [&](std::initializer_list<int> cleared) {
    HeldStream stream;
    stream.preamble();
    stream.append(telegram.air_bits());
    Bits block(kTelegramBits, 1);
    for (int offset : cleared) block[kSyncBits - 1 + offset] = 0;
    stream.append(block);
    return stream;
  };
  const uint64_t coast_first = first + kTelegramBits;
  const uint64_t coast_s = coast_first + kSyncBits - 1;
  auto coasted = [&](bool held) { return std::vector<HeldWant>{{first, std::nullopt}, {coast_first, held, true}}; };
  held_case(checker, "coasted, 1,023 hard 1s, watch_log2 8", coasting({500}), 8, coasted(true));
  held_case(checker, "coasted, 1,023 hard 1s, watch_log2 15", coasting({500}), 15, coasted(true));
  held_case(checker, "coasted, 1,022 hard 1s, watch_log2 8", coasting({500, 600}), 8, coasted(false));
  held_case(checker, "coasted, 1,023 hard 1s, drop at the last CRC bit", with_drop(coasting({500}), coast_s + 992), 8,
            coasted(false));
  held_case(checker, "coasted, 1,024 hard 1s, drop at the last CRC bit", with_drop(coasting({}), coast_s + 992), 8,
            coasted(true));
  held_case(checker, "coasted, 1,024 hard 1s, drop at the 1,023rd", with_drop(coasting({}), coast_s + 991), 8,
            coasted(false));
  held_case(checker, "coasted, watch_log2 7, drop at the 512th hard 1", with_drop(coasting({}), coast_s + 480), 7,
            coasted(false));
  held_case(checker, "coasted, watch_log2 7, drop after the 512th hard 1", with_drop(coasting({}), coast_s + 481), 7,
            coasted(true));

  // A capture ended by a gap, a restart or a fade leaves nothing to the next one
  enum class End { Gap, Restart, Fade };
  auto ended = [&](End how, int64_t end_offset, int64_t drop_offset) {
    HeldStream stream = spaced;
    if (drop_offset != 0) stream.locked[s + drop_offset] = 0;
    const size_t end = s + end_offset;
    if (how == End::Fade) {
      for (size_t k = end; k < stream.size(); ++k) stream.faded[k] = 1;
    } else {
      stream.bits.resize(end);
      stream.locked.resize(end);
      stream.faded.resize(end);
      (how == End::Gap ? stream.gap_before : stream.restart_before).push_back(end);
    }
    return stream;
  };
  const std::pair<End, const char*> ends[] = {{End::Gap, "gap"}, {End::Restart, "restart"}, {End::Fade, "fade"}};
  for (const auto& [how, end_name] : ends) {
    HeldStream before_hold = ended(how, 100, 10);
    const uint64_t next = before_hold.size() + kPreambleBits;
    before_hold.preamble();
    before_hold.append(spaced_block(4));
    const std::string before_name = std::string(end_name) + " before the 64th hard 1, then a locked capture";
    held_case(checker, before_name.c_str(), before_hold, 4, {{next, true}});

    HeldStream after_hold = ended(how, 300, 0);
    const uint64_t again = after_hold.size() + kPreambleBits;
    after_hold.preamble();
    after_hold.append(spaced_block(4));
    after_hold.locked[again + kSyncBits - 1 + 50] = 0;
    const std::string after_name = std::string(end_name) + " after a held mark, then a drop at s+50";
    held_case(checker, after_name.c_str(), after_hold, 4, {{again, false}});
  }

  // Lock flags the transaction model was not given leave stamp_held unknown, except that too few
  // hard 1s or a known clear flag decide it
  auto unknown = held_tlm(spaced, 4, false);
  checker.check(unknown.size() == 1 && !unknown[0].stamp_held, "no lock flags: stamp_held unknown");
  auto unknown_few = held_tlm(spaced, 7, false);
  checker.check(unknown_few.size() == 1 && unknown_few[0].stamp_held == false, "no lock flags, too few hard 1s: 0");
  {
    Framer framer(0);
    const std::vector<uint64_t> stamps = held_stamps(spaced, true);
    for (size_t k = 0; k < spaced.size(); ++k)
      framer.push(spaced.bits[k], stamps[k], kMagnitudeUnknown,
                  k == s + 5 ? std::optional<bool>(false) : std::nullopt);
    checker.check(framer.done().size() == 1 && framer.done()[0].stamp_held == false,
                  "one known clear flag among unknown ones: 0");
  }
}

// stamp_held from its definition, over the bits that the models were given
bool held_by_definition(const HeldStream& stream, uint64_t index, int watch_log2) {
  const int limit = std::min(4 << watch_log2, 1023);
  int count = 0;
  for (uint64_t k = index; k < index + kTelegramBits && k < stream.size(); ++k) {
    if (!stream.locked[k]) return false;
    count += stream.bits[k];
    if (count == limit) return true;
  }
  return false;
}

void test_framer_held_random(qf::Checker& checker) {
  std::mt19937_64 rng(31);
  uint64_t completions = 0;
  uint64_t held = 0;
  uint64_t coasted = 0;
  for (int trial = 0; trial < 300; ++trial) {
    const int watch_log2 = static_cast<int>(rng() % 16);
    HeldStream stream;
    stream.preamble();

    // Telegrams with sparse or dense data, sync errors and lost syncs
    const int telegrams = 4;
    const Telegram base = make_telegram(static_cast<uint16_t>(rng() & 0x7FFF), rng);
    for (int t = 0; t < telegrams; ++t) {
      Telegram telegram = base;
      const int density = static_cast<int>(rng() % 3);
      if (density != 1) {
        for (auto& word : telegram.payload) {
          uint64_t value = rng() & rng() & rng();
          word = density == 0 ? value : ~value;
        }
        telegram.seal();
      }
      Bits bits = telegram.air_bits();
      const int errors = static_cast<int>(rng() % 4);
      for (int e = 0; e < errors; ++e) flip(bits, rng() % kSyncBits);
      if (t > 0 && rng() % 6 == 0)
        for (int b = 0; b < kSyncBits; b += 3) flip(bits, b);
      stream.append(bits);
    }

    // Lock drops near the sync word and anywhere in the capture
    const int drops = static_cast<int>(rng() % 4);
    for (int d = 0; d < drops; ++d) {
      const size_t at = rng() % 2 ? kPreambleBits + (rng() % telegrams) * kTelegramBits + rng() % 64
                                  : rng() % stream.size();
      const size_t length = 1 + rng() % 8;
      for (size_t k = at; k < at + length && k < stream.size(); ++k) stream.locked[k] = 0;
    }

    for (int model = 0; model < 2; ++model) {
      const std::vector<HeldDone> got = model ? held_tlm(stream, watch_log2) : held_unit(stream, watch_log2);
      for (const HeldDone& done : got) {
        const bool want = held_by_definition(stream, done.index, watch_log2);
        checker.check(done.stamp_held.has_value() && *done.stamp_held == want,
                      "trial %d, %s model: completion at bit %llu watch_log2 %d stamp_held %d, expected %d", trial,
                      model ? "tlm" : "unit", static_cast<unsigned long long>(done.index), watch_log2,
                      done.stamp_held ? static_cast<int>(*done.stamp_held) : -1, want);
        checker.check(!want || done.stamp_locked, "trial %d: held stamp at bit %llu is not locked", trial,
                      static_cast<unsigned long long>(done.index));
        ++completions;
        held += want;
        coasted += done.coasted;
      }
    }
  }
  checker.progress("stamp_held on %llu random completions, %llu held, %llu coasted",
                   static_cast<unsigned long long>(completions), static_cast<unsigned long long>(held),
                   static_cast<unsigned long long>(coasted));
  checker.check(completions > 1000 && held > 200 && completions - held > 200 && coasted > 20,
                "random streams reach both outcomes and coasting");
}

void test_predict(qf::Checker& checker) {
  std::mt19937_64 rng(19);
  const Telegram telegram = make_telegram(0x0321, rng);
  const Bits air = air_sequence(telegram, 3);

  // Channel 1 noise only, channel 2 four bits late
  std::array<ChannelBits, kChannels> channels;
  channels[0] = grid(air, 50000);
  Bits noise(air.size());
  for (auto& bit : noise) bit = rng() & 1u;
  channels[1] = grid(noise, 50000);
  channels[2] = grid(air, 50000 + 4 * kBitTicks);
  const Prediction prediction = predict(channels);
  const auto accepted = prediction.accepted();
  checker.check(accepted.size() == 3, "%zu telegrams accepted, expected 3", accepted.size());
  for (size_t i = 0; i < accepted.size(); ++i) {
    const VoteResult& vote = *accepted[i];
    const uint64_t first = 50000 + (kPreambleBits + i * kTelegramBits) * kBitTicks;
    checker.check(vote.agree == 5 && vote.member == 5 && vote.joined == 5, "telegram %zu masks", i);
    checker.check(vote.fused == first + 2 * kBitTicks, "telegram %zu fused stamp is the mean", i);
    checker.check(vote.stamp[1] == 0 && vote.stamp[2] == first + 4 * kBitTicks, "telegram %zu channel stamps", i);
    checker.check(!vote.prelock_known, "telegram %zu lock unknown without flags", i);
  }

  // Stamps a few ticks apart, timing lock on channel 2 only after the second telegram's sync word,
  // and a lock loss on channel 1 soon after the third one's, before its hold ends
  const std::array<uint64_t, kChannels> skew = {0, 3, 8};
  for (int c = 0; c < kChannels; ++c) {
    channels[c] = grid(air, 50000 + skew[c]);
    channels[c].locked.assign(air.size(), 1);
  }
  for (size_t k = 0; k <= kPreambleBits + kTelegramBits; ++k) channels[2].locked[k] = 0;
  for (size_t k = 40; k < 42; ++k) channels[1].locked[kPreambleBits + 2 * kTelegramBits + k] = 0;
  const Prediction with_lock = predict(channels);
  const auto locked = with_lock.accepted();
  checker.check(locked.size() == 3, "%zu telegrams accepted with lock flags", locked.size());
  for (size_t i = 0; i < locked.size(); ++i) {
    const VoteResult& vote = *locked[i];
    const uint64_t first = 50000 + (kPreambleBits + i * kTelegramBits) * kBitTicks;
    const uint8_t want_prelock = i < 2 ? 4 : 2;
    const uint8_t want_locked = i < 2 ? 3 : 7;
    const uint64_t want_fused = i < 2 ? first + 1 : first + 4;
    checker.check(vote.prelock_known && vote.stamp_known && vote.prelock == want_prelock &&
                      vote.joined_prelock == want_prelock && vote.locked == want_locked && vote.stamp_apart == 0 &&
                      !vote.stamp_untrusted && vote.fused == want_fused,
                  "telegram %zu prelock %u locked %u apart %u untrusted %d fused %+lld, expected %u %u 0 0 %+lld", i,
                  vote.prelock, vote.locked, vote.stamp_apart, vote.stamp_untrusted,
                  static_cast<long long>(vote.fused - first), want_prelock, want_locked,
                  static_cast<long long>(want_fused - first));
  }

  // The same lock loss on channel 0 too leaves two locked members agreeing and channel 2 held alone
  for (size_t k = 40; k < 42; ++k) channels[0].locked[kPreambleBits + 2 * kTelegramBits + k] = 0;
  const Prediction late_loss = predict(channels);
  const auto one_held = late_loss.accepted();
  checker.check(one_held.size() == 3 && one_held[2]->prelock == 3 && one_held[2]->stamp_apart == 0 &&
                    !one_held[2]->stamp_untrusted &&
                    one_held[2]->fused == 50000 + (kPreambleBits + 2 * kTelegramBits) * kBitTicks + 8,
                "third telegram with channel 2 held alone: prelock %u apart %u untrusted %d",
                one_held.size() == 3 ? one_held[2]->prelock : 0, one_held.size() == 3 ? one_held[2]->stamp_apart : 0,
                one_held.size() == 3 && one_held[2]->stamp_untrusted);

  // Lock on every channel from the first bit after the preamble's sync word, so nothing is held
  for (int c = 0; c < kChannels; ++c) {
    channels[c].locked.assign(air.size(), 1);
    for (size_t k = 0; k <= kPreambleBits + 40; ++k) channels[c].locked[k] = 0;
  }
  const Prediction before_lock = predict(channels);
  const auto onset = before_lock.accepted();
  checker.check(onset.size() == 3 && onset[0]->prelock == 7 && onset[0]->stamp_untrusted &&
                    onset[0]->fused == 50000 + kPreambleBits * kBitTicks + 3 && !onset[1]->stamp_untrusted,
                "first telegram before lock: %zu accepted, prelock %u untrusted %d", onset.size(),
                onset.empty() ? 0u : unsigned(onset[0]->prelock), int(!onset.empty() && onset[0]->stamp_untrusted));
}


// Repeat combining

// A combiner driven as the framer drives it, on the soft levels of one air sequence
class CombBench {
 public:
  explicit CombBench(CombConfig config) : comb(config) {}

  using Edit = std::function<void(size_t, CombInput&)>;

  // Bits outside a repeat, such as the preamble
  void idle(const std::vector<int16_t>& levels, size_t first, size_t count, const Edit& edit = nullptr) {
    for (size_t k = first; k < first + count; ++k) {
      CombInput in{levels[k]};
      if (edit) edit(k, in);
      comb.bit(in);
    }
  }

  // One repeat from its sync word's first bit at `first`; returns b(p) of its positions
  Bits repeat(const std::vector<int16_t>& levels, size_t first, bool same_phase = true, const Edit& edit = nullptr) {
    idle(levels, first, kSyncBits, edit);
    comb.start(false, same_phase);
    outputs.clear();
    Bits decoded;
    for (size_t k = first + kSyncBits; k < first + kTelegramBits; ++k) {
      CombInput in{levels[k]};
      if (edit) edit(k, in);
      outputs.push_back(comb.bit(in));
      decoded.push_back(outputs.back().value ? 1 : 0);
    }
    return decoded;
  }

  Combiner comb;
  std::vector<CombOutput> outputs;
};

Bits positions_of(const Telegram& telegram) {
  const Bits air = telegram.air_bits();
  return Bits(air.begin() + kSyncBits, air.end());
}

int differing(const Bits& a, const Bits& b) {
  int count = 0;
  for (size_t i = 0; i < a.size() && i < b.size(); ++i) count += a[i] != b[i];
  return count;
}

size_t repeat_start(int r) { return kPreambleBits + size_t(r) * kTelegramBits; }

CombConfig comb_depth(int depth, int distance = 32, int step = 12) { return CombConfig{depth, distance, step}; }

void test_comb_arithmetic(qf::Checker& checker) {
  checker.check(kCombSyncPattern == 0x75A7CF8Au, "sync pattern 0x%08X, expected 0x75A7CF8A", kCombSyncPattern);

  // Effective fields
  checker.check(comb_depth(0).effective_depth() == 1 && comb_depth(9).effective_depth() == 8 &&
                    comb_depth(15).effective_depth() == 8 && comb_depth(5).effective_depth() == 5,
                "effective depth limits");
  checker.check(comb_depth(2, 32, 0).effective_step() == 9 && comb_depth(2, 32, 17).effective_step() == 16 &&
                    comb_depth(2, 32, 31).effective_step() == 16 && comb_depth(2, 32, 12).effective_step() == 12,
                "effective step threshold limits");

  // Floor of the term for both signs
  checker.check(floor_shift(-1, 10) == -1 && floor_shift(-1024, 10) == -1 && floor_shift(-1025, 10) == -2 &&
                    floor_shift(1023, 10) == 0 && floor_shift(1024, 10) == 1,
                "floor of u*w/2^10");

  // Weights from the amplitude sum, each before its own bit's update
  Combiner comb(comb_depth(4));
  const int16_t levels[] = {1600, -1600, 1600, 0, -32767};
  const int want_weight[] = {0, 100, 193, 281, 264};
  for (int i = 0; i < 5; ++i) {
    const CombOutput out = comb.bit({levels[i]});
    checker.check(out.weight == want_weight[i], "weight of bit %d is %d, expected %d", i, out.weight, want_weight[i]);
  }
  checker.check(comb.amplitude() == 36729, "amplitude sum %u, expected 36,729", comb.amplitude());

  // Full scale: the sum settles at 16 times the level, so the largest term fits 21 bits
  Combiner full(comb_depth(8));
  for (int i = 0; i < 400; ++i) full.bit({int16_t(i % 2 ? 32767 : -32767)});
  checker.check(full.amplitude() == 524272, "full-scale amplitude sum %u, expected 524,272", full.amplitude());
  checker.check(floor_shift(int64_t(32767) * 32767, 10) == 1048512 && fits_signed(1048512, kCombTermWidth) &&
                    fits_signed(8 * 1048512, kCombAccWidth) && !fits_signed(1 << 20, kCombTermWidth),
                "largest term 1,048,512 and eight of them fit their widths");

  // Polarity from the sync word: 16 sign errors keep it, 17 invert it
  for (int errors : {0, 5, 16, 17, 32}) {
    Combiner polar(comb_depth(4));
    for (int i = 0; i < 8; ++i) polar.bit({2000});
    for (int i = kSyncBits - 1; i >= 0; --i) {
      const bool negative = (kCombSyncPattern >> i & 1u) != (i < errors ? 1u : 0u);
      polar.bit({int16_t(negative ? -2000 : 2000)});
    }
    polar.start(false, true);
    const int want = errors <= 16 ? 1 : -1;
    checker.check(polar.sigma() == want && polar.sign_errors() == errors, "%d sync sign errors: sigma %d, expected %d",
                  errors, polar.sigma(), want);
  }
}

void test_change_point(qf::Checker& checker) {
  auto split = [](std::initializer_list<int> flags) {
    std::deque<bool> window;
    for (int f : flags) window.push_back(f != 0);
    return Combiner::change_point(window);
  };
  checker.check(split({0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1}) == 4, "clean slip after four agreeing bits");
  checker.check(split({1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1}) == 0, "all disagreeing: split 0");
  checker.check(split({1, 0}) == 0, "tie of splits 0 and 2 takes the earliest");
  checker.check(split({0, 0}) == 2, "all agreeing: split at the window length");
  checker.check(split({0, 1, 0, 1, 1, 1, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1}) == 1, "noisy slip: split 1");
  checker.check(split({0, 0, 1, 0, 0, 1, 1, 1, 1, 1, 0, 1, 1, 1, 1, 1}) == 5, "noisy slip: split 5");
}

void test_comb_clean(qf::Checker& checker) {
  std::mt19937_64 rng(41);
  const Telegram telegram = make_telegram(0x0456, rng);
  const Bits want = positions_of(telegram);
  SoftSource source(43);
  source.set_amplitude(6000);
  const std::vector<int16_t> levels = source.levels(air_sequence(telegram, 7));

  CombBench bench(comb_depth(3));
  bench.idle(levels, 0, kPreambleBits);
  const int want_depth[] = {1, 2, 3, 1, 2, 3, 1};
  for (int r = 0; r < 7; ++r) {
    const Bits decoded = bench.repeat(levels, repeat_start(r));
    bench.comb.finish(r % 3 != 0, false);
    checker.check(decoded == want, "clean repeat %d: %d combined bits wrong", r, differing(decoded, want));
    checker.check(bench.outputs.back().depth == want_depth[r] && !bench.outputs.back().voided,
                  "clean repeat %d: depth %d voided %d", r, bench.outputs.back().depth, bench.outputs.back().voided);
  }
  const CombStatus status = bench.comb.status();
  checker.check(status.restart_count[kCauseDepth] == 2 && status.combined_count == 4 && status.step_count == 0 &&
                    status.depth == 1 && !status.flip,
                "clean run: depth restarts %u combined %u steps %u", status.restart_count[kCauseDepth],
                status.combined_count, status.step_count);
  int other = 0;
  for (int c = 0; c < kCombCauses; ++c) other += c != kCauseDepth ? status.restart_count[c] : 0;
  checker.check(other == 0, "clean run counts %d restarts of other causes", other);

  // The same run at depth 1 writes every repeat and counts nothing
  CombBench single(comb_depth(1));
  single.idle(levels, 0, kPreambleBits);
  for (int r = 0; r < 7; ++r) {
    const Bits decoded = single.repeat(levels, repeat_start(r), r % 2 == 0);
    single.comb.finish(false, r == 3);
    checker.check(decoded == want && single.outputs.back().depth == 1, "depth 1, repeat %d", r);
  }
  checker.check(single.comb.status() == CombStatus{1, false, 0, 0, 0, {}}, "depth 1 changes no count");
}

void test_comb_gain(qf::Checker& checker) {
  std::mt19937_64 rng(47);
  const Telegram telegram = make_telegram(0x0457, rng);
  const Bits want = positions_of(telegram);
  SoftSource source(53);
  source.set_amplitude(6000);
  std::vector<int16_t> levels = source.levels(air_sequence(telegram, 3));

  // Weak wrong-signed bits at different positions of the first two repeats
  const int weak[2][3] = {{10, 400, 990}, {11, 401, 700}};
  for (int r = 0; r < 2; ++r)
    for (int p : weak[r]) {
      int16_t& level = levels[repeat_start(r) + kSyncBits + size_t(p)];
      level = int16_t(level > 0 ? -1500 : 1500);
    }

  CombBench bench(comb_depth(4));
  bench.idle(levels, 0, kPreambleBits);
  const Bits first = bench.repeat(levels, repeat_start(0));
  bench.comb.finish(false, false);
  const Bits second = bench.repeat(levels, repeat_start(1));
  bench.comb.finish(false, false);
  checker.check(differing(first, want) == 6, "written repeat decodes its own errors: %d bits wrong",
                differing(first, want));
  checker.check(second == want, "two repeats combine the weak errors away: %d bits wrong", differing(second, want));
  int disagreements = 0;
  for (const CombOutput& out : bench.outputs) disagreements += out.disagree;
  checker.check(disagreements == 6 && bench.comb.status().step_count == 0,
                "second repeat disagrees at the six weak bits of both repeats: %d", disagreements);
}

// The slip cases share one telegram and a slip position
void test_comb_slip(qf::Checker& checker) {
  std::mt19937_64 rng(59);
  const Telegram telegram = make_telegram(0x0458, rng);
  const Bits want = positions_of(telegram);
  const int slip_at = 300;
  const int repeats = 7;

  // The slip turns the reference from one bit on, and the sync words of later repeats turn them back
  auto levels_with_slips = [&](std::initializer_list<int> slipped_repeats) {
    SoftSource source(61);
    source.set_amplitude(7000);
    const Bits air = air_sequence(telegram, repeats);
    std::vector<int16_t> levels;
    for (size_t k = 0; k < air.size(); ++k) {
      for (int r : slipped_repeats)
        if (k == repeat_start(r) + kSyncBits + size_t(slip_at)) source.slip();
      levels.push_back(source.next(air[k]));
    }
    return levels;
  };

  // Slip in the first repeat
  {
    const std::vector<int16_t> levels = levels_with_slips({0});
    CombBench bench(comb_depth(8));
    bench.idle(levels, 0, kPreambleBits);
    std::vector<Bits> decoded;
    std::vector<int> steps;
    for (int r = 0; r < repeats; ++r) {
      decoded.push_back(bench.repeat(levels, repeat_start(r)));
      bench.comb.finish(false, false);
      int step_point = -1;
      for (const CombOutput& out : bench.outputs)
        if (out.step) step_point = out.change_point;
      steps.push_back(step_point);
    }
    const CombStatus status = bench.comb.status();
    checker.check(steps[0] == -1 && steps[1] == slip_at && steps[2] == slip_at && steps[3] == -1,
                  "slip in the first repeat: steps at %d %d %d %d", steps[0], steps[1], steps[2], steps[3]);
    checker.check(status.step_count == 2 && status.correct_count == 1 && status.flip &&
                      bench.comb.flip_at() == slip_at && status.depth == repeats,
                  "slip in the first repeat: steps %u corrections %u flip %d at %d", status.step_count,
                  status.correct_count, status.flip, bench.comb.flip_at().value_or(-1));
    for (int r = 3; r < repeats; ++r)
      checker.check(decoded[r] == want, "slip in the first repeat: repeat %d leaves %d combined bits wrong", r,
                    differing(decoded[r], want));
  }

  // Slip in the third repeat, which the next two do not see
  {
    const std::vector<int16_t> levels = levels_with_slips({2});
    CombBench bench(comb_depth(8));
    bench.idle(levels, 0, kPreambleBits);
    std::vector<Bits> decoded;
    for (int r = 0; r < repeats; ++r) {
      decoded.push_back(bench.repeat(levels, repeat_start(r)));
      bench.comb.finish(false, false);
    }
    const CombStatus status = bench.comb.status();
    checker.check(status.step_count == 1 && status.correct_count == 0 && !status.flip,
                  "slip in an added repeat: steps %u corrections %u flip %d", status.step_count, status.correct_count,
                  status.flip);
    for (int r = 3; r < repeats; ++r)
      checker.check(decoded[r] == want, "slip in the third repeat: repeat %d leaves %d combined bits wrong", r,
                    differing(decoded[r], want));
  }

  // A second correction at the same point restarts with cause Step. The slipped repeat keeps its
  // polarity there, so it steps once more right after and is inverted from then on.
  {
    const std::vector<int16_t> levels = levels_with_slips({0, 3});
    CombBench bench(comb_depth(8));
    bench.idle(levels, 0, kPreambleBits);
    for (int r = 0; r < 5; ++r) {
      bench.repeat(levels, repeat_start(r));
      if (r == 3)
        checker.check(bench.outputs.back().voided && bench.comb.pending_cause() == kCauseStep,
                      "second correction voids the repeat with cause Step");
      bench.comb.finish(false, false);
    }
    const CombStatus status = bench.comb.status();
    checker.check(status.restart_count[kCauseStep] == 1 && status.step_count == 4 && status.correct_count == 1 &&
                      status.depth == 1 && !status.flip,
                  "second correction: step restarts %u steps %u corrections %u depth %d",
                  status.restart_count[kCauseStep], status.step_count, status.correct_count, status.depth);
  }
}

void test_comb_causes(qf::Checker& checker) {
  std::mt19937_64 rng(67);
  const Telegram telegram = make_telegram(0x0459, rng);
  SoftSource source(71);
  source.set_amplitude(5000);
  const int repeats = 4;
  const std::vector<int16_t> levels = source.levels(air_sequence(telegram, repeats));

  // Each cause in the third repeat, then a fourth repeat that restarts
  struct Case {
    const char* name;
    int cause;
    bool voids;
    std::function<void(CombBench&)> before_third;
    CombBench::Edit edit;
    bool same_phase;
    bool content;
  };
  const size_t third = repeat_start(2) + kSyncBits + 500;
  const size_t sync_bit = repeat_start(3) + 10;

  // Soft bits of level 0 let the amplitude sum decay below 16 with the passage open. From the
  // settled sum of this stream that takes about 140 bits, so the weight reaches 0 in the third repeat.
  const size_t fade_length = 200;
  const std::vector<Case> cases = {
      {"drop", kCauseFrame, true, [](CombBench& b) { b.comb.drop(); }, nullptr, true, false},
      {"start at a new phase", kCauseFrame, false, nullptr, nullptr, false, false},
      {"loop restart", kCauseLoop, true, [](CombBench& b) { b.comb.restart(); }, nullptr, true, false},
      {"config load", kCauseConfig, true, [](CombBench& b) { b.comb.apply(comb_depth(4)); }, nullptr, true, false},
      {"carrier lock", kCauseLock, true, nullptr, [&](size_t k, CombInput& in) { in.carrier_lock = k != third; }, true,
       false},
      {"timing lock", kCauseLock, true, nullptr, [&](size_t k, CombInput& in) { in.timing_lock = k != third; }, true,
       false},
      {"timing lock in the sync word", kCauseLock, false, nullptr,
       [&](size_t k, CombInput& in) { in.timing_lock = k != sync_bit; }, true, false},
      {"passage closed", kCausePassage, true, nullptr, [&](size_t k, CombInput& in) { in.open = k != third; }, true,
       false},
      {"weight of zero while open", kCausePassage, true, nullptr,
       [&](size_t k, CombInput& in) {
         if (k + fade_length > third && k <= third) in.level = 0;
       },
       true, false},
      {"content", kCauseContent, false, nullptr, nullptr, true, true},
      {"lock and passage at one bit", kCauseLock, true, nullptr,
       [&](size_t k, CombInput& in) { in.open = in.carrier_lock = k != third; }, true, false},
      {"passage before lock", kCausePassage, true, nullptr,
       [&](size_t k, CombInput& in) {
         in.open = k != third;
         in.carrier_lock = k != third + 1;
       },
       true, false},
  };
  for (const Case& c : cases) {
    CombBench bench(comb_depth(4));
    bench.idle(levels, 0, kPreambleBits);
    for (int r = 0; r < repeats; ++r) {
      if (r == 2 && c.before_third) {
        bench.idle(levels, repeat_start(r), kSyncBits, c.edit);
        bench.comb.start(false, true);
        for (size_t k = repeat_start(r) + kSyncBits; k < repeat_start(r) + kSyncBits + 100; ++k)
          bench.comb.bit({levels[k]});
        c.before_third(bench);
        for (size_t k = repeat_start(r) + kSyncBits + 100; k < repeat_start(r + 1); ++k) bench.comb.bit({levels[k]});
      } else {
        bench.repeat(levels, repeat_start(r), r != 3 || c.same_phase, c.edit);
      }
      const bool voided = bench.comb.voided();
      if (r == 2) checker.check(voided == c.voids, "%s: third repeat voided %d, expected %d", c.name, voided, c.voids);
      bench.comb.finish(false, r == 2 && c.content);
      if (r == 3)
        checker.check(bench.comb.depth() == 1, "%s: fourth repeat written, depth %d", c.name, bench.comb.depth());
    }
    const CombStatus status = bench.comb.status();
    for (int k = 0; k < kCombCauses; ++k)
      checker.check(status.restart_count[k] == (k == c.cause ? 1 : 0), "%s: %u restarts of cause %s", c.name,
                    status.restart_count[k], cause_name(k));
  }

  // Lowest index among the causes of one cycle, the first one otherwise
  {
    Combiner comb(comb_depth(4));
    for (int i = 0; i < 40; ++i) comb.bit({2000});
    comb.start(false, true);
    comb.finish(false, false);
    comb.apply(comb_depth(4), 100);
    comb.restart(100);
    comb.start(false, true, 200);
    comb.finish(false, false);
    comb.restart(300);
    comb.apply(comb_depth(4), 301);
    comb.start(false, false, 400);
    checker.check(comb.status().restart_count[kCauseLoop] == 2 && comb.status().restart_count[kCauseConfig] == 0,
                  "loop and config in one cycle count as loop, and loop first then config as loop");
  }

  // A restart is counted only with depth 2 or more and a repeat in the accumulation
  {
    Combiner comb(comb_depth(4));
    comb.restart();
    for (int i = 0; i < 40; ++i) comb.bit({2000});
    comb.start(false, false);
    checker.check(comb.status().restart_count == std::array<uint16_t, kCombCauses>{}, "first start after reset");
  }
}

void test_comb_zero_weight(qf::Checker& checker) {
  // A weight of zero after reset is a passage cause
  Combiner comb(comb_depth(4));
  const CombOutput first = comb.bit({3000});
  checker.check(first.weight == 0 && comb.pending_cause() == kCausePassage, "first bit after reset has weight 0");

  // Terms of zero weight decide nothing: d(p) = 0 throughout a written repeat of a closed passage
  std::mt19937_64 rng(73);
  const Telegram telegram = make_telegram(0x045A, rng);
  SoftSource source(79);
  source.set_amplitude(5000);
  const std::vector<int16_t> levels = source.levels(air_sequence(telegram, 2));
  CombBench bench(comb_depth(4));
  bench.idle(levels, 0, kPreambleBits);
  const Bits decoded = bench.repeat(levels, kPreambleBits, true, [](size_t, CombInput& in) { in.open = false; });
  int ones = 0;
  int weighted = 0;
  for (uint8_t b : decoded) ones += b;
  for (const CombOutput& out : bench.outputs) weighted += out.weight != 0 || out.term != 0;
  checker.check(ones == 0 && weighted == 0 && bench.comb.voided() && bench.comb.pending_cause() == kCausePassage,
                "closed passage: %d ones, %d bits of nonzero weight or term, voided %d", ones, weighted,
                int(bench.comb.voided()));

  // The amplitude sum runs on while the passage is closed, so the first open bit has the full weight
  const size_t next = kPreambleBits + kTelegramBits;
  uint32_t sum = 0;
  for (size_t k = 0; k < next; ++k) sum = sum - sum / 16 + uint32_t(std::abs(int(levels[k])));
  const CombOutput reopened = bench.comb.bit({levels[next]});
  checker.check(bench.comb.amplitude() == sum - sum / 16 + uint32_t(std::abs(int(levels[next]))) &&
                    reopened.weight == int(sum / 16) && reopened.weight > 0,
                "weight %d at the first open bit, expected %u", reopened.weight, sum / 16);
}

// Soft streams of one channel for the framer's soft-bit mode
struct SoftStream {
  std::vector<int16_t> levels;
  std::vector<uint64_t> cycles;
  std::vector<uint8_t> locked;

  // Bits 640 cycles apart, the first of them `gap` cycles after the last bit so far
  void add(const std::vector<int16_t>& more, uint64_t gap = 640) {
    for (int16_t level : more) {
      cycles.push_back(cycles.empty() ? 1000 : cycles.back() + gap);
      levels.push_back(level);
      locked.push_back(1);
      gap = 640;
    }
  }
  size_t size() const { return levels.size(); }

  std::vector<FrameDone> run(const CombConfig& config, Framer* keep = nullptr) const {
    FramerRules rules;
    rules.comb = config;
    Framer framer(0, rules);
    for (size_t k = 0; k < levels.size(); ++k) {
      SoftBit bit;
      bit.level = levels[k];
      bit.cycle = cycles[k];
      bit.stamp = cycles[k];
      bit.locked = locked[k] != 0;
      framer.push_soft(bit);
    }
    if (keep) *keep = framer;
    return framer.done();
  }
};

// The hard-bit mode with the rival rule, given what the soft-bit mode decodes
std::vector<FrameDone> run_hard(const SoftStream& stream, FramerCounters* counters) {
  FramerRules rules;
  rules.ignore_needs_rival = true;
  Framer framer(0, rules);
  int32_t previous = 0;
  std::optional<uint64_t> last;
  for (size_t k = 0; k < stream.size(); ++k) {
    if (last && stream.cycles[k] - *last > rules.bit_timeout) previous = 0;
    last = stream.cycles[k];
    const int32_t level = stream.levels[k];
    const int magnitude = int((uint32_t(std::abs(level)) * uint32_t(std::abs(previous))) >> 15);
    const uint8_t hard = int64_t(level) * previous < 0;
    previous = level;
    framer.push(hard, stream.cycles[k], magnitude, stream.locked[k] != 0);
    // A fade time-out at this bit takes the previous level with it
    if (framer.detection_count() == 0) previous = 0;
  }
  *counters = framer.counters();
  return framer.done();
}

void test_soft_release(qf::Checker& checker) {
  // At depth 1 the soft-bit mode decides as the release framer: same completions and counts
  int compared = 0;
  int failed_copies = 0;
  for (int trial = 0; trial < 12; ++trial) {
    std::mt19937_64 rng(83 + trial);
    const Telegram telegram = make_telegram(uint16_t(0x0500 + trial), rng);
    SoftSource source(89 + trial);
    source.set_amplitude(6000);
    source.set_ebn0(trial < 6 ? 6.2 : 9.0);
    SoftStream stream;
    std::vector<int16_t> noise(200 + rng() % 300);
    for (auto& level : noise) level = source.noise();
    stream.add(noise);
    stream.add(source.levels(air_sequence(telegram, 6)));
    if (trial % 3 == 1) stream.add(source.levels(air_sequence(telegram, 3)), 5000);
    if (trial % 3 == 2) {
      // A fade in the fourth repeat
      for (size_t k = 0; k < 200; ++k) stream.levels[repeat_start(3) + noise.size() + 100 + k] /= 64;
    }
    stream.locked[stream.size() / 2] = 0;

    Framer soft;
    const std::vector<FrameDone> got = stream.run(comb_depth(1), &soft);
    FramerCounters counters;
    const std::vector<FrameDone> want = run_hard(stream, &counters);
    bool same = got.size() == want.size();
    for (size_t i = 0; same && i < got.size(); ++i) {
      same = got[i].index == want[i].index && got[i].crc_ok == want[i].crc_ok && got[i].copy == want[i].copy &&
             got[i].sync_errors == want[i].sync_errors && got[i].coasted == want[i].coasted &&
             got[i].repeat == want[i].repeat && got[i].phase == want[i].phase &&
             got[i].stamp_held == want[i].stamp_held && got[i].depth == 1 && !got[i].combined;
      failed_copies += !got[i].crc_ok;
    }
    const FramerCounters& c = soft.counters();
    same = same && c.sync == counters.sync && c.crc_ok == counters.crc_ok && c.crc_fail == counters.crc_fail &&
           c.repeat == counters.repeat && c.timeout == counters.timeout;
    checker.check(same, "trial %d: depth 1 soft mode %zu completions, release mode %zu", trial, got.size(),
                  want.size());
    checker.check(soft.combiner().status() == CombStatus{soft.combiner().depth(), false, 0, 0, 0, {}},
                  "trial %d: depth 1 changes no combining count", trial);
    compared += int(got.size());
  }
  checker.progress("depth 1 against the release rules: %d completions, %d failed copies", compared, failed_copies);
  checker.check(compared > 60 && failed_copies > 10, "release comparison reaches failed copies");
}

void test_soft_combining(qf::Checker& checker) {
  // At 6.2 dB the single copies fail and the combined ones carry the passage
  int valid_single = 0;
  int combined = 0;
  int wrong = 0;
  int completions = 0;
  for (int trial = 0; trial < 10; ++trial) {
    std::mt19937_64 rng(97 + trial);
    const Telegram telegram = make_telegram(uint16_t(0x0600 + trial), rng);
    SoftSource source(101 + trial);
    source.set_amplitude(6000);
    source.set_ebn0(6.2);
    SoftStream stream;
    stream.add(source.levels(air_sequence(telegram, 24)));
    Framer framer;
    const std::vector<FrameDone> done = stream.run(comb_depth(4), &framer);
    for (const FrameDone& d : done) {
      ++completions;
      valid_single += d.single_ok;
      combined += d.combined;
      if (d.crc_ok && !(d.copy == telegram)) ++wrong;
      checker.check(d.combined == (d.depth >= 2) && (!d.combined || d.merged_ok) && d.depth <= 4,
                    "trial %d completion at %llu: combined %d depth %d", trial,
                    static_cast<unsigned long long>(d.index), d.combined, d.depth);
    }
  }
  checker.progress("6.2 dB at depth 4: %d completions, %d valid single copies, %d combined copies delivered",
                   completions, valid_single, combined);
  checker.check(wrong == 0, "%d delivered copies differ from the telegram", wrong);
  // A wrong-signed soft bit gives two adjacent decoded errors, so about 14.5 % of the single copies
  // are valid at 6.2 dB. Three repeats in four can deliver a combined copy.
  checker.check(completions >= 200 && valid_single * 4 < completions && combined * 2 > completions,
                "combining carries the 6.2 dB passage: %d of %d combined", combined, completions);
}

// Clean repeats with chosen weak errors, so each copy's outcome is known
SoftStream weak_errors_stream(const Telegram& telegram, int repeats, const std::vector<std::vector<int>>& weak,
                              uint64_t seed) {
  SoftSource source(seed);
  source.set_amplitude(6000);
  SoftStream stream;
  std::vector<int16_t> levels = source.levels(air_sequence(telegram, repeats));
  for (size_t r = 0; r < weak.size(); ++r)
    for (int p : weak[r]) {
      int16_t& level = levels[repeat_start(int(r)) + kSyncBits + size_t(p)];
      level = int16_t(level > 0 ? -1200 : 1200);
    }
  stream.add(levels);
  return stream;
}

void test_soft_phase(qf::Checker& checker) {
  std::mt19937_64 rng(103);
  const Telegram telegram = make_telegram(0x0700, rng);

  // The unconfirmed phase is held until the combined copy confirms it
  const SoftStream held = weak_errors_stream(telegram, 4, {{100}, {700}, {}, {}}, 107);
  Framer framer;
  const std::vector<FrameDone> done = held.run(comb_depth(4), &framer);
  checker.check(done.size() == 4, "held phase: %zu completions, expected 4", done.size());
  if (done.size() == 4) {
    checker.check(!done[0].crc_ok && done[0].phase == FrameState::Unconfirmed, "first repeat fails unconfirmed");
    checker.check(done[1].phase == FrameState::Unconfirmed && done[1].combined && done[1].depth == 2 &&
                      done[1].crc_ok && done[1].copy == telegram && !done[1].repeat && done[1].same_phase,
                  "second repeat confirms the held phase with a combined copy of depth %d", done[1].depth);
    checker.check(done[2].phase == FrameState::Confirmed && done[2].crc_ok && !done[2].combined &&
                      done[2].repeat && !done[2].content,
                  "third repeat's single copy repeats the combined one");
  }

  // At depth 1 the failed phase returns to hunt and the next sync is found there
  const std::vector<FrameDone> release = held.run(comb_depth(1));
  checker.check(release.size() == 4 && release[1].phase == FrameState::Unconfirmed && !release[1].crc_ok &&
                    release[2].phase == FrameState::Unconfirmed && release[2].crc_ok,
                "depth 1: every failed copy returns to hunt");

  // Two repeats in a row with neither copy valid return a confirmed phase to hunt; with the combined
  // copy valid it stays
  const SoftStream failing = weak_errors_stream(telegram, 5, {{}, {}, {10, 20}, {30}, {}}, 109);
  const std::vector<FrameDone> kept = failing.run(comb_depth(4));
  checker.check(kept.size() == 5 && kept[2].combined && kept[3].combined && kept[4].phase == FrameState::Confirmed,
                "combined copies keep the confirmed phase");
  const std::vector<FrameDone> lost = failing.run(comb_depth(1));
  checker.check(lost.size() == 5 && lost[4].phase == FrameState::Unconfirmed, "depth 1: two failures return to hunt");

  // A sync-like pattern in the data is escaped within D + 1 telegram periods of its first capture
  for (int depth : {1, 2, 3, 5}) {
    Telegram planted = make_telegram(uint16_t(0x0710 + depth), rng);
    plant_bits(planted, 500, kSyncWord ^ 0x00010000u, kSyncBits);
    SoftSource source(113);
    source.set_amplitude(6000);
    const Bits repeated = air_sequence(planted, depth + 4, 0);
    SoftStream stream;
    stream.add(source.levels(Bits(repeated.begin() + 300, repeated.end())));
    const std::vector<FrameDone> escaped = stream.run(comb_depth(depth));
    int false_captures = 0;
    std::optional<uint64_t> true_index;
    for (const FrameDone& d : escaped) {
      if (d.index == 200 + uint64_t(false_captures) * kTelegramBits && !true_index) ++false_captures;
      if (d.crc_ok && d.copy == planted && !true_index) true_index = d.index;
    }
    checker.check(false_captures == depth, "depth %d: %d captures on the false phase", depth, false_captures);
    const uint64_t limit = 200 + kSyncBits - 1 + uint64_t(kTelegramBits) * uint64_t(depth + 1);
    checker.check(true_index && *true_index + kSyncBits - 1 <= limit,
                  "depth %d: true sync at %lld, within %d telegram periods", depth,
                  true_index ? static_cast<long long>(*true_index) : -1LL, depth + 1);
  }
}

void test_soft_delivery(qf::Checker& checker) {
  std::mt19937_64 rng(127);
  const Telegram telegram = make_telegram(0x0800, rng);

  // A content change of one bit and of many restarts the accumulation; the valid single copy goes
  // to the voter
  Telegram one_bit = telegram;
  one_bit.payload[3] ^= uint64_t(1) << 20;
  one_bit.seal();
  const Telegram other = make_telegram(0x0801, rng);
  for (const auto& [changed, name] : {std::pair<const Telegram*, const char*>{&one_bit, "one bit"},
                                      std::pair<const Telegram*, const char*>{&other, "many bits"}}) {
    SoftSource source(131);
    source.set_amplitude(6000);
    SoftStream stream;
    stream.add(source.levels(air_sequence(telegram, 3)));
    const Bits next = changed->air_bits();
    for (int r = 0; r < 3; ++r) stream.add(source.levels(next));
    Framer framer;
    stream.run(comb_depth(4), &framer);
    const std::vector<FrameDone>& list = framer.done();
    checker.check(list.size() == 6, "content change of %s: %zu completions", name, list.size());
    if (list.size() == 6) {
      checker.check(list[3].crc_ok && !list[3].combined && list[3].content && list[3].copy == *changed &&
                        list[3].distance > 0 && list[3].accumulated == 4,
                    "content change of %s: new single copy delivered, content rule trips at distance %d", name,
                    list[3].distance);
      checker.check(!list[4].content && list[4].accumulated == 1 && !list[5].content && list[5].accumulated == 2,
                    "content change of %s: the next repeat is written", name);
    }
    checker.check(framer.combiner().status().restart_count[kCauseContent] == 1, "content change of %s: one restart",
                  name);
  }

  // A changed repeat whose single copy fails is not delivered combined beyond the distance
  {
    SoftSource source(137);
    source.set_amplitude(6000);
    SoftStream stream;
    stream.add(source.levels(air_sequence(telegram, 3)));
    std::vector<int16_t> changed = source.levels(other.air_bits());
    changed[kSyncBits + 50] = int16_t(-changed[kSyncBits + 50]);
    stream.add(changed);
    Framer framer;
    stream.run(comb_depth(4), &framer);
    const std::vector<FrameDone>& list = framer.done();
    checker.check(list.size() == 4 && !list[3].crc_ok && !list[3].combined && list[3].content &&
                      list[3].distance > 32,
                  "changed content with a failed single copy: nothing valid delivered");
  }

  // A coasted repeat delivers no combined copy
  {
    SoftSource source(139);
    source.set_amplitude(6000);
    std::vector<int16_t> levels = source.levels(air_sequence(telegram, 5));
    for (int b = 0; b < kSyncBits; b += 4) {
      int16_t& level = levels[repeat_start(3) + size_t(b)];
      level = int16_t(-level);
    }
    int16_t& weak = levels[repeat_start(3) + kSyncBits + 600];
    weak = int16_t(weak > 0 ? -1200 : 1200);
    SoftStream stream;
    stream.add(levels);
    const std::vector<FrameDone> done = stream.run(comb_depth(4));
    checker.check(done.size() == 5 && done[3].coasted && !done[3].crc_ok && done[3].merged_ok && !done[3].combined,
                  "coasted repeat with a failed single copy: combined copy valid but not delivered");
  }

  // A lock loss in the repeat voids its combined copy, and in the next sync word restarts the accumulation
  {
    const SoftStream base = weak_errors_stream(telegram, 5, {{}, {}, {40}, {}, {41}}, 149);
    SoftStream stream = base;
    stream.locked[repeat_start(2) + kSyncBits + 300] = 0;
    std::vector<uint8_t> timing(stream.size(), 1);
    timing[repeat_start(2) + kSyncBits + 300] = 0;
    timing[repeat_start(4) + 5] = 0;
    FramerRules rules;
    rules.comb = comb_depth(4);
    Framer framer(0, rules);
    for (size_t k = 0; k < stream.size(); ++k) {
      SoftBit bit;
      bit.level = stream.levels[k];
      bit.cycle = bit.stamp = stream.cycles[k];
      bit.timing_lock = timing[k] != 0;
      framer.push_soft(bit);
    }
    const std::vector<FrameDone>& done = framer.done();
    checker.check(done.size() == 5 && done[2].voided && !done[2].crc_ok && !done[2].combined,
                  "lock loss in the repeat voids its combined copy");
    checker.check(done.size() == 5 && done[4].accumulated == 1 && !done[4].crc_ok,
                  "lock loss in the sync word writes the repeat");
    checker.check(framer.combiner().status().restart_count[kCauseLock] == 2, "two lock restarts");
  }
}

void test_soft_banks(qf::Checker& checker) {
  std::mt19937_64 rng(151);
  const Telegram telegram = make_telegram(0x0900, rng);
  SoftSource source(157);
  source.set_amplitude(6000);
  std::vector<int16_t> levels = source.levels(air_sequence(telegram, 5));
  int16_t& weak = levels[repeat_start(2) + kSyncBits + 200];
  weak = int16_t(weak > 0 ? -1000 : 1000);

  // Hold the delivered bank of every other completion until the second capture after it has started,
  // so that the hold and the reference differ
  FramerRules rules;
  rules.comb = comb_depth(4);
  Framer framer(0, rules);
  uint8_t hold = 0;
  size_t seen = 0;
  size_t release = 0;
  for (size_t k = 0; k < levels.size(); ++k) {
    if (k == release) hold = 0;
    SoftBit bit;
    bit.level = levels[k];
    bit.cycle = bit.stamp = 1000 + 640 * k;
    bit.hold = hold;
    framer.push_soft(bit);
    if (framer.done().size() > seen) {
      seen = framer.done().size();
      if (seen % 2 == 1) {
        hold = uint8_t(1u << framer.done().back().bank);
        release = repeat_start(int(seen) + 1) + kSyncBits + 8;
      }
    }
  }
  const std::vector<FrameDone>& done = framer.done();
  const int want_single[] = {0, 1, 2, 0, 1};
  const int want_merged[] = {1, 2, 3, 1, 2};
  const int want_bank[] = {0, 1, 3, 0, 1};
  checker.check(done.size() == 5, "banks: %zu completions", done.size());
  for (size_t i = 0; i < done.size() && i < 5; ++i)
    checker.check(done[i].single_bank == want_single[i] && done[i].merged_bank == want_merged[i] &&
                      done[i].bank == want_bank[i],
                  "completion %zu: banks %d/%d delivered %d, expected %d/%d %d", i, done[i].single_bank,
                  done[i].merged_bank, done[i].bank, want_single[i], want_merged[i], want_bank[i]);
  if (done.size() == 5) {
    checker.check(done[2].combined && done[2].repeat && done[3].repeat && !done[0].repeat,
                  "combined copy equal to the reference repeats it");
    checker.check(framer.bank(3) == bank_words(telegram) && framer.reference_bank() == 1,
                  "combined bank holds the telegram, reference in bank 1");
  }
}

// A completion of a given depth for the voter
FrameDone depth_done(int channel, const Telegram& copy, uint64_t stamp, int depth, bool valid = true) {
  FrameDone done;
  done.channel = channel;
  done.copy = copy;
  done.stamp = stamp;
  done.crc_ok = valid;
  done.depth = depth;
  return done;
}

void test_voter_conflict(qf::Checker& checker) {
  std::mt19937_64 rng(163);
  const Telegram old_content = make_telegram(0x0A00, rng);
  const Telegram new_content = make_telegram(0x0A01, rng);
  const uint64_t base = 1000000;
  struct Row {
    const char* what;
    int depth[3];
    const Telegram* copy[3];
    bool valid[3];
    bool accepted;
    bool conflict;
    uint8_t agree;
  };
  const Telegram* o = &old_content;
  const Telegram* n = &new_content;
  const Row rows[] = {
      {"two new singles and an old combined copy", {1, 1, 3}, {n, n, o}, {true, true, true}, true, true, 3},
      {"one new single against two old combined copies", {1, 2, 4}, {n, o, o}, {true, true, true}, false, true, 0},
      {"a single and a combined copy alike", {1, 2, 1}, {n, n, o}, {true, true, false}, true, false, 3},
      {"two combined copies and a failed single", {3, 3, 1}, {o, o, n}, {true, true, false}, true, false, 3},
      {"single and combined agree against another single", {1, 4, 1}, {n, n, o}, {true, true, true}, false, true, 0},
      {"old combined copy with a single alike", {2, 1, 2}, {o, o, n}, {true, true, true}, false, true, 0},
      {"combined copies disagree among themselves", {2, 2, 3}, {o, o, n}, {true, true, true}, true, false, 3},
  };
  for (const Row& row : rows) {
    std::vector<Arrival> group;
    for (int c = 0; c < kChannels; ++c)
      group.push_back({depth_done(c, *row.copy[c], base + c, row.depth[c], row.valid[c]), 0});
    const VoteResult vote = vote_group(group, VoteRules{});
    uint8_t want_combined = 0;
    for (int c = 0; c < kChannels; ++c) want_combined |= uint8_t((row.depth[c] >= 2) << c);
    checker.check(vote.accepted == row.accepted && vote.conflict == row.conflict && vote.agree == row.agree &&
                      vote.combined == want_combined,
                  "%s: accepted %d conflict %d agree %u combined %u, expected %d %d %u %u", row.what, vote.accepted,
                  vote.conflict, vote.agree, vote.combined, row.accepted, row.conflict, row.agree, want_combined);
  }

  // An outlier's combined copy is in the result but not in the record's mask
  std::vector<Arrival> group = {{depth_done(0, old_content, base, 2), 0},
                                {depth_done(1, old_content, base + 3, 3), 0},
                                {depth_done(2, old_content, base + 100000, 5), 0}};
  const VoteResult vote = vote_group(group, VoteRules{});
  const std::vector<uint64_t> words = telegram_record(vote, 7, Odometer{});
  const Header header = Header::unpack(words[0]);
  checker.check(vote.accepted && vote.outlier == 4 && vote.combined == 7 && header.combined == 3 &&
                    header.reserved == 0 && Header::unpack(header.pack()).combined == 3,
                "outlier: result combined %u, header combined %u", vote.combined, header.combined);
  checker.check(record_depth(words[1], 0) == 2 && record_depth(words[1], 1) == 3 && record_depth(words[1], 2) == 5 &&
                    (words[1] >> 28 & 0xF) == 0 && (words[1] >> 11 & 0x1F) == 0,
                "W1 depths 0x%016llx", static_cast<unsigned long long>(words[1]));
  checker.check((header.pack() >> 8 & 7) == 3, "header bits 10:8 carry the combined members");

  // A channel that did not join has depth 0 in W1, and a single copy depth 1
  const VoteResult pair =
      vote_group({{depth_done(0, new_content, base, 1), 0}, {depth_done(2, new_content, base, 1), 0}}, VoteRules{});
  const std::vector<uint64_t> pair_words = telegram_record(pair, 8, Odometer{});
  checker.check(pair.accepted && record_depth(pair_words[1], 0) == 1 && record_depth(pair_words[1], 1) == 0 &&
                    record_depth(pair_words[1], 2) == 1 && Header::unpack(pair_words[0]).combined == 0,
                "single copies: W1 0x%016llx", static_cast<unsigned long long>(pair_words[1]));
}

void test_soft_predict(qf::Checker& checker) {
  // Three channels at 6.2 dB with combining give accepted records with combined members
  std::mt19937_64 rng(167);
  const Telegram telegram = make_telegram(0x0B00, rng);
  std::array<ChannelBits, kChannels> channels;
  for (int c = 0; c < kChannels; ++c) {
    SoftSource source(173 + c);
    source.set_amplitude(6000);
    source.set_ebn0(6.2);
    const Bits air = air_sequence(telegram, 8);
    channels[c].levels = source.levels(air);
    for (size_t k = 0; k < air.size(); ++k) channels[c].boundary.push_back(50000 + c + k * kBitTicks);
  }
  FramerRules rules;
  rules.comb = comb_depth(4);
  const Prediction prediction = predict(channels, VoteRules{}, rules);
  int combined_members = 0;
  for (const VoteResult* vote : prediction.accepted()) {
    checker.check(vote->copy == telegram, "accepted copy is the telegram");
    combined_members += __builtin_popcount(vote->combined & vote->agree);
  }
  checker.progress("three channels at 6.2 dB: %zu of %zu groups accepted, %d combined members agree",
                   prediction.accepted().size(), prediction.votes.size(), combined_members);
  checker.check(prediction.accepted().size() >= 5 && combined_members >= 8, "combining gives accepted telegrams");
  uint64_t combined_count = 0;
  for (int c = 0; c < kChannels; ++c) combined_count += prediction.combiner[c].combined_count;
  checker.check(combined_count >= 8, "combined_count %llu", static_cast<unsigned long long>(combined_count));
}

}  // namespace

int main() {
  qf::Checker checker("tlm");
  checker.progress("CRC");
  test_crc(checker);
  checker.progress("sync word");
  test_sync(checker);
  checker.progress("framer on a clean stream");
  test_framer_clean(checker);
  checker.progress("framer coasting and CRC failures");
  test_framer_coast(checker);
  checker.progress("framer and a sync-like pattern");
  test_framer_false_sync(checker);
  checker.progress("framer capture time-out");
  test_framer_timeout(checker);
  checker.progress("framer hold of the locked mark");
  test_framer_held(checker);
  test_framer_held_random(checker);
  checker.progress("voter");
  test_voter(checker);
  checker.progress("stamp comparison");
  test_stamp_comparison(checker);
  checker.progress("monitor stamp count");
  test_monitor_stamp(checker);
  checker.progress("records and buffer");
  test_records(checker);
  checker.progress("three channels end to end");
  test_predict(checker);
  checker.progress("1PPS supervision");
  test_pps(checker);
  checker.progress("1PPS chain ends and pulse spacing");
  test_pps_chain(checker);
  checker.progress("combiner arithmetic and polarity");
  test_comb_arithmetic(checker);
  test_change_point(checker);
  checker.progress("combiner on clean repeats and at depth 1");
  test_comb_clean(checker);
  test_comb_gain(checker);
  checker.progress("combiner polarity slips");
  test_comb_slip(checker);
  checker.progress("combiner restart causes");
  test_comb_causes(checker);
  test_comb_zero_weight(checker);
  checker.progress("framer soft bits at depth 1 against the release rules");
  test_soft_release(checker);
  checker.progress("framer with combining at 6.2 dB");
  test_soft_combining(checker);
  checker.progress("framer phase rules with combining");
  test_soft_phase(checker);
  checker.progress("framer delivery and content rules");
  test_soft_delivery(checker);
  test_soft_banks(checker);
  checker.progress("voter conflict rule and record depth");
  test_voter_conflict(checker);
  checker.progress("three channels with combining");
  test_soft_predict(checker);
  return checker.finish();
}
