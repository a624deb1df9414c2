// Combiner testbench

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <optional>
#include <random>
#include <string>
#include <vector>

#include "Vtb_combiner_top.h"
#include "comb_bench.h"
#include "tb_check.h"
#include "tlm/qf_tlm_combiner.h"
#include "tlm/qf_tlm_framer.h"
#include "tlm/qf_tlm_soft.h"
#include "verilated.h"

namespace tlm = qf::tlm;
using qf::comb::depth_config;
using qf::comb::Flags;
using qf::comb::repeat_start;
using qf::comb::soft_source;
using qf::comb::ull;

namespace {

constexpr int kFinishDelay = tlm::kDoneLatency;
constexpr int kMinSpacing = 10;
constexpr int kPulseGap = 8;  // a pulse comes this many cycles after a bit and before the next one
constexpr uint64_t kCycleLimit = 400000000;

struct Expected {
  uint64_t due = 0;
  uint64_t bit = 0;
  int16_t level = 0;
  tlm::CombOutput out;
};

// One repeat as the framer drives it, with what the test may change in it
struct RepeatPlan {
  bool same_phase = true;
  bool coasted = false;
  std::function<Flags(int)> flags;             // by air offset 0 to 1,023 of the repeat
  std::function<void(int)> after_position;     // called after the bit of each position
  std::optional<bool> combined;                // the framer's decision, unless forced
  std::optional<bool> content;
  int drop_after = -1;                         // drop the repeat after this position instead of finishing it
  bool skip_finish = false;                    // the repeat was lost to a reset
};

struct RepeatResult {
  tlm::Bits decoded;  // b(p) of the model
  tlm::Bits seen;     // comb_o.bit_value of the design
  tlm::CopyDecision decision;
  int depth = 0;
  bool voided = false;
  bool finished = false;
};

class Bench : public qf::comb::CombBench<Vtb_combiner_top> {
 public:
  using CombBench::CombBench;

  const tlm::Combiner& model() const { return model_; }
  const tlm::CombConfig& config() const { return config_; }
  uint64_t bits_sent() const { return bits_; }

  // Reset with cfg_i already driven, so the combiner leaves reset with it
  void reset(const tlm::CombConfig& config, int cycles = 4) {
    if (cycle_ > 0) drain();
    config_ = config;
    drive_config();
    idle_inputs();
    dut_->rst_ni = 0;
    for (int i = 0; i < cycles; ++i) tick();
    dut_->rst_ni = 1;
    tick();
    model_.set_config(config);
    model_.reset();
    last_bit_.reset();
    last_event_ = cycle_;
    check_status("after reset");
  }

  void set_spacing(int low, int high) {
    spacing_low_ = std::max(low, kMinSpacing);
    spacing_high_ = std::max(high, spacing_low_);
  }

  // Loop restart, configuration load and drop pulses, placed clear of the bits
  void restart() {
    pulse_slot();
    dut_->restart_i = 1;
    model_.restart(cycle_);
    step_pulse();
  }

  void apply(const tlm::CombConfig& config) {
    pulse_slot();
    config_ = config;
    drive_config();
    dut_->apply_i = 1;
    model_.apply(config, cycle_);
    step_pulse();
  }

  // Loop restart and configuration load in one cycle
  void restart_and_apply(const tlm::CombConfig& config) {
    pulse_slot();
    config_ = config;
    drive_config();
    dut_->restart_i = 1;
    dut_->apply_i = 1;
    model_.apply(config, cycle_);
    model_.restart(cycle_);
    step_pulse();
  }

  void drop() {
    pulse_slot();
    dut_->ctl_drop_i = 1;
    model_.drop(cycle_);
    step_pulse();
  }

  tlm::CombOutput bit(int16_t level, Flags flags = {}) {
    const int spacing = spacing_low_ + int(rng_() % uint64_t(spacing_high_ - spacing_low_ + 1));
    uint64_t at = last_bit_ ? *last_bit_ + uint64_t(spacing) : cycle_;
    at = std::max({at, cycle_, last_event_ + 1, last_pulse_ + kPulseGap});
    while (cycle_ < at) {
      if (cycle_ + 1 == at && cycle_ >= last_event_ + 9) check_status("before a bit");
      idle_tick();
    }

    drive_bit(level, flags, 1000 + 640 * bits_);
    tlm::CombInput in;
    in.level = level;
    in.carrier_lock = flags.carrier_lock;
    in.timing_lock = flags.timing_lock;
    in.open = flags.open;
    const tlm::CombOutput out = model_.bit(in, cycle_);
    expected_.push_back({cycle_ + tlm::kCombLatency, bits_, level, out});
    last_bit_ = cycle_;
    last_event_ = cycle_;
    ++bits_;
    tick();
    end_bit();
    return out;
  }

  void bits(const std::vector<int16_t>& levels, size_t first, size_t count) {
    for (size_t k = first; k < first + count; ++k) bit(levels[k]);
  }

  // ctl_i.start a few cycles after the sync position's bit
  void start(bool coasted, bool same_phase) {
    const int delay = 6 + int(rng_() % 4);
    wait_until(std::max(cycle_, *last_bit_ + uint64_t(std::min(delay, spacing_low_ - 1))));
    model_.start(coasted, same_phase, cycle_);
    ctl_pulse(dut_->ctl_start_i, dut_->ctl_coasted_i, coasted, dut_->ctl_same_phase_i, same_phase);
  }

  // ctl_i.finish in the cycle of the framer's completion
  void finish(bool combined, bool content) {
    wait_until(std::max(cycle_, *last_bit_ + kFinishDelay));
    model_.finish(combined, content, cycle_);
    ctl_pulse(dut_->ctl_finish_i, dut_->ctl_combined_i, combined, dut_->ctl_content_i, content);
  }

