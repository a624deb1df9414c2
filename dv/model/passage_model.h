// Passage estimator reference model

#pragma once

#include <algorithm>
#include <array>
#include <deque>
#include <cstdint>
#include <vector>

namespace qf {
namespace passage {

constexpr int kChannels = 3;
constexpr int kSamplesPerEnvelope = 16;
constexpr double kTicksPerEnvelope = 640.0;
constexpr uint32_t kIndexLimit = (1u << 24) - 1;
constexpr uint32_t kHoldLimit = 255;

enum Kind { kEntry = 0, kExit = 1, kStopped = 2 };
enum RecordType { kRecEntry = 3, kRecExit = 4, kRecStopped = 5 };

struct Config {
  uint32_t entry_thresh = 0;
  uint32_t exit_thresh = 0;
  uint32_t entry_hold = 1;
  uint32_t exit_hold = 1;
  uint32_t stopped_limit = 0;
};

struct Event {
  Kind kind = kEntry;
  uint64_t stamp = 0;
  bool centre_valid = false;
  double centre_before = 0.0;
};

// Mean of |z|^2 over 16 samples, stamped with the first sample's time
class Envelope {
 public:
  bool add(int16_t i, int16_t q, uint64_t time, uint32_t& envelope, uint64_t& stamp) {
    if (count_ == 0) {
      first_stamp_ = time;
      sum_ = 0;
    }
    sum_ += static_cast<uint64_t>(static_cast<int64_t>(i) * i) + static_cast<uint64_t>(static_cast<int64_t>(q) * q);
    if (++count_ < kSamplesPerEnvelope) return false;
    count_ = 0;
    envelope = static_cast<uint32_t>(sum_ / kSamplesPerEnvelope);
    stamp = first_stamp_;
    return true;
  }
  void reset() { count_ = 0; }

 private:
  int count_ = 0;
  uint64_t sum_ = 0;
  uint64_t first_stamp_ = 0;
};

// One channel's thresholds, hysteresis and centroid in double precision
class Channel {
 public:
  explicit Channel(const Config& config) : config_(config) {}

  bool open() const { return open_; }
  void reset() { *this = Channel(config_); }

  bool sample(uint32_t envelope, uint64_t stamp, Event& event, bool selftest = false) {
    uint32_t entry_hold = std::max<uint32_t>(config_.entry_hold, 1);
    uint32_t exit_hold = std::max<uint32_t>(config_.exit_hold, 1);
    bool above = envelope > config_.entry_thresh;
    bool below = envelope < config_.exit_thresh;
    double weight = below ? 0.0 : static_cast<double>(envelope - config_.exit_thresh);

    if (!open_) {
      // Keep the profile window from the first sample above the exit threshold
      quiet_run_ = below ? std::min(quiet_run_ + 1, kHoldLimit) : 0;
      bool drop = !above && (selftest || quiet_run_ >= exit_hold);
      if (drop) {
        window_ = false;
      } else {
        bool start = !window_ || index_ >= config_.stopped_limit;
        uint32_t k = start ? 0 : index_;
        if (start) {
          weight_sum_ = 0;
          moment_sum_ = 0;
        }
        window_ = true;
        weight_sum_ += weight;
        moment_sum_ += weight * k;
        index_ = std::min(k + 1, kIndexLimit);
      }

      if (!above) {
        entry_run_ = 0;
        return false;
      }
      if (entry_run_ == 0) entry_stamp_ = stamp;
      entry_run_ = std::min(entry_run_ + 1, kHoldLimit);
      if (entry_run_ < entry_hold) return false;
      open_ = true;
      stopped_ = false;
      exit_run_ = 0;
      event = Event{kEntry, entry_stamp_, false, 0.0};
      return true;
    }

    uint32_t k = index_;
    index_ = std::min(k + 1, kIndexLimit);
    bool exit_done = false;
    if (below) {
      if (exit_run_ == 0) {
        exit_stamp_ = stamp;
        exit_index_ = k;
      }
      exit_run_ = std::min(exit_run_ + 1, kHoldLimit);
      exit_done = exit_run_ >= exit_hold;
    } else {
      exit_run_ = 0;
    }
    bool stop_now = !stopped_ && !exit_done && k >= config_.stopped_limit;
    if (!stopped_ && !stop_now) {
      weight_sum_ += weight;
      moment_sum_ += weight * k;
    }
    if (exit_done) {
      open_ = false;
      entry_run_ = 0;
      quiet_run_ = kHoldLimit;
      window_ = false;
      event = Event{kExit, exit_stamp_, false, 0.0};
      if (!stopped_ && weight_sum_ > 0) {
        event.centre_valid = true;
        event.centre_before = (exit_index_ - moment_sum_ / weight_sum_) * kTicksPerEnvelope;
      }
      return true;
    }
    if (stop_now) {
      stopped_ = true;
      event = Event{kStopped, stamp, false, 0.0};
      return true;
    }
    return false;
  }

 private:
  Config config_;
  bool open_ = false;
  bool stopped_ = false;
  uint32_t entry_run_ = 0;
  uint32_t exit_run_ = 0;
  uint32_t quiet_run_ = kHoldLimit;
  bool window_ = false;
  uint32_t index_ = 0;
  uint64_t entry_stamp_ = 0;
  uint64_t exit_stamp_ = 0;
  uint32_t exit_index_ = 0;
  double weight_sum_ = 0;
  double moment_sum_ = 0;
};

struct Record {
  RecordType type = kRecEntry;
  unsigned member = 0;
  unsigned agree = 0;
  bool centre_valid = false;
  double event_time = 0;
  double centre_time = 0;
  std::array<double, kChannels> chan_time{};
  uint32_t odo_count = 0;
  uint64_t odo_stamp = 0;

