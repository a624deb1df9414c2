// Framer reference model, one channel, bit by bit

#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdlib>
#include <deque>
#include <vector>

namespace qf {

constexpr int kSyncBits = 32;
constexpr int kPayloadBits = 960;
constexpr int kCrcBits = 32;
constexpr int kTelegramBits = 1024;
constexpr int kBankWords = 16;
constexpr uint32_t kSyncWord = 0xCF74284Fu;
constexpr int kSyncMaxErrors = 2;
constexpr uint32_t kCrcPolynomial = 0x04C11DB7u;
constexpr int kFramerIdleCycles = 4 * 640;
constexpr int kFramerFadeShift = 4;
constexpr int kWatchLog2Reset = 5;
constexpr int kHoldReversalLimit = 1023;
constexpr int kNumBanks = 4;
constexpr int kCombPositions = kPayloadBits + kCrcBits;
constexpr int kCombMaxDepth = 8;
constexpr int kDistanceLimit = 1023;
constexpr int kCombDepthReset = 1;
constexpr int kCombDistanceReset = 32;

// Depth in force for a configured value: 0 acts as 1 and values above 8 as 8
inline int effective_depth(int depth) { return std::clamp(depth, 1, kCombMaxDepth); }

// Hard 1s, counted from the sync word's first bit, over which the locked mark must hold
inline int hold_reversals(int watch_log2) { return std::min(4 << (watch_log2 & 0xF), kHoldReversalLimit); }

// CRC-32 over bits given first on air, MSB-first, init all ones, final inversion
inline uint32_t crc32_bits(const uint8_t* bits, int count) {
  uint32_t crc = 0xFFFFFFFFu;
  for (int i = 0; i < count; ++i) {
    bool feedback = ((crc >> 31) & 1u) ^ (bits[i] & 1u);
    crc = (crc << 1) ^ (feedback ? kCrcPolynomial : 0u);
  }
  return ~crc;
}

enum FrameState { kFrameHunt = 0, kFrameUnconfirmed = 1, kFrameConfirmed = 2 };

struct FrameDone {
  int depth = 1;
  int bank = 0;
  bool crc_ok = false;
  bool repeat_match = false;
  int sync_errors = 0;
  uint16_t quality = 0;
  uint64_t stamp = 0;
  bool stamp_locked = false;
  bool stamp_held = false;
  bool stored = false;
  std::array<uint64_t, kBankWords> words{};
  bool single_crc_ok = false;
  bool combined_crc_ok = false;
  bool combined = false;
  bool content = false;
  int distance = 0;
  int single_bank = 0;
  int combined_bank = 0;
  std::array<uint64_t, kBankWords> combined_words{};
};

// Combiner output as the framer sees it with one bit: the combined decoded bit, and the depth
// and void state of the accumulation
struct CombInput {
  bool bit = false;
  int depth = 1;
  bool voided = false;
};

// Pulses to the combiner caused by one bit
struct CombEvents {
  bool start = false;
  bool coasted = false;
  bool same_phase = false;
  bool drop = false;
};

struct FramerStatus {
  int state = kFrameHunt;
  uint16_t sync_count = 0;
  uint16_t crc_ok_count = 0;
  uint16_t crc_fail_count = 0;
  uint16_t repeat_count = 0;
  uint16_t timeout_count = 0;
};

class FramerModel {
 public:
  FramerModel() { reset(); }

  // Control state returns to hunt; the banks keep their contents
  void reset() {
    index_ = 0;
    filled_ = 0;
    previous_level_ = 0;
    history_.clear();
    status_ = FramerStatus{};
    capturing_ = false;
    position_ = 0;
    ignore_ = false;
    rival_ = false;
    misses_ = 0;
    failed_once_ = false;
    held_fails_ = 0;
    ref_bank_ = 0;
    ref_valid_ = false;
    fade_floor_ = 0;
    hold_open_ = false;
    phase_known_ = false;
    bits_since_start_ = 0;
  }

  // Combining configuration (cfg.comb), kept through a reset like the configuration itself
  void set_comb_config(int depth, int distance) {
    comb_depth_ = depth & 0xF;
    comb_distance_ = distance & 0xFF;
  }

  // Set the level of watch_log2_i, taken at each sync position and kept through a reset
  void set_watch_log2(int value) { watch_log2_ = value & 0xF; }
  int watch_log2() const { return watch_log2_; }