  // The sync word from `first`, the start, the 992 positions and the finish, deciding the copies
  // as the framer does
  RepeatResult repeat(const std::vector<int16_t>& levels, size_t first, const RepeatPlan& plan = {}) {
    RepeatResult result;
    for (int i = 0; i < tlm::kSyncBits; ++i) bit(levels[first + i], plan.flags ? plan.flags(i) : Flags{});
    start(plan.coasted, plan.same_phase);
    const size_t s = first + tlm::kSyncBits - 1;
    tlm::Bits single;
    for (int p = 0; p < tlm::kCombPositions; ++p) {
      const size_t k = s + 1 + size_t(p);
      const tlm::CombOutput out = bit(levels[k], plan.flags ? plan.flags(tlm::kSyncBits + p) : Flags{});
      result.decoded.push_back(out.value ? 1 : 0);
      single.push_back(int32_t(levels[k]) * levels[k - 1] < 0 ? 1 : 0);
      if (plan.after_position) plan.after_position(p);
      if (p == plan.drop_after) {
        drop();
        bits(levels, k + 1, size_t(tlm::kCombPositions - 1 - p));
        result.depth = model_.depth();
        result.voided = model_.voided();
        return result;
      }
    }
    result.depth = model_.depth();
    result.voided = model_.voided();
    result.decision = tlm::decide_copies(single, result.decoded, result.depth, result.voided, plan.coasted,
                                         config_.distance);
    if (plan.skip_finish) return result;
    finish(plan.combined.value_or(result.decision.combined), plan.content.value_or(result.decision.content));
    result.finished = true;
    return result;
  }

  // The design's b(p) of the last repeat, from its comb_o pulses
  const tlm::Bits& seen() const { return seen_; }

  // Reset in the middle of the stream, once the pipeline is empty
  void reset_now(int cycles) {
    drain();
    dut_->rst_ni = 0;
    for (int i = 0; i < cycles; ++i) tick();
    dut_->rst_ni = 1;
    tick();
    model_.reset();
    last_event_ = cycle_;
    check_status("after a reset");
  }

  // Let every pulse in flight come out, then compare the status
  void drain() {
    for (int i = 0; i < 12; ++i) idle_tick();
    check_status("at rest");
  }

  void check_status(const char* where) {
    const tlm::CombStatus want = model_.status();
    bool same = dut_->depth_o == want.depth && bool(dut_->flip_o) == want.flip &&
                dut_->combined_count_o == want.combined_count && dut_->step_count_o == want.step_count &&
                dut_->correct_count_o == want.correct_count;
    const std::array<unsigned, tlm::kCombCauses> restarts = restart_counts();
    for (int k = 0; k < tlm::kCombCauses; ++k) same = same && restarts[k] == want.restart_count[k];
    same = same && dut_->comb_depth_o == model_.depth() && bool(dut_->comb_voided_o) == model_.voided();
    if (!checker_.check(same,
                        "cycle %llu %s: depth %u/%d flip %u/%d combined %u/%u steps %u/%u corrections %u/%u "
                        "restarts %u,%u,%u,%u,%u,%u,%u,%u/%u,%u,%u,%u,%u,%u,%u,%u comb depth %u/%d voided %u/%d",
                        ull(cycle_), where, dut_->depth_o, want.depth, dut_->flip_o, want.flip,
                        dut_->combined_count_o, want.combined_count, dut_->step_count_o, want.step_count,
                        dut_->correct_count_o, want.correct_count, restarts[0], restarts[1], restarts[2],
                        restarts[3], restarts[4], restarts[5], restarts[6], restarts[7], want.restart_count[0],
                        want.restart_count[1], want.restart_count[2], want.restart_count[3],
                        want.restart_count[4], want.restart_count[5], want.restart_count[6],
                        want.restart_count[7], dut_->comb_depth_o, model_.depth(), dut_->comb_voided_o,
                        model_.voided()))
      ++status_failures_;
  }

  uint64_t status_failures() const { return status_failures_; }
  uint64_t bit_failures() const { return bit_failures_; }
  uint64_t compared() const { return compared_; }

 private:
  void idle_inputs() {
    dut_->restart_i = 0;
    dut_->apply_i = 0;
    drive_bit_idle();
    dut_->ctl_start_i = 0;
    dut_->ctl_coasted_i = 0;
    dut_->ctl_same_phase_i = 0;
    dut_->ctl_drop_i = 0;
    dut_->ctl_finish_i = 0;
    dut_->ctl_combined_i = 0;
    dut_->ctl_content_i = 0;
  }

  // A pulse waits until the last bit's combined bit is out and the last control pulse has passed
  void pulse_slot() {
    const uint64_t at = std::max({cycle_, last_bit_ ? *last_bit_ + kPulseGap : 0, last_event_ + 1});
    wait_until(at);
  }

  // A strobe on ctl_i with its two fields, for one cycle
  void ctl_pulse(CData& strobe, CData& first, bool first_value, CData& second, bool second_value) {
    strobe = 1;
    first = first_value;
    second = second_value;
    last_event_ = cycle_;
    tick();
    strobe = 0;
    first = 0;
    second = 0;
  }

  void step_pulse() {
    last_event_ = cycle_;
    last_pulse_ = cycle_;
    tick();
    dut_->restart_i = 0;
    dut_->apply_i = 0;
    dut_->ctl_drop_i = 0;
  }

  void wait_until(uint64_t at) {
    while (cycle_ < at) idle_tick();
  }

  void idle_tick() {
    dut_->bit_valid_i = 0;
    tick();
  }

  void tick() {
    clock(kCycleLimit);
    check_outputs();
  }

