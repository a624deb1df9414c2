// Voter testbench with three framer stand-ins

#include <algorithm>
#include <array>
#include <cstdint>
#include <random>
#include <vector>

#include "Vtb_voter_top.h"
#include "framer_model.h"
#include "tb_check.h"
#include "verilated.h"
#include "voter_model.h"

namespace {

using Words = std::array<uint64_t, qf::kVoteBankWords>;

constexpr uint16_t kWindow = 3840;
constexpr uint16_t kTolerance = 2880;
constexpr unsigned kStampTolerance = 16;
constexpr int kVoteLimit = 4500;
// Four bits at the slowest bit rate, 640 cycles per bit less 1250 ppm of rate
constexpr uint64_t kFourBitSkew = 2563;

unsigned long long ull(uint64_t v) { return static_cast<unsigned long long>(v); }

Words make_telegram(std::mt19937_64& rng, bool selftest) {
  std::vector<uint8_t> bits(qf::kPayloadBits);
  for (auto& b : bits) b = rng() & 1;
  for (int i = 0; i < 4; ++i) bits[i] = selftest ? 1 : bits[i];
  if (!selftest && bits[0] && bits[1] && bits[2] && bits[3]) bits[1] = 0;
  Words w{};
  for (int i = 0; i < qf::kPayloadBits; ++i) w[i / 64] |= static_cast<uint64_t>(bits[i]) << (63 - i % 64);
  w[15] = static_cast<uint64_t>(qf::crc32_bits(bits.data(), qf::kPayloadBits)) << 32;
  return w;
}

Words corrupt(std::mt19937_64& rng, Words w, int flips) {
  for (int i = 0; i < flips; ++i) {
    int bit = static_cast<int>(rng() % 992);
    w[bit / 64] ^= 1ull << (63 - bit % 64);
  }
  return w;
}

constexpr int kBanks = 4;
constexpr int kDepthLsb = 16;
constexpr int kDepthWidth = 4;
constexpr int kHeaderCombinedLsb = 8;
constexpr int kHeaderCrcOkLsb = 26;

// A completion with the number of repeats in its copy, 1 for a single copy
struct Arrival : qf::VoteArrival {
  int depth = 1;
};

Arrival combined(Arrival a, int depth) {
  a.depth = depth;
  return a;
}

unsigned header_combined(uint64_t header) { return static_cast<unsigned>(header >> kHeaderCombinedLsb) & 7u; }
unsigned word1_depth(uint64_t word, int channel) {
  return static_cast<unsigned>(word >> (kDepthLsb + kDepthWidth * channel)) & 0xFu;
}

// Clear the hold too, because a framer never holds a stamp formed before lock
Arrival prelock(Arrival a) {
  a.completion.stamp_locked = false;
  a.completion.stamp_held = false;
  return a;
}

Arrival unheld(Arrival a) {
  a.completion.stamp_held = false;
  return a;
}

unsigned prelock_mask(const qf::VoteOutcome& o) { return static_cast<unsigned>(o.record[0] >> 14) & 7u; }
unsigned word1_prelock(const qf::VoteOutcome& o) { return static_cast<unsigned>(o.record[1] >> 8) & 7u; }

// Stamp fields of a header word: stamp_apart in bits 13:11, flags from bit 32
constexpr int kHeaderApartLsb = 11;
constexpr int kHeaderOutsideBit = 32;
constexpr int kHeaderUntrustedBit = 33;

unsigned header_apart(uint64_t header) { return static_cast<unsigned>(header >> kHeaderApartLsb) & 7u; }
bool header_untrusted(uint64_t header) { return (header >> kHeaderUntrustedBit) & 1u; }
bool header_outside(uint64_t header) { return (header >> kHeaderOutsideBit) & 1u; }

struct Plan {
  std::vector<Arrival> arrivals;  // cycles relative to the group start
  unsigned enable = 7;
  unsigned healthy = 7;
  bool selftest_active = false;
  int ready_percent = 100;
  uint64_t stall_cycles = 0;  // ready held low from the group start
  uint16_t window = kWindow;
  uint16_t tolerance = kTolerance;
  unsigned stamp_tolerance = kStampTolerance;
  Words expected{};              // words on the expected-telegram port
  unsigned healthy_later = 7;    // health from healthy_change cycles after the group start
  uint64_t healthy_change = ~0ull;
  uint64_t active_change = ~0ull;  // self-test active flips this many cycles after the group start
};

class Bench {
 public:
  Bench(int argc, char** argv) : checker_("voter"), rng_(qf::plusarg(argc, argv, "seed", 1)) {
    context_.commandArgs(argc, argv);
    dut_ = new Vtb_voter_top(&context_);
  }
  ~Bench() {
    dut_->final();
    delete dut_;
  }

  // Decision as the voter drove it on result_o
  struct Result {
    bool accepted = false;
    bool selftest = false;
    unsigned eligible = 0;
    unsigned joined = 0;
    unsigned member = 0;
    unsigned crc_ok = 0;
    unsigned agree = 0;
    unsigned expect_match = 0;
    unsigned stamp_apart = 0;
    bool stamp_untrusted = false;
    unsigned combined = 0;
    bool conflict = false;
    bool with_reject = false;
  };

  qf::Checker& checker() { return checker_; }
  std::mt19937_64& rng() { return rng_; }

  void reset(int cycles) {
    dut_->rst_ni = 0;
    dut_->done_valid_i = 0;
    dut_->rec_ready_i = 0;
    for (int i = 0; i < cycles; ++i) tick();
    dut_->rst_ni = 1;
    model_.reset();
    checker_.check(dut_->hold_o == 0 && !dut_->rec_valid_o, "reset clears holds and the record output");
    check_status();
  }

  // Completion fields for one channel, with the bank the stand-in framer writes next
  Arrival arrival(int channel, uint64_t offset, const Words& words, bool crc_ok, uint64_t stamp) {
    Arrival a;
    a.cycle = offset;
    a.channel = channel;
    a.completion.bank = next_bank_[channel];
    a.completion.crc_ok = crc_ok;
    a.completion.repeat_match = crc_ok && (rng_() & 1);
    a.completion.sync_errors = static_cast<int>(rng_() % 4);
    a.completion.quality = static_cast<uint16_t>(rng_());
    a.completion.stamp = stamp;
    a.completion.words = words;
    next_bank_[channel] = (next_bank_[channel] + 1 + static_cast<int>(bank_rng_() % (kBanks - 1))) % kBanks;
    return a;
  }

  // The same on a bank of the caller's choice, for a channel with one completion in the group
  Arrival arrival_on_bank(int channel, int bank, uint64_t offset, const Words& words, bool crc_ok, uint64_t stamp) {
    Arrival a = arrival(channel, offset, words, crc_ok, stamp);
    a.completion.bank = bank;
    return a;
  }

  // Run one group and check its record or rejection; returns the outcome
  qf::VoteOutcome run(Plan plan, bool reset_mid_vote = false) {
    dut_->window_cycles_i = plan.window;
    dut_->join_tolerance_i = plan.tolerance;
    dut_->stamp_tolerance_i = plan.stamp_tolerance;
    dut_->chan_enable_i = plan.enable;
    dut_->chan_healthy_i = plan.healthy;
    dut_->selftest_active_i = plan.selftest_active;
    ready_percent_ = plan.ready_percent;
    expected_ = plan.expected;

    // Let the stand-in framers write their banks, never a held one
    uint64_t start = cycle_ + 2;
    stall_until_ = start + plan.stall_cycles;
    health_change_at_ = (plan.healthy_change == ~0ull) ? ~0ull : start + plan.healthy_change;
    healthy_later_ = plan.healthy_later;
    active_change_at_ = (plan.active_change == ~0ull) ? ~0ull : start + plan.active_change;
    active_later_ = !plan.selftest_active;
    unsigned eligible = plan.enable & (plan.healthy_change == ~0ull ? plan.healthy : plan.healthy_later);
    for (auto& a : plan.arrivals) {
      a.cycle += start;
      checker_.check(!((dut_->hold_o >> (kBanks * a.channel + a.completion.bank)) & 1u),
                     "channel %d writes bank %d while the voter holds it", a.channel, a.completion.bank);
      banks_[a.channel][a.completion.bank] = a.completion.words;
    }
    std::stable_sort(plan.arrivals.begin(), plan.arrivals.end(),
                     [](const Arrival& x, const Arrival& y) { return x.cycle < y.cycle; });

    const std::vector<qf::VoteArrival> completions(plan.arrivals.begin(), plan.arrivals.end());
    qf::VoteGroup group = qf::VoterModel::form_group(completions, eligible, plan.window);
    ended_ = false;
    results_.clear();
    expect_reads_ = 0;
    if (group.joined == 0) {
      // Completions from ineligible channels leave no trace
      size_t next = 0;
      while (cycle_ < start + kWindow + 400) {
        dut_->done_valid_i = 0;
        while (next < plan.arrivals.size() && plan.arrivals[next].cycle == cycle_) drive_done(plan.arrivals[next++]);
        tick();
        checker_.check(dut_->hold_o == 0 && !dut_->rec_valid_o && !ended_, "cycle %llu ineligible completion acted",
                       ull(cycle_));
      }
      dut_->done_valid_i = 0;
      checker_.check(results_.empty() && expect_reads_ == 0, "no result and no expected-word read without a group");
      check_status();
      return qf::VoteOutcome{};
    }
    uint64_t vote_start = group.close_cycle + 1;
    std::array<int, qf::kChannels> depth{};
    for (const Arrival& a : plan.arrivals) {
      if (((group.joined >> a.channel) & 1u) && a.cycle == group.join_cycle[a.channel]) depth[a.channel] = a.depth;
    }
    qf::VoteOutcome expected = vote(group, depth, plan, vote_start);

    received_.clear();
    ended_ = false;
    rejected_ = false;
    stalls_ = 0;
    unsigned expected_hold = 0;
    holds_seen_ = 0;
    std::vector<qf::VoteArrival> driven;
    size_t next = 0;
    uint64_t limit = vote_start + kVoteLimit + 200000;
    while (!ended_ && cycle_ < limit) {
      dut_->done_valid_i = 0;
      while (next < plan.arrivals.size() && plan.arrivals[next].cycle == cycle_) {
        const Arrival& a = plan.arrivals[next];
        drive_done(a);
        driven.push_back(a);
        if (((group.joined >> a.channel) & 1u) && group.completion[a.channel].stamp == a.completion.stamp &&
            group.completion[a.channel].bank == a.completion.bank && a.cycle <= group.close_cycle) {
          expected_hold |= 1u << (kBanks * a.channel + a.completion.bank);
        }
        ++next;
      }
      if (reset_mid_vote && received_.size() >= 3) {
        checker_.progress("reset in mid-vote at record word %zu", received_.size());
        reset(3);
        return expected;
      }
      bool before_end = !ended_;
      tick();
      holds_seen_ |= dut_->hold_o;
      if (before_end && !ended_) {
        checker_.check((dut_->hold_o & expected_hold) == expected_hold && (dut_->hold_o & ~expected_hold) == 0,
                       "cycle %llu hold %03x expected %03x", ull(cycle_), dut_->hold_o, expected_hold);
      }
    }
    dut_->done_valid_i = 0;
    checker_.check(ended_, "vote ended");
    checker_.check(dut_->hold_o == 0, "banks released at the end of the vote");
    uint64_t busy = end_cycle_ - vote_start - stalls_;
    checker_.check(busy < static_cast<uint64_t>(kVoteLimit), "vote took %llu cycles without stalls", ull(busy));
    longest_vote_ = std::max(longest_vote_, busy);
    checker_.check(rejected_ == !expected.accepted, "accepted %d expected %d", !rejected_, expected.accepted);
    checker_.check(received_.size() == expected.record.size(), "record of %zu words, expected %zu",
                   received_.size(), expected.record.size());
    for (size_t i = 0; i < std::min(received_.size(), expected.record.size()); ++i) {
      checker_.check(received_[i] == expected.record[i], "record word %zu %016llx expected %016llx", i,
                     ull(received_[i]), ull(expected.record[i]));
    }
    checker_.check(outside_events_ == (expected.selftest_outside ? 1 : 0), "self-test outside event count %d",
                   outside_events_);
    outside_events_ = 0;
    model_.count_lost(driven, group, eligible);
    check_status();
    check_result(expected, plan.enable & plan.healthy);

    // Leave a gap before the next group
    for (int i = 0; i < 20; ++i) tick();
    return expected;
  }

