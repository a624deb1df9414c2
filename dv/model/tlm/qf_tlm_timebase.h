// Time base and 1PPS supervision model

#pragma once

#include <algorithm>
#include <cstdint>
#include <optional>
#include <utility>
#include <vector>

namespace qf::tlm {

constexpr uint64_t kNominalSecond = 320000000ull;
constexpr int64_t kIncrementLimit = 4294967;  // 1000 ppm of a tick in 2^-32 units
constexpr int kPpsCaptureDelay = 3;           // LatPps
constexpr int kHoldoverDelay = 14;
constexpr uint64_t kMinPulseSpacing = 14;
constexpr uint64_t kPpsDecisionDelay = 16;  // a good edge sampled in cycle j needs pps_enable set in j + 16

struct PpsRules {
  uint64_t second = kNominalSecond;
  int kp_shift = 4;
  int ki_shift = 10;
  // Cycles from the edge to the first add of TimeCount with the new increment. d changes in
  // cycle j + 20 and time_o grows by it from j + 23, and TimeCount shows an add one cycle after
  // its index where the counter shows it three cycles after its cycle.
  int loop_delay = 22;

  uint64_t window() const { return second / 1024; }
  int64_t valid_limit() const { return std::max<int64_t>(int64_t(second / 65536), 4); }
  int error_shift() const {
    int length = 0;
    for (uint64_t n = second; n; n >>= 1) ++length;
    return std::min(32 - length, 20);
  }
};

enum class PpsVerdict { Seed, Good, Missing, Outlier, Reseed, Ignored, Dropped };

struct PpsStatus {
  bool holdover = false;
  bool valid = false;
  uint32_t outliers = 0;
  uint32_t missing = 0;
  uint32_t reseeds = 0;
  int64_t increment = 0;
};

// 1PPS rules and the discipline loop, on edge stamps in block time
class PpsSupervisor {
 public:
  explicit PpsSupervisor(PpsRules rules = {}) : rules_(rules) {}

  // Schedule the active pps_enable from a cycle on, in cycle order and ahead of the edges it
  // decides, because a good edge looks 16 cycles ahead
  void set_enable(uint64_t cycle, bool enable) { enable_changes_.push_back({cycle, enable}); }

  bool enabled(uint64_t cycle) const {
    bool enable = true;
    for (const auto& change : enable_changes_)
      if (change.first <= cycle) enable = change.second;
    return enable;
  }

  PpsVerdict edge(uint64_t stamp, uint64_t cycle) {
    advance(cycle);
    if (!enabled(cycle)) return PpsVerdict::Ignored;

    const int64_t window = int64_t(rules_.window());
    const int64_t second = int64_t(rules_.second);
    const bool crowded = last_edge_ && stamp - *last_edge_ < kMinPulseSpacing;

    // Seed on the first pulse
    if (!reference_) {
      last_edge_ = stamp;
      reseed(stamp, cycle);
      return PpsVerdict::Seed;
    }

    // Count a crowded pulse and leave the chain and the spacing reference alone, because the
    // next pulse is measured from the last one this rule let through
    if (crowded) {
      ++status_.outliers;
      return PpsVerdict::Outlier;
    }
    last_edge_ = stamp;

    // Good on time, or one second late as a missing pulse
    const int64_t interval = int64_t(stamp - *reference_);
    if (std::llabs(interval - second) <= window) return good(stamp, cycle, interval - second, false);
    if (std::llabs(interval - 2 * second) <= window) return good(stamp, cycle, interval - 2 * second, true);

    // Outliers a second apart form a chain, and the third re-seeds
    ++status_.outliers;
    if (last_outlier_ && std::llabs(int64_t(stamp - *last_outlier_) - second) <= window)
      ++chain_;
    else
      chain_ = 1;
    last_outlier_ = stamp;
    if (chain_ >= 3) {
      ++status_.reseeds;
      reseed(stamp, cycle);
      return PpsVerdict::Reseed;
    }
    return PpsVerdict::Outlier;
  }

