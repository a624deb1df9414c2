// Framer model

#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdlib>
#include <optional>
#include <vector>

#include "tlm/qf_tlm_combiner.h"
#include "tlm/qf_tlm_telegram.h"

namespace qf::tlm {

constexpr int kCoastedSyncErrors = 3;
constexpr int kNumBanks = 4;
constexpr int kBankWords = kPayloadWords + 1;
constexpr int kDoneLatency = 9;

enum class FrameState { Hunt = 0, Unconfirmed = 1, Confirmed = 2 };

struct FramerRules {
  int sync_max_errors = kSyncMaxErrors;
  int coast_limit = 2;
  int fail_limit = 2;
  bool ignore_failed_phase = true;
  // Ignore the failed phase only when its capture saw a rival, as the framer does. The soft-bit
  // mode always does.
  bool ignore_needs_rival = false;
  // A gap longer than this many cycles after a bit times out (0 never does)
  uint64_t bit_timeout = 2560;
  // A fade below the sync's magnitude sum shifted right by this times out
  int fade_shift = 4;
  // cfg.st.watch_log2, which sets the reversals over which the sync stamp's locked mark is held
  int watch_log2 = 5;
  // cfg.comb, which the soft-bit mode shares with the channel's combiner
  CombConfig comb;
};

constexpr int kHeldReversalLimit = 1023;

inline int held_reversals(int watch_log2) { return std::min(4 << (watch_log2 & 0xF), kHeldReversalLimit); }

constexpr int kFadeBits = 32;
constexpr int kMagnitudeUnknown = -1;

using BankWords = std::array<uint64_t, kBankWords>;

// A copy in the bank layout: payload words, then the received CRC in the upper half of word 15
inline BankWords bank_words(const Telegram& copy) {
  BankWords words{};
  for (int j = 0; j < kPayloadWords; ++j) words[j] = copy.payload[j];
  words[kPayloadWords] = uint64_t(copy.crc) << 32;
  return words;
}

inline Telegram telegram_of_bits(const Bits& bits) {
  Telegram copy;
  for (int j = 0; j < kPayloadWords; ++j) copy.payload[j] = take_bits(bits, 64 * j, 64);
  copy.crc = static_cast<uint32_t>(take_bits(bits, kPayloadBits, kCrcBits));
  return copy;
}

inline bool crc_valid(const Bits& bits) {
  return crc_of_bits(bits, 0, kPayloadBits) == take_bits(bits, kPayloadBits, kCrcBits);
}

// The framer's choice between the single and the combined copy of one repeat
struct CopyDecision {
  bool single_ok = false;
  bool merged_ok = false;
  int distance = 0;
  bool combined = false;  // the combined copy is delivered
  bool content = false;   // the content rule trips
};

inline CopyDecision decide_copies(const Bits& single, const Bits& merged, int depth, bool voided, bool coasted,
                                  int distance_limit) {
  CopyDecision out;
  out.single_ok = crc_valid(single);
  out.merged_ok = crc_valid(merged);
  int differing = 0;
  for (size_t p = 0; p < single.size() && p < merged.size(); ++p) differing += single[p] != merged[p];
  out.distance = std::min(differing, kCombDistanceLimit);
  const int limit = distance_limit & 0xFF;
  const bool deep = depth >= 2;
  out.combined = !out.single_ok && out.merged_ok && deep && !voided && !coasted && out.distance <= limit;
  out.content = deep && (out.distance > limit || (out.single_ok && out.distance != 0));
  return out;
}

struct FrameDone {
  int channel = 0;
  uint64_t index = 0;  // bit index of the sync word's first bit
  uint64_t stamp = 0;  // stamp of the sync word's first bit boundary
  std::optional<bool> stamp_locked;  // timing lock of that bit, unknown when the caller gave none
  std::optional<bool> stamp_held;    // mark held to the H-th hard 1, unknown when a deciding flag is
  int sync_errors = 0;
  bool coasted = false;
  bool crc_ok = false;  // of the delivered copy
  bool repeat = false;
  FrameState phase = FrameState::Hunt;
  Telegram copy;  // the delivered copy
  int depth = 1;  // repeats in the delivered copy