  void check_outputs() {
    if (!expected_.empty() && expected_.front().due == cycle_) {
      const Expected e = expected_.front();
      expected_.pop_front();
      ++compared_;
      // A step cause is declared inside the combiner, with no cycle given for it, so voided may still
      // be low at its own bit's pulse
      const bool voided_ok = bool(dut_->comb_voided_o) == e.out.voided || e.out.step_cause;
      bool ok = dut_->comb_valid_o && dut_->comb_depth_o == e.out.depth && voided_ok;
      if (e.out.in_repeat) ok = ok && bool(dut_->comb_bit_o) == e.out.value;
      if (!checker_.check(ok,
                          "cycle %llu bit %llu (level %d, position %d, weight %d, term %lld): comb_o valid %u bit %u "
                          "depth %u voided %u, expected bit %d depth %d voided %d",
                          ull(cycle_), ull(e.bit), e.level, e.out.position, e.out.weight,
                          static_cast<long long>(e.out.term), dut_->comb_valid_o, dut_->comb_bit_o,
                          dut_->comb_depth_o, dut_->comb_voided_o, e.out.in_repeat ? int(e.out.value) : -1,
                          e.out.depth, e.out.voided))
        ++bit_failures_;
      if (e.out.in_repeat) {
        if (e.out.position == 0) seen_.clear();
        seen_.push_back(dut_->comb_bit_o ? 1 : 0);
      }
    } else if (!checker_.check(!dut_->comb_valid_o, "cycle %llu: comb_o.valid without a bit %d cycles before",
                               ull(cycle_), tlm::kCombLatency)) {
      ++bit_failures_;
    }
  }