  uint64_t cycle() const { return cycle_; }
  uint64_t results_checked() const { return results_checked_; }
  uint64_t conflicts() const { return conflicts_; }
  unsigned expect_matches() const { return expect_matches_; }
  uint64_t longest_vote() const { return longest_vote_; }
  uint16_t lost_count() const { return dut_->lost_count_o; }
  uint16_t disagree_count(int c) const { return static_cast<uint16_t>(dut_->disagree_count_o >> (16 * c)); }
  unsigned holds_seen() const { return holds_seen_; }
  uint16_t stamp_apart_count() const { return dut_->stamp_apart_count_o; }
  uint16_t stamp_untrusted_count() const { return dut_->stamp_untrusted_count_o; }
  const std::vector<uint64_t>& record() const { return received_; }
  Result result() const { return results_.empty() ? Result{} : results_.front(); }

 private:
  static uint32_t odo_count(uint64_t cycle) { return static_cast<uint32_t>(cycle * 7 + 3); }
  static uint64_t odo_stamp(uint64_t cycle) { return cycle * 13 + 5; }

  // Apply the rule of single and combined copies around the model's vote. A CRC-valid single
  // member and a CRC-valid combined member with different copies put the group in conflict, and
  // the combined copies then take no part in the vote. Everything else is the model's.
  qf::VoteOutcome vote(const qf::VoteGroup& group, const std::array<int, qf::kChannels>& depth, const Plan& plan,
                       uint64_t vote_start) {
    unsigned deep = 0;
    for (int c = 0; c < qf::kChannels; ++c) {
      if (((group.joined >> c) & 1u) && depth[c] >= 2) deep |= 1u << c;
    }

    // Take the members from a trial vote on a copy of the model, which leaves the counts alone
    qf::VoterModel trial_model = model_;
    const unsigned member = trial_model.vote(group, plan.tolerance, plan.selftest_active, 0, 0, &plan.expected,
                                             plan.stamp_tolerance).member;
    auto valid = [&](int c) { return ((member >> c) & 1u) && group.completion[c].crc_ok; };
    bool conflict = false;
    for (int a = 0; a < qf::kChannels; ++a) {
      for (int b = 0; b < qf::kChannels; ++b) {
        if (valid(a) && valid(b) && !((deep >> a) & 1u) && ((deep >> b) & 1u) &&
            group.completion[a].words != group.completion[b].words) {
          conflict = true;
        }
      }
    }

    // Vote a conflict on the single copies, by clearing the CRC flag of every combined copy
    qf::VoteGroup voting = group;
    if (conflict) {
      for (int c = 0; c < qf::kChannels; ++c) {
        if ((deep >> c) & 1u) voting.completion[c].crc_ok = false;
      }
    }
    qf::VoteOutcome out = model_.vote(voting, plan.tolerance, plan.selftest_active, odo_count(vote_start),
                                      odo_stamp(vote_start), &plan.expected, plan.stamp_tolerance);

    // Restore the fields that report the copies' own CRC flags
    unsigned crc_ok = 0;
    unsigned expect_match = 0;
    for (int c = 0; c < qf::kChannels; ++c) {
      if (!((group.joined >> c) & 1u) || !group.completion[c].crc_ok) continue;
      crc_ok |= 1u << c;
      if (((member >> c) & 1u) && group.completion[c].words == plan.expected) expect_match |= 1u << c;
    }
    out.crc_ok = crc_ok;
    out.expect_match = expect_match;

    // Add the combined mask to the header and the depths to W1
    if (out.accepted) {
      uint64_t& header = out.record[0];
      header &= ~(7ull << kHeaderCrcOkLsb);
      header |= static_cast<uint64_t>(crc_ok & member) << kHeaderCrcOkLsb;
      header |= static_cast<uint64_t>(deep & member) << kHeaderCombinedLsb;
      for (int c = 0; c < qf::kChannels; ++c) {
        if (!((group.joined >> c) & 1u)) continue;
        out.record[1] |= static_cast<uint64_t>(depth[c]) << (kDepthLsb + kDepthWidth * c);
      }
    }
    expected_combined_ = deep;
    expected_conflict_ = conflict;
    if (conflict) ++conflicts_;
    return out;
  }

  void drive_done(const Arrival& a) {
    int c = a.channel;
    const qf::VoteCompletion& d = a.completion;
    dut_->done_valid_i |= 1u << c;
    dut_->done_bank_i = (dut_->done_bank_i & ~(3u << (2 * c))) | (static_cast<unsigned>(d.bank) << (2 * c));
    dut_->done_depth_i = (dut_->done_depth_i & ~(0xFu << (kDepthWidth * c))) |
                         (static_cast<unsigned>(a.depth) << (kDepthWidth * c));
    set_bit(dut_->done_crc_ok_i, c, d.crc_ok);
    set_bit(dut_->done_repeat_match_i, c, d.repeat_match);
    set_bit(dut_->done_stamp_locked_i, c, d.stamp_locked);
    set_bit(dut_->done_stamp_held_i, c, d.stamp_held);
    dut_->done_sync_errors_i = (dut_->done_sync_errors_i & ~(3u << (2 * c))) | (d.sync_errors << (2 * c));
    dut_->done_quality_i = (dut_->done_quality_i & ~(0xFFFFull << (16 * c))) |
                           (static_cast<uint64_t>(d.quality) << (16 * c));
    if (c == 0) dut_->done_stamp0_i = d.stamp;
    if (c == 1) dut_->done_stamp1_i = d.stamp;
    if (c == 2) dut_->done_stamp2_i = d.stamp;
  }

  template <typename T>
  static void set_bit(T& field, int index, bool value) {
    field = value ? (field | (1u << index)) : (field & ~(1u << index));
  }

  // One result per group, in the cycle of the decision, with the model's masks
  void check_result(const qf::VoteOutcome& e, unsigned eligible) {
    checker_.check(results_.size() == 1, "%zu results for one group", results_.size());
    checker_.check(expect_reads_ == qf::kVoteBankWords, "%d expected-word reads, expected 16", expect_reads_);
    if (results_.empty()) return;
    const Result& r = results_.front();
    bool ok = r.accepted == e.accepted && r.selftest == (e.accepted && e.selftest) && r.eligible == eligible &&
              r.joined == e.joined && r.member == e.member && r.crc_ok == e.crc_ok &&
              r.agree == (e.accepted ? e.agree : 0u) && r.expect_match == e.expect_match &&
              r.stamp_apart == (e.accepted ? e.stamp_apart : 0u) && r.stamp_untrusted == (e.accepted && e.stamp_untrusted);
    checker_.check(ok,
                   "result accepted %d/%d selftest %d/%d eligible %x/%x joined %x/%x member %x/%x crc_ok %x/%x "
                   "agree %x/%x expect_match %x/%x stamp_apart %x/%x stamp_untrusted %d/%d",
                   r.accepted, e.accepted, r.selftest, e.accepted && e.selftest, r.eligible, eligible, r.joined,
                   e.joined, r.member, e.member, r.crc_ok, e.crc_ok, r.agree, e.accepted ? e.agree : 0u,
                   r.expect_match, e.expect_match, r.stamp_apart, e.accepted ? e.stamp_apart : 0u, r.stamp_untrusted,
                   e.accepted && e.stamp_untrusted);
    checker_.check(r.combined == expected_combined_ && r.conflict == expected_conflict_,
                   "result combined %x/%x conflict %d/%d", r.combined, expected_combined_, r.conflict,
                   expected_conflict_);
    checker_.check(e.accepted || r.with_reject, "rejected group's result outside the ev_reject cycle");
    ++results_checked_;
    expect_matches_ += __builtin_popcount(r.expect_match);
  }

