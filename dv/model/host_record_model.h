// Record builder and buffer reference model

#pragma once

#include <cstdint>
#include <deque>
#include <vector>

namespace qf {

class HostRecordModel {
 public:
  static constexpr int kSlots = 8;
  static constexpr int kSequenceLsb = 38;

  enum Source { kNone = 0, kVote = 1, kPass = 2 };

  struct Word {
    bool valid;
    bool last;
    uint64_t data;
  };

  // Readiness the builder must show in the current cycle
  bool vote_ready() const { return grant_ == kVote; }
  bool pass_ready() const { return grant_ == kPass; }
  bool full() const { return used_ == kSlots; }
  int used() const { return used_; }
  uint16_t next_sequence() const { return sequence_; }
  uint32_t lost() const { return lost_; }
  bool overflow() const { return overflow_; }
  std::deque<std::vector<uint64_t>>& expected() { return expected_; }

  // Advance over one clock edge with the inputs of the cycle that ends there
  void clock(const Word& vote, const Word& pass, bool stream_release) {
    const Word* source = grant_ == kVote ? &vote : grant_ == kPass ? &pass : nullptr;
    bool accept = source && source->valid;

    // Complete the record whose last word was accepted one cycle earlier
    int used_next = used_;
    if (commit_pending_) {
      expected_.push_back(staged_);
      ++used_next;
      commit_pending_ = false;
    }
    if (stream_release) --used_next;

    if (accept) {
      uint64_t data = source->data;
      if (first_) {
        keep_ = !full();
        data = (data & ~(0xFFFFull << kSequenceLsb)) | (static_cast<uint64_t>(sequence_) << kSequenceLsb);
        ++sequence_;
        current_.clear();
        if (!keep_) {
          overflow_ = true;
          if (lost_ < 0xFFFF) ++lost_;
        }
      }
      current_.push_back(data);
      first_ = source->last;
      if (source->last && keep_) {
        staged_ = current_;
        commit_pending_ = true;
      }
    }

    // Grant at a record boundary, voter first
    if (grant_ == kNone) {
      if (vote.valid) {
        grant_ = kVote;
      } else if (pass.valid) {
        grant_ = kPass;
      }
    } else if (accept && source->last) {
      grant_ = kNone;
    }
    used_ = used_next;
  }

  void reset() { *this = HostRecordModel(); }

  void clear_overflow() { overflow_ = false; }

 private:
  Source grant_ = kNone;
  bool first_ = true;
  bool keep_ = false;
  bool commit_pending_ = false;
  uint16_t sequence_ = 0;
  uint32_t lost_ = 0;
  bool overflow_ = false;
  int used_ = 0;
  std::vector<uint64_t> current_;
  std::vector<uint64_t> staged_;
  std::deque<std::vector<uint64_t>> expected_;
};

}  // namespace qf
