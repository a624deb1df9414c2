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
};

struct Prediction {
  std::array<std::vector<FrameDone>, kChannels> frames;
  std::array<FramerCounters, kChannels> counters;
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
    for (size_t k = 0; k < channel.bits.size(); ++k)
      framer.push(channel.bits[k], channel.boundary[k],
                  k < channel.magnitude.size() ? channel.magnitude[k] : kMagnitudeUnknown,
                  k < channel.locked.size() ? std::optional<bool>(channel.locked[k] != 0) : std::nullopt);
    if (channel.stopped) framer.stop();
    prediction.frames[c] = framer.done();
    prediction.counters[c] = framer.counters();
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
