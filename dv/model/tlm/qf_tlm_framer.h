// Framer model

#pragma once

#include <algorithm>
#include <array>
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
  // A gap longer than this many cycles after a bit times out (0 never does)
  uint64_t bit_timeout = 2560;
  // A fade below the sync's magnitude sum shifted right by this times out
  int fade_shift = 4;
  // cfg.st.watch_log2, which sets the reversals over which the sync stamp's locked mark is held
  int watch_log2 = 4;
};

constexpr int kHeldReversalLimit = 1023;

inline int held_reversals(int watch_log2) { return std::min(3 << (watch_log2 & 0xF), kHeldReversalLimit); }

constexpr int kFadeBits = 32;
constexpr int kMagnitudeUnknown = -1;

struct FrameDone {
  int channel = 0;
  uint64_t index = 0;  // bit index of the sync word's first bit
  uint64_t stamp = 0;  // stamp of the sync word's first bit boundary
  std::optional<bool> stamp_locked;  // timing lock of that bit, unknown when the caller gave none
  std::optional<bool> stamp_held;    // mark held to the H-th hard 1, unknown when a deciding flag is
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
  uint64_t timeout = 0;
};

class Framer {
 public:
  explicit Framer(int channel = 0, FramerRules rules = {}) : channel_(channel), rules_(rules) {}

  void reset() { *this = Framer(channel_, rules_); }

  // Bits come with their boundary stamps, whose spacing stands for the time between bits, and with
  // their differential magnitude m(k) and timing-lock flag where the test knows them
  void push(uint8_t bit, uint64_t stamp, int magnitude = kMagnitudeUnknown,
            std::optional<bool> locked = std::nullopt) {
    const uint64_t pushed = pushed_++;
    if (rules_.bit_timeout && last_stamp_ && stamp - *last_stamp_ > rules_.bit_timeout) time_out();
    last_stamp_ = stamp;

    // Fade: the bit is not used when the recent magnitude falls below the sync's
    if (magnitude != kMagnitudeUnknown) {
      fade_sum_ += magnitude - fade_ring_[fade_index_];
      fade_ring_[fade_index_] = magnitude;
      fade_index_ = (fade_index_ + 1) % kFadeBits;
      if ((collecting_ || state_ == FrameState::Confirmed) && fade_sum_ < fade_floor_) {
        time_out();
        return;
      }
    }

    const uint64_t n = count_++;
    window_ = ((window_ << 1) | (bit & 1u)) & 0xFFFFFFFFull;
    stamps_[n % kSyncBits] = stamp;
    locked_[n % kSyncBits] = locked;
    // Bit 0 has no previous level, so windows qualify from bit 32
    const int distance = n >= kSyncBits ? hamming(window_, kSyncWord) : kSyncBits;

    // Collect the payload and CRC after a sync
    if (collecting_) {
      hold(bit, locked);
      received_.push_back(bit & 1u);
      if (received_.size() == static_cast<size_t>(kPayloadBits + kCrcBits)) complete();
      return;
    }

    // Hunt over every window
    if (state_ == FrameState::Hunt) {
      const bool ignored = rules_.ignore_failed_phase && ignore_end_ && *ignore_end_ == n;
      if (distance <= rules_.sync_max_errors && !ignored) {
        state_ = FrameState::Unconfirmed;
        start(n, pushed, distance, false);
      }
      return;
    }

    // Check the expected sync position after a telegram
    if (n != expect_end_) return;
    if (distance <= rules_.sync_max_errors) {
      missed_ = 0;
      start(n, pushed, distance, false);
    } else if (state_ == FrameState::Confirmed && missed_ < rules_.coast_limit) {
      ++missed_;
      start(n, pushed, distance, true);
    } else {
      state_ = FrameState::Hunt;
      missed_ = 0;
    }
  }

  // The bit stream has stopped for good, so the gap rule fires after the last bit
  void stop() {
    if (rules_.bit_timeout) time_out();
  }

