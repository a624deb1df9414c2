// Repeat combiner model

#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdlib>
#include <deque>
#include <optional>

#include "tlm/qf_tlm_telegram.h"

namespace qf::tlm {

constexpr int kCombPositions = kPayloadBits + kCrcBits;
constexpr int kCombMaxDepth = 8;
constexpr int kCombAmplitudeShift = 4;
constexpr int kCombWeightShift = 10;
constexpr int kCombTermWidth = 21;
constexpr int kCombAccWidth = 24;
constexpr int kCombWindow = 16;
constexpr int kCombStepMin = 9;
constexpr int kCombLatency = 5;
constexpr int kCombCauses = 8;
constexpr int kCombDistanceLimit = 1023;

enum CombCause : int {
  kCauseFrame = 0,
  kCauseLoop = 1,
  kCauseConfig = 2,
  kCauseLock = 3,
  kCausePassage = 4,
  kCauseContent = 5,
  kCauseStep = 6,
  kCauseDepth = 7,
};

inline const char* cause_name(int cause) {
  static const char* const names[kCombCauses] = {"frame", "loop", "config", "lock",
                                                 "passage", "content", "step", "depth"};
  return cause >= 0 && cause < kCombCauses ? names[cause] : "none";
}

// Coherent signs of the sync bits against the last one, bit i for the bit i places before it
constexpr uint32_t comb_sync_pattern() {
  uint32_t pattern = 0;
  for (int i = 1; i < kSyncBits; ++i) pattern |= (((pattern >> (i - 1)) ^ (kSyncWord >> (i - 1))) & 1u) << i;
  return pattern;
}

constexpr uint32_t kCombSyncPattern = comb_sync_pattern();

// Events without a known cycle never share one with another event
constexpr uint64_t kOwnCycle = ~uint64_t(0);

struct CombConfig {
  int depth = 1;
  int distance = 32;
  int step_thresh = 12;

  int effective_depth() const { return std::clamp(depth & 0xF, 1, kCombMaxDepth); }
  int effective_step() const { return std::clamp(step_thresh & 0x1F, kCombStepMin, kCombWindow); }
};

// One soft bit with the flags sampled with it
struct CombInput {
  int16_t level = 0;
  bool carrier_lock = true;
  bool timing_lock = true;
  bool open = true;
};

// What the combiner gives for one bit, with the state after it
struct CombOutput {
  bool in_repeat = false;  // a position of a repeat, so value is b(p)
  int position = -1;
  bool value = false;
  bool decision = false;
  int depth = 0;
  bool voided = false;
  int weight = 0;
  int64_t term = 0;
  bool disagree = false;
  bool step = false;  // a polarity step was declared at this bit
  bool step_cause = false;  // and it needed a second correction, so voided rises at this bit
  int change_point = -1;
};

struct CombStatus {
  int depth = 0;
  bool flip = false;
  uint16_t combined_count = 0;
  uint16_t step_count = 0;
  uint16_t correct_count = 0;
  std::array<uint16_t, kCombCauses> restart_count{};

  bool operator==(const CombStatus& other) const {
    return depth == other.depth && flip == other.flip && combined_count == other.combined_count &&
           step_count == other.step_count && correct_count == other.correct_count &&
           restart_count == other.restart_count;
  }
  bool operator!=(const CombStatus& other) const { return !(*this == other); }
};

// Floor of a / 2^shift for either sign
inline int64_t floor_shift(int64_t a, int shift) {
  const int64_t divisor = int64_t(1) << shift;
  return a >= 0 ? a / divisor : -((-a + divisor - 1) / divisor);
}

inline bool fits_signed(int64_t value, int width) {
  return value >= -(int64_t(1) << (width - 1)) && value < (int64_t(1) << (width - 1));
}

inline void saturating_increment(uint16_t& count) {
  if (count != 0xFFFF) ++count;
}

class Combiner {
 public:
  explicit Combiner(CombConfig config = {}) : config_(config) {}

  // Reset keeps the accumulator memory, which the first repeat after it overwrites
  void reset() {
    const auto memory = stored_;
    *this = Combiner(config_);
    stored_ = memory;
  }

  // cfg_i as driven, without a load
  void set_config(const CombConfig& config) { config_ = config; }

