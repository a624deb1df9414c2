// Voter reference model, one group of completions at a time

#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace qf {

constexpr int kChannels = 3;
constexpr int kVoteBankWords = 16;
constexpr int kRecordWords = 25;
constexpr int kRecordMetaWords = 10;
constexpr int kRecTelegram = 0x1;
constexpr int kRecSelfTest = 0x2;
constexpr int kFlagSelfTestOutside = 0;
constexpr int kFlagStampUntrusted = 1;
constexpr unsigned kStampToleranceReset = 16;

struct VoteCompletion {
  int bank = 0;
  bool crc_ok = false;
  bool repeat_match = false;
  int sync_errors = 0;
  uint16_t quality = 0;
  uint64_t stamp = 0;
  bool stamp_locked = true;
  bool stamp_held = true;
  std::array<uint64_t, kVoteBankWords> words{};
};

struct VoteArrival {
  uint64_t cycle = 0;
  int channel = 0;
  VoteCompletion completion;
};

struct VoteGroup {
  unsigned joined = 0;
  std::array<VoteCompletion, kChannels> completion{};
  std::array<uint64_t, kChannels> join_cycle{};
  uint64_t open_cycle = 0;
  uint64_t close_cycle = 0;  // the cycle in which the vote starts
};

struct VoteOutcome {
  bool accepted = false;
  bool selftest = false;
  unsigned joined = 0;
  unsigned member = 0;
  unsigned outlier = 0;
  unsigned crc_ok = 0;
  unsigned agree = 0;
  unsigned prelock = 0;         // members whose stamp is not held locked
  unsigned joined_prelock = 0;  // the same for every joined channel, outliers included
  unsigned fused_from = 0;
  unsigned expect_match = 0;
  unsigned stamp_apart = 0;  // locked members that the comparison leaves out
  bool stamp_untrusted = false;
  bool selftest_outside = false;
  std::vector<uint64_t> record;
};

struct VoterStatus {
  uint16_t accepted_count = 0;
  uint16_t rejected_count = 0;
  uint16_t selftest_count = 0;
  uint16_t outlier_count = 0;
  std::array<uint16_t, kChannels> disagree_count{};
  uint16_t lost_count = 0;
  uint16_t stamp_apart_count = 0;
  uint16_t stamp_untrusted_count = 0;
};

// Modular order of stamps: a before b when a - b is negative
inline bool stamp_before(uint64_t a, uint64_t b) { return static_cast<int64_t>(a - b) < 0; }

// Median of three, mean of two rounded down, or the single stamp
inline uint64_t stamp_centre(unsigned mask, const std::array<uint64_t, kChannels>& stamps) {
  std::vector<uint64_t> chosen;
  for (int c = 0; c < kChannels; ++c) {
    if ((mask >> c) & 1u) chosen.push_back(stamps[c]);
  }
  if (chosen.size() == 3) {
    for (int i = 0; i < 3; ++i) {
      int before = 0;
      int after = 0;
      for (int j = 0; j < 3; ++j) {
        if (j == i) continue;
        if (stamp_before(chosen[j], chosen[i])) ++before;
        if (stamp_before(chosen[i], chosen[j])) ++after;
      }
      if (before <= 1 && after <= 1) return chosen[i];
    }
  }
  if (chosen.size() == 2) {
    int64_t difference = static_cast<int64_t>(chosen[1] - chosen[0]);
    return chosen[0] + static_cast<uint64_t>(difference >> 1);
  }
  return chosen.empty() ? 0 : chosen[0];
}

struct StampComparison {
  unsigned apart = 0;
  bool untrusted = false;
  unsigned fused_from = 0;
};

// Compare the locked stamps in pairs and choose the stamps of the fused stamp
inline StampComparison compare_stamps(unsigned agree, unsigned locked, unsigned held,
                                      const std::array<uint64_t, kChannels>& stamps, unsigned tolerance) {
  StampComparison out;
  locked &= agree;
  held &= locked;
  const int count = __builtin_popcount(locked);

  // Pairs within the tolerance, by the signed 64-bit difference
  unsigned paired = 0;
  int pairs = 0;
  for (int a = 0; a < kChannels; ++a) {
    for (int b = a + 1; b < kChannels; ++b) {
      if (!((locked >> a) & 1u) || !((locked >> b) & 1u)) continue;
      const int64_t difference = static_cast<int64_t>(stamps[a] - stamps[b]);
      const uint64_t magnitude = difference < 0 ? 0 - static_cast<uint64_t>(difference) : static_cast<uint64_t>(difference);
      if (magnitude <= tolerance) {
        ++pairs;
        paired |= (1u << a) | (1u << b);
      }
    }
  }

  // Apart members by the number of agreeing pairs, and by the hold between two
  if (count == 3 && pairs == 1) {
    out.apart = locked & ~paired;
  } else if (count == 3 && pairs == 0) {
    out.apart = locked;
  } else if (count == 2 && pairs == 0) {
    out.apart = __builtin_popcount(held) == 1 ? locked & ~held : locked;
  }

  // Fuse the held members that are kept, else every agreeing one untrusted
  const unsigned kept = held & ~out.apart;
  out.untrusted = kept == 0;
  out.fused_from = kept ? kept : agree;
  return out;
}