  // Follow the enable changes up to a cycle, then the holdover timer
  void advance(uint64_t cycle) {
    for (; next_change_ < enable_changes_.size() && enable_changes_[next_change_].first <= cycle; ++next_change_) {
      const auto& change = enable_changes_[next_change_];
      check_holdover(change.first);
      if (!change.second) disable();
    }
    check_holdover(cycle);
  }

  const PpsStatus& status() const { return status_; }
  int64_t increment() const { return status_.increment; }
  int64_t integral() const { return integral_; }

 private:
  static int64_t clamp(int64_t value) { return std::clamp<int64_t>(value, -kIncrementLimit, kIncrementLimit); }

  // Holdover after one and a half seconds without an accepted pulse
  void check_holdover(uint64_t cycle) {
    if (accepted_cycle_ && cycle >= *accepted_cycle_ + kHoldoverDelay + rules_.second + rules_.second / 2 &&
        !status_.holdover) {
      status_.holdover = true;
      status_.valid = false;
      run_ = 0;
    }
  }

  // Forget the phase reference while d, the integral and the counters hold. The holdover timer
  // restarts only at the next accepted pulse, as after reset.
  void disable() {
    reference_.reset();
    accepted_cycle_.reset();
    end_chain();
    run_ = 0;
    error_ = 0;
    status_.valid = false;
    status_.holdover = false;
  }

  void loop(int64_t error) {
    const int64_t scaled = error * (int64_t(1) << rules_.error_shift());
    integral_ = clamp(integral_ - (scaled >> rules_.ki_shift));
    status_.increment = clamp(integral_ - (scaled >> rules_.kp_shift));
  }

  void end_chain() {
    chain_ = 0;
    last_outlier_.reset();
  }

  void reseed(uint64_t stamp, uint64_t cycle) {
    end_chain();
    reference_ = stamp;
    accepted_cycle_ = cycle;
    error_ = 0;
    run_ = 0;
    status_.valid = false;
    status_.holdover = false;
    loop(0);
  }

  PpsVerdict good(uint64_t stamp, uint64_t cycle, int64_t deviation, bool missing) {
    if (!enabled(cycle + kPpsDecisionDelay)) return PpsVerdict::Dropped;
    if (missing) ++status_.missing;
    end_chain();
    reference_ = stamp;
    accepted_cycle_ = cycle;
    status_.holdover = false;
    error_ = std::clamp<int64_t>(error_ + deviation, -(int64_t(1) << 31) + 1, (int64_t(1) << 31) - 1);
    loop(error_);

    // Lock after four good pulses in a row close to the reference
    const int64_t limit = rules_.valid_limit();
    if (std::llabs(error_) <= limit) {
      if (++run_ >= 4) status_.valid = true;
    } else {
      run_ = 0;
      if (std::llabs(error_) > 4 * limit) status_.valid = false;
    }
    return missing ? PpsVerdict::Missing : PpsVerdict::Good;
  }

  PpsRules rules_;
  PpsStatus status_;
  std::optional<uint64_t> reference_;
  std::optional<uint64_t> last_edge_;
  std::optional<uint64_t> last_outlier_;
  std::optional<uint64_t> accepted_cycle_;
  std::vector<std::pair<uint64_t, bool>> enable_changes_;
  size_t next_change_ = 0;
  int chain_ = 0;
  int run_ = 0;
  int64_t error_ = 0;
  int64_t integral_ = 0;
};

// Block time per cycle: zero for three cycles after reset, then 1 + d/2^32 ticks per cycle
class TimeCount {
 public:
  // Advance to the given cycle with the increment that held since the last call
  void run_to(uint64_t cycle, int64_t increment) {
    for (; cycle_ < cycle; ++cycle_)
      if (cycle_ >= 2) count_ += (uint64_t(1) << 32) + uint64_t(increment);
  }
  uint64_t time() const { return count_ >> 32; }
  uint64_t cycle() const { return cycle_; }

 private:
  uint64_t cycle_ = 0;
  uint64_t count_ = 0;
};

}  // namespace qf::tlm