  // apply_i with the new configuration on cfg_i
  void apply(const CombConfig& config, uint64_t cycle = kOwnCycle) {
    config_ = config;
    note(kCauseConfig, cycle);
  }

  // restart_i, the loop restart
  void restart(uint64_t cycle = kOwnCycle) { note(kCauseLoop, cycle); }

  // ctl_i.drop, the frame phase is lost
  void drop(uint64_t cycle = kOwnCycle) {
    note(kCauseFrame, cycle);
    end_repeat();
  }

  // ctl_i.start after the bit of the sync position. Pulses of the same cycle are given first.
  void start(bool coasted, bool same_phase, uint64_t cycle = kOwnCycle) {
    (void)coasted;
    if (!same_phase) note(kCauseFrame, cycle);
    end_repeat();

    // Restart or add
    const int limit = config_.effective_depth();
    const bool restart = cause_.has_value() || depth_ >= limit || depth_ == 0;
    if (restart) {
      const int cause = cause_ ? *cause_ : kCauseDepth;
      if (limit >= 2 && depth_ >= 1) saturating_increment(status_.restart_count[cause]);
      last_restart_cause_ = cause;
      depth_ = 1;
      written_ = true;
      flip_ = false;
      flip_at_ = 0;
      previous_step_.reset();
    } else {
      ++depth_;
      written_ = false;
      previous_step_ = last_step_;
      last_restart_cause_.reset();
    }
    last_step_.reset();
    cause_.reset();
    voided_ = false;

    // Turn the repeat to the polarity of its sync word
    const int errors = __builtin_popcount(signs_ ^ kCombSyncPattern);
    sign_errors_ = errors;
    sigma_ = errors <= kSyncBits / 2 ? 1 : -1;
    in_repeat_ = true;
    position_ = 0;
    previous_decision_ = false;
    window_.clear();
  }

  // ctl_i.finish at the framer's completion
  void finish(bool combined, bool content, uint64_t cycle = kOwnCycle) {
    if (content) note(kCauseContent, cycle);
    if (combined) saturating_increment(status_.combined_count);
    end_repeat();
  }

  // One bit_i.valid
  CombOutput bit(const CombInput& in, uint64_t cycle = kOwnCycle) {
    CombOutput out;

    // Weight before this bit's update of the amplitude sum
    const int weight = in.open ? int(amplitude_ >> kCombAmplitudeShift) : 0;
    const int32_t magnitude = std::abs(int32_t(in.level));
    amplitude_ = amplitude_ - (amplitude_ >> kCombAmplitudeShift) + uint32_t(magnitude);
    out.weight = weight;

    // Lock and passage causes
    if (!in.carrier_lock || !in.timing_lock) note(kCauseLock, cycle);
    if (!in.open || weight == 0) note(kCausePassage, cycle);

    signs_ = (signs_ << 1) | (in.level < 0 ? 1u : 0u);

    if (in_repeat_ && position_ < kCombPositions) {
      const int p = position_++;
      const int64_t u = int64_t(sigma_) * in.level;
      const int64_t term = floor_shift(u * weight, kCombWeightShift);
      if (!fits_signed(term, kCombTermWidth)) range_ok_ = false;
      bool decision;
      bool disagree = false;
      if (written_) {
        decision = term < 0;
      } else {
        const int64_t sum = effective(p);
        decision = sum + term < 0;
        disagree = (u < 0 && sum >= 0) || (u >= 0 && sum < 0);
      }
      out.in_repeat = true;
      out.position = p;
      out.decision = decision;
      out.value = decision != previous_decision_;
      out.term = term;
      out.disagree = disagree;
      previous_decision_ = decision;

      // Move the step window on and look for a step
      window_.push_back({p, disagree, term});
      if (window_.size() > size_t(kCombWindow)) {
        store(window_.front());
        window_.pop_front();
      }
      if (!written_) {
        int count = 0;
        for (const Pending& entry : window_) count += entry.disagree;
        if (count >= config_.effective_step()) {
          const bool was_voided = voided_;
          out.step = true;
          out.change_point = declare_step(p, cycle);
          out.step_cause = voided_ && !was_voided;
        }
      }
      if (position_ == kCombPositions) flush_window();
    }

    out.depth = depth_;
    out.voided = voided_;
    return out;
  }