class VoterModel {
 public:
  void reset() { status_ = VoterStatus{}; }
  const VoterStatus& status() const { return status_; }

  // Group completions by the window rule; arrivals must be in cycle order
  static VoteGroup form_group(const std::vector<VoteArrival>& arrivals, unsigned eligible, uint16_t window) {
    VoteGroup group;
    bool open = false;
    bool all_joined = false;
    uint64_t last_join = window > 1 ? window - 1 : 0;
    for (const VoteArrival& a : arrivals) {
      if (!((eligible >> a.channel) & 1u)) continue;
      if (!open) {
        open = true;
        group.open_cycle = a.cycle;
      }
      if (a.cycle - group.open_cycle > last_join) break;
      if (all_joined && a.cycle > group.close_cycle) break;
      if ((group.joined >> a.channel) & 1u) continue;
      group.joined |= 1u << a.channel;
      group.join_cycle[a.channel] = a.cycle;
      group.completion[a.channel] = a.completion;
      if ((group.joined & eligible) == eligible && !all_joined) {
        all_joined = true;
        group.close_cycle = a.cycle;
      }
    }
    if (!all_joined) group.close_cycle = group.open_cycle + last_join;
    return group;
  }

  // Count the completions driven while the group was open or its vote ran that did not join it.
  // Completions of channels that are not eligible are left out, because the voter ignores them
  // by choice and not for want of room.
  void count_lost(const std::vector<VoteArrival>& driven, const VoteGroup& group, unsigned eligible) {
    for (const VoteArrival& a : driven) {
      if (!((eligible >> a.channel) & 1u) || a.cycle < group.open_cycle) continue;
      bool joined = ((group.joined >> a.channel) & 1u) && group.join_cycle[a.channel] == a.cycle;
      if (!joined && status_.lost_count != 0xFFFF) ++status_.lost_count;
    }
  }

