// Receiver transaction-level model

#pragma once

#include <array>
#include <cstdint>
#include <optional>
#include <vector>

#include "tlm/qf_tlm_framer.h"
#include "tlm/qf_tlm_record.h"
#include "tlm/qf_tlm_telegram.h"
#include "tlm/qf_tlm_timebase.h"
#include "tlm/qf_tlm_voter.h"

namespace qf::tlm {

// Bit decisions of one channel with the antenna-plane time of each bit's start boundary
struct ChannelBits {
  Bits bits;
  std::vector<uint64_t> boundary;
  uint64_t arrival_delay = 0;  // cycles from the boundary after the CRC to the voter
  bool stopped = false;        // no bit follows the last one, so an open capture times out
  std::vector<int> magnitude;  // m(k) of each bit where known, for the fade rule
  std::vector<uint8_t> locked;  // timing-lock flag of each bit where known, for the sync stamp

  // Soft levels select the framer's soft-bit mode with the channel's combiner (cfg.comb in the
  // framer rules). Missing flags read as set. The time-out rules then use the cycles, or the
  // boundaries when none are given.
  std::vector<int16_t> levels;
  std::vector<uint64_t> cycles;
  std::vector<uint8_t> carrier_lock;
  std::vector<uint8_t> timing_lock;
  std::vector<uint8_t> open;
};

// Flag k of a per-bit list, or the fallback when the list is shorter
inline bool flag_at(const std::vector<uint8_t>& flags, size_t k, bool fallback) {
  return k < flags.size() ? flags[k] != 0 : fallback;
}

// Feed one channel's soft bits to a framer in its soft-bit mode
inline void push_channel_soft(Framer& framer, const ChannelBits& channel) {
  for (size_t k = 0; k < channel.levels.size(); ++k) {
    SoftBit bit;
    bit.level = channel.levels[k];
    bit.stamp = channel.boundary[k];
    bit.cycle = k < channel.cycles.size() ? channel.cycles[k] : channel.boundary[k];
    bit.locked = flag_at(channel.locked, k, true);
    bit.carrier_lock = flag_at(channel.carrier_lock, k, true);
    bit.timing_lock = flag_at(channel.timing_lock, k, bit.locked);
    bit.open = flag_at(channel.open, k, true);
    framer.push_soft(bit);
  }
}

struct Prediction {
  std::array<std::vector<FrameDone>, kChannels> frames;
  std::array<FramerCounters, kChannels> counters;
  std::array<CombStatus, kChannels> combiner{};
  std::vector<VoteResult> votes;

  std::vector<const VoteResult*> accepted() const {
    std::vector<const VoteResult*> out;
    for (const VoteResult& vote : votes)
      if (vote.accepted) out.push_back(&vote);
    return out;
  }
};

// Run the framers and the voter over the channels' bit decisions
inline Prediction predict(const std::array<ChannelBits, kChannels>& channels, const VoteRules& vote_rules = {},
                          const FramerRules& framer_rules = {}) {
  Prediction prediction;
  std::vector<Arrival> arrivals;
  for (int c = 0; c < kChannels; ++c) {
    Framer framer(c, framer_rules);
    const ChannelBits& channel = channels[c];
    if (!channel.levels.empty()) push_channel_soft(framer, channel);
    for (size_t k = 0; channel.levels.empty() && k < channel.bits.size(); ++k)
      framer.push(channel.bits[k], channel.boundary[k],
                  k < channel.magnitude.size() ? channel.magnitude[k] : kMagnitudeUnknown,
                  k < channel.locked.size() ? std::optional<bool>(channel.locked[k] != 0) : std::nullopt);
    if (channel.stopped) framer.stop();
    prediction.frames[c] = framer.done();
    prediction.counters[c] = framer.counters();
    prediction.combiner[c] = framer.combiner().status();
    for (const FrameDone& done : framer.done()) {
      const size_t after = done.index + kTelegramBits;
      const uint64_t end = after < channel.boundary.size()
                               ? channel.boundary[after]
                               : channel.boundary.back() + (after + 1 - channel.boundary.size()) * 640;
      arrivals.push_back({done, end + channel.arrival_delay});
    }
  }
  prediction.votes = vote_all(arrivals, vote_rules);
  return prediction;
}

}  // namespace qf::tlm
