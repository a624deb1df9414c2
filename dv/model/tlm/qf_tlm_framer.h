// Framer model

#pragma once

#include <cstdint>
#include <optional>
#include <vector>

#include "tlm/qf_tlm_telegram.h"

namespace qf::tlm {

constexpr int kCoastedSyncErrors = 3;

enum class FrameState { Hunt = 0, Unconfirmed = 1, Confirmed = 2 };

struct FramerRules {
  int sync_max_errors = kSyncMaxErrors;
  int coast_limit = 2;
  int fail_limit = 2;
  bool ignore_failed_phase = true;
};

struct FrameDone {
  int channel = 0;
  uint64_t index = 0;  // bit index of the sync word's first bit
  uint64_t stamp = 0;  // stamp of the sync word's first bit boundary
  int sync_errors = 0;
  bool coasted = false;
  bool crc_ok = false;
  bool repeat = false;
  FrameState phase = FrameState::Hunt;
  Telegram copy;
};

struct FramerCounters {
  uint64_t sync = 0;
  uint64_t crc_ok = 0;
  uint64_t crc_fail = 0;
  uint64_t repeat = 0;
};

class Framer {
 public:
  explicit Framer(int channel = 0, FramerRules rules = {}) : channel_(channel), rules_(rules) {}

  void reset() { *this = Framer(channel_, rules_); }

  void push(uint8_t bit, uint64_t stamp) {
    const uint64_t n = count_++;
    window_ = ((window_ << 1) | (bit & 1u)) & 0xFFFFFFFFull;
    stamps_[n % kSyncBits] = stamp;
    // Bit 0 has no previous level, so windows qualify from bit 32
    const int distance = n >= kSyncBits ? hamming(window_, kSyncWord) : kSyncBits;

    // Collect the payload and CRC after a sync
    if (collecting_) {
      received_.push_back(bit & 1u);
      if (received_.size() == static_cast<size_t>(kPayloadBits + kCrcBits)) complete();
      return;
    }

    // Hunt over every window
    if (state_ == FrameState::Hunt) {
      const bool ignored = rules_.ignore_failed_phase && ignore_end_ && *ignore_end_ == n;
      if (distance <= rules_.sync_max_errors && !ignored) {
        state_ = FrameState::Unconfirmed;
        start(n, distance, false);
      }
      return;
    }

    // Check the expected sync position after a telegram
    if (n != expect_end_) return;
    if (distance <= rules_.sync_max_errors) {
      missed_ = 0;
      start(n, distance, false);
    } else if (state_ == FrameState::Confirmed && missed_ < rules_.coast_limit) {
      ++missed_;
      start(n, distance, true);
    } else {
      state_ = FrameState::Hunt;
      missed_ = 0;
    }
  }

  FrameState state() const { return state_; }
  const FramerCounters& counters() const { return counters_; }
  const std::vector<FrameDone>& done() const { return done_; }
  std::vector<FrameDone> take_done() {
    std::vector<FrameDone> out;
    out.swap(done_);
    return out;
  }

 private:
  void start(uint64_t n, int distance, bool coasted) {
    collecting_ = true;
    current_ = FrameDone{};
    current_.channel = channel_;
    current_.index = n + 1 - kSyncBits;
    current_.stamp = stamps_[(n + 1) % kSyncBits];
    current_.sync_errors = coasted ? kCoastedSyncErrors : distance;
    current_.coasted = coasted;
    current_.phase = state_;
    received_.clear();
    if (!coasted) ++counters_.sync;
  }

  void complete() {
    collecting_ = false;
    for (int j = 0; j < kPayloadWords; ++j) current_.copy.payload[j] = take_bits(received_, 64 * j, 64);
    current_.copy.crc = static_cast<uint32_t>(take_bits(received_, kPayloadBits, kCrcBits));
    current_.crc_ok = crc_of_bits(received_, 0, kPayloadBits) == current_.copy.crc;
    current_.repeat = last_valid_ && *last_valid_ == current_.copy;

    // Count and remember the last valid copy
    if (current_.crc_ok) {
      ++counters_.crc_ok;
      last_valid_ = current_.copy;
    } else {
      ++counters_.crc_fail;
    }
    if (current_.repeat) ++counters_.repeat;

    // Move the frame phase on
    const uint64_t next_end = current_.index + kTelegramBits + kSyncBits - 1;
    if (current_.crc_ok) {
      fails_ = 0;
      state_ = FrameState::Confirmed;
    } else if (state_ == FrameState::Unconfirmed) {
      state_ = FrameState::Hunt;
      ignore_end_ = next_end;
    } else if (++fails_ >= rules_.fail_limit) {
      state_ = FrameState::Hunt;
      fails_ = 0;
      missed_ = 0;
    }
    expect_end_ = next_end;
    done_.push_back(current_);
  }

  int channel_;
  FramerRules rules_;
  FrameState state_ = FrameState::Hunt;
  uint64_t count_ = 0;
  uint64_t window_ = 0;
  uint64_t stamps_[kSyncBits] = {};
  bool collecting_ = false;
  Bits received_;
  FrameDone current_;
  uint64_t expect_end_ = 0;
  std::optional<uint64_t> ignore_end_;
  int missed_ = 0;
  int fails_ = 0;
  std::optional<Telegram> last_valid_;
  FramerCounters counters_;
  std::vector<FrameDone> done_;
};

}  // namespace qf::tlm