  int depth() const { return depth_; }
  bool voided() const { return voided_; }
  bool in_repeat() const { return in_repeat_; }
  bool written() const { return written_; }
  int sigma() const { return sigma_; }
  int sign_errors() const { return sign_errors_; }
  uint32_t amplitude() const { return amplitude_; }
  const CombConfig& config() const { return config_; }
  std::optional<int> pending_cause() const { return cause_; }
  std::optional<int> last_restart_cause() const { return last_restart_cause_; }
  std::optional<int> flip_at() const { return flip_ ? std::optional<int>(flip_at_) : std::nullopt; }
  int64_t effective(int p) const { return flip_ && p >= flip_at_ ? -stored_[p] : stored_[p]; }
  // False once a term or a stored value has left its width (CombTermWidth, CombAccWidth)
  bool range_ok() const { return range_ok_; }
  int64_t largest_stored() const { return largest_stored_; }

  CombStatus status() const {
    CombStatus s = status_;
    s.depth = depth_;
    s.flip = flip_;
    return s;
  }

  // Change point of a window of disagreement flags, oldest first, as an offset into it
  static int change_point(const std::deque<bool>& flags) {
    const int length = int(flags.size());
    int best = -1;
    int split = 0;
    for (int k = 0; k <= length; ++k) {
      int score = 0;
      for (int i = 0; i < length; ++i) score += i < k ? !flags[i] : flags[i];
      if (score > best) {
        best = score;
        split = k;
      }
    }
    return split;
  }

 private:
  struct Pending {
    int position;
    bool disagree;
    int64_t term;
  };

  // The first cause since the start wins, and the lowest index among those of one cycle
  void note(int cause, uint64_t cycle) {
    if (in_repeat_) voided_ = true;
    if (!cause_) {
      cause_ = cause;
      cause_cycle_ = cycle;
    } else if (cycle != kOwnCycle && cycle == cause_cycle_ && cause < *cause_) {
      cause_ = cause;
    }
  }

  void store(const Pending& entry) {
    int64_t& value = stored_[entry.position];
    if (written_)
      value = entry.term;
    else
      value += flip_ && entry.position >= flip_at_ ? -entry.term : entry.term;
    if (!fits_signed(value, kCombAccWidth)) range_ok_ = false;
    largest_stored_ = std::max(largest_stored_, std::abs(value));
  }

  void flush_window() {
    for (const Pending& entry : window_) store(entry);
    window_.clear();
  }

  void end_repeat() {
    if (!in_repeat_) return;
    flush_window();
    in_repeat_ = false;
  }

  int declare_step(int p, uint64_t cycle) {
    std::deque<bool> flags;
    for (const Pending& entry : window_) flags.push_back(entry.disagree);
    const int split = change_point(flags);
    const int j = p - int(window_.size()) + 1 + split;
    window_.clear();

    if (previous_step_ && *previous_step_ == j) {
      if (!flip_) {
        flip_ = true;
        flip_at_ = j;
        saturating_increment(status_.correct_count);
      } else {
        note(kCauseStep, cycle);
      }
    } else {
      sigma_ = -sigma_;
    }
    last_step_ = j;
    saturating_increment(status_.step_count);
    return j;
  }

  CombConfig config_;
  CombStatus status_;
  uint32_t amplitude_ = 0;
  uint32_t signs_ = 0;
  int depth_ = 0;
  bool written_ = true;
  bool flip_ = false;
  int flip_at_ = 0;
  std::optional<int> previous_step_;
  std::optional<int> last_step_;
  std::optional<int> cause_;
  uint64_t cause_cycle_ = kOwnCycle;
  std::optional<int> last_restart_cause_;
  bool voided_ = false;
  bool in_repeat_ = false;
  int position_ = 0;
  int sigma_ = 1;
  int sign_errors_ = 0;
  bool previous_decision_ = false;
  std::deque<Pending> window_;
  std::array<int64_t, kCombPositions> stored_{};
  bool range_ok_ = true;
  int64_t largest_stored_ = 0;
};

}  // namespace qf::tlm