  // With expected words given, members with crc_ok whose 16 words all equal them form expect_match
  VoteOutcome vote(const VoteGroup& group, uint16_t tolerance, bool selftest_active, uint32_t odo_count,
                   uint64_t odo_stamp, const std::array<uint64_t, kVoteBankWords>* expected = nullptr,
                   unsigned stamp_tolerance = kStampToleranceReset) {
    VoteOutcome out;
    out.joined = group.joined;
    std::array<uint64_t, kChannels> stamps{};

    // Collect the stamps and the joined channels not held locked
    auto held_locked = [&](int c) { return group.completion[c].stamp_locked && group.completion[c].stamp_held; };
    for (int c = 0; c < kChannels; ++c) {
      stamps[c] = group.completion[c].stamp;
      if (((group.joined >> c) & 1u) && !held_locked(c)) out.joined_prelock |= 1u << c;
    }

    // Drop members too far from the centre
    uint64_t centre = stamp_centre(group.joined, stamps);
    for (int c = 0; c < kChannels; ++c) {
      if (!((group.joined >> c) & 1u)) continue;
      uint64_t distance = stamps[c] - centre;
      if (static_cast<int64_t>(distance) < 0) distance = centre - stamps[c];
      if (distance <= tolerance) {
        out.member |= 1u << c;
      } else {
        out.outlier |= 1u << c;
        if (status_.outlier_count != 0xFFFF) ++status_.outlier_count;
      }
    }

    for (int c = 0; c < kChannels; ++c) {
      if (((group.joined >> c) & 1u) && group.completion[c].crc_ok) out.crc_ok |= 1u << c;
      if (expected && ((out.member >> c) & 1u) && group.completion[c].crc_ok &&
          group.completion[c].words == *expected) {
        out.expect_match |= 1u << c;
      }
    }

    // Find two CRC-valid identical copies
    auto same = [&](int a, int b) { return group.completion[a].words == group.completion[b].words; };
    auto valid = [&](int c) { return ((out.member >> c) & 1u) && group.completion[c].crc_ok; };
    int source = -1;
    for (int a = 0; a < kChannels && source < 0; ++a) {
      for (int b = a + 1; b < kChannels; ++b) {
        if (valid(a) && valid(b) && same(a, b)) {
          source = a;
          break;
        }
      }
    }
    if (source < 0) {
      if (status_.rejected_count != 0xFFFF) ++status_.rejected_count;
      return out;
    }
    out.accepted = true;
    for (int c = 0; c < kChannels; ++c) {
      if (((out.member >> c) & 1u) && same(source, c)) out.agree |= 1u << c;
    }

    // Count each member's bits against the bitwise majority, ties to the lowest member
    std::array<uint16_t, kChannels> disagree{};
    int lowest = -1;
    for (int c = 0; c < kChannels && lowest < 0; ++c) {
      if ((out.member >> c) & 1u) lowest = c;
    }
    for (int w = 0; w < kVoteBankWords; ++w) {
      uint64_t lane[kChannels];
      for (int c = 0; c < kChannels; ++c) {
        lane[c] = group.completion[((out.member >> c) & 1u) ? c : lowest].words[w];
      }
      uint64_t majority = (lane[0] & lane[1]) | (lane[0] & lane[2]) | (lane[1] & lane[2]);
      for (int c = 0; c < kChannels; ++c) {
        if ((out.member >> c) & 1u) disagree[c] += __builtin_popcountll(lane[c] ^ majority);
      }
    }

    const auto& words = group.completion[source].words;
    bool selftest = ((words[0] >> 60) & 0xF) == 0xF;
    out.selftest = selftest;
    out.selftest_outside = selftest && !selftest_active;
    if (status_.accepted_count != 0xFFFF) ++status_.accepted_count;
    if (selftest && status_.selftest_count != 0xFFFF) ++status_.selftest_count;
    for (int c = 0; c < kChannels; ++c) {
      if (((out.member >> c) & 1u) && !((out.agree >> c) & 1u) && status_.disagree_count[c] != 0xFFFF) {
        ++status_.disagree_count[c];
      }
    }

    // Header masks of the members
    unsigned crc_mask = 0;
    unsigned repeat_mask = 0;
    unsigned locked = 0;
    for (int c = 0; c < kChannels; ++c) {
      if ((out.member >> c) & 1u) {
        if (group.completion[c].crc_ok) crc_mask |= 1u << c;
        if (group.completion[c].repeat_match) repeat_mask |= 1u << c;
        if (group.completion[c].stamp_locked) locked |= 1u << c;
        if (!held_locked(c)) out.prelock |= 1u << c;
      }
    }

    // Compare the locked agreeing stamps and fuse the held ones kept
    const StampComparison comparison =
        compare_stamps(out.agree, out.agree & locked, out.agree & ~out.prelock, stamps, stamp_tolerance);
    out.fused_from = comparison.fused_from;
    out.stamp_apart = comparison.apart;
    out.stamp_untrusted = comparison.untrusted;
    for (int c = 0; c < kChannels; ++c) {
      if (((out.stamp_apart >> c) & 1u) && status_.stamp_apart_count != 0xFFFF) ++status_.stamp_apart_count;
    }
    if (out.stamp_untrusted && status_.stamp_untrusted_count != 0xFFFF) ++status_.stamp_untrusted_count;

    uint64_t header = 0;
    header |= static_cast<uint64_t>(selftest ? kRecSelfTest : kRecTelegram) << 60;
    header |= static_cast<uint64_t>(kRecordWords) << 54;
    header |= static_cast<uint64_t>(out.selftest_outside ? 1 : 0) << (32 + kFlagSelfTestOutside);
    header |= static_cast<uint64_t>(out.stamp_untrusted ? 1 : 0) << (32 + kFlagStampUntrusted);
    header |= static_cast<uint64_t>(out.member) << 29;
    header |= static_cast<uint64_t>(crc_mask) << 26;
    header |= static_cast<uint64_t>(out.agree) << 23;
    header |= static_cast<uint64_t>(repeat_mask) << 20;
    header |= static_cast<uint64_t>(out.outlier) << 17;
    header |= static_cast<uint64_t>(out.prelock) << 14;
    header |= static_cast<uint64_t>(out.stamp_apart) << 11;

    uint64_t crc_word = words[kVoteBankWords - 1] & 0xFFFFFFFF00000000ull;
    uint64_t quality_word = 0;
    uint64_t disagree_word = 0;
    for (int c = 0; c < kChannels; ++c) {
      bool joined = (group.joined >> c) & 1u;
      if (joined) {
        crc_word |= static_cast<uint64_t>(group.completion[c].sync_errors & 3) << (2 * c);
        quality_word |= static_cast<uint64_t>(group.completion[c].quality) << (16 * c);
      }
      if ((out.member >> c) & 1u) disagree_word |= static_cast<uint64_t>(disagree[c]) << (16 * c);
    }
    crc_word |= static_cast<uint64_t>(out.joined_prelock) << 8;

    out.record.push_back(header);
    out.record.push_back(crc_word);
    out.record.push_back(stamp_centre(out.fused_from, stamps));
    for (int c = 0; c < kChannels; ++c) out.record.push_back(((group.joined >> c) & 1u) ? stamps[c] : 0);
    out.record.push_back(quality_word);
    out.record.push_back(disagree_word);
    out.record.push_back(odo_count);
    out.record.push_back(odo_stamp);
    for (int w = 0; w < kVoteBankWords - 1; ++w) out.record.push_back(words[w]);
    return out;
  }

 private:
  VoterStatus status_;
};

}  // namespace qf
