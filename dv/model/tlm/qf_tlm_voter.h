// Channel aligner and voter model

#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <optional>
#include <vector>

#include "tlm/qf_tlm_framer.h"

namespace qf::tlm {

constexpr int kChannels = 3;

struct VoteRules {
  uint64_t window_cycles = 3840;
  uint64_t join_tolerance = 2880;
  uint64_t stamp_tolerance = 16;
  uint8_t enabled = 0x7;
  uint64_t vote_cycles = 75;  // completions are ignored from the close until the vote ends
};

// A completion as the voter sees it, with its compensated stamp and arrival cycle
struct Arrival {
  FrameDone done;
  uint64_t cycle = 0;
};

struct VoteResult {
  bool accepted = false;
  uint8_t joined = 0;
  uint8_t member = 0;
  uint8_t crc_ok = 0;
  uint8_t agree = 0;
  uint8_t repeat = 0;
  uint8_t outlier = 0;
  uint8_t prelock = 0;         // members whose sync stamp is not held locked
  uint8_t joined_prelock = 0;  // joined channels, outliers included, with such a stamp
  bool prelock_known = true;   // false when a joined channel's lock or hold flag was not given to the model
  uint8_t locked = 0;          // agreeing members with stamp_locked
  uint8_t held = 0;            // locked ones that are also held
  bool stamp_known = true;     // false when the comparison needs a flag the model was not given
  uint8_t stamp_apart = 0;     // locked agreeing members whose stamp the comparison leaves out
  bool stamp_untrusted = false;
  uint8_t fused_from = 0;      // channels whose stamps form the fused stamp
  uint64_t start_cycle = 0;
  uint64_t fused = 0;
  Telegram copy;
  std::array<uint64_t, kChannels> stamp{};
  std::array<uint64_t, kChannels> index{};
  std::array<int, kChannels> sync_errors{};
  std::array<int, kChannels> disagree{};
  std::array<bool, kChannels> coasted{};
  uint8_t combined = 0;  // joined channels whose copy is combined (depth 2 or more)
  bool conflict = false;  // decided on the single copies alone
  std::array<int, kChannels> depth{1, 1, 1};  // depth of each channel's copy, read for joined ones
};

// Median of three or mean of two rounded down, in the modular order of the time base
inline uint64_t median_stamp(std::vector<uint64_t> stamps) {
  const uint64_t origin = stamps.front();
  std::sort(stamps.begin(), stamps.end(), [origin](uint64_t a, uint64_t b) {
    return static_cast<int64_t>(a - origin) < static_cast<int64_t>(b - origin);
  });
  if (stamps.size() == 2) return stamps[0] + (stamps[1] - stamps[0]) / 2;
  return stamps[stamps.size() / 2];
}

// Signed 64-bit distance of two stamps
inline uint64_t distance(uint64_t a, uint64_t b) {
  const int64_t difference = static_cast<int64_t>(a - b);
  return difference < 0 ? uint64_t(0) - uint64_t(difference) : uint64_t(difference);
}

struct StampCheck {
  uint8_t apart = 0;
  bool untrusted = false;
  uint8_t fused_from = 0;  // channels whose stamps form the fused stamp
};

// Stamp comparison of the locked agreeing members, with the hold deciding between two
inline StampCheck check_stamps(const std::array<uint64_t, kChannels>& stamps, uint8_t agree, uint8_t locked,
                               uint8_t held, uint64_t tolerance) {
  StampCheck out;
  agree &= 7u;
  locked &= agree;
  held &= locked;
  std::vector<int> channels;
  for (int c = 0; c < kChannels; ++c)
    if (locked >> c & 1u) channels.push_back(c);

  // Count the agreeing pairs and how often each channel is in one
  std::array<int, kChannels> partners{};
  int pairs = 0;
  for (size_t i = 0; i < channels.size(); ++i)
    for (size_t j = i + 1; j < channels.size(); ++j)
      if (distance(stamps[channels[i]], stamps[channels[j]]) <= tolerance) {
        ++pairs;
        ++partners[channels[i]];
        ++partners[channels[j]];
      }

  if (channels.size() == 3) {
    for (int c : channels)
      if (pairs == 0 || (pairs == 1 && partners[c] == 0)) out.apart |= uint8_t(1u << c);
  } else if (channels.size() == 2 && pairs == 0) {
    const bool one_held = held && !(held & (held - 1));
    out.apart = one_held ? uint8_t(locked ^ held) : locked;
  }

  const uint8_t kept = held & ~out.apart;
  out.untrusted = !kept;
  out.fused_from = kept ? kept : agree;
  return out;
}

// Bits of a copy that differ from another, payload and CRC
inline int differing_bits(const Telegram& a, const Telegram& b) {
  int count = __builtin_popcount(a.crc ^ b.crc);
  for (int j = 0; j < kPayloadWords; ++j) count += hamming(a.payload[j], b.payload[j]);
  return count;
}

// Bitwise majority; with two copies the first (lower channel) wins
inline Telegram majority_of(const std::vector<const Telegram*>& copies) {
  if (copies.size() < 3) return *copies.front();
  Telegram out;
  const Telegram& a = *copies[0];
  const Telegram& b = *copies[1];
  const Telegram& c = *copies[2];
  for (int j = 0; j < kPayloadWords; ++j)
    out.payload[j] = (a.payload[j] & b.payload[j]) | (a.payload[j] & c.payload[j]) | (b.payload[j] & c.payload[j]);
  out.crc = (a.crc & b.crc) | (a.crc & c.crc) | (b.crc & c.crc);
  return out;
}

// Vote one group of arrivals
inline VoteResult vote_group(const std::vector<Arrival>& group, const VoteRules& rules) {
  VoteResult result;
  std::array<const FrameDone*, kChannels> by_channel{};
  for (const Arrival& arrival : group) {
    by_channel[arrival.done.channel] = &arrival.done;
    result.joined |= uint8_t(1u << arrival.done.channel);
    result.stamp[arrival.done.channel] = arrival.done.stamp;
    result.index[arrival.done.channel] = arrival.done.index;
  }

  // Record what every joined channel reported, and whether its stamp is held locked
  std::array<std::optional<bool>, kChannels> held_locked{};
  for (const Arrival& arrival : group) {
    const FrameDone& done = arrival.done;
    const int c = done.channel;
    result.sync_errors[c] = done.sync_errors;
    result.coasted[c] = done.coasted;
    result.depth[c] = done.depth;
    if (done.depth >= 2) result.combined |= uint8_t(1u << c);
    if (done.stamp_locked == false || done.stamp_held == false)
      held_locked[c] = false;
    else if (done.stamp_locked == true && done.stamp_held == true)
      held_locked[c] = true;
    if (!held_locked[c])
      result.prelock_known = false;
    else if (!*held_locked[c])
      result.joined_prelock |= uint8_t(1u << c);
  }

  // Drop members far from the group median
  std::vector<uint64_t> stamps;
  for (const Arrival& arrival : group) stamps.push_back(arrival.done.stamp);
  const uint64_t median = median_stamp(stamps);
  for (int c = 0; c < kChannels; ++c) {
    if (!by_channel[c]) continue;
    if (distance(by_channel[c]->stamp, median) > rules.join_tolerance)
      result.outlier |= uint8_t(1u << c);
    else
      result.member |= uint8_t(1u << c);
  }

  // Form masks and the majority
  std::vector<const Telegram*> copies;
  for (int c = 0; c < kChannels; ++c) {
    if (!(result.member >> c & 1u)) continue;
    const FrameDone& done = *by_channel[c];
    copies.push_back(&done.copy);
    if (done.crc_ok) result.crc_ok |= uint8_t(1u << c);
    if (done.repeat) result.repeat |= uint8_t(1u << c);
    if (held_locked[c] == false) result.prelock |= uint8_t(1u << c);
  }
  if (copies.empty()) return result;
  const Telegram majority = majority_of(copies);
  for (int c = 0; c < kChannels; ++c)
    if (result.member >> c & 1u)
      result.disagree[c] = differing_bits(by_channel[c]->copy, majority);

  // A valid single copy that differs from a valid combined one puts the group in conflict
  uint8_t single_ok = 0;
  for (int c = 0; c < kChannels; ++c)
    if ((result.crc_ok >> c & 1u) && by_channel[c]->depth < 2) single_ok |= uint8_t(1u << c);
  const uint8_t combined_ok = result.crc_ok & result.combined;
  for (int a = 0; a < kChannels; ++a)
    for (int b = 0; b < kChannels; ++b)
      if ((single_ok >> a & 1u) && (combined_ok >> b & 1u) && !(by_channel[a]->copy == by_channel[b]->copy))
        result.conflict = true;
  const uint8_t voting = result.conflict ? single_ok : result.crc_ok;

  // Accept a copy held by two valid members
  for (int a = 0; a < kChannels && !result.accepted; ++a) {
    if (!(voting >> a & 1u)) continue;
    for (int b = a + 1; b < kChannels; ++b) {
      if ((voting >> b & 1u) && by_channel[a]->copy == by_channel[b]->copy) {
        result.accepted = true;
        result.copy = by_channel[a]->copy;
        break;
      }
    }
  }
  if (!result.accepted) return result;

  // Compare the locked agreeing stamps and fuse the held ones kept. With a flag unknown the model
  // fuses every agreeing stamp, which only places the record.
  for (int c = 0; c < kChannels; ++c) {
    if (!(result.member >> c & 1u) || !(by_channel[c]->copy == result.copy)) continue;
    const FrameDone& done = *by_channel[c];
    const uint8_t bit = uint8_t(1u << c);
    result.agree |= bit;
    if (!done.stamp_locked) {
      result.stamp_known = false;
    } else if (*done.stamp_locked) {
      result.locked |= bit;
      if (!done.stamp_held)
        result.stamp_known = false;
      else if (*done.stamp_held)
        result.held |= bit;
    }
  }
  if (result.stamp_known) {
    const StampCheck check = check_stamps(result.stamp, result.agree, result.locked, result.held, rules.stamp_tolerance);
    result.stamp_apart = check.apart;
    result.stamp_untrusted = check.untrusted;
    result.fused_from = check.fused_from;
  } else {
    result.fused_from = result.agree;
  }
  std::vector<uint64_t> fused_stamps;
  for (int c = 0; c < kChannels; ++c)
    if (result.fused_from >> c & 1u) fused_stamps.push_back(result.stamp[c]);
  result.fused = median_stamp(fused_stamps);
  return result;
}

// Group arrivals in time order by the join window
inline std::vector<VoteResult> vote_all(std::vector<Arrival> arrivals, const VoteRules& rules) {
  arrivals.erase(std::remove_if(arrivals.begin(), arrivals.end(),
                                [&](const Arrival& a) { return !(rules.enabled >> a.done.channel & 1u); }),
                 arrivals.end());
  std::stable_sort(arrivals.begin(), arrivals.end(),
                   [](const Arrival& a, const Arrival& b) { return a.cycle < b.cycle; });
  std::vector<VoteResult> results;
  size_t i = 0;
  while (i < arrivals.size()) {
    const uint64_t open = arrivals[i].cycle;
    std::vector<Arrival> group{arrivals[i]};
    uint8_t joined = uint8_t(1u << arrivals[i].done.channel);
    uint64_t start = open + rules.window_cycles;
    size_t k = i + 1;
    while (k < arrivals.size() && (joined & rules.enabled) != rules.enabled &&
           arrivals[k].cycle < open + rules.window_cycles) {
      // A second completion of a joined channel is ignored
      const uint8_t bit = uint8_t(1u << arrivals[k].done.channel);
      if (!(joined & bit)) {
        joined |= bit;
        group.push_back(arrivals[k]);
      }
      ++k;
    }
    if ((joined & rules.enabled) == rules.enabled) start = group.back().cycle + 1;
    VoteResult result = vote_group(group, rules);
    result.start_cycle = start;
    results.push_back(result);

    // Skip completions that arrive while the group is closed and voting
    while (k < arrivals.size() && arrivals[k].cycle < start + rules.vote_cycles) ++k;
    i = k;
  }
  return results;
}

}  // namespace qf::tlm