  // Change watch_log2 between bits, as software can through the register
  void set_watch_log2(int value) { rules_.watch_log2 = value; }

  FrameState state() const { return state_; }
  bool collecting() const { return collecting_; }
  const FramerCounters& counters() const { return counters_; }
  const std::vector<FrameDone>& done() const { return done_; }
  std::vector<FrameDone> take_done() {
    std::vector<FrameDone> out;
    out.swap(done_);
    return out;
  }

 private:
  // Bit n of the current detection run is the caller's bit `pushed`; the index counts the caller's bits
  void start(uint64_t n, uint64_t pushed, int distance, bool coasted) {
    if (!coasted) fade_floor_ = fade_sum_ >> rules_.fade_shift;
    sync_n_ = n;
    collecting_ = true;
    current_ = FrameDone{};
    current_.channel = channel_;
    current_.index = pushed + 1 - kSyncBits;
    current_.stamp = stamps_[(n + 1) % kSyncBits];
    current_.stamp_locked = locked_[(n + 1) % kSyncBits];
    current_.sync_errors = coasted ? kCoastedSyncErrors : distance;
    current_.coasted = coasted;
    current_.phase = state_;
    received_.clear();
    if (!coasted) ++counters_.sync;

    // Count the reversals of the sync word itself, oldest bit first
    held_open_ = true;
    held_clear_ = false;
    held_unknown_ = false;
    held_count_ = 0;
    held_target_ = held_reversals(rules_.watch_log2);
    current_.stamp_held = false;
    for (int age = kSyncBits - 1; age >= 0; --age)
      hold(static_cast<uint8_t>((window_ >> age) & 1u), locked_[(n + kSyncBits - age) % kSyncBits]);
  }

  // Settle stamp_held at the bit that carries the H-th hard 1. A known clear flag decides it even
  // when other flags are unknown.
  void hold(uint8_t bit, std::optional<bool> locked) {
    if (!held_open_) return;
    if (!locked)
      held_unknown_ = true;
    else if (!*locked)
      held_clear_ = true;
    if (bit & 1u) ++held_count_;
    if (held_count_ < held_target_) return;
    held_open_ = false;
    if (held_clear_)
      current_.stamp_held = false;
    else if (held_unknown_)
      current_.stamp_held = std::nullopt;
    else
      current_.stamp_held = true;
  }

  // End an open capture without a completion or a CRC count, then restart detection as after reset.
  // The reference copy stays, so a repeat still matches after the gap.
  void time_out() {
    if (collecting_) ++counters_.timeout;
    collecting_ = false;
    held_open_ = false;
    state_ = FrameState::Hunt;
    missed_ = 0;
    fails_ = 0;
    ignore_end_.reset();
    count_ = 0;
    window_ = 0;
    fade_sum_ = 0;
    fade_ring_.fill(0);
    fade_index_ = 0;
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
    const uint64_t next_end = sync_n_ + kTelegramBits;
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
  uint64_t pushed_ = 0;
  uint64_t sync_n_ = 0;
  uint64_t window_ = 0;
  uint64_t stamps_[kSyncBits] = {};
  std::optional<bool> locked_[kSyncBits] = {};
  bool collecting_ = false;
  Bits received_;
  FrameDone current_;
  uint64_t expect_end_ = 0;
  std::optional<uint64_t> ignore_end_;
  std::optional<uint64_t> last_stamp_;
  std::array<int64_t, kFadeBits> fade_ring_{};
  int fade_index_ = 0;
  int64_t fade_sum_ = 0;
  int64_t fade_floor_ = 0;
  int missed_ = 0;
  int fails_ = 0;
  bool held_open_ = false;
  bool held_clear_ = false;
  bool held_unknown_ = false;
  int held_count_ = 0;
  int held_target_ = 0;
  std::optional<Telegram> last_valid_;
  FramerCounters counters_;
  std::vector<FrameDone> done_;
};

}  // namespace qf::tlm