  void tick() {
    if (cycle_ == health_change_at_) dut_->chan_healthy_i = healthy_later_;
    if (cycle_ == active_change_at_) dut_->selftest_active_i = active_later_;
    bool ready = static_cast<int>(rng_() % 100) < ready_percent_;
    dut_->rec_ready_i = (ready && cycle_ >= stall_until_) ? 1 : 0;
    dut_->odo_count_i = odo_count(cycle_);
    dut_->odo_stamp_i = odo_stamp(cycle_);
    dut_->clk_i = 0;
    dut_->eval();

    // Sample this cycle's reads and handshake before the edge
    unsigned enables = dut_->read_enable_o;
    std::array<uint64_t, qf::kChannels> responses{};
    for (int c = 0; c < qf::kChannels; ++c) {
      int bank = (dut_->read_bank_o >> (2 * c)) & 3;
      int word = (dut_->read_word_o >> (4 * c)) & 0xF;
      responses[c] = banks_[c][bank][word];
      // The flops hold their random start values until the first edge in reset
      if (dut_->rst_ni && ((enables >> c) & 1u)) {
        checker_.check((dut_->hold_o >> (kBanks * c + bank)) & 1u, "cycle %llu read of an unheld bank", ull(cycle_));
      }
    }
    // The expected word is read in lockstep with every member read
    bool expect_enable = dut_->expect_enable_o;
    int expect_word = dut_->expect_word_o;
    if (expect_enable) {
      ++expect_reads_;
      for (int c = 0; c < qf::kChannels; ++c) {
        if ((enables >> c) & 1u) {
          checker_.check(((dut_->read_word_o >> (4 * c)) & 0xF) == static_cast<unsigned>(expect_word),
                         "cycle %llu expected word %d out of step with channel %d", ull(cycle_), expect_word, c);
        }
      }
    }
    bool valid = dut_->rec_valid_o;
    if (had_stall_) {
      checker_.check(valid && dut_->rec_data_o == stall_data_ && dut_->rec_last_o == stall_last_,
                     "cycle %llu record word changed while stalled", ull(cycle_));
    }
    had_stall_ = valid && !dut_->rec_ready_i;
    stall_data_ = dut_->rec_data_o;
    stall_last_ = dut_->rec_last_o;
    if (had_stall_) ++stalls_;
    if (valid && dut_->rec_ready_i) {
      received_.push_back(dut_->rec_data_o);
      if (dut_->rec_last_o) {
        ended_ = true;
        end_cycle_ = cycle_;
      }
    }

    dut_->clk_i = 1;
    dut_->eval();
    ++cycle_;

    // The framer's RAM answers one cycle later; its own reads disturb the port otherwise
    if ((enables >> 0) & 1u) {
      dut_->read_data0_i = responses[0];
    } else if (rng_() % 3 == 0) {
      dut_->read_data0_i = rng_();
    }
    if ((enables >> 1) & 1u) {
      dut_->read_data1_i = responses[1];
    } else if (rng_() % 3 == 0) {
      dut_->read_data1_i = rng_();
    }
    if ((enables >> 2) & 1u) {
      dut_->read_data2_i = responses[2];
    } else if (rng_() % 3 == 0) {
      dut_->read_data2_i = rng_();
    }
    dut_->clk_i = 0;
    dut_->eval();

    if (expect_enable) {
      dut_->expect_data_i = expected_[expect_word];
    } else if (rng_() % 3 == 0) {
      dut_->expect_data_i = rng_();
    }
    if (dut_->result_valid_o) {
      Result r;
      r.accepted = dut_->result_accepted_o;
      r.selftest = dut_->result_selftest_o;
      r.eligible = dut_->result_eligible_o;
      r.joined = dut_->result_joined_o;
      r.member = dut_->result_member_o;
      r.crc_ok = dut_->result_crc_ok_o;
      r.agree = dut_->result_agree_o;
      r.expect_match = dut_->result_expect_match_o;
      r.stamp_apart = dut_->result_stamp_apart_o;
      r.stamp_untrusted = dut_->result_stamp_untrusted_o;
      r.combined = dut_->result_combined_o;
      r.conflict = dut_->result_conflict_o;
      r.with_reject = dut_->ev_reject_o;
      results_.push_back(r);
    }

    if (dut_->ev_reject_o) {
      rejected_ = true;
      ended_ = true;
      end_cycle_ = cycle_;
    }
    if (dut_->ev_selftest_outside_o) ++outside_events_;
  }

  void check_status() {
    const qf::VoterStatus& s = model_.status();
    bool ok = dut_->accepted_count_o == s.accepted_count && dut_->rejected_count_o == s.rejected_count &&
              dut_->selftest_count_o == s.selftest_count && dut_->outlier_count_o == s.outlier_count &&
              dut_->lost_count_o == s.lost_count && dut_->stamp_apart_count_o == s.stamp_apart_count &&
              dut_->stamp_untrusted_count_o == s.stamp_untrusted_count;
    for (int c = 0; c < qf::kChannels; ++c) {
      ok = ok && ((dut_->disagree_count_o >> (16 * c)) & 0xFFFF) == s.disagree_count[c];
    }
    checker_.check(ok,
                   "status accepted %u/%u rejected %u/%u selftest %u/%u outlier %u/%u lost %u/%u disagree %012llx "
                   "stamp apart %u/%u untrusted %u/%u",
                   dut_->accepted_count_o, s.accepted_count, dut_->rejected_count_o, s.rejected_count,
                   dut_->selftest_count_o, s.selftest_count, dut_->outlier_count_o, s.outlier_count,
                   dut_->lost_count_o, s.lost_count, ull(dut_->disagree_count_o), dut_->stamp_apart_count_o,
                   s.stamp_apart_count, dut_->stamp_untrusted_count_o, s.stamp_untrusted_count);
  }