  tlm::Combiner model_;
  uint64_t last_pulse_ = 0;
  int spacing_low_ = 630;
  int spacing_high_ = 650;
  std::deque<Expected> expected_;
  tlm::Bits seen_;
  uint64_t status_failures_ = 0;
  uint64_t bit_failures_ = 0;
  uint64_t compared_ = 0;
};

// A configuration with every field drawn, depth and step threshold beyond their limits too
tlm::CombConfig random_config(std::mt19937_64& rng) {
  tlm::CombConfig config;
  config.depth = int(rng() % 16);
  config.distance = int(rng() % 256);
  config.step_thresh = int(rng() % 32);
  return config;
}

tlm::Bits positions_of(const tlm::Telegram& telegram) {
  const tlm::Bits air = telegram.air_bits();
  return tlm::Bits(air.begin() + tlm::kSyncBits, air.end());
}

int differing(const tlm::Bits& a, const tlm::Bits& b) {
  int count = 0;
  for (size_t i = 0; i < a.size() && i < b.size(); ++i) count += a[i] != b[i];
  return count + int(a.size() > b.size() ? a.size() - b.size() : b.size() - a.size());
}

// Levels of a preamble and repeats of one telegram
std::vector<int16_t> stream_levels(const tlm::Telegram& telegram, int repeats, uint64_t seed, double amplitude,
                                   double ebn0_db, int preamble = tlm::kPreambleBits) {
  return soft_source(seed, amplitude, ebn0_db).levels(tlm::air_sequence(telegram, repeats, preamble));
}

// Clean repeats at 640-cycle spacing: written first repeat, depth restarts, combined finishes, and a
// stretch at the closest spacing
void test_basic(Bench& bench) {
  qf::Checker& checker = bench.checker();
  std::mt19937_64 rng(101);
  const tlm::Telegram telegram = tlm::make_telegram(0x0123, rng);
  const tlm::Bits want = positions_of(telegram);
  const std::vector<int16_t> levels = stream_levels(telegram, 12, 103, 6000, 12.0);

  checker.progress("clean repeats at depth 4, bits about 640 cycles apart");
  bench.reset(depth_config(4));
  bench.bits(levels, 0, tlm::kPreambleBits);
  for (int r = 0; r < 9; ++r) {
    if (r == 6) {
      checker.progress("bits 10 to 12 cycles apart");
      bench.set_spacing(10, 12);
    }
    const RepeatResult result = bench.repeat(levels, repeat_start(r));
    checker.check(result.decoded == want, "repeat %d: model decodes %d bits wrong", r, differing(result.decoded, want));
    checker.check(bench.seen() == want, "repeat %d: design decodes %d bits wrong", r, differing(bench.seen(), want));
    checker.check(result.depth == (r % 4) + 1, "repeat %d at depth %d", r, result.depth);
  }
  bench.drain();
  const tlm::CombStatus status = bench.model().status();
  checker.check(status.restart_count[tlm::kCauseDepth] == 2 && status.combined_count == 0,
                "nine clean repeats at depth 4: %u depth restarts", status.restart_count[tlm::kCauseDepth]);

  // Noisy repeats whose single copies fail, delivered combined
  checker.progress("repeats at 6.2 dB, delivered combined");
  const std::vector<int16_t> noisy = stream_levels(telegram, 8, 107, 6000, 6.2);
  bench.set_spacing(40, 80);
  bench.reset(depth_config(8));
  bench.bits(noisy, 0, tlm::kPreambleBits);
  int delivered = 0;
  for (int r = 0; r < 8; ++r) {
    const RepeatResult result = bench.repeat(noisy, repeat_start(r));
    delivered += result.decision.combined;
  }
  bench.drain();
  checker.progress("%d of 8 repeats delivered combined", delivered);
  checker.check(delivered >= 4 && bench.model().status().combined_count == delivered, "combined copies delivered: %d",
                delivered);
}

// Each restart cause in the third repeat of an accumulation, counted at the fourth start
void test_causes(Bench& bench) {
  qf::Checker& checker = bench.checker();
  std::mt19937_64 rng(109);
  const tlm::Telegram telegram = tlm::make_telegram(0x0124, rng);
  const std::vector<int16_t> levels = stream_levels(telegram, 5, 113, 5000, 12.0);
  const int mid = tlm::kSyncBits + 500;

  // Zero the 200 levels up to the third repeat's middle bit. The amplitude sum of this stream then
  // falls below 16 in about 140 bits, so the weight reaches 0 with the passage open.
  std::vector<int16_t> faded = levels;
  for (size_t k = repeat_start(2) + mid - 199; k <= repeat_start(2) + mid; ++k) faded[k] = 0;

  struct Case {
    const char* name;
    int cause;
    bool voids;
    std::function<void(Bench&, RepeatPlan&)> third;
    bool fourth_same_phase = true;
    bool faded = false;
  };
  auto at_mid = [mid](std::function<Flags()> flags) {
    return [mid, flags](Bench&, RepeatPlan& plan) {
      plan.flags = [mid, flags](int offset) { return offset == mid ? flags() : Flags{}; };
    };
  };
  auto after_mid = [](std::function<void(Bench&)> action) {
    return [action](Bench& b, RepeatPlan& plan) {
      plan.after_position = [&b, action](int p) {
        if (p == 500) action(b);
      };
    };
  };
  const std::vector<Case> cases = {
      {"frame by drop", tlm::kCauseFrame, true, [](Bench&, RepeatPlan& plan) { plan.drop_after = 500; }},
      {"frame by a start at a new phase", tlm::kCauseFrame, false, nullptr, false},
      {"loop restart", tlm::kCauseLoop, true, after_mid([](Bench& b) { b.restart(); })},
      {"configuration load", tlm::kCauseConfig, true, after_mid([](Bench& b) { b.apply(b.config()); })},
      {"carrier lock", tlm::kCauseLock, true, at_mid([] {
         Flags f;
         f.carrier_lock = false;
         return f;
       })},
      {"timing lock", tlm::kCauseLock, true, at_mid([] {
         Flags f;
         f.timing_lock = false;
         return f;
       })},
      {"passage closed", tlm::kCausePassage, true, at_mid([] {
         Flags f;
         f.open = false;
         return f;
       })},
      {"weight of zero with the passage open", tlm::kCausePassage, true, nullptr, true, true},
      {"content", tlm::kCauseContent, false, [](Bench&, RepeatPlan& plan) { plan.content = true; }},
      {"lock and passage at one bit", tlm::kCauseLock, true, at_mid([] {
         Flags f;
         f.open = false;
         f.carrier_lock = false;
         return f;
       })},
      {"loop restart and load in one cycle", tlm::kCauseLoop, true,
       after_mid([](Bench& b) { b.restart_and_apply(b.config()); })},
      {"passage, then lock", tlm::kCausePassage, true, [mid](Bench&, RepeatPlan& plan) {
         plan.flags = [mid](int offset) {
           Flags f;
           f.open = offset != mid;
           f.timing_lock = offset != mid + 3;
           return f;
         };
       }},
  };

  for (const Case& c : cases) {
    checker.progress("cause %s", c.name);
    bench.reset(depth_config(4));
    bench.bits(levels, 0, tlm::kPreambleBits);
    for (int r = 0; r < 5; ++r) {
      RepeatPlan plan;
      if (r == 2 && c.third) c.third(bench, plan);
      if (r == 3) plan.same_phase = c.fourth_same_phase;
      if (r == 3 && !c.fourth_same_phase) {
        // The new phase lies 100 noise bits further on
        for (int i = 0; i < 100; ++i) bench.bit(int16_t((i * 7919) % 4001 - 2000));
      }
      const RepeatResult result = bench.repeat(c.faded ? faded : levels, repeat_start(r), plan);
      if (r == 2)
        checker.check(result.voided == c.voids, "%s: third repeat voided %d, expected %d", c.name, result.voided,
                      c.voids);
      if (r == 3) checker.check(result.depth == 1, "%s: fourth repeat is written (depth %d)", c.name, result.depth);
    }
    bench.drain();
    const tlm::CombStatus status = bench.model().status();
    for (int k = 0; k < tlm::kCombCauses; ++k)
      checker.check(status.restart_count[k] == (k == c.cause ? 1 : 0), "%s: model counts %u restarts of cause %s",
                    c.name, status.restart_count[k], tlm::cause_name(k));
  }

  // A lock loss in the next sync word restarts without voiding the repeat before it
  checker.progress("cause lock in a sync word");
  bench.reset(depth_config(4));
  bench.bits(levels, 0, tlm::kPreambleBits);
  for (int r = 0; r < 4; ++r) {
    RepeatPlan plan;
    if (r == 3)
      plan.flags = [](int offset) {
        Flags f;
        f.timing_lock = offset != 10;
        return f;
      };
    const RepeatResult result = bench.repeat(levels, repeat_start(r), plan);
    if (r == 3) checker.check(result.depth == 1 && !result.voided, "lock loss in the sync word: repeat written");
  }
  bench.drain();

  // Depth: the start after the accumulation is full
  checker.progress("cause depth");
  bench.reset(depth_config(3));
  bench.bits(levels, 0, tlm::kPreambleBits);
  for (int r = 0; r < 5; ++r) bench.repeat(levels, repeat_start(r));
  bench.drain();
  checker.check(bench.model().status().restart_count[tlm::kCauseDepth] == 1, "depth 3: one depth restart");

  // Step: a second correction at the same change point, with the framer's content rule left out as
  // in the slip cases
  checker.progress("cause step");
  std::vector<int16_t> slipped = levels;
  for (int r : {0, 3})
    for (size_t k = repeat_start(r) + tlm::kSyncBits + 300; k < levels.size(); ++k) slipped[k] = int16_t(-slipped[k]);
  bench.reset(depth_config(8));
  bench.bits(slipped, 0, tlm::kPreambleBits);
  RepeatPlan kept;
  kept.content = false;
  for (int r = 0; r < 5; ++r) {
    const RepeatResult result = bench.repeat(slipped, repeat_start(r), kept);
    if (r == 3) checker.check(result.voided, "second correction voids its repeat");
  }
  bench.drain();
  const tlm::CombStatus status = bench.model().status();
  checker.check(status.restart_count[tlm::kCauseStep] == 1 && status.correct_count == 1,
                "second correction: %u step restarts, %u corrections", status.restart_count[tlm::kCauseStep],
                status.correct_count);
}

// 180 degree slips in the first and in a later repeat
void test_slip(Bench& bench) {
  qf::Checker& checker = bench.checker();
  std::mt19937_64 rng(127);
  const tlm::Telegram telegram = tlm::make_telegram(0x0125, rng);
  const tlm::Bits want = positions_of(telegram);
  const int repeats = 7;

  struct Case {
    const char* name;
    int slipped_repeat;
    int position;
    int step;
    double ebn0;
    int want_corrections;
  };
  const Case cases[] = {
      {"slip in the first repeat", 0, 300, 12, 99, 1},
      {"slip in the first repeat at 12 dB, threshold 9", 0, 611, 9, 12.0, 1},
      {"slip in the first repeat at 12 dB, threshold 16", 0, 47, 16, 12.0, 1},
      {"slip in the third repeat", 2, 300, 12, 99, 0},
      {"slip in the fifth repeat at 12 dB", 4, 800, 12, 12.0, 0},
  };
  for (const Case& c : cases) {
    checker.progress("%s at position %d", c.name, c.position);
    tlm::SoftSource source = soft_source(131, 7000, c.ebn0);
    const tlm::Bits air = tlm::air_sequence(telegram, repeats);
    std::vector<int16_t> levels;
    for (size_t k = 0; k < air.size(); ++k) {
      if (k == repeat_start(c.slipped_repeat) + tlm::kSyncBits + size_t(c.position)) source.slip();
      levels.push_back(source.next(air[k]));
    }

    // A valid single copy that the combined decisions do not match trips the framer's content rule,
    // which would restart the accumulation before the correction. These repeats finish without it.
    bench.set_spacing(20, 60);
    bench.reset(depth_config(8, 32, c.step));
    bench.bits(levels, 0, tlm::kPreambleBits);
    RepeatPlan kept;
    kept.content = false;
    for (int r = 0; r < repeats; ++r) {
      bench.repeat(levels, repeat_start(r), kept);
      if (r >= c.slipped_repeat + (c.slipped_repeat == 0 ? 3 : 1))
        checker.check(bench.seen() == want, "%s: repeat %d leaves %d combined bits wrong", c.name, r,
                      differing(bench.seen(), want));
    }
    bench.drain();
    const tlm::CombStatus status = bench.model().status();
    checker.check(status.correct_count == c.want_corrections && status.flip == (c.want_corrections > 0),
                  "%s: %u corrections, flip %d", c.name, status.correct_count, status.flip);
  }

  // A disagreeing bit two before the slip ties the splits before it and at the slip, so the second
  // repeat's change point is the earlier one and the third repeat's differs from it
  checker.progress("slip with a tie of change points");
  tlm::SoftSource source = soft_source(137, 7000);
  const tlm::Bits air = tlm::air_sequence(telegram, repeats);
  std::vector<int16_t> levels;
  const size_t slip = repeat_start(0) + tlm::kSyncBits + 300;
  for (size_t k = 0; k < air.size(); ++k) {
    if (k == slip) source.slip();
    levels.push_back(source.next(air[k]));
  }
  const size_t early = repeat_start(1) + tlm::kSyncBits + 298;
  levels[early] = int16_t(-levels[early]);
  bench.set_spacing(20, 60);
  bench.reset(depth_config(8));
  bench.bits(levels, 0, tlm::kPreambleBits);
  RepeatPlan kept;
  kept.content = false;
  for (int r = 0; r < repeats; ++r) bench.repeat(levels, repeat_start(r), kept);
  bench.drain();
  const tlm::CombStatus status = bench.model().status();
  checker.check(status.step_count == 3 && status.correct_count == 1 && bench.model().flip_at() == 300,
                "tie: %u steps, %u corrections at %d", status.step_count, status.correct_count,
                bench.model().flip_at().value_or(-1));
}

// Polarity of a sync word at the boundary of 16 sign errors against the pattern, in a written and
// an added repeat
void test_polarity(Bench& bench) {
  qf::Checker& checker = bench.checker();
  std::mt19937_64 rng(139);
  const tlm::Telegram telegram = tlm::make_telegram(0x012C, rng);
  for (int count : {15, 16, 17, 18}) {
    for (int added = 0; added < 2; ++added) {
      checker.progress("sync word with %d sign errors against the pattern in the %s repeat", count,
                       added ? "second" : "first");
      std::vector<int16_t> levels = stream_levels(telegram, 3, 149, 5000, 99);
      const int r = added ? 1 : 0;

      // Invert sync bits counted back from the one before the last. A clean sync word has none or
      // all 32 in error, by the carrier's sign at it.
      const size_t last = repeat_start(r) + tlm::kSyncBits - 1;
      int clean_errors = 0;
      for (int i = 0; i < tlm::kSyncBits; ++i)
        clean_errors += (levels[last - size_t(i)] < 0) != bool(tlm::kCombSyncPattern >> i & 1u);
      const int inverted = clean_errors == 0 ? count : tlm::kSyncBits - count;
      for (int i = 1; i <= inverted; ++i) levels[last - size_t(i)] = int16_t(-levels[last - size_t(i)]);

      bench.set_spacing(15, 40);
      bench.reset(depth_config(4));
      bench.bits(levels, 0, tlm::kPreambleBits);
      RepeatPlan kept;
      kept.content = false;
      for (int k = 0; k < 3; ++k) bench.repeat(levels, repeat_start(k), kept);
      bench.drain();

      // A wrong polarity in a written repeat is corrected by the next two; in an added one it steps at once
      const bool wrong = (count <= 16) != (clean_errors == 0);
      const unsigned want_steps = !wrong ? 0 : added ? 1 : 2;
      checker.check(bench.model().status().step_count == want_steps, "%d sign errors, %s: %u steps, expected %u",
                    count, wrong ? "wrong polarity" : "right polarity", bench.model().status().step_count,
                    want_steps);
    }
  }
}

// Depth 8 at full scale, where the accumulator reaches its range
void test_scale(Bench& bench) {
  qf::Checker& checker = bench.checker();
  std::mt19937_64 rng(137);
  const tlm::Telegram telegram = tlm::make_telegram(0x0126, rng);
  const int repeats = 9;
  const int preamble = 400;

  for (int polarity : {1, -1}) {
    checker.progress("depth 8 at full scale, reference polarity %+d", polarity);
    tlm::SoftSource source = soft_source(139, tlm::kSoftLimit);
    source.set_polarity(polarity);
    std::vector<int16_t> levels = source.levels(tlm::air_sequence(telegram, repeats, preamble));

    // Positions whose repeats cancel or add to the extremes
    const int full = tlm::kSoftLimit;
    auto set = [&](int r, int p, int level) {
      levels[repeat_start(r, preamble) + tlm::kSyncBits + size_t(p)] = int16_t(level);
    };
    for (int r = 0; r < 8; ++r) {
      const int sign = (levels[repeat_start(r, preamble) + tlm::kSyncBits - 1] < 0) ? -1 : 1;
      set(r, 100, sign * (r < 4 ? full : -full));
      set(r, 200, sign * -full);
      set(r, 300, sign * full);
      set(r, 400, sign * (r % 2 ? full : -full));
      set(r, 500, sign * (r < 7 ? full : -full));
    }

    bench.set_spacing(12, 30);
    bench.reset(depth_config(8));
    bench.bits(levels, 0, preamble);
    for (int r = 0; r < repeats; ++r) bench.repeat(levels, repeat_start(r, preamble));
    bench.drain();
    checker.progress("largest stored value %lld, amplitude sum %u",
                     static_cast<long long>(bench.model().largest_stored()), bench.model().amplitude());
    checker.check(bench.model().range_ok(), "terms and sums stay within their widths");
    checker.check(bench.model().largest_stored() >= (int64_t(1) << 23) - 1024, "accumulator reaches its range");
  }
}

// Content changes of one bit and of many bits
void test_content(Bench& bench) {
  qf::Checker& checker = bench.checker();
  std::mt19937_64 rng(149);
  const tlm::Telegram telegram = tlm::make_telegram(0x0127, rng);
  tlm::Telegram one_bit = telegram;
  one_bit.payload[5] ^= uint64_t(1) << 33;
  one_bit.seal();
  const tlm::Telegram other = tlm::make_telegram(0x0128, rng);

  tlm::SoftSource source = soft_source(151, 6000, 12.0);
  std::vector<int16_t> levels = source.levels(tlm::air_sequence(telegram, 3));
  const std::vector<const tlm::Telegram*> changes = {&one_bit, &one_bit, &one_bit, &other, &other, &telegram};
  for (const tlm::Telegram* next : changes) {
    const std::vector<int16_t> more = source.levels(next->air_bits());
    levels.insert(levels.end(), more.begin(), more.end());
  }

  checker.progress("content change of one bit, then of many");
  bench.set_spacing(30, 90);
  bench.reset(depth_config(4));
  bench.bits(levels, 0, tlm::kPreambleBits);
  std::vector<RepeatResult> results;
  for (int r = 0; r < 9; ++r) results.push_back(bench.repeat(levels, repeat_start(r)));
  bench.drain();
  checker.check(results[3].decision.content && results[6].decision.content && results[8].decision.content,
                "content rule trips at each change");
  checker.check(bench.model().status().restart_count[tlm::kCauseContent] == 2, "content restarts %u",
                bench.model().status().restart_count[tlm::kCauseContent]);
}

// Weights of zero: after reset, with the passage closed in a written and an added repeat, and in a
// faded stretch
void test_weight(Bench& bench) {
  qf::Checker& checker = bench.checker();
  std::mt19937_64 rng(157);
  const tlm::Telegram telegram = tlm::make_telegram(0x0129, rng);
  const tlm::Bits want = positions_of(telegram);
  std::vector<int16_t> levels = stream_levels(telegram, 6, 163, 3000, 12.0);

  // Zero the levels of a stretch inside the fifth repeat, long enough for the amplitude sum to fall
  // below 16
  for (size_t k = repeat_start(4) + 200; k < repeat_start(4) + 400; ++k) levels[k] = 0;

  // Close the passage for positions 100 to 179
  RepeatPlan closed;
  closed.flags = [](int offset) {
    Flags f;
    f.open = offset < tlm::kSyncBits + 100 || offset >= tlm::kSyncBits + 180;
    return f;
  };

  checker.progress("weights of zero");
  bench.set_spacing(25, 40);
  bench.reset(depth_config(8));
  bench.bits(levels, 0, tlm::kPreambleBits);

  // A written repeat adds terms of 0 while closed, so its decisions there are 0 and so are its bits
  const RepeatResult written = bench.repeat(levels, repeat_start(0), closed);
  int model_ones = 0;
  int design_ones = 0;
  for (int p = 101; p < 180; ++p) {
    model_ones += written.decoded[size_t(p)];
    design_ones += bench.seen()[size_t(p)];
  }
  checker.check(written.depth == 1 && written.voided && model_ones == 0 && design_ones == 0,
                "written repeat with the passage closed: depth %d voided %d, %d model and %d design ones at "
                "positions 101 to 179",
                written.depth, written.voided, model_ones, design_ones);
  checker.check(differing(tlm::Bits(bench.seen().begin(), bench.seen().begin() + 99),
                          tlm::Bits(want.begin(), want.begin() + 99)) == 0,
                "written repeat decodes the telegram before the passage closes");

  // An added repeat with the same closed stretch
  bench.repeat(levels, repeat_start(1));
  const RepeatResult added = bench.repeat(levels, repeat_start(2), closed);
  checker.check(added.depth == 2 && added.voided, "added repeat with the passage closed: depth %d voided %d",
                added.depth, added.voided);
  bench.repeat(levels, repeat_start(3));
  const RepeatResult faded = bench.repeat(levels, repeat_start(4));
  checker.check(faded.voided && bench.model().amplitude() > 0, "repeat with a faded stretch is voided");
  bench.repeat(levels, repeat_start(5));
  bench.drain();
  checker.check(bench.model().status().restart_count[tlm::kCausePassage] == 3, "passage restarts %u, expected 3",
                bench.model().status().restart_count[tlm::kCausePassage]);

  // Levels of one LSB keep a weight of one, and a zero level decides by the sum alone
  checker.progress("weights of one");
  std::vector<int16_t> faint = stream_levels(telegram, 3, 167, 1.0, 99);
  for (size_t k = repeat_start(2) + 40; k < repeat_start(2) + 60; ++k) faint[k] = 0;
  bench.reset(depth_config(4));
  bench.bits(faint, 0, tlm::kPreambleBits);
  for (int r = 0; r < 3; ++r) bench.repeat(faint, repeat_start(r));
  bench.drain();
}

// Reset in the middle of a repeat and of a sync word
void test_reset(Bench& bench) {
  qf::Checker& checker = bench.checker();
  std::mt19937_64 rng(173);
  const tlm::Telegram telegram = tlm::make_telegram(0x012A, rng);
  const tlm::Bits want = positions_of(telegram);
  const std::vector<int16_t> levels = stream_levels(telegram, 8, 179, 6000, 12.0);

  checker.progress("reset in the middle of a repeat");
  bench.set_spacing(30, 60);
  bench.reset(depth_config(4));
  bench.bits(levels, 0, tlm::kPreambleBits);
  bench.repeat(levels, repeat_start(0));
  bench.repeat(levels, repeat_start(1));
  RepeatPlan cut;
  cut.after_position = [&bench](int p) {
    if (p == 500) bench.reset_now(6);
  };
  cut.skip_finish = true;
  bench.repeat(levels, repeat_start(2), cut);
  bench.drain();
  checker.check(bench.model().status() == tlm::CombStatus{}, "reset clears the status");
  const RepeatResult after = bench.repeat(levels, repeat_start(3));
  checker.check(after.depth == 1 && bench.seen() == want, "first repeat after reset is written");
  bench.repeat(levels, repeat_start(4));

  checker.progress("reset in the middle of a sync word");
  for (size_t k = repeat_start(5); k < repeat_start(5) + 12; ++k) bench.bit(levels[k]);
  bench.reset_now(3);
  for (size_t k = repeat_start(5) + 12; k < repeat_start(6); ++k) bench.bit(levels[k]);
  const RepeatResult next = bench.repeat(levels, repeat_start(6));
  checker.check(next.depth == 1, "repeat after a reset in the sync word is written");
  bench.repeat(levels, repeat_start(7));
  bench.drain();
  int counted = 0;
  for (uint16_t count : bench.model().status().restart_count) counted += count;
  checker.check(counted == 0, "no restart counted across the resets");
}

// Depth 1 and 0: every repeat written, no count changes whatever happens
void test_depth_one(Bench& bench) {
  qf::Checker& checker = bench.checker();
  std::mt19937_64 rng(181);
  const tlm::Telegram telegram = tlm::make_telegram(0x012B, rng);
  const tlm::Bits want = positions_of(telegram);
  std::vector<int16_t> levels = stream_levels(telegram, 7, 191, 6000, 9.0);
  for (size_t k = repeat_start(2) + 100; k < levels.size(); ++k) levels[k] = int16_t(-levels[k]);

  for (int depth : {1, 0}) {
    checker.progress("depth %d with every cause", depth);
    bench.set_spacing(20, 50);
    bench.reset(depth_config(depth));
    bench.bits(levels, 0, tlm::kPreambleBits);
    for (int r = 0; r < 7; ++r) {
      RepeatPlan plan;
      plan.same_phase = r != 4;
      if (r == 1) plan.content = true;
      if (r == 2)
        plan.flags = [](int offset) {
          Flags f;
          f.carrier_lock = offset != 200;
          f.open = offset != 300;
          return f;
        };
      if (r == 3) plan.after_position = [&bench, depth](int p) {
          if (p == 10) bench.restart();
          if (p == 20) bench.apply(depth_config(depth));
        };
      if (r == 5) plan.drop_after = 700;
      const RepeatResult result = bench.repeat(levels, repeat_start(r), plan);
      checker.check(result.depth == 1, "depth %d, repeat %d: depth %d", depth, r, result.depth);
      if (result.finished)
        checker.check(result.decoded == want || r == 2, "depth %d, repeat %d: written copy decodes %d bits wrong",
                      depth, r, differing(result.decoded, want));
    }
    bench.drain();
    checker.check(bench.model().status() == tlm::CombStatus{1, false, 0, 0, 0, {}}, "depth %d changes no count", depth);
  }
}

// Random soft bits, noise levels, slips, causes, configurations and spacings
void test_random(Bench& bench, int seeds) {
  qf::Checker& checker = bench.checker();
  const double levels_db[] = {3.0, 6.2, 9.0, 12.0};
  for (int seed = 1; seed <= seeds; ++seed) {
    std::mt19937_64 rng(1000 + seed);
    const tlm::Telegram first = tlm::make_telegram(uint16_t(0x0200 + seed), rng);
    tlm::Telegram telegram = first;
    tlm::SoftSource source(2000 + seed);
    tlm::CombConfig config = random_config(rng);
    checker.progress("random seed %d: depth %d, step threshold %d, distance %d", seed, config.depth, config.step_thresh,
                     config.distance);
    bench.set_spacing(10, 700);
    bench.reset(config);

    source.set_amplitude(2000 + double(rng() % 20000));
    source.set_ebn0(levels_db[rng() % 4]);
    const std::vector<int16_t> pre = source.levels(tlm::Bits(tlm::kPreambleBits, 1));
    bench.bits(pre, 0, pre.size());

    for (int r = 0; r < 28; ++r) {
      // Signal, noise, spacing and content of this repeat
      if (rng() % 4 == 0) source.set_amplitude(200 + double(rng() % 30000));
      if (rng() % 3 == 0) source.set_ebn0(levels_db[rng() % 4]);
      const int spacing = rng() % 3 == 0 ? 630 + int(rng() % 21) : 10 + int(rng() % 60);
      bench.set_spacing(spacing, spacing + int(rng() % 8));
      if (rng() % 12 == 0) {
        telegram.payload[rng() % tlm::kPayloadWords] ^= uint64_t(1) << (rng() % 64);
        telegram.seal();
      }
      const tlm::Bits air = telegram.air_bits();
      std::vector<int16_t> levels;
      const int slip_at = rng() % 6 == 0 ? int(rng() % tlm::kTelegramBits) : -1;
      for (int i = 0; i < tlm::kTelegramBits; ++i) {
        if (i == slip_at) source.slip();
        levels.push_back(source.next(air[i]));
      }

      // A faded stretch of zero levels now and then, mostly long enough to bring the weight to 0
      if (rng() % 12 == 0) {
        const size_t from = size_t(rng() % tlm::kTelegramBits);
        const size_t length = 100 + size_t(rng() % 200);
        for (size_t k = from; k < std::min(from + length, levels.size()); ++k) levels[k] = 0;
      }

      // Causes and control of this repeat
      RepeatPlan plan;
      plan.same_phase = rng() % 10 != 0;
      plan.coasted = rng() % 10 == 0;
      const int lock_at = rng() % 14 == 0 ? int(rng() % tlm::kTelegramBits) : -1;
      const int closed_at = rng() % 10 == 0 ? int(rng() % tlm::kTelegramBits) : -1;
      const int closed_length = 1 + int(rng() % 64);
      const bool carrier = rng() & 1;
      plan.flags = [lock_at, closed_at, closed_length, carrier](int offset) {
        Flags f;
        if (offset == lock_at) (carrier ? f.carrier_lock : f.timing_lock) = false;
        f.open = closed_at < 0 || offset < closed_at || offset >= closed_at + closed_length;
        return f;
      };
      const int event_at = rng() % 5 == 0 ? int(rng() % tlm::kCombPositions) : -1;
      const int event = int(rng() % 3);
      const tlm::CombConfig next_config = random_config(rng);
      plan.after_position = [&bench, event_at, event, next_config](int p) {
        if (p != event_at) return;
        if (event == 0) bench.restart();
        if (event == 1) bench.apply(next_config);
        if (event == 2) bench.restart_and_apply(next_config);
      };
      if (rng() % 15 == 0) plan.drop_after = int(rng() % tlm::kCombPositions);
      if (rng() % 10 == 0) plan.content = true;
      if (rng() % 25 == 0) {
        const int reset_at = int(rng() % tlm::kCombPositions);
        plan.after_position = [&bench, reset_at, previous = plan.after_position](int p) {
          previous(p);
          if (p == reset_at) bench.reset_now(2 + int(p % 5));
        };
        plan.skip_finish = true;
        plan.drop_after = -1;
      }

      // Noise bits between repeats now and then, as a phase found elsewhere
      if (!plan.same_phase || rng() % 8 == 0) {
        const int count = 1 + int(rng() % 80);
        for (int i = 0; i < count; ++i) bench.bit(source.noise());
      }
      bench.repeat(levels, 0, plan);
    }
    bench.drain();
    const tlm::CombStatus status = bench.model().status();
    checker.progress("seed %d: %u combined, %u steps, %u corrections, restarts %u %u %u %u %u %u %u %u", seed,
                     status.combined_count, status.step_count, status.correct_count, status.restart_count[0],
                     status.restart_count[1], status.restart_count[2], status.restart_count[3],
                     status.restart_count[4], status.restart_count[5], status.restart_count[6],
                     status.restart_count[7]);
  }
}

}  // namespace

int main(int argc, char** argv) {
  const std::string test = qf::plusarg_string(argc, argv, "test", "basic");
  Bench bench(argc, argv, "combiner_" + test);
  qf::Checker& checker = bench.checker();
  try {
    if (test == "basic")
      test_basic(bench);
    else if (test == "causes")
      test_causes(bench);
    else if (test == "slip")
      test_slip(bench);
    else if (test == "polarity")
      test_polarity(bench);
    else if (test == "scale")
      test_scale(bench);
    else if (test == "content")
      test_content(bench);
    else if (test == "weight")
      test_weight(bench);
    else if (test == "reset")
      test_reset(bench);
    else if (test == "depth1")
      test_depth_one(bench);
    else if (test == "random")
      test_random(bench, int(qf::plusarg(argc, argv, "seeds", 4)));
    else
      checker.check(false, "unknown test %s", test.c_str());
  } catch (const std::exception& error) {
    checker.check(false, "%s", error.what());
  }
  checker.progress("%llu combined bits compared, %llu failed; %llu status comparisons failed",
                   ull(bench.compared()), ull(bench.bit_failures()), ull(bench.status_failures()));
  checker.check(bench.compared() > 0, "no combined bit was compared");
  return checker.finish();
}