  // Filled in by the soft-bit mode
  bool combined = false;  // the combined copy was delivered (ctl finish.combined)
  bool content = false;   // the content rule tripped (ctl finish.content)
  bool single_ok = false;
  bool merged_ok = false;
  int distance = 0;
  int accumulated = 0;  // comb_i.depth at the completion
  bool voided = false;  // comb_i.voided at the completion
  bool same_phase = false;
  int bank = 0;         // bank of the delivered copy
  int single_bank = 0;
  int merged_bank = 0;
  uint16_t quality = 0;
  uint64_t last_cycle = 0;  // cycle of the last CRC bit; done_o.valid follows kDoneLatency cycles later
  Telegram single;
  Telegram merged;
};

struct FramerCounters {
  uint64_t sync = 0;
  uint64_t crc_ok = 0;
  uint64_t crc_fail = 0;
  uint64_t repeat = 0;
  uint64_t timeout = 0;
};

// One soft bit of the symbol timing with what the framer and the combiner sample with it
struct SoftBit {
  int16_t level = 0;
  uint64_t cycle = 0;  // cycle of bit_i.valid, for the gap rule
  uint64_t stamp = 0;
  bool locked = true;  // bit_i.locked
  bool carrier_lock = true;
  bool timing_lock = true;
  bool open = true;
  uint8_t hold = 0;  // hold_i at the bit
};

// A ctl_i pulse to the combiner. Its cycle is the done cycle of a finish, the cycle after the sync
// position's bit for a start, and for a drop the cycle of the time-out: the gap's last cycle, the
// restart pulse, or the fading bit.
struct CombEvent {
  enum Kind { Start, Drop, Finish } kind = Start;
  uint64_t cycle = kOwnCycle;
  bool coasted = false;
  bool same_phase = false;
  bool combined = false;
  bool content = false;
};

class Framer {
 public:
  explicit Framer(int channel = 0, FramerRules rules = {})
      : channel_(channel), rules_(rules), combiner_(rules.comb) {}

  // Reset keeps the bank contents, which no repeat check reads afterwards
  void reset() {
    const auto banks = banks_;
    const bool soft = soft_;
    *this = Framer(channel_, rules_);
    banks_ = banks;
    soft_ = soft;
  }

  // Bits come with their boundary stamps, whose spacing stands for the time between bits, and with
  // their differential magnitude m(k) and timing-lock flag where the test knows them
  void push(uint8_t bit, uint64_t stamp, int magnitude = kMagnitudeUnknown,
            std::optional<bool> locked = std::nullopt) {
    if (rules_.bit_timeout && last_stamp_ && stamp - *last_stamp_ > rules_.bit_timeout) time_out();
    last_stamp_ = stamp;
    take(bit, stamp, magnitude, locked);
  }

  // Soft-bit mode: decode the level as the framer does and run the combiner beside it
  void push_soft(const SoftBit& in) {
    soft_ = true;
    if (!gap_taken_ && rules_.bit_timeout && last_cycle_ && in.cycle - *last_cycle_ > rules_.bit_timeout)
      time_out(*last_cycle_ + rules_.bit_timeout);
    gap_taken_ = false;
    last_cycle_ = in.cycle;
    cycle_ = in.cycle;
    hold_mask_ = in.hold;

    const int32_t level = in.level;
    const bool hard = int64_t(level) * previous_level_ < 0;
    const int magnitude = int((uint32_t(std::abs(level)) * uint32_t(std::abs(previous_level_))) >> 15);
    previous_level_ = level;
    comb_out_ = combiner_.bit({in.level, in.carrier_lock, in.timing_lock, in.open}, in.cycle);
    take(hard ? 1 : 0, in.stamp, magnitude, in.locked);
  }

  // No bit has come up to and including this cycle. The gap rule fires once, in the last cycle of the
  // gap, so the time-out is seen when the framer's is.
  void idle_until(uint64_t cycle) {
    if (gap_taken_ || !rules_.bit_timeout || !last_cycle_ || cycle < *last_cycle_ + rules_.bit_timeout) return;
    gap_taken_ = true;
    time_out(*last_cycle_ + rules_.bit_timeout);
  }

  // The bit stream has stopped for good, so the gap rule fires after the last bit
  void stop() {
    if (rules_.bit_timeout) time_out(last_cycle_ ? *last_cycle_ + rules_.bit_timeout : kOwnCycle);
  }

  // restart_i of the framer, taken as a gap time-out once the last bit has closed
  void restart(uint64_t cycle = kOwnCycle) { time_out(cycle); }

