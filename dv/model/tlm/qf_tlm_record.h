// Record layout, buffer and stream checks

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "tlm/qf_tlm_voter.h"

namespace qf::tlm {

enum RecordType : uint8_t {
  kRecTelegram = 1,
  kRecSelfTest = 2,
  kRecPassEntry = 3,
  kRecPassExit = 4,
  kRecPassStopped = 5,
};

constexpr int kTelegramRecordWords = 10 + kPayloadWords;
constexpr int kPassageRecordWords = 8;
constexpr int kRecordSlots = 8;

// Telegram record flags
constexpr int kFlagSelfTestOutside = 0;
constexpr int kFlagStampUntrusted = 1;

struct Header {
  uint8_t type = 0;
  uint8_t length = 0;
  uint16_t sequence = 0;
  uint8_t flags = 0;
  uint8_t member = 0;
  uint8_t crc_ok = 0;
  uint8_t agree = 0;
  uint8_t repeat = 0;
  uint8_t outlier = 0;
  uint8_t prelock = 0;
  uint8_t stamp_apart = 0;
  uint8_t combined = 0;
  uint32_t reserved = 0;

  uint64_t pack() const {
    return uint64_t(type & 0xF) << 60 | uint64_t(length & 0x3F) << 54 | uint64_t(sequence) << 38 |
           uint64_t(flags & 0x3F) << 32 | uint64_t(member & 7) << 29 | uint64_t(crc_ok & 7) << 26 |
           uint64_t(agree & 7) << 23 | uint64_t(repeat & 7) << 20 | uint64_t(outlier & 7) << 17 |
           uint64_t(prelock & 7) << 14 | uint64_t(stamp_apart & 7) << 11 | uint64_t(combined & 7) << 8 |
           (reserved & 0xFF);
  }

  static Header unpack(uint64_t word) {
    Header h;
    h.type = word >> 60 & 0xF;
    h.length = word >> 54 & 0x3F;
    h.sequence = word >> 38 & 0xFFFF;
    h.flags = word >> 32 & 0x3F;
    h.member = word >> 29 & 7;
    h.crc_ok = word >> 26 & 7;
    h.agree = word >> 23 & 7;
    h.repeat = word >> 20 & 7;
    h.outlier = word >> 17 & 7;
    h.prelock = word >> 14 & 7;
    h.stamp_apart = word >> 11 & 7;
    h.combined = word >> 8 & 7;
    h.reserved = word & 0xFF;
    return h;
  }
};

struct Odometer {
  uint32_t count = 0;
  uint64_t stamp = 0;
};

// W1 bits 27:16, four bits of depth per joined channel
inline uint64_t depth_field(const VoteResult& vote) {
  uint64_t field = 0;
  for (int c = 0; c < kChannels; ++c)
    if (vote.joined >> c & 1u) field |= uint64_t(vote.depth[c] & 0xF) << (16 + 4 * c);
  return field;
}

inline int record_depth(uint64_t word1, int channel) { return int(word1 >> (16 + 4 * channel) & 0xF); }

// Words of a telegram record that the model fixes; W6 (quality) is left to the caller
inline std::vector<uint64_t> telegram_record(const VoteResult& vote, uint16_t sequence, const Odometer& odo) {
  Header h;
  h.type = vote.copy.self_test() ? kRecSelfTest : kRecTelegram;
  h.length = kTelegramRecordWords;
  h.sequence = sequence;
  h.flags = uint8_t((vote.copy.self_test() ? 1u : 0u) << kFlagSelfTestOutside |
                    (vote.stamp_untrusted ? 1u : 0u) << kFlagStampUntrusted);
  h.member = vote.member;
  h.crc_ok = vote.crc_ok;
  h.agree = vote.agree;
  h.repeat = vote.repeat;
  h.outlier = vote.outlier;
  h.prelock = vote.prelock;
  h.stamp_apart = vote.stamp_apart;
  h.combined = vote.combined & vote.member;

  std::vector<uint64_t> words(kTelegramRecordWords, 0);
  words[0] = h.pack();
  uint64_t sync_field = 0;
  for (int c = 0; c < kChannels; ++c)
    if (vote.joined >> c & 1u) sync_field |= uint64_t(vote.sync_errors[c] & 3) << (2 * c);
  const uint64_t prelock_field = uint64_t(vote.joined_prelock & vote.joined & 7) << 8;
  words[1] = uint64_t(vote.copy.crc) << 32 | depth_field(vote) | prelock_field | sync_field;
  words[2] = vote.fused;
  for (int c = 0; c < kChannels; ++c) words[3 + c] = vote.stamp[c];
  for (int c = 0; c < kChannels; ++c)
    if (vote.member >> c & 1u) words[7] |= uint64_t(vote.disagree[c] & 0xFFFF) << (16 * c);
  words[8] = odo.count;
  words[9] = odo.stamp;
  for (int j = 0; j < kPayloadWords; ++j) words[10 + j] = vote.copy.payload[j];
  return words;
}

struct PassageEvent {
  uint8_t type = kRecPassEntry;
  uint8_t member = 0;
  uint8_t complete = 0;
  bool centre_valid = false;
  uint64_t time = 0;
  uint64_t centre = 0;
  std::array<uint64_t, kChannels> channel{};
};

inline std::vector<uint64_t> passage_record(const PassageEvent& event, uint16_t sequence, const Odometer& odo) {
  Header h;
  h.type = event.type;
  h.length = kPassageRecordWords;
  h.sequence = sequence;
  h.flags = event.centre_valid ? 1 : 0;
  h.member = event.member;
  h.agree = event.complete;
  std::vector<uint64_t> words(kPassageRecordWords, 0);
  words[0] = h.pack();
  words[1] = event.time;
  words[2] = event.centre_valid ? event.centre : 0;
  for (int c = 0; c < kChannels; ++c) words[3 + c] = event.channel[c];
  words[6] = odo.count;
  words[7] = odo.stamp;
  return words;
}

// Fused value of the channels in a mask: median of three, mean of two
inline uint64_t fuse(const std::array<uint64_t, kChannels>& values, uint8_t mask) {
  std::vector<uint64_t> chosen;
  for (int c = 0; c < kChannels; ++c)
    if (mask >> c & 1u) chosen.push_back(values[c]);
  if (chosen.empty()) return 0;
  return median_stamp(chosen);
}

// Stamps of the fused stamp by a telegram record's own masks: the held locked agreeing members
// that are not apart, or every agreeing one when there is none
inline uint8_t record_fused_from(uint8_t agree, uint8_t prelock, uint8_t apart) {
  const uint8_t kept = agree & ~prelock & ~apart & 7u;
  return kept ? kept : uint8_t(agree & 7u);
}

inline uint64_t fuse_telegram(const std::array<uint64_t, kChannels>& stamps, uint8_t agree, uint8_t prelock,
                              uint8_t apart) {
  return fuse(stamps, record_fused_from(agree, prelock, apart));
}

// Outcomes of the stamp comparison that a record's masks allow. A member outside the prelock mask is
// held locked, and one inside it is either not locked or locked and not held, which the record
// does not tell apart.
struct StampOutcomes {
  std::vector<StampCheck> outcomes;