  uint64_t header() const {
    return (static_cast<uint64_t>(type) << 60) | (uint64_t{8} << 54) |
           (static_cast<uint64_t>(centre_valid) << 32) | (static_cast<uint64_t>(member) << 29) |
           (static_cast<uint64_t>(agree) << 23);
  }
};

// Median of three, mean of two (rounded down on whole ticks), or the one value
inline double fuse(const std::array<double, kChannels>& times, unsigned mask, bool whole_ticks) {
  std::vector<double> values;
  for (int c = 0; c < kChannels; ++c) {
    if (mask & (1u << c)) values.push_back(times[c]);
  }
  if (values.empty()) return 0.0;
  if (values.size() == 1) return values[0];
  if (values.size() == 2) {
    double mean = (values[0] + values[1]) / 2.0;
    if (whole_ticks) {
      uint64_t sum = static_cast<uint64_t>(values[0]) + static_cast<uint64_t>(values[1]);
      mean = static_cast<double>(sum >> 1);
    }
    return mean;
  }
  std::sort(values.begin(), values.end());
  return values[1];
}

class Fusion {
 public:
  enum State { kIdle, kOpen, kStoppedWait };

  void reset() { *this = Fusion(); }
  bool active() const { return state_ == kOpen; }
  bool stopped() const { return stop_reported_; }
  uint16_t passage_count() const { return passage_count_; }

  void event(int c, const Event& event, uint64_t compensated, unsigned enable) {
    unsigned bit = 1u << c;
    switch (event.kind) {
      case kEntry:
        if (enable & bit) {
          entered_ |= bit;
          left_ &= ~bit;
          stopped_ &= ~bit;
          complete_ &= ~bit;
          entry_time_[c] = static_cast<double>(compensated);
        }
        break;
      case kExit:
        if (!(entered_ & bit)) break;
        if (state_ == kIdle) {
          entered_ &= ~bit;
          stopped_ &= ~bit;
        } else {
          left_ |= bit;
          complete_ = event.centre_valid ? (complete_ | bit) : (complete_ & ~bit);
          exit_time_[c] = static_cast<double>(compensated);
          centre_time_[c] = static_cast<double>(compensated) - event.centre_before;
        }
        break;
      case kStopped:
        if (entered_ & bit) stopped_ |= bit;
        break;
    }
  }

  // Take every decision that the current state allows, in order
  void decide(unsigned enable, uint32_t odo_count, uint64_t odo_stamp, std::deque<Record>& out) {
    int enabled = __builtin_popcount(enable);
    int needed = enabled >= 2 ? 2 : 1;
    for (;;) {
      bool members_done = (entered_ & ~(left_ | stopped_)) == 0;
      bool members_left = (entered_ & ~left_) == 0;
      bool any_stopped = (entered_ & stopped_) != 0;
      Record record;
      record.odo_count = odo_count;
      record.odo_stamp = odo_stamp;
      record.member = entered_;
      if (state_ == kIdle && enabled > 0 && __builtin_popcount(entered_) >= needed) {
        record.type = kRecEntry;
        fill_entry(record);
        out.push_back(record);
        state_ = kOpen;
        stop_reported_ = false;
        ++passage_count_;
      } else if (state_ == kOpen && any_stopped && !stop_reported_) {
        record.type = kRecStopped;
        fill_entry(record);
        out.push_back(record);
        stop_reported_ = true;
      } else if ((state_ == kOpen && !any_stopped && members_done) || (state_ == kStoppedWait && members_left)) {
        record.type = kRecExit;
        record.agree = state_ == kOpen ? (complete_ & entered_) : 0;
        record.centre_valid = record.agree != 0;
        record.event_time = fuse(exit_time_, entered_, true);
        record.centre_time = fuse(centre_time_, record.agree, false);
        for (int c = 0; c < kChannels; ++c) record.chan_time[c] = (record.agree >> c & 1) ? centre_time_[c] : 0.0;
        out.push_back(record);
        state_ = kIdle;
        stop_reported_ = false;
        entered_ = left_ = stopped_ = complete_ = 0;
      } else if (state_ == kOpen && stop_reported_ && members_done) {
        state_ = kStoppedWait;
      } else {
        break;
      }
    }
  }

 private:
  void fill_entry(Record& record) const {
    record.event_time = fuse(entry_time_, entered_, true);
    for (int c = 0; c < kChannels; ++c) record.chan_time[c] = (entered_ >> c & 1) ? entry_time_[c] : 0.0;
  }

  State state_ = kIdle;
  bool stop_reported_ = false;
  uint16_t passage_count_ = 0;
  unsigned entered_ = 0;
  unsigned left_ = 0;
  unsigned stopped_ = 0;
  unsigned complete_ = 0;
  std::array<double, kChannels> entry_time_{};
  std::array<double, kChannels> exit_time_{};
  std::array<double, kChannels> centre_time_{};
};

// Two-record queue behind the fusion
class RecordQueue {
 public:
  static constexpr int kDepth = 2;

  void reset() { *this = RecordQueue(); }
  uint16_t drop_count() const { return drop_count_; }

  // Offer a decided record, false when both places are taken and it is dropped
  bool offer() {
    if (fill_ == kDepth) {
      if (drop_count_ != 0xFFFF) ++drop_count_;
      return false;
    }
    ++fill_;
    return true;
  }

  // Free the head place once its last word has been taken
  void take() {
    if (fill_ > 0) --fill_;
  }

 private:
  int fill_ = 0;
  uint16_t drop_count_ = 0;
};

}  // namespace passage
}  // namespace qf