  // restart_i of the combiner (loop restart) and a load of cfg.comb with its apply pulse
  void loop_restart(uint64_t cycle = kOwnCycle) { combiner_.restart(cycle); }
  void apply(const CombConfig& config, uint64_t cycle = kOwnCycle) {
    rules_.comb = config;
    combiner_.apply(config, cycle);
  }

  // Change watch_log2 between bits, as software can through the register
  void set_watch_log2(int value) { rules_.watch_log2 = value; }

  FrameState state() const { return state_; }
  bool collecting() const { return collecting_; }
  // Bits of the current detection run, 0 right after a time-out
  uint64_t detection_count() const { return count_; }
  const FramerCounters& counters() const { return counters_; }
  const std::vector<FrameDone>& done() const { return done_; }
  std::vector<FrameDone> take_done() {
    std::vector<FrameDone> out;
    out.swap(done_);
    return out;
  }

  // Soft-bit mode views
  const Combiner& combiner() const { return combiner_; }
  const CombOutput& last_comb_output() const { return comb_out_; }
  const BankWords& bank(int b) const { return banks_[b]; }
  std::optional<int> reference_bank() const { return reference_; }
  const std::vector<CombEvent>& comb_events() const { return comb_events_; }
  std::vector<CombEvent> take_comb_events() {
    std::vector<CombEvent> out;
    out.swap(comb_events_);
    return out;
  }