  // Take one soft bit and its timing-lock flag with the hold mask seen at it; true when a telegram
  // closes at this bit. The combiner is taken to agree with every decoded bit at depth 1.
  bool step(int16_t level, uint64_t stamp, bool locked, unsigned hold, FrameDone* done) {
    CombInput comb;
    comb.bit = static_cast<int64_t>(level) * previous_level_ < 0;
    CombEvents events;
    return step(level, stamp, locked, hold, comb, done, &events);
  }

  // The same with the combined bit of this bit and the accumulation state seen with it
  bool step(int16_t level, uint64_t stamp, bool locked, unsigned hold, const CombInput& comb, FrameDone* done,
            CombEvents* events) {
    *events = CombEvents{};
    uint32_t mag_now = static_cast<uint32_t>(std::abs(static_cast<int32_t>(level)));
    uint32_t mag_before = static_cast<uint32_t>(std::abs(static_cast<int32_t>(previous_level_)));
    int64_t product = static_cast<int64_t>(level) * previous_level_;
    Entry entry;
    entry.hard = product < 0;
    entry.magnitude = static_cast<uint16_t>((mag_now * mag_before) >> 15);
    entry.stamp = stamp;
    entry.locked = locked;
    previous_level_ = level;
    history_.push_back(entry);
    if (history_.size() > kSyncBits) history_.pop_front();
    ++index_;
    uint64_t k = filled_++;

    // A faded signal drops the capture and the phase before this bit is used
    uint64_t window_sum = 0;
    for (const Entry& e : history_) window_sum += e.magnitude;
    if ((capturing_ || status_.state == kFrameConfirmed) && window_sum < fade_floor_) {
      timeout();
      ++fade_count_;
      events->drop = true;
      return false;
    }

    position_ = (position_ + 1) % kTelegramBits;
    ++bits_since_start_;
    bool full = k >= kSyncBits;
    int errors = window_errors();
    bool found = full && errors <= kSyncMaxErrors;
    bool closed = false;
    if (capturing_) {
      if (found) rival_ = true;
      capture_bit(entry, comb.bit, hold);
      if (position_ == kPayloadBits + kCrcBits) {
        capturing_ = false;
        closed = close(comb, done);
      }
      return closed;
    }

    // A confirmed phase, or an unconfirmed one held after a failed repeat, examines only the
    // expected position
    bool expected = position_ == 0;
    bool start = false;
    bool coast = false;
    if (status_.state == kFrameHunt) {
      start = found && !(ignore_ && expected);
      if (expected) ignore_ = false;
    } else if (expected) {
      if (found) {
        start = true;
      } else if (status_.state == kFrameConfirmed && misses_ < 2) {
        start = true;
        coast = true;
      } else {
        status_.state = kFrameHunt;
        misses_ = 0;
        failed_once_ = false;
      }
    }
    if (start) {
      events->start = true;
      events->coasted = coast;
      events->same_phase = phase_known_ && bits_since_start_ % kTelegramBits == 0;
      begin_capture(errors, coast, hold);
    }
    return false;
  }

  // No bit for more than kFramerIdleCycles, or a faded signal: drop the capture and the phase,
  // restart the detector
  bool timeout() {
    bool dropped = capturing_;
    if (dropped) saturate_increment(status_.timeout_count);
    capturing_ = false;
    hold_open_ = false;
    status_.state = kFrameHunt;
    position_ = 0;
    ignore_ = false;
    misses_ = 0;
    failed_once_ = false;
    phase_known_ = false;
    previous_level_ = 0;
    history_.clear();
    filled_ = 0;
    return dropped;
  }

  const FramerStatus& status() const { return status_; }
  uint64_t bank_word(int bank, int word) const { return banks_[bank][word]; }
  uint64_t bits_seen() const { return index_; }
  uint64_t skipped_count() const { return skipped_count_; }
  uint64_t held_phase_count() const { return held_phase_count_; }
  int held_fails() const { return held_fails_; }
  uint64_t coast_count() const { return coast_count_; }
  uint64_t fade_count() const { return fade_count_; }

 private:
  struct Entry {
    bool hard = false;
    uint16_t magnitude = 0;
    uint64_t stamp = 0;
    bool locked = false;
  };

  static void saturate_increment(uint16_t& count) {
    if (count != 0xFFFF) ++count;
  }

  int window_errors() const {
    uint32_t window = 0;
    for (const Entry& e : history_) window = (window << 1) | (e.hard ? 1u : 0u);
    return __builtin_popcount(window ^ kSyncWord);
  }