  VerilatedContext context_;
  Vtb_voter_top* dut_ = nullptr;
  qf::Checker checker_;
  std::mt19937_64 rng_;
  qf::VoterModel model_;
  uint64_t cycle_ = 0;
  std::array<std::array<Words, kBanks>, qf::kChannels> banks_{};
  std::array<int, qf::kChannels> next_bank_{};
  std::mt19937_64 bank_rng_{0xBA4C};
  unsigned expected_combined_ = 0;
  bool expected_conflict_ = false;
  uint64_t conflicts_ = 0;
  unsigned holds_seen_ = 0;
  int ready_percent_ = 100;
  uint64_t stall_until_ = 0;
  std::vector<uint64_t> received_;
  bool ended_ = false;
  bool rejected_ = false;
  uint64_t end_cycle_ = 0;
  uint64_t stalls_ = 0;
  bool had_stall_ = false;
  uint64_t stall_data_ = 0;
  bool stall_last_ = false;
  int outside_events_ = 0;
  uint64_t longest_vote_ = 0;
  Words expected_{};
  uint64_t health_change_at_ = ~0ull;
  uint64_t active_change_at_ = ~0ull;
  bool active_later_ = false;
  unsigned healthy_later_ = 7;
  std::vector<Result> results_;
  int expect_reads_ = 0;
  uint64_t results_checked_ = 0;
  unsigned expect_matches_ = 0;
};

// A group of identical CRC-valid copies, with stamp results worked out by hand
struct StampCase {
  const char* name;
  unsigned enable;
  std::array<uint64_t, qf::kChannels> stamps;
  unsigned locked;
  unsigned held;
  unsigned tolerance;
  unsigned apart;
  bool untrusted;
  uint64_t fused;
  unsigned prelock;  // W0 16:14 and W1 10:8 alike, since every joined channel is a member
};

void check_stamp_case(Bench& bench, const Words& telegram, const StampCase& k) {
  qf::Checker& checker = bench.checker();
  Plan p;
  p.enable = k.enable;
  p.stamp_tolerance = k.tolerance;
  for (int c = 0; c < qf::kChannels; ++c) {
    if (!((k.enable >> c) & 1u)) continue;
    p.arrivals.push_back(bench.arrival(c, 10 * c, telegram, true, k.stamps[c]));
    p.arrivals.back().completion.stamp_locked = (k.locked >> c) & 1u;
    p.arrivals.back().completion.stamp_held = (k.held >> c) & 1u;
  }
  uint16_t apart_before = bench.stamp_apart_count();
  uint16_t untrusted_before = bench.stamp_untrusted_count();
  bench.run(p);
  const std::vector<uint64_t>& w = bench.record();
  Bench::Result r = bench.result();
  if (!checker.check(r.accepted && w.size() == qf::kRecordWords, "%s: accepted %d, %zu words", k.name, r.accepted,
                     w.size())) {
    return;
  }
  checker.check(header_apart(w[0]) == k.apart && r.stamp_apart == k.apart, "%s: stamp_apart W0 %u result %u expected %u",
                k.name, header_apart(w[0]), r.stamp_apart, k.apart);
  checker.check(header_untrusted(w[0]) == k.untrusted && r.stamp_untrusted == k.untrusted,
                "%s: untrusted W0 %d result %d expected %d", k.name, header_untrusted(w[0]), r.stamp_untrusted,
                k.untrusted);
  checker.check(w[2] == k.fused, "%s: fused %016llx expected %016llx", k.name, ull(w[2]), ull(k.fused));
  unsigned header_prelock = static_cast<unsigned>(w[0] >> 14) & 7u;
  unsigned crc_word_prelock = static_cast<unsigned>(w[1] >> 8) & 7u;
  checker.check(header_prelock == k.prelock && crc_word_prelock == k.prelock, "%s: prelock W0 %u W1 %u expected %u",
                k.name, header_prelock, crc_word_prelock, k.prelock);
  unsigned apart_step = static_cast<unsigned>(bench.stamp_apart_count() - apart_before);
  unsigned untrusted_step = static_cast<unsigned>(bench.stamp_untrusted_count() - untrusted_before);
  checker.check(apart_step == static_cast<unsigned>(__builtin_popcount(k.apart)) &&
                    untrusted_step == (k.untrusted ? 1u : 0u),
                "%s: counts rose by %u and %u", k.name, apart_step, untrusted_step);
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  qf::Checker& checker = bench.checker();
  std::mt19937_64& rng = bench.rng();
  bench.reset(4);
  const uint64_t base = 1ull << 40;

  // Three agreeing copies
  checker.progress("three agreeing copies");
  {
    Plan p;
    Words t = make_telegram(rng, false);
    p.arrivals = {bench.arrival(0, 0, t, true, base), bench.arrival(1, 300, t, true, base + 300),
                  bench.arrival(2, 700, t, true, base + 700)};
    qf::VoteOutcome o = bench.run(p);
    checker.check(o.accepted && o.agree == 7 && o.member == 7, "three copies agree");
  }

  // Two agreeing copies and one corrupted
  checker.progress("two agreeing copies");
  {
    Plan p;
    Words t = make_telegram(rng, false);
    p.expected = t;
    p.arrivals = {bench.arrival(0, 0, t, true, base), bench.arrival(1, 40, corrupt(rng, t, 5), false, base + 40),
                  bench.arrival(2, 80, t, true, base + 80)};
    qf::VoteOutcome o = bench.run(p);
    checker.check(o.accepted && o.agree == 5 && o.record.size() == 25 && ((o.record[7] >> 16) & 0xFFFF) == 5,
                  "two of three agree, five bits counted against channel 1");
    checker.check(o.expect_match == 5 && o.crc_ok == 5, "expected words match channels 0 and 2 only");
  }

  // A CRC-valid copy of another telegram disagrees
  checker.progress("valid copy that disagrees");
  {
    Plan p;
    Words t = make_telegram(rng, false);
    p.arrivals = {bench.arrival(0, 0, make_telegram(rng, false), true, base),
                  bench.arrival(1, 10, t, true, base + 10), bench.arrival(2, 20, t, true, base + 20)};
    qf::VoteOutcome o = bench.run(p);
    checker.check(o.accepted && o.agree == 6, "channels 1 and 2 agree, channel 0 disagrees");
  }

  // Only one valid copy
  checker.progress("one valid copy");
  {
    Plan p;
    Words t = make_telegram(rng, false);
    p.expected = t;
    p.arrivals = {bench.arrival(0, 0, t, true, base), bench.arrival(1, 5, corrupt(rng, t, 2), false, base + 5),
                  bench.arrival(2, 9, corrupt(rng, t, 3), false, base + 9)};
    qf::VoteOutcome o = bench.run(p);
    checker.check(!o.accepted, "one valid copy is rejected");
    checker.check(o.expect_match == 1, "a rejected group still reports the matching channel");
  }

  // Identical CRC-invalid copies form the majority, even with a correct CRC in them
  checker.progress("crc-invalid majority");
  {
    Plan p;
    Words t = make_telegram(rng, false);
    p.arrivals = {bench.arrival(0, 0, t, false, base), bench.arrival(1, 5, t, false, base + 5),
                  bench.arrival(2, 9, corrupt(rng, t, 1), true, base + 9)};
    qf::VoteOutcome o = bench.run(p);
    checker.check(!o.accepted, "a majority of CRC-invalid copies is never accepted");
  }

  // Four bits of skew at the slowest bit rate
  checker.progress("four-bit skew");
  {
    Plan p;
    Words t = make_telegram(rng, false);
    p.arrivals = {bench.arrival(0, 0, t, true, base), bench.arrival(1, kFourBitSkew / 2, t, true, base + 1282),
                  bench.arrival(2, kFourBitSkew, t, true, base + kFourBitSkew)};
    qf::VoteOutcome o = bench.run(p);
    checker.check(o.accepted && o.member == 7, "three channels spread over four bits all vote");

    Plan q;
    q.enable = 5;
    q.arrivals = {bench.arrival(2, 0, t, true, base + kFourBitSkew), bench.arrival(0, kFourBitSkew, t, true, base)};
    o = bench.run(q);
    checker.check(o.accepted && o.member == 5 && o.record[2] == base + kFourBitSkew / 2,
                  "two channels four bits apart vote on their mean");

    Plan r;
    r.arrivals = {bench.arrival(0, 0, t, true, base), bench.arrival(1, 3, t, true, base),
                  bench.arrival(2, kFourBitSkew, t, true, base + kFourBitSkew)};
    o = bench.run(r);
    checker.check(o.accepted && o.member == 7, "a channel four bits behind two others still votes");
  }

  // Outliers beyond the join tolerance
  checker.progress("outliers");
  {
    Words t = make_telegram(rng, false);
    Plan p;
    p.expected = t;
    p.arrivals = {bench.arrival(0, 0, t, true, base), bench.arrival(1, 2, t, true, base + 10),
                  bench.arrival(2, 30, t, true, base + 10 + kTolerance + 1)};
    qf::VoteOutcome o = bench.run(p);
    checker.check(o.accepted && o.member == 3 && o.outlier == 4, "a stamp one tick beyond tolerance is dropped");
    checker.check(o.joined == 7 && o.expect_match == 3, "an outlier's matching copy is not reported");

    Plan q;
    q.arrivals = {bench.arrival(0, 0, t, true, base), bench.arrival(1, 2, t, true, base + 10),
                  bench.arrival(2, 30, t, true, base + 10 + kTolerance)};
    o = bench.run(q);
    checker.check(o.accepted && o.member == 7, "a stamp exactly at tolerance stays");

    Plan r;
    r.enable = 3;
    r.arrivals = {bench.arrival(0, 0, t, true, base), bench.arrival(1, 2, t, true, base + 2 * kTolerance + 2)};
    o = bench.run(r);
    checker.check(!o.accepted && o.outlier == 3, "two members further apart than twice the tolerance");
  }

  // Sync stamps formed before timing lock
  checker.progress("pre-lock stamps");
  {
    Words t = make_telegram(rng, false);
    const uint64_t candidate = 40;

    Plan p;
    p.enable = 3;
    p.arrivals = {bench.arrival(0, 0, t, true, base), prelock(bench.arrival(1, 20, t, true, base + candidate))};
    qf::VoteOutcome o = bench.run(p);
    checker.check(o.accepted && o.member == 3 && o.record[2] == base && prelock_mask(o) == 2 &&
                      word1_prelock(o) == 2 && o.record[3] == base && o.record[4] == base + candidate,
                  "two members, channel 1 pre-lock: fused %llu, mask %u, W1 %u", ull(o.record[2]), prelock_mask(o),
                  word1_prelock(o));

    Plan q;
    q.enable = 3;
    q.arrivals = {prelock(bench.arrival(0, 0, t, true, base - candidate)), bench.arrival(1, 20, t, true, base)};
    o = bench.run(q);
    checker.check(o.accepted && o.record[2] == base && prelock_mask(o) == 1 && o.record[3] == base - candidate,
                  "two members, channel 0 pre-lock: fused %llu, mask %u", ull(o.record[2] - base), prelock_mask(o));

    Plan r;
    r.arrivals = {bench.arrival(0, 0, t, true, base), prelock(bench.arrival(1, 10, t, true, base + candidate)),
                  bench.arrival(2, 30, t, true, base + 7)};
    o = bench.run(r);
    checker.check(o.accepted && o.member == 7 && o.record[2] == base + 3 && prelock_mask(o) == 2,
                  "three members, one pre-lock: fused base%+lld, mask %u", static_cast<long long>(o.record[2] - base),
                  prelock_mask(o));

    Plan u;
    u.arrivals = {prelock(bench.arrival(0, 0, t, true, base)), bench.arrival(1, 10, t, true, base + 12),
                  prelock(bench.arrival(2, 30, t, true, base + 2 * candidate))};
    o = bench.run(u);
    checker.check(o.accepted && o.record[2] == base + 12 && prelock_mask(o) == 5,
                  "three members, two pre-lock: fused base%+lld, mask %u", static_cast<long long>(o.record[2] - base),
                  prelock_mask(o));

    Plan v;
    v.arrivals = {prelock(bench.arrival(0, 0, t, true, base)), prelock(bench.arrival(1, 10, t, true, base + candidate)),
                  prelock(bench.arrival(2, 30, t, true, base + 10))};
    o = bench.run(v);
    checker.check(o.accepted && o.record[2] == base + 10 && prelock_mask(o) == 7 && header_untrusted(o.record[0]),
                  "three members, all pre-lock: untrusted median base%+lld, mask %u",
                  static_cast<long long>(o.record[2] - base), prelock_mask(o));

    Plan w;
    w.enable = 5;
    w.arrivals = {prelock(bench.arrival(0, 0, t, true, base)), prelock(bench.arrival(2, 10, t, true, base + candidate))};
    o = bench.run(w);
    checker.check(o.accepted && o.record[2] == base + candidate / 2 && prelock_mask(o) == 5 && word1_prelock(o) == 5 &&
                      header_untrusted(o.record[0]),
                  "two members, both pre-lock: untrusted mean base%+lld, mask %u, W1 %u",
                  static_cast<long long>(o.record[2] - base), prelock_mask(o), word1_prelock(o));

    Plan x;
    x.arrivals = {bench.arrival(0, 0, t, true, base), bench.arrival(1, 10, t, true, base + candidate),
                  bench.arrival(2, 30, t, true, base + 10)};
    o = bench.run(x);
    checker.check(o.accepted && o.record[2] == base + 5 && prelock_mask(o) == 0 && word1_prelock(o) == 0 &&
                      header_apart(o.record[0]) == 2,
                  "three members, none pre-lock, channel 1 a candidate off: mean base%+lld, mask %u, W1 %u, apart %u",
                  static_cast<long long>(o.record[2] - base), prelock_mask(o), word1_prelock(o),
                  header_apart(o.record[0]));

    // The only locked member disagrees, so the agreeing pre-lock members fuse as before
    Plan y;
    y.arrivals = {bench.arrival(0, 0, make_telegram(rng, false), true, base),
                  prelock(bench.arrival(1, 10, t, true, base + candidate)),
                  prelock(bench.arrival(2, 30, t, true, base + 10))};
    o = bench.run(y);
    checker.check(o.accepted && o.agree == 6 && o.record[2] == base + 25 && prelock_mask(o) == 6 &&
                      header_untrusted(o.record[0]),
                  "locked member outside the agree mask: untrusted, fused base%+lld, mask %u",
                  static_cast<long long>(o.record[2] - base), prelock_mask(o));

    // Membership still takes the centre of every joined stamp, and an outlier stays out of the mask
    Plan z;
    z.arrivals = {bench.arrival(0, 0, t, true, base), prelock(bench.arrival(1, 2, t, true, base + 10)),
                  prelock(bench.arrival(2, 30, t, true, base + 10 + kTolerance + 1))};
    o = bench.run(z);
    checker.check(o.accepted && o.member == 3 && o.outlier == 4 && o.record[2] == base && prelock_mask(o) == 2 &&
                      word1_prelock(o) == 6,
                  "pre-lock outlier beyond the tolerance of the joined median: member %u, mask %u, W1 %u", o.member,
                  prelock_mask(o), word1_prelock(o));
    Plan zz = z;
    zz.arrivals = {bench.arrival(0, 0, t, true, base), prelock(bench.arrival(1, 2, t, true, base + 10)),
                   prelock(bench.arrival(2, 30, t, true, base + 10 + kTolerance))};
    o = bench.run(zz);
    checker.check(o.accepted && o.member == 7 && o.record[2] == base && prelock_mask(o) == 6 && word1_prelock(o) == 6,
                  "pre-lock stamp at the tolerance stays a member: member %u, mask %u, W1 %u", o.member,
                  prelock_mask(o), word1_prelock(o));

    // A locked outlier stays out of W1, and a channel that never joined leaves its bit clear
    Plan zo;
    zo.enable = 3;
    zo.arrivals = {prelock(bench.arrival(0, 0, t, true, base)), bench.arrival(1, 2, t, true, base + 10),
                   prelock(bench.arrival(2, 30, t, true, base + 20))};
    o = bench.run(zo);
    checker.check(o.accepted && o.joined == 3 && prelock_mask(o) == 1 && word1_prelock(o) == 1,
                  "channel 2 not enabled: joined %u, mask %u, W1 %u", o.joined, prelock_mask(o), word1_prelock(o));
    Plan zl;
    zl.arrivals = {prelock(bench.arrival(0, 0, t, true, base)), prelock(bench.arrival(1, 2, t, true, base + 10)),
                   bench.arrival(2, 30, t, true, base + 10 + kTolerance + 1)};
    o = bench.run(zl);
    checker.check(o.accepted && o.outlier == 4 && prelock_mask(o) == 3 && word1_prelock(o) == 3,
                  "locked outlier: outlier %u, mask %u, W1 %u", o.outlier, prelock_mask(o), word1_prelock(o));

    // A locked outlier that is not held shows in W1 only, and so does nothing of a channel that never joined
    Plan zh;
    zh.arrivals = {bench.arrival(0, 0, t, true, base), bench.arrival(1, 2, t, true, base + 10),
                   unheld(bench.arrival(2, 30, t, true, base + 10 + kTolerance + 1))};
    o = bench.run(zh);
    checker.check(o.accepted && o.outlier == 4 && o.record[2] == base + 5 && prelock_mask(o) == 0 &&
                      word1_prelock(o) == 4 && !header_untrusted(o.record[0]),
                  "locked outlier not held: outlier %u, mask %u, W1 %u", o.outlier, prelock_mask(o), word1_prelock(o));
    Plan zn;
    zn.enable = 3;
    zn.arrivals = {bench.arrival(0, 0, t, true, base), unheld(bench.arrival(1, 2, t, true, base + 10)),
                   unheld(bench.arrival(2, 30, t, true, base + 20))};
    o = bench.run(zn);
    checker.check(o.accepted && o.joined == 3 && o.record[2] == base && prelock_mask(o) == 2 && word1_prelock(o) == 2 &&
                      header_apart(o.record[0]) == 0 && !header_untrusted(o.record[0]),
                  "channel 2 not enabled, channel 1 not held: joined %u, fused base%+lld, mask %u, W1 %u", o.joined,
                  static_cast<long long>(o.record[2] - base), prelock_mask(o), word1_prelock(o));
  }

  // Stamp comparison of the locked members, table rows and edges
  checker.progress("stamp comparison");
  {
    Words t = make_telegram(rng, false);
    const uint64_t top = 0;  // stamps below wrap as top - n
    const uint64_t carry = base + (1ull << 32);
    const std::vector<StampCase> cases = {
        {"three locked, three pairs", 7, {base, base + 5, base + 9}, 7, 7, 16, 0, false, base + 5, 0},
        {"three locked, chain of two pairs", 7, {base + 30, base + 15, base}, 7, 7, 16, 0, false, base + 15, 0},
        {"three locked, one pair, channel 2 off", 7, {base, base + 4, base + 44}, 7, 7, 16, 4, false, base + 2, 0},
        {"three locked, one pair, channel 0 off", 7, {base + 43, base, base + 3}, 7, 7, 16, 1, false, base + 1, 0},
        {"three locked, one pair, channel 1 off below", 7, {base + 7, base - 40, base}, 7, 7, 16, 2, false, base + 3, 0},
        {"three locked, no pair", 7, {base, base + 40, base + 80}, 7, 7, 16, 7, true, base + 40, 0},
        {"three locked, pair at the tolerance", 7, {base, base + 16, base + 33}, 7, 7, 16, 4, false, base + 8, 0},
        {"two locked at the tolerance", 3, {base, base + 16, 0}, 3, 3, 16, 0, false, base + 8, 0},
        {"two locked one tick beyond, both held", 3, {base, base + 17, 0}, 3, 3, 16, 3, true, base + 8, 0},
        {"two locked across the wrap", 5, {top - 5, 0, top + 5}, 5, 5, 16, 0, false, 0, 0},
        {"two locked apart across the wrap", 6, {0, top - 10, top + 10}, 6, 6, 16, 6, true, 0, 0},
        {"three locked, one pair across the wrap", 7, {top - 3, top + 2, top - 50}, 7, 7, 16, 4, false, ~0ull, 0},
        {"two locked across bit 32", 3, {carry - 3, carry + 4, 0}, 3, 3, 16, 0, false, carry, 0},
        {"two locked apart across bit 32", 3, {carry - 13, carry + 17, 0}, 3, 3, 16, 3, true, carry + 2, 0},
        {"two of three locked, apart, both held", 7, {base, base + 40, base + 30}, 5, 5, 16, 5, true, base + 30, 2},
        {"two of three locked, agreeing", 7, {base + 40, base, base + 10}, 6, 6, 16, 0, false, base + 5, 1},
        {"one locked", 7, {base + 3, base + 40, base + 80}, 1, 1, 16, 0, false, base + 3, 6},
        {"none locked", 7, {base, base + 40, base + 80}, 0, 0, 16, 0, true, base + 40, 7},
        {"tolerance 0, equal stamps", 3, {base, base, 0}, 3, 3, 0, 0, false, base, 0},
        {"tolerance 0, one tick", 3, {base, base + 1, 0}, 3, 3, 0, 3, true, base, 0},
        {"tolerance 255 at 255", 5, {base, 0, base + 255}, 5, 5, 255, 0, false, base + 127, 0},
        {"tolerance 255 at 256", 5, {base, 0, base + 256}, 5, 5, 255, 5, true, base + 128, 0},

        // Two locked members that disagree, decided by the hold
        {"two locked apart, channel 0 held", 3, {base, base + 40, 0}, 3, 1, 16, 2, false, base, 2},
        {"two locked apart, channel 1 held", 3, {base, base + 40, 0}, 3, 2, 16, 1, false, base + 40, 1},
        {"two locked apart, both held", 3, {base, base + 40, 0}, 3, 3, 16, 3, true, base + 20, 0},
        {"two locked apart, none held", 3, {base, base + 40, 0}, 3, 0, 16, 3, true, base + 20, 3},
        {"two of three locked apart, channel 0 held", 7, {base, base + 40, base + 5}, 3, 1, 16, 2, false, base, 6},
        {"two of three locked apart, none held", 7, {base, base + 40, base + 5}, 3, 0, 16, 3, true, base + 5, 7},
        {"two locked, one held, one tick beyond", 3, {base, base + 17, 0}, 3, 2, 16, 1, false, base + 17, 1},
        {"two locked, one held, at the tolerance", 3, {base, base + 16, 0}, 3, 2, 16, 0, false, base + 16, 1},
        {"two locked, one held, apart across the wrap", 5, {top - 10, 0, top + 10}, 5, 4, 16, 1, false, 10, 1},
        {"two locked, one held, apart across bit 32", 3, {carry - 13, carry + 17, 0}, 3, 1, 16, 2, false, carry - 13,
         2},
        {"two locked agreeing, one held", 3, {base, base + 6, 0}, 3, 2, 16, 0, false, base + 6, 1},
        {"two locked agreeing, none held", 3, {base, base + 6, 0}, 3, 0, 16, 0, true, base + 3, 3},

        // Three locked members with part of them held
        {"three locked agreeing, none held", 7, {base, base + 3, base + 7}, 7, 0, 16, 0, true, base + 3, 7},
        {"three locked agreeing, two held", 7, {base, base + 5, base + 9}, 7, 5, 16, 0, false, base + 4, 2},
        {"three locked agreeing, one held", 7, {base, base + 5, base + 9}, 7, 2, 16, 0, false, base + 5, 5},
        {"three locked, one pair, none held", 7, {base, base + 4, base + 44}, 7, 0, 16, 4, true, base + 4, 7},
        {"three locked, one pair, one of it held", 7, {base, base + 3, base + 43}, 7, 1, 16, 4, false, base, 6},
        {"three locked, only the apart member held", 7, {base, base + 3, base + 43}, 7, 4, 16, 4, true, base + 3, 3},
        {"three locked, no pair, one held", 7, {base, base + 40, base + 80}, 7, 2, 16, 7, true, base + 40, 5},
        {"one locked, not held", 7, {base + 3, base + 40, base + 80}, 1, 0, 16, 0, true, base + 40, 7},
        {"hold mark without lock", 7, {base + 3, base + 40, base + 80}, 1, 3, 16, 0, false, base + 3, 6},
    };
    for (const StampCase& k : cases) check_stamp_case(bench, t, k);

    // A locked member outside the agree mask takes no part
    Plan p;
    p.arrivals = {bench.arrival(0, 0, make_telegram(rng, false), true, base + 2), bench.arrival(1, 10, t, true, base),
                  bench.arrival(2, 20, t, true, base + 40)};
    bench.run(p);
    const std::vector<uint64_t>& w = bench.record();
    Bench::Result r = bench.result();
    checker.check(w.size() == qf::kRecordWords && r.agree == 6 && header_apart(w[0]) == 6 && header_untrusted(w[0]) &&
                      r.stamp_apart == 6 && r.stamp_untrusted && w[2] == base + 20,
                  "disagreeing locked member: agree %u, apart %u, fused base%+lld", r.agree, r.stamp_apart,
                  static_cast<long long>(w.empty() ? 0 : w[2] - base));

    // The same with the far agreeing member not held, so the held one decides
    Plan n;
    n.arrivals = {bench.arrival(0, 0, make_telegram(rng, false), true, base + 2), bench.arrival(1, 10, t, true, base),
                  unheld(bench.arrival(2, 20, t, true, base + 40))};
    bench.run(n);
    r = bench.result();
    checker.check(w.size() == qf::kRecordWords && r.agree == 6 && header_apart(w[0]) == 4 && !header_untrusted(w[0]) &&
                      r.stamp_apart == 4 && !r.stamp_untrusted && w[2] == base && ((w[0] >> 14) & 7u) == 4,
                  "disagreeing locked member, channel 2 not held: agree %u, apart %u, fused base%+lld", r.agree,
                  r.stamp_apart, static_cast<long long>(w.empty() ? 0 : w[2] - base));

    // Self-test records carry the marks beside the outside flag
    Words s = make_telegram(rng, true);
    Plan q;
    q.selftest_active = false;
    q.arrivals = {bench.arrival(0, 0, s, true, base), bench.arrival(1, 10, s, true, base + 40),
                  bench.arrival(2, 20, s, true, base + 80)};
    bench.run(q);
    r = bench.result();
    checker.check(w.size() == qf::kRecordWords && (w[0] >> 60) == qf::kRecSelfTest && header_outside(w[0]) &&
                      header_untrusted(w[0]) && header_apart(w[0]) == 7 && w[2] == base + 40 && r.selftest &&
                      r.stamp_apart == 7 && r.stamp_untrusted,
                  "self-test outside, no pair: W0 %016llx, W2 base%+lld", ull(w.empty() ? 0 : w[0]),
                  static_cast<long long>(w.empty() ? 0 : w[2] - base));
    Plan u;
    u.selftest_active = true;
    u.arrivals = {bench.arrival(0, 0, s, true, base + 44), bench.arrival(1, 10, s, true, base),
                  bench.arrival(2, 20, s, true, base + 6)};
    bench.run(u);
    r = bench.result();
    checker.check(w.size() == qf::kRecordWords && (w[0] >> 60) == qf::kRecSelfTest && !header_outside(w[0]) &&
                      !header_untrusted(w[0]) && header_apart(w[0]) == 1 && w[2] == base + 3 && r.stamp_apart == 1 &&
                      !r.stamp_untrusted,
                  "self-test inside, one pair: W0 %016llx, W2 base%+lld", ull(w.empty() ? 0 : w[0]),
                  static_cast<long long>(w.empty() ? 0 : w[2] - base));
    Plan h;
    h.selftest_active = false;
    h.arrivals = {unheld(bench.arrival(0, 0, s, true, base)), unheld(bench.arrival(1, 10, s, true, base + 3)),
                  unheld(bench.arrival(2, 20, s, true, base + 7))};
    bench.run(h);
    r = bench.result();
    checker.check(w.size() == qf::kRecordWords && (w[0] >> 60) == qf::kRecSelfTest && header_outside(w[0]) &&
                      header_untrusted(w[0]) && header_apart(w[0]) == 0 && ((w[0] >> 14) & 7u) == 7 &&
                      w[2] == base + 3 && r.stamp_apart == 0 && r.stamp_untrusted,
                  "self-test outside, agreeing and none held: W0 %016llx, W2 base%+lld", ull(w.empty() ? 0 : w[0]),
                  static_cast<long long>(w.empty() ? 0 : w[2] - base));

    // A rejected group marks nothing and counts nothing
    uint16_t apart_before = bench.stamp_apart_count();
    uint16_t untrusted_before = bench.stamp_untrusted_count();
    Plan v;
    v.enable = 3;
    v.arrivals = {bench.arrival(0, 0, t, true, base), bench.arrival(1, 10, make_telegram(rng, false), true, base + 40)};
    bench.run(v);
    r = bench.result();
    checker.check(!r.accepted && r.with_reject && r.stamp_apart == 0 && !r.stamp_untrusted && w.empty(),
                  "rejected group: accepted %d, apart %u, untrusted %d, %zu words", r.accepted, r.stamp_apart,
                  r.stamp_untrusted, w.size());
    Plan x;
    x.arrivals = {bench.arrival(0, 0, t, false, base), bench.arrival(1, 10, t, false, base + 40),
                  bench.arrival(2, 20, corrupt(rng, t, 3), true, base + 80)};
    bench.run(x);
    r = bench.result();
    checker.check(!r.accepted && r.stamp_apart == 0 && !r.stamp_untrusted,
                  "rejected group of three: apart %u, untrusted %d", r.stamp_apart, r.stamp_untrusted);
    Plan y;
    y.enable = 3;
    y.arrivals = {bench.arrival(0, 0, t, true, base), unheld(bench.arrival(1, 10, t, false, base + 40))};
    bench.run(y);
    r = bench.result();
    checker.check(!r.accepted && r.stamp_apart == 0 && !r.stamp_untrusted,
                  "rejected group with a member not held: apart %u, untrusted %d", r.stamp_apart, r.stamp_untrusted);
    checker.check(bench.stamp_apart_count() == apart_before && bench.stamp_untrusted_count() == untrusted_before,
                  "rejected groups left the stamp counts at %u and %u", bench.stamp_apart_count(),
                  bench.stamp_untrusted_count());
  }

  // Window edges, ineligible channels and repeated completions
  checker.progress("window and eligibility");
  {
    Words t = make_telegram(rng, false);
    Plan p;
    p.arrivals = {bench.arrival(0, 0, t, true, base), bench.arrival(1, kWindow - 1, t, true, base),
                  bench.arrival(2, kWindow, t, true, base)};
    qf::VoteOutcome o = bench.run(p);
    checker.check(o.member == 3, "a completion one cycle after the window does not join");

    Plan q;
    q.healthy = 6;
    q.arrivals = {bench.arrival(0, 0, t, true, base), bench.arrival(1, 10, t, true, base),
                  bench.arrival(1, 20, make_telegram(rng, false), true, base), bench.arrival(2, 30, t, true, base)};
    o = bench.run(q);
    checker.check(o.accepted && o.member == 6, "unhealthy channel and a second completion are ignored");

    // Channel 2 turns unhealthy as channel 1 joins, so the group closes without waiting for it
    Plan r;
    r.healthy_change = 10;
    r.healthy_later = 3;
    r.arrivals = {bench.arrival(0, 0, t, true, base), bench.arrival(1, 10, t, true, base + 10),
                  bench.arrival(2, 30, t, true, base + 30)};
    o = bench.run(r);
    checker.check(o.accepted && o.joined == 3 && o.member == 3, "health drop mid-group closes it on two channels");
  }

  // Self-test classification by content
  checker.progress("self-test records");
  for (int active = 0; active < 2; ++active) {
    Words t = make_telegram(rng, true);
    Plan p;
    p.selftest_active = active;
    p.expected = t;
    p.arrivals = {bench.arrival(0, 0, t, true, base), bench.arrival(1, 1, t, true, base),
                  bench.arrival(2, 2, t, true, base)};
    qf::VoteOutcome o = bench.run(p);
    checker.check(o.accepted && (o.record[0] >> 60) == qf::kRecSelfTest &&
                      (((o.record[0] >> 32) & 1) == static_cast<uint64_t>(!active)),
                  "self-test record, outside flag %d", !active);
    checker.check(o.selftest && o.expect_match == 7, "every channel matches the injected telegram");

    // One bit of the last word differs from the expected telegram
    Plan q = p;
    q.expected[qf::kVoteBankWords - 1] ^= 1;
    q.arrivals = {bench.arrival(0, 0, t, true, base), bench.arrival(1, 1, t, true, base),
                  bench.arrival(2, 2, t, true, base)};
    o = bench.run(q);
    checker.check(o.selftest && o.expect_match == 0, "one differing bit in word 15 clears every match");

    // The self-test state flips after the group opens, and the group keeps the state of its open
    Plan r = p;
    r.active_change = 5;
    r.arrivals = {bench.arrival(0, 0, t, true, base), bench.arrival(1, 1, t, true, base),
                  bench.arrival(2, 2, t, true, base)};
    o = bench.run(r);
    checker.check(o.selftest && (((o.record[0] >> 32) & 1) == static_cast<uint64_t>(!active)),
                  "outside flag %d follows the self-test state at the open", !active);
  }

  // Reset in mid-vote under backpressure, then a clean vote
  checker.progress("reset in mid-vote");
  {
    Words t = make_telegram(rng, false);
    Plan p;
    p.ready_percent = 20;
    p.arrivals = {bench.arrival(0, 0, t, true, base), bench.arrival(1, 1, t, true, base),
                  bench.arrival(2, 2, t, true, base)};
    bench.run(p, true);
    Plan q;
    q.arrivals = {bench.arrival(0, 0, t, true, base), bench.arrival(1, 1, t, true, base),
                  bench.arrival(2, 2, t, true, base)};
    qf::VoteOutcome o = bench.run(q);
    checker.check(o.accepted, "the vote after a reset is accepted");
  }

  // A second telegram completes while the record waits for ready
  checker.progress("completions behind a held record");
  {
    Words t = make_telegram(rng, false);
    Words u = make_telegram(rng, false);
    Plan p;
    p.stall_cycles = 3000;
    p.arrivals = {bench.arrival(0, 0, t, true, base), bench.arrival(1, 1, t, true, base + 1),
                  bench.arrival(2, 2, t, true, base + 2), bench.arrival(0, 1500, u, true, base + 1500),
                  bench.arrival(1, 1501, u, true, base + 1501), bench.arrival(2, 1502, u, true, base + 1502)};
    uint16_t before = bench.lost_count();
    qf::VoteOutcome o = bench.run(p);
    checker.check(o.accepted && o.member == 7, "the held record carries the first telegram");
    checker.check(bench.lost_count() == before + 3, "lost count rose by %u, expected 3",
                  static_cast<unsigned>(bench.lost_count() - before));

    // A completion in the group's collect phase from a channel that already joined
    Plan q;
    q.enable = 3;
    q.arrivals = {bench.arrival(0, 0, t, true, base), bench.arrival(0, 5, u, true, base + 5),
                  bench.arrival(1, 9, t, true, base + 9)};
    before = bench.lost_count();
    o = bench.run(q);
    checker.check(o.accepted && bench.lost_count() == before + 1, "repeated completion counted once, rose by %u",
                  static_cast<unsigned>(bench.lost_count() - before));
  }

  // Random groups with backpressure
  checker.progress("random groups");
  std::mt19937_64 lock_rng(qf::plusarg(argc, argv, "seed", 1) + 0x10C6);
  std::mt19937_64 hold_rng(qf::plusarg(argc, argv, "seed", 1) + 0x4E1D);
  unsigned prelock_records = 0;
  unsigned prelock_outlier_records = 0;
  for (int round = 0; round < 300; ++round) {
    Plan p;
    p.ready_percent = (round % 4 == 0) ? 100 : 5 + static_cast<int>(rng() % 90);
    p.enable = (rng() % 5 == 0) ? static_cast<unsigned>(1 + rng() % 7) : 7;
    p.selftest_active = rng() & 1;
    Words t = make_telegram(rng, rng() % 8 == 0);
    uint64_t stamp = (round % 10 == 0) ? ~0ull - 1000 : rng() >> 4;
    for (int c = 0; c < qf::kChannels; ++c) {
      if (rng() % 8 == 0) continue;
      int kind = static_cast<int>(rng() % 6);
      Words w = t;
      bool ok = true;
      if (kind == 0) {
        w = corrupt(rng, t, 1 + static_cast<int>(rng() % 40));
        ok = false;
      } else if (kind == 1) {
        w = make_telegram(rng, false);
      } else if (kind == 2) {
        ok = false;
      }
      uint64_t skew = rng() % 3300;
      uint64_t jitter = rng() % 200;
      p.arrivals.push_back(bench.arrival(c, skew, w, ok, stamp + skew + jitter));
      p.arrivals.back().completion.stamp_locked = lock_rng() % 3 != 0;
      p.arrivals.back().completion.stamp_held = hold_rng() % 4 != 0;
    }
    int pick = static_cast<int>(rng() % 3);
    p.expected = pick == 0 ? t : (pick == 1 ? make_telegram(rng, true) : corrupt(rng, t, 1));
    if (p.arrivals.empty()) continue;
    qf::VoteOutcome o = bench.run(p);
    if (o.accepted && prelock_mask(o) != 0) ++prelock_records;
    if (round % 50 == 0) checker.progress("round %d, cycle %llu", round, ull(bench.cycle()));
  }

  // Random groups with one channel beyond the tolerance and random lock flags
  checker.progress("random groups with an outlier");
  for (int round = 0; round < 60; ++round) {
    Plan p;
    p.ready_percent = 5 + static_cast<int>(rng() % 96);
    Words t = make_telegram(rng, false);
    uint64_t stamp = (round % 10 == 0) ? ~0ull - 1000 : rng() >> 4;
    int far = static_cast<int>(rng() % qf::kChannels);
    for (int c = 0; c < qf::kChannels; ++c) {
      uint64_t skew = rng() % 200;
      uint64_t offset = (c == far) ? kTolerance + 300 + rng() % 2000 : rng() % 100;
      p.arrivals.push_back(bench.arrival(c, skew, t, true, stamp + offset));
      p.arrivals.back().completion.stamp_locked = lock_rng() % 2 != 0;
      p.arrivals.back().completion.stamp_held = hold_rng() % 4 != 0;
    }
    qf::VoteOutcome o = bench.run(p);
    if (o.accepted && (word1_prelock(o) & ~prelock_mask(o)) != 0) ++prelock_outlier_records;
  }
  checker.progress("%u records with a pre-lock outlier in W1", prelock_outlier_records);
  checker.check(prelock_outlier_records > 10, "random groups exercised pre-lock outliers");

  // Random stamp clusters with candidate slips, random lock and hold flags and tolerances
  checker.progress("random stamp comparison");
  {
    // Records seen per row of both tables
    const char* const row_names[] = {"3 locked, none apart", "3 locked, one apart",   "3 locked, all apart",
                                     "2 locked, none apart", "2 locked, held decides", "2 locked, both apart",
                                     "fewer than 2 locked",  "fused from 3 held",      "fused from 2 held",
                                     "fused from 1 held",    "untrusted",              "3 locked agreeing, untrusted"};
    std::array<unsigned, 12> rows{};
    for (int round = 0; round < 800; ++round) {
      Plan p;
      p.ready_percent = (round % 3 == 0) ? 100 : 10 + static_cast<int>(rng() % 90);
      p.enable = (rng() % 4 == 0) ? static_cast<unsigned>(3 + 2 * (rng() % 2) + (rng() % 2)) : 7;
      p.stamp_tolerance = (round % 4 == 0) ? static_cast<unsigned>(rng() % 256) : 8 + static_cast<unsigned>(rng() % 17);
      int unheld_in_four = (round % 6 == 0) ? 4 : ((round % 3 == 0) ? 3 : 1);
      Words t = make_telegram(rng, false);
      uint64_t stamp = (round % 8 == 0) ? 0 - static_cast<uint64_t>(rng() % 40) : (rng() >> 4);
      unsigned locked = 0;
      for (int c = 0; c < qf::kChannels; ++c) {
        uint64_t offset = rng() % 24;
        int slip = static_cast<int>(rng() % 6);
        if (slip == 0) offset += 40;
        if (slip == 1) offset -= 40;
        Words w = (rng() % 10 == 0) ? make_telegram(rng, false) : t;
        p.arrivals.push_back(bench.arrival(c, rng() % 60, w, true, stamp + offset));
        p.arrivals.back().completion.stamp_locked = rng() % 4 != 0;
        p.arrivals.back().completion.stamp_held = static_cast<int>(rng() % 4) >= unheld_in_four;
        if (p.arrivals.back().completion.stamp_locked && ((p.enable >> c) & 1u)) locked |= 1u << c;
      }
      qf::VoteOutcome o = bench.run(p);
      if (!o.accepted) continue;
      int compared = __builtin_popcount(o.agree & locked);
      int apart = __builtin_popcount(o.stamp_apart);
      if (compared == 3) ++rows[apart == 0 ? 0 : (apart == 1 ? 1 : 2)];
      if (compared == 2) ++rows[3 + apart];
      if (compared < 2) ++rows[6];
      if (o.stamp_untrusted) {
        ++rows[10];
      } else {
        ++rows[10 - __builtin_popcount(o.fused_from)];
      }
      if (compared == 3 && apart == 0 && o.stamp_untrusted) ++rows[11];
    }
    for (size_t i = 0; i < rows.size(); ++i) checker.progress("table row %s: %u records", row_names[i], rows[i]);
    for (size_t i = 0; i < rows.size(); ++i) {
      checker.check(rows[i] >= 10, "random stamps reached table row %s only %u times", row_names[i], rows[i]);
    }
  }

  // Untrusted three-way groups until both stamp counts saturate
  checker.progress("stamp count saturation");
  {
    Words t = make_telegram(rng, false);
    for (int round = 0; round < 0x10000; ++round) {
      Plan p;
      p.arrivals = {bench.arrival(0, 0, t, true, base), bench.arrival(1, 0, t, true, base + 40),
                    bench.arrival(2, 0, t, true, base + 80)};
      bench.run(p);
      if (round % 8192 == 0) {
        checker.progress("round %d, apart count %u, untrusted count %u", round, bench.stamp_apart_count(),
                         bench.stamp_untrusted_count());
      }
    }
    checker.check(bench.stamp_apart_count() == 0xFFFF && bench.stamp_untrusted_count() == 0xFFFF,
                  "stamp counts %u and %u after 65,536 untrusted groups", bench.stamp_apart_count(),
                  bench.stamp_untrusted_count());
  }

  // Every channel completes on every cycle behind a held record until the count saturates
  checker.progress("lost count saturation");
  {
    Words t = make_telegram(rng, false);
    Words u = make_telegram(rng, false);
    Plan p;
    p.stall_cycles = 23000;
    p.arrivals = {bench.arrival(0, 0, t, true, base), bench.arrival(1, 1, t, true, base + 1),
                  bench.arrival(2, 2, t, true, base + 2)};
    std::array<Arrival, qf::kChannels> flood = {bench.arrival(0, 100, u, true, base + 100),
                                                        bench.arrival(1, 100, u, true, base + 100),
                                                        bench.arrival(2, 100, u, true, base + 100)};
    for (uint64_t cycle = 100; cycle < 22100; ++cycle) {
      for (auto a : flood) {
        a.cycle = cycle;
        p.arrivals.push_back(a);
      }
    }
    qf::VoteOutcome o = bench.run(p);
    checker.check(o.accepted && bench.lost_count() == 0xFFFF, "lost count %u after 66,000 lost completions",
                  bench.lost_count());
  }

  // Single copies against copies combined from several repeats
  checker.progress("single and combined copies");
  {
    Words a = make_telegram(rng, false);  // content before a change
    Words b = make_telegram(rng, false);  // content after it
    const std::vector<uint64_t>& w = bench.record();
    auto carries = [&](const Words& t) {
      bool same = w.size() == qf::kRecordWords && (w[1] >> 32) == (t[qf::kVoteBankWords - 1] >> 32);
      for (int j = 0; same && j < qf::kVoteBankWords - 1; ++j) same = w[qf::kRecordMetaWords + j] == t[j];
      return same;
    };
    auto depths = [&]() {
      return w.size() < 2 ? ~0u : word1_depth(w[1], 0) | word1_depth(w[1], 1) << 4 | word1_depth(w[1], 2) << 8;
    };

    // One single copy of the new content against two combined copies of the old
    Plan p;
    p.arrivals = {bench.arrival(0, 0, b, true, base), combined(bench.arrival(1, 10, a, true, base + 10), 3),
                  combined(bench.arrival(2, 20, a, true, base + 20), 5)};
    bench.run(p);
    Bench::Result r = bench.result();
    checker.check(!r.accepted && r.with_reject && r.conflict && r.combined == 6 && r.agree == 0 && w.empty(),
                  "single B against two combined A: accepted %d, conflict %d, combined %x, %zu words", r.accepted,
                  r.conflict, r.combined, w.size());

    // Two single copies of the new content outvote a combined copy of the old
    Plan q;
    q.arrivals = {combined(bench.arrival(0, 0, a, true, base), 2), bench.arrival(1, 10, b, true, base + 10),
                  bench.arrival(2, 20, b, true, base + 20)};
    uint16_t disagree_before = bench.disagree_count(0);
    bench.run(q);
    r = bench.result();
    checker.check(r.accepted && r.conflict && r.agree == 6 && r.combined == 1 && carries(b) &&
                      header_combined(w[0]) == 1 && depths() == 0x112,
                  "two single B against combined A: accepted %d, conflict %d, agree %x, header %x, depths %03x",
                  r.accepted, r.conflict, r.agree, w.empty() ? 0u : header_combined(w[0]), depths());
    checker.check(bench.disagree_count(0) == disagree_before + 1, "combined A counted as disagreeing once");

    // A combined copy equal to the single ones, with three channels and with two
    Plan u;
    u.arrivals = {bench.arrival(0, 0, b, true, base), combined(bench.arrival(1, 10, b, true, base + 10), 4),
                  bench.arrival(2, 20, b, true, base + 20)};
    bench.run(u);
    r = bench.result();
    checker.check(r.accepted && !r.conflict && r.agree == 7 && r.combined == 2 && header_combined(w[0]) == 2 &&
                      depths() == 0x141,
                  "combined copy equal to two single ones: conflict %d, agree %x, depths %03x", r.conflict, r.agree,
                  depths());
    Plan v;
    v.enable = 3;
    v.arrivals = {bench.arrival(0, 0, b, true, base), combined(bench.arrival(1, 10, b, true, base + 10), 2)};
    bench.run(v);
    r = bench.result();
    checker.check(r.accepted && !r.conflict && r.agree == 3 && r.combined == 2 && carries(b) && depths() == 0x021,
                  "single and combined copy agree on two channels: accepted %d, conflict %d, depths %03x", r.accepted,
                  r.conflict, depths());

    // Three combined copies vote as before
    Plan x;
    x.arrivals = {combined(bench.arrival(0, 0, b, true, base), 2),
                  combined(bench.arrival(1, 10, b, true, base + 10), 3),
                  combined(bench.arrival(2, 20, b, true, base + 20), 8)};
    bench.run(x);
    r = bench.result();
    checker.check(r.accepted && !r.conflict && r.agree == 7 && r.combined == 7 && header_combined(w[0]) == 7 &&
                      depths() == 0x832,
                  "three combined copies: accepted %d, conflict %d, combined %x, depths %03x", r.accepted, r.conflict,
                  r.combined, depths());
    Plan y;
    y.arrivals = {combined(bench.arrival(0, 0, a, true, base), 2),
                  combined(bench.arrival(1, 10, a, true, base + 10), 2),
                  combined(bench.arrival(2, 20, b, true, base + 20), 6)};
    bench.run(y);
    r = bench.result();
    checker.check(r.accepted && !r.conflict && r.agree == 3 && carries(a),
                  "three combined copies, one of other content: accepted %d, conflict %d, agree %x", r.accepted,
                  r.conflict, r.agree);

    // CRC-invalid combined copies never put the group in conflict
    Plan e;
    e.arrivals = {bench.arrival(0, 0, b, true, base), bench.arrival(1, 10, b, true, base + 10),
                  combined(bench.arrival(2, 20, a, false, base + 20), 4)};
    bench.run(e);
    r = bench.result();
    checker.check(r.accepted && !r.conflict && r.agree == 3 && r.crc_ok == 3 && r.combined == 4,
                  "CRC-invalid combined copy: accepted %d, conflict %d, agree %x", r.accepted, r.conflict, r.agree);
    Plan f;
    f.arrivals = {bench.arrival(0, 0, b, true, base), combined(bench.arrival(1, 10, a, false, base + 10), 3),
                  combined(bench.arrival(2, 20, a, false, base + 20), 3)};
    bench.run(f);
    r = bench.result();
    checker.check(!r.accepted && !r.conflict && r.combined == 6,
                  "one valid single and two CRC-invalid combined copies: accepted %d, conflict %d", r.accepted,
                  r.conflict);
    Plan g;
    g.arrivals = {bench.arrival(0, 0, corrupt(rng, b, 3), false, base),
                  combined(bench.arrival(1, 10, a, true, base + 10), 2),
                  combined(bench.arrival(2, 20, a, true, base + 20), 2)};
    bench.run(g);
    r = bench.result();
    checker.check(r.accepted && !r.conflict && r.agree == 6 && carries(a),
                  "CRC-invalid single against two combined copies: accepted %d, conflict %d", r.accepted, r.conflict);

    // Only members take part, while W1 and result_o report every joined channel
    Plan h;
    h.arrivals = {bench.arrival(0, 0, b, true, base), bench.arrival(1, 2, b, true, base + 10),
                  combined(bench.arrival(2, 30, a, true, base + 10 + kTolerance + 1), 5)};
    bench.run(h);
    r = bench.result();
    checker.check(r.accepted && !r.conflict && r.member == 3 && r.combined == 4 && header_combined(w[0]) == 0 &&
                      depths() == 0x511,
                  "combined outlier: conflict %d, member %x, combined %x, depths %03x", r.conflict, r.member,
                  r.combined, depths());
    Plan n;
    n.enable = 3;
    n.arrivals = {combined(bench.arrival(0, 0, b, true, base), 7), bench.arrival(1, 10, b, true, base + 10)};
    bench.run(n);
    checker.check(depths() == 0x017 && header_combined(w[0]) == 1, "channel 2 not joined: depths %03x", depths());

    // The conflict with one combined copy rejects the group, although another combined copy backs
    // the single one, because only two single copies decide a conflict
    Plan k;
    k.arrivals = {bench.arrival(0, 0, b, true, base), combined(bench.arrival(1, 10, b, true, base + 10), 2),
                  combined(bench.arrival(2, 20, a, true, base + 20), 2)};
    bench.run(k);
    r = bench.result();
    checker.check(!r.accepted && r.conflict && r.with_reject,
                  "single B, combined B and combined A: accepted %d, conflict %d", r.accepted, r.conflict);
  }

  // Holds and reads on the two upper banks
  checker.progress("holds on banks 2 and 3");
  {
    Words a = make_telegram(rng, false);
    Words b = make_telegram(rng, false);
    Plan p;
    p.arrivals = {bench.arrival_on_bank(0, 0, 0, a, true, base), bench.arrival_on_bank(1, 1, 10, a, true, base + 10),
                  bench.arrival_on_bank(2, 0, 20, a, true, base + 20)};
    bench.run(p);
    checker.check(bench.holds_seen() == 0x121, "banks 0, 1 and 0 held: %03x", bench.holds_seen());
    Plan q;
    q.arrivals = {bench.arrival_on_bank(0, 2, 0, b, true, base),
                  combined(bench.arrival_on_bank(1, 3, 10, b, true, base + 10), 2),
                  bench.arrival_on_bank(2, 3, 20, b, true, base + 20)};
    qf::VoteOutcome o = bench.run(q);
    checker.check(o.accepted && bench.holds_seen() == 0x884 && bench.record().size() == qf::kRecordWords &&
                      bench.record()[qf::kRecordMetaWords] == b[0],
                  "banks 2, 3 and 3 held: %03x", bench.holds_seen());
    Plan r;
    r.arrivals = {bench.arrival_on_bank(0, 3, 0, b, true, base), bench.arrival_on_bank(1, 2, 10, a, true, base + 10),
                  bench.arrival_on_bank(2, 2, 20, b, true, base + 20)};
    o = bench.run(r);
    checker.check(o.accepted && o.agree == 5 && bench.holds_seen() == 0x448, "banks 3, 2 and 2 held: %03x",
                  bench.holds_seen());
  }

  // Random groups of single and combined copies around a change of content
  checker.progress("random single and combined copies");
  {
    const char* const kinds[] = {"accepted in conflict", "rejected in conflict", "combined copy in the agree mask",
                                 "valid combined copy outvoted without conflict", "two channels only"};
    std::array<unsigned, 5> seen{};
    uint64_t conflicts_before = bench.conflicts();
    for (int round = 0; round < 800; ++round) {
      Plan p;
      p.ready_percent = (round % 3 == 0) ? 100 : 10 + static_cast<int>(rng() % 90);
      p.enable = (rng() % 5 == 0) ? static_cast<unsigned>(1 + rng() % 7) : 7;
      Words old_content = make_telegram(rng, rng() % 10 == 0);
      Words new_content = make_telegram(rng, false);
      uint64_t stamp = (round % 10 == 0) ? ~0ull - 1000 : rng() >> 4;
      for (int c = 0; c < qf::kChannels; ++c) {
        if (rng() % 10 == 0) continue;
        int depth = (rng() % 2 == 0) ? 1 : 2 + static_cast<int>(rng() % 7);
        // Single copies mostly hold the new content and combined ones the old as often as not
        bool fresh = (depth == 1) ? rng() % 4 != 0 : rng() % 2 == 0;
        Words w = fresh ? new_content : old_content;
        bool ok = rng() % 6 != 0;
        if (!ok) w = corrupt(rng, w, 1 + static_cast<int>(rng() % 20));
        uint64_t offset = (rng() % 15 == 0) ? kTolerance + 300 : rng() % 200;
        p.arrivals.push_back(combined(bench.arrival(c, rng() % 300, w, ok, stamp + offset), depth));
        p.arrivals.back().completion.stamp_locked = rng() % 4 != 0;
      }
      if (p.arrivals.empty()) continue;
      bench.run(p);
      Bench::Result r = bench.result();
      if (r.conflict && r.accepted) ++seen[0];
      if (r.conflict && !r.accepted) ++seen[1];
      if (r.accepted && (r.agree & r.combined) != 0) ++seen[2];
      if (r.accepted && !r.conflict && (r.member & r.crc_ok & r.combined & ~r.agree) != 0) ++seen[3];
      if (r.accepted && __builtin_popcount(r.member) == 2 && (r.agree & r.combined) != 0) ++seen[4];
      if (round % 200 == 0) checker.progress("round %d, cycle %llu", round, ull(bench.cycle()));
    }
    for (size_t i = 0; i < seen.size(); ++i) checker.progress("%s: %u groups", kinds[i], seen[i]);
    for (size_t i = 0; i < seen.size(); ++i) {
      checker.check(seen[i] >= 10, "random copies reached \"%s\" only %u times", kinds[i], seen[i]);
    }
    checker.progress("%llu groups in conflict", ull(bench.conflicts() - conflicts_before));
  }

  checker.progress("longest vote %llu cycles, stalls left out", ull(bench.longest_vote()));
  checker.progress("%llu results checked, %u expected-word matches", ull(bench.results_checked()),
                   bench.expect_matches());
  checker.check(bench.expect_matches() > 100, "random groups exercised expect_match");
  checker.progress("%u random records with a pre-lock member", prelock_records);
  checker.check(prelock_records > 20, "random groups exercised pre-lock members");
  return checker.finish();
}