 private:
  void take(uint8_t bit, uint64_t stamp, int magnitude, std::optional<bool> locked) {
    const uint64_t pushed = pushed_++;

    // Fade: the bit is not used when the recent magnitude falls below the sync's
    if (magnitude != kMagnitudeUnknown) {
      fade_sum_ += magnitude - fade_ring_[fade_index_];
      fade_ring_[fade_index_] = magnitude;
      fade_index_ = (fade_index_ + 1) % kFadeBits;
      if ((collecting_ || state_ == FrameState::Confirmed) && fade_sum_ < fade_floor_) {
        time_out(kOwnCycle, cycle_);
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
      if (distance <= rules_.sync_max_errors) rival_ = true;
      if (soft_) {
        merged_.push_back(comb_out_.value ? 1 : 0);
        quality_sum_ += uint64_t(magnitude);
      }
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
        unconfirmed_fails_ = 0;
        start(n, pushed, distance, false);
      }
      return;
    }

    // Check the expected sync position after a telegram. An unconfirmed phase is held here only
    // after a failed repeat below the combining depth.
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

  // Bit n of the current detection run is the caller's bit `pushed`; the index counts the caller's bits
  void start(uint64_t n, uint64_t pushed, int distance, bool coasted) {
    if (!coasted) fade_floor_ = fade_sum_ >> rules_.fade_shift;
    sync_n_ = n;
    collecting_ = true;
    rival_ = false;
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

    if (soft_) start_soft(n, coasted);
  }

  // Banks, the phase of the accumulation and the combiner's start
  void start_soft(uint64_t n, bool coasted) {
    const bool same_phase = last_start_ && (n - *last_start_) % kTelegramBits == 0;
    last_start_ = n;
    current_.same_phase = same_phase;
    merged_.clear();
    quality_sum_ = uint64_t(fade_sum_);

    // Take the two lowest banks that are neither the reference nor held
    int found = 0;
    for (int b = 0; b < kNumBanks && found < 2; ++b) {
      if ((reference_ && *reference_ == b) || (hold_mask_ >> b & 1u)) continue;
      (found++ ? current_.merged_bank : current_.single_bank) = b;
    }
    reference_at_start_ = reference_;

    const uint64_t start_cycle = cycle_ + 1;
    combiner_.start(coasted, same_phase, start_cycle);
    comb_events_.push_back({CombEvent::Start, start_cycle, coasted, same_phase, false, false});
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
  void time_out(uint64_t cycle = kOwnCycle, uint64_t event_cycle = kOwnCycle) {
    if (collecting_) ++counters_.timeout;
    collecting_ = false;
    held_open_ = false;
    state_ = FrameState::Hunt;
    missed_ = 0;
    fails_ = 0;
    unconfirmed_fails_ = 0;
    ignore_end_.reset();
    count_ = 0;
    window_ = 0;
    fade_sum_ = 0;
    fade_ring_.fill(0);
    fade_index_ = 0;
    if (soft_) {
      previous_level_ = 0;
      last_start_.reset();
      combiner_.drop(cycle);
      const uint64_t at = cycle != kOwnCycle ? cycle : event_cycle;
      comb_events_.push_back({CombEvent::Drop, at, false, false, false, false});
    }
  }

  void complete() {
    collecting_ = false;
    current_.single = telegram_of_bits(received_);
    current_.single_ok = crc_valid(received_);
    current_.copy = current_.single;
    current_.crc_ok = current_.single_ok;
    if (soft_) decide();
    current_.repeat = soft_ ? current_.repeat : last_valid_ && *last_valid_ == current_.copy;

    // Count and remember the last valid copy
    if (current_.crc_ok) {
      ++counters_.crc_ok;
      last_valid_ = current_.copy;
    } else {
      ++counters_.crc_fail;
    }
    if (current_.repeat) ++counters_.repeat;

    // Move the frame phase on. Below the combining depth a failed unconfirmed phase is held.
    const uint64_t next_end = sync_n_ + kTelegramBits;
    if (current_.crc_ok) {
      fails_ = 0;
      state_ = FrameState::Confirmed;
    } else if (state_ == FrameState::Unconfirmed) {
      if (++unconfirmed_fails_ >= rules_.comb.effective_depth()) {
        state_ = FrameState::Hunt;
        unconfirmed_fails_ = 0;
        if (rival_ || !(soft_ || rules_.ignore_needs_rival)) ignore_end_ = next_end;
      }
    } else if (++fails_ >= rules_.fail_limit) {
      state_ = FrameState::Hunt;
      fails_ = 0;
      missed_ = 0;
    }
    expect_end_ = next_end;

    if (soft_) {
      const uint64_t finish_cycle = current_.last_cycle + kDoneLatency;
      combiner_.finish(current_.combined, current_.content, finish_cycle);
      comb_events_.push_back({CombEvent::Finish, finish_cycle, false, false, current_.combined, current_.content});
    }
    done_.push_back(current_);
  }

  // Delivery, content rule, banks and repeat check of the soft-bit mode
  void decide() {
    current_.last_cycle = cycle_;
    current_.quality = static_cast<uint16_t>(quality_sum_ >> 10);
    current_.merged = telegram_of_bits(merged_);
    current_.accumulated = combiner_.depth();
    current_.voided = combiner_.voided();
    const CopyDecision decision = decide_copies(received_, merged_, current_.accumulated, current_.voided,
                                                current_.coasted, rules_.comb.distance);
    current_.merged_ok = decision.merged_ok;
    current_.distance = decision.distance;
    current_.combined = decision.combined;
    current_.content = decision.content;
    if (current_.combined) {
      current_.copy = current_.merged;
      current_.crc_ok = true;
      current_.depth = current_.accumulated;
      current_.bank = current_.merged_bank;
    } else {
      current_.bank = current_.single_bank;
    }

    banks_[current_.single_bank] = bank_words(current_.single);
    banks_[current_.merged_bank] = bank_words(current_.merged);
    current_.repeat = current_.crc_ok && reference_at_start_ &&
                      banks_[*reference_at_start_] == bank_words(current_.copy);
    if (current_.crc_ok) reference_ = current_.bank;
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
  int unconfirmed_fails_ = 0;
  bool rival_ = false;
  bool held_open_ = false;
  bool held_clear_ = false;
  bool held_unknown_ = false;
  int held_count_ = 0;
  int held_target_ = 0;
  std::optional<Telegram> last_valid_;
  FramerCounters counters_;
  std::vector<FrameDone> done_;

  // Soft-bit mode
  bool soft_ = false;
  Combiner combiner_;
  CombOutput comb_out_;
  int32_t previous_level_ = 0;
  std::optional<uint64_t> last_cycle_;
  bool gap_taken_ = false;
  uint64_t cycle_ = 0;
  uint8_t hold_mask_ = 0;
  std::optional<uint64_t> last_start_;
  Bits merged_;
  uint64_t quality_sum_ = 0;
  std::optional<int> reference_;
  std::optional<int> reference_at_start_;
  std::array<BankWords, kNumBanks> banks_{};
  std::vector<CombEvent> comb_events_;
};

}  // namespace qf::tlm