  void begin_capture(int errors, bool coast, unsigned hold) {
    capturing_ = true;
    position_ = 0;
    ignore_ = false;
    rival_ = false;
    phase_known_ = true;
    bits_since_start_ = 0;
    coasted_ = coast;
    if (status_.state == kFrameHunt) {
      status_.state = kFrameUnconfirmed;
      held_fails_ = 0;
    }
    if (coast) {
      ++misses_;
    } else {
      misses_ = 0;
      saturate_increment(status_.sync_count);
    }
    sync_errors_ = coast ? 3 : errors;
    sync_stamp_ = history_.front().stamp;
    sync_locked_ = history_.front().locked;
    quality_sum_ = 0;
    for (const Entry& e : history_) quality_sum_ += e.magnitude;
    if (!coast) fade_floor_ = quality_sum_ >> kFramerFadeShift;

    // Count the sync word's own reversals towards the hold
    hold_open_ = true;
    hold_locked_ = true;
    hold_count_ = 0;
    hold_target_ = hold_reversals(watch_log2_);
    sync_held_ = false;
    for (const Entry& e : history_) hold_bit(e);

    // The single copy takes the lowest bank that is neither the reference nor held, the combined
    // copy the next one
    std::vector<int> free_banks;
    std::vector<int> unheld_banks;
    for (int b = 0; b < kNumBanks; ++b) {
      bool reference = ref_valid_ && b == ref_bank_;
      if (!reference) unheld_banks.push_back(b);
      if (!reference && !((hold >> b) & 1u)) free_banks.push_back(b);
    }
    single_bank_ = free_banks.size() > 0 ? free_banks[0] : 0;
    combined_bank_ = free_banks.size() > 1 ? free_banks[1] : 0;
    if (free_banks.size() > 1 && (free_banks[0] != unheld_banks[0] || free_banks[1] != unheld_banks[1])) {
      ++skipped_count_;
    }
    if (coast) ++coast_count_;
    compare_ = ref_valid_;
    compare_bank_ = ref_bank_;
    stored_ = true;
    bits_.clear();
    comb_bits_.clear();
  }

  // Decide the hold at the bit that carries the H-th hard 1
  void hold_bit(const Entry& entry) {
    if (!hold_open_) return;
    hold_locked_ = hold_locked_ && entry.locked;
    if (entry.hard) ++hold_count_;
    if (hold_count_ >= hold_target_) {
      sync_held_ = hold_locked_;
      hold_open_ = false;
    }
  }

  // Write the single word, then the combined word; a write into a held bank is suppressed and
  // ends the writes of the capture
  void capture_bit(const Entry& entry, bool combined_bit, unsigned hold) {
    hold_bit(entry);
    bits_.push_back(entry.hard ? 1 : 0);
    comb_bits_.push_back(combined_bit ? 1 : 0);
    quality_sum_ += entry.magnitude;
    int count = static_cast<int>(bits_.size());
    bool last = count == kPayloadBits + kCrcBits;
    if (!(count % 64 == 0 && count <= kPayloadBits) && !last) return;
    int word = last ? kBankWords - 1 : count / 64 - 1;
    write_word(single_bank_, word, word_of(bits_, word), hold);
    write_word(combined_bank_, word, word_of(comb_bits_, word), hold);
  }

  void write_word(int bank, int word, uint64_t value, unsigned hold) {
    if ((hold >> bank) & 1u) stored_ = false;
    if (stored_) banks_[bank][word] = value;
  }

  // Word w of a copy in bank layout: payload words MSB first, the CRC word with the CRC on top
  static uint64_t word_of(const std::vector<uint8_t>& bits, int w) {
    uint64_t value = 0;
    if (w == kBankWords - 1) {
      for (int b = 0; b < kCrcBits; ++b) value = (value << 1) | bits[kPayloadBits + b];
      return value << 32;
    }
    for (int b = 0; b < 64; ++b) value = (value << 1) | bits[w * 64 + b];
    return value;
  }

  static std::array<uint64_t, kBankWords> words_of(const std::vector<uint8_t>& bits) {
    std::array<uint64_t, kBankWords> words{};
    for (int w = 0; w < kBankWords; ++w) words[w] = word_of(bits, w);
    return words;
  }

  static bool crc_valid(const std::vector<uint8_t>& bits) {
    uint32_t received = static_cast<uint32_t>(word_of(bits, kBankWords - 1) >> 32);
    return crc32_bits(bits.data(), kPayloadBits) == received;
  }

