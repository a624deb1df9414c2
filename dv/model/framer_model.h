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
constexpr int kWatchLog2Reset = 4;
constexpr int kHoldReversalLimit = 1023;

// Hard 1s, counted from the sync word's first bit, over which the locked mark must hold
inline int hold_reversals(int watch_log2) { return std::min(3 << (watch_log2 & 0xF), kHoldReversalLimit); }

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
    ref_bank_ = 1;
    ref_valid_ = false;
    fade_floor_ = 0;
    hold_open_ = false;
  }

  // Set the level of watch_log2_i, taken at each sync position and kept through a reset
  void set_watch_log2(int value) { watch_log2_ = value & 0xF; }
  int watch_log2() const { return watch_log2_; }

  // Take one soft bit and its timing-lock flag with the hold mask seen at it; true when a telegram
  // closes at this bit
  bool step(int16_t level, uint64_t stamp, bool locked, unsigned hold, FrameDone* done) {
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
      return false;
    }

    position_ = (position_ + 1) % kTelegramBits;
    bool full = k >= kSyncBits;
    int errors = window_errors();
    bool found = full && errors <= kSyncMaxErrors;
    bool closed = false;
    if (capturing_) {
      if (found) rival_ = true;
      capture_bit(entry, hold);
      if (position_ == kPayloadBits + kCrcBits) {
        capturing_ = false;
        closed = close(done);
      }
      return closed;
    }

    bool expected = position_ == 0;
    bool start = false;
    bool coast = false;
    if (status_.state == kFrameHunt) {
      start = found && !(ignore_ && expected);
      if (expected) ignore_ = false;
    } else if (status_.state == kFrameConfirmed && expected) {
      if (found) {
        start = true;
      } else if (misses_ < 2) {
        start = true;
        coast = true;
      } else {
        status_.state = kFrameHunt;
        misses_ = 0;
        failed_once_ = false;
      }
    }
    if (start) begin_capture(errors, coast, hold);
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
    previous_level_ = 0;
    history_.clear();
    filled_ = 0;
    return dropped;
  }

  const FramerStatus& status() const { return status_; }
  uint64_t bank_word(int bank, int word) const { return banks_[bank][word]; }
  uint64_t bits_seen() const { return index_; }
  uint64_t forced_count() const { return forced_count_; }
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
    if (status_.state == kFrameHunt) status_.state = kFrameUnconfirmed;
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

    int preferred = ref_bank_ ^ 1;
    bool forced = ((hold >> preferred) & 1u) && !((hold >> ref_bank_) & 1u);
    bank_ = forced ? ref_bank_ : preferred;
    if (forced) {
      ref_valid_ = false;
      ++forced_count_;
    }
    if (coast) ++coast_count_;
    compare_ = ref_valid_;
    compare_bank_ = ref_bank_;
    stored_ = true;
    bits_.clear();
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

  void capture_bit(const Entry& entry, unsigned hold) {
    hold_bit(entry);
    bits_.push_back(entry.hard ? 1 : 0);
    quality_sum_ += entry.magnitude;
    int count = static_cast<int>(bits_.size());
    bool word_done = (count % 64 == 0 && count <= kPayloadBits) || count == kPayloadBits + kCrcBits;
    if (word_done && ((hold >> bank_) & 1u)) stored_ = false;
  }

  bool close(FrameDone* done) {
    std::array<uint64_t, kBankWords> words{};
    for (int w = 0; w < kBankWords - 1; ++w) {
      uint64_t value = 0;
      for (int b = 0; b < 64; ++b) value = (value << 1) | bits_[w * 64 + b];
      words[w] = value;
    }
    uint32_t received = 0;
    for (int b = 0; b < kCrcBits; ++b) received = (received << 1) | bits_[kPayloadBits + b];
    words[kBankWords - 1] = static_cast<uint64_t>(received) << 32;

    bool crc_ok = crc32_bits(bits_.data(), kPayloadBits) == received;
    bool equal = compare_;
    for (int w = 0; w < kBankWords && equal; ++w) equal = words[w] == banks_[compare_bank_][w];

    if (stored_) banks_[bank_] = words;
    if (crc_ok) {
      status_.state = kFrameConfirmed;
      failed_once_ = false;
      saturate_increment(status_.crc_ok_count);
      if (stored_) {
        ref_bank_ = bank_;
        ref_valid_ = true;
      }
    } else {
      saturate_increment(status_.crc_fail_count);
      if (status_.state == kFrameUnconfirmed) {
        status_.state = kFrameHunt;
        ignore_ = rival_;
        misses_ = 0;
      } else if (failed_once_) {
        status_.state = kFrameHunt;
        failed_once_ = false;
        misses_ = 0;
      } else {
        failed_once_ = true;
      }
    }
    bool repeat = crc_ok && equal;
    if (repeat) saturate_increment(status_.repeat_count);

    done->bank = bank_;
    done->crc_ok = crc_ok;
    done->repeat_match = repeat;
    done->sync_errors = sync_errors_;
    done->quality = static_cast<uint16_t>(quality_sum_ >> 10);
    done->stamp = sync_stamp_;
    done->stamp_locked = sync_locked_;
    done->stamp_held = sync_held_;
    done->stored = stored_;
    done->words = words;
    return true;
  }

  uint64_t index_ = 0;
  uint64_t filled_ = 0;
  uint64_t forced_count_ = 0;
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
  int ref_bank_ = 1;
  bool ref_valid_ = false;
  int bank_ = 0;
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
  std::array<std::array<uint64_t, kBankWords>, 2> banks_{};
};

}  // namespace qf