  bool contains(uint8_t apart, bool untrusted) const {
    for (const StampCheck& check : outcomes)
      if (check.apart == apart && check.untrusted == untrusted) return true;
    return false;
  }
  bool unique() const { return outcomes.size() == 1; }
};

inline StampOutcomes stamp_outcomes(const std::array<uint64_t, kChannels>& stamps, uint8_t agree, uint8_t prelock,
                                    uint64_t tolerance) {
  StampOutcomes out;
  agree &= 7u;
  const uint8_t held = agree & ~prelock;
  const uint8_t open = agree & prelock;
  for (uint8_t extra = 0; extra < 8; ++extra) {
    if (extra & ~open) continue;
    const StampCheck check = check_stamps(stamps, agree, uint8_t(held | extra), held, tolerance);
    if (!out.contains(check.apart, check.untrusted)) out.outcomes.push_back(check);
  }
  return out;
}

// Eight-slot buffer: a record that finds every slot full is dropped but keeps its number
class RecordBuffer {
 public:
  // Returns true when the record was stored
  bool build(std::vector<uint64_t> words) {
    const uint16_t sequence = next_sequence_++;
    words[0] = (words[0] & ~(0xFFFFull << 38)) | uint64_t(sequence) << 38;
    if (slots_.size() >= kRecordSlots) {
      ++lost_;
      overflow_ = true;
      return false;
    }
    slots_.push_back(std::move(words));
    return true;
  }

  bool empty() const { return slots_.empty(); }
  size_t size() const { return slots_.size(); }
  std::vector<uint64_t> pop() {
    std::vector<uint64_t> words = std::move(slots_.front());
    slots_.pop_front();
    return words;
  }
  uint16_t next_sequence() const { return next_sequence_; }
  uint32_t lost() const { return lost_; }
  bool overflow() const { return overflow_; }

 private:
  std::deque<std::vector<uint64_t>> slots_;
  uint16_t next_sequence_ = 0;
  uint32_t lost_ = 0;
  bool overflow_ = false;
};

// Stream monitor: assembles records and checks the handshake rules each cycle
class StreamMonitor {
 public:
  struct Record {
    std::vector<uint64_t> words;
    uint64_t end_cycle = 0;
  };

  // Call once per cycle with the values sampled at the clock edge; returns an error text or empty
  std::string sample(uint64_t cycle, bool tvalid, bool tready, uint64_t tdata, bool tlast) {
    std::string error;
    if (held_ && (!tvalid || tdata != held_data_ || tlast != held_last_))
      error = "stream changed while TVALID and not TREADY";
    held_ = tvalid && !tready;
    held_data_ = tdata;
    held_last_ = tlast;
    if (tvalid && tready) {
      current_.push_back(tdata);
      if (tlast) {
        records_.push_back({current_, cycle});
        current_.clear();
      }
    }
    return error;
  }

  // Drop a half-received record, as after a reset
  void reset() {
    current_.clear();
    held_ = false;
  }

  bool partial() const { return !current_.empty(); }
  std::deque<Record>& records() { return records_; }

 private:
  std::vector<uint64_t> current_;
  std::deque<Record> records_;
  bool held_ = false;
  uint64_t held_data_ = 0;
  bool held_last_ = false;
};

}  // namespace qf::tlm