  bool close(const CombInput& comb, FrameDone* done) {
    std::array<uint64_t, kBankWords> single_words = words_of(bits_);
    std::array<uint64_t, kBankWords> combined_words = words_of(comb_bits_);
    bool single_ok = crc_valid(bits_);
    bool combined_ok = crc_valid(comb_bits_);
    int distance = 0;
    for (int p = 0; p < kCombPositions; ++p) distance += bits_[p] != comb_bits_[p];
    distance = std::min(distance, kDistanceLimit);

    // Deliver the single copy first, the combined copy only under every condition of its own
    int depth_limit = effective_depth(comb_depth_);
    bool accumulated = comb.depth >= 2;
    bool combined_eligible = depth_limit >= 2 && combined_ok && accumulated && !comb.voided && !coasted_ &&
                             distance <= comb_distance_;
    bool combined = !single_ok && combined_eligible;
    bool valid = single_ok || combined;
    bool content = accumulated && (distance > comb_distance_ || (single_ok && distance != 0));
    int bank = combined ? combined_bank_ : single_bank_;
    const std::array<uint64_t, kBankWords>& words = combined ? combined_words : single_words;

    bool equal = compare_;
    for (int w = 0; w < kBankWords && equal; ++w) equal = words[w] == banks_[compare_bank_][w];

    if (valid) {
      status_.state = kFrameConfirmed;
      failed_once_ = false;
      saturate_increment(status_.crc_ok_count);
      if (stored_) {
        ref_bank_ = bank;
        ref_valid_ = true;
      }
    } else {
      saturate_increment(status_.crc_fail_count);
      if (status_.state == kFrameUnconfirmed) {
        if (held_fails_ + 1 >= depth_limit) {
          status_.state = kFrameHunt;
          ignore_ = rival_;
          misses_ = 0;
        } else {
          ++held_fails_;
          ++held_phase_count_;
        }
      } else if (failed_once_) {
        status_.state = kFrameHunt;
        failed_once_ = false;
        misses_ = 0;
      } else {
        failed_once_ = true;
      }
    }
    bool repeat = valid && equal;
    if (repeat) saturate_increment(status_.repeat_count);

    done->depth = combined ? comb.depth : 1;
    done->bank = bank;
    done->crc_ok = valid;
    done->repeat_match = repeat;
    done->sync_errors = sync_errors_;
    done->quality = static_cast<uint16_t>(quality_sum_ >> 10);
    done->stamp = sync_stamp_;
    done->stamp_locked = sync_locked_;
    done->stamp_held = sync_held_;
    done->stored = stored_;
    done->words = words;
    done->single_crc_ok = single_ok;
    done->combined_crc_ok = combined_ok;
    done->combined = combined && stored_;
    done->content = content;
    done->distance = distance;
    done->single_bank = single_bank_;
    done->combined_bank = combined_bank_;
    done->combined_words = combined_words;
    return true;
  }

  uint64_t index_ = 0;
  uint64_t filled_ = 0;
  uint64_t skipped_count_ = 0;
  uint64_t held_phase_count_ = 0;
  uint64_t coast_count_ = 0;
  uint64_t fade_count_ = 0;
  uint64_t fade_floor_ = 0;
  int16_t previous_level_ = 0;
  std::deque<Entry> history_;
  FramerStatus status_;
  bool capturing_ = false;
  int position_ = 0;
  bool ignore_ = false;
  bool rival_ = false;
  int misses_ = 0;
  bool failed_once_ = false;
  int held_fails_ = 0;
  bool phase_known_ = false;
  uint64_t bits_since_start_ = 0;
  bool coasted_ = false;
  int comb_depth_ = kCombDepthReset;
  int comb_distance_ = kCombDistanceReset;
  int ref_bank_ = 0;
  bool ref_valid_ = false;
  int single_bank_ = 0;
  int combined_bank_ = 1;
  bool stored_ = true;
  bool compare_ = false;
  int compare_bank_ = 0;
  int sync_errors_ = 0;
  uint64_t sync_stamp_ = 0;
  bool sync_locked_ = false;
  int watch_log2_ = kWatchLog2Reset;
  bool hold_open_ = false;
  bool hold_locked_ = false;
  int hold_count_ = 0;
  int hold_target_ = 0;
  bool sync_held_ = false;
  uint64_t quality_sum_ = 0;
  std::vector<uint8_t> bits_;
  std::vector<uint8_t> comb_bits_;
  std::array<std::array<uint64_t, kBankWords>, kNumBanks> banks_{};
};

}  // namespace qf
