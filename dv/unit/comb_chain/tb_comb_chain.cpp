// Framer and combiner chain testbench

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <optional>
#include <random>
#include <string>
#include <vector>

#include "../combiner/comb_bench.h"
#include "Vtb_comb_chain_top.h"
#include "tb_check.h"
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

constexpr int kWatchLog2 = 5;
constexpr uint64_t kCycleLimit = 600000000;
constexpr int kQuietCycles = 12;  // the framer's state settles 9 cycles after a bit

unsigned saturated(uint64_t count) { return unsigned(std::min<uint64_t>(count, 0xFFFF)); }

// A stream of soft bits with actions that run before chosen bits
struct Stream {
  std::vector<int16_t> levels;
  std::vector<Flags> flags;
  std::map<size_t, std::vector<std::function<void()>>> before;

  void add(const std::vector<int16_t>& more) {
    levels.insert(levels.end(), more.begin(), more.end());
    flags.resize(levels.size());
  }
  void at(size_t bit, std::function<void()> action) { before[bit].push_back(std::move(action)); }
  size_t size() const { return levels.size(); }
};

struct ExpectedDone {
  uint64_t due = 0;
  tlm::FrameDone done;
};

struct ExpectedComb {
  uint64_t due = 0;
  uint64_t bit_cycle = 0;
  tlm::CombOutput out;
};

struct SeenCtl {
  uint64_t cycle = 0;
  tlm::CombEvent::Kind kind = tlm::CombEvent::Start;
  bool coasted = false;
  bool same_phase = false;
  bool combined = false;
  bool content = false;
};

class Chain : public qf::comb::CombBench<Vtb_comb_chain_top> {
 public:
  using CombBench::CombBench;

  const tlm::Framer& model() const { return model_; }
  const std::vector<tlm::FrameDone>& log() const { return log_; }

  // Reset both units with cfg.comb already driven
  void reset(const tlm::CombConfig& config) {
    if (cycle_ > 0) drain();
    config_ = config;
    drive_inputs_idle();
    dut_->rst_ni = 0;
    for (int i = 0; i < 4; ++i) tick();
    dut_->rst_ni = 1;
    tick();
    tlm::FramerRules rules;
    rules.watch_log2 = kWatchLog2;
    rules.comb = config;
    model_ = tlm::Framer(0, rules);
    last_bit_.reset();
    last_event_ = cycle_;
    hold_ = 0;
    release_bit_ = 0;
    dropped_since_start_ = true;
    log_.clear();
  }

  // Share of completions whose bank the voter stand-in holds, and for how many bits at most
  void set_holds(int percent, int longest_bits) {
    hold_percent_ = percent;
    hold_bits_ = std::max(longest_bits, 1);
  }

  void run(const Stream& stream) {
    for (size_t k = 0; k < stream.size(); ++k) {
      auto actions = stream.before.find(k);
      if (actions != stream.before.end())
        for (const auto& action : actions->second) action();
      bit(stream.levels[k], stream.flags[k]);
    }
  }

  void bit(int16_t level, Flags flags = {}) {
    const uint64_t spacing = 630 + rng_() % 21;
    uint64_t at = last_bit_ ? *last_bit_ + spacing : cycle_;
    at = std::max({at, cycle_, last_event_ + 1});
    while (cycle_ < at) {
      if (cycle_ + 1 == at && cycle_ >= last_event_ + kQuietCycles) check_status("before a bit");
      if (hold_ && bits_ >= release_bit_ && last_bit_ && cycle_ == *last_bit_ + 300) {
        hold_ = 0;
        dut_->hold_i = 0;
      }
      idle_tick();
    }
    dut_->hold_i = hold_;

    drive_bit(level, flags, stamp_);

    tlm::SoftBit in;
    in.level = level;
    in.cycle = cycle_;
    in.stamp = stamp_;
    in.locked = flags.timing_lock;
    in.carrier_lock = flags.carrier_lock;
    in.timing_lock = flags.timing_lock;
    in.open = flags.open;
    in.hold = hold_;
    const size_t completions = model_.done().size();
    model_.push_soft(in);
    comb_expected_.push_back({cycle_ + tlm::kCombLatency, cycle_, model_.last_comb_output()});
    if (model_.done().size() > completions) {
      const tlm::FrameDone& done = model_.done().back();
      done_expected_.push_back({done.last_cycle + tlm::kDoneLatency, done});
    }
    take_events();

    last_bit_ = cycle_;
    last_event_ = cycle_;
    stamp_ += 640 + rng_() % 3;
    ++bits_;
    tick();
    end_bit();
  }

  // The next bit comes this many cycles after the last one, so the gap rule may fire
  void gap(uint64_t cycles) {
    const uint64_t until = *last_bit_ + cycles;
    while (cycle_ < until) idle_tick();
  }

  // Pulses placed well after the last bit
  void framer_restart() {
    pulse_slot();
    dut_->framer_restart_i = 1;
    model_.restart(cycle_);
    take_events();
    step_pulse();
  }

  void loop_restart() {
    pulse_slot();
    dut_->loop_restart_i = 1;
    model_.loop_restart(cycle_);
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

  // Let everything in flight come out, then compare the status and the control pulses
  void drain() {
    for (int i = 0; i < 700; ++i) idle_tick();
    check_status("at rest");
    compare_ctl(true);
  }

  void check_status(const char* where) {
    const tlm::FramerCounters& counters = model_.counters();
    const bool framer_same = dut_->state_o == int(model_.state()) && dut_->sync_count_o == saturated(counters.sync) &&
                             dut_->crc_ok_count_o == saturated(counters.crc_ok) &&
                             dut_->crc_fail_count_o == saturated(counters.crc_fail) &&
                             dut_->repeat_count_o == saturated(counters.repeat) &&
                             dut_->timeout_count_o == saturated(counters.timeout);
    checker_.check(framer_same,
                   "cycle %llu %s: framer state %u/%d sync %u/%u ok %u/%u fail %u/%u repeat %u/%u timeout %u/%u",
                   ull(cycle_), where, dut_->state_o, int(model_.state()), dut_->sync_count_o,
                   saturated(counters.sync), dut_->crc_ok_count_o, saturated(counters.crc_ok), dut_->crc_fail_count_o,
                   saturated(counters.crc_fail), dut_->repeat_count_o, saturated(counters.repeat),
                   dut_->timeout_count_o, saturated(counters.timeout));

    const tlm::Combiner& comb = model_.combiner();
    const tlm::CombStatus want = comb.status();
    bool same = dut_->acc_depth_o == want.depth && bool(dut_->flip_o) == want.flip &&
                dut_->combined_count_o == want.combined_count && dut_->step_count_o == want.step_count &&
                dut_->correct_count_o == want.correct_count && dut_->comb_depth_o == comb.depth() &&
                bool(dut_->comb_voided_o) == comb.voided();
    const std::array<unsigned, tlm::kCombCauses> restarts = restart_counts();
    for (int k = 0; k < tlm::kCombCauses; ++k) same = same && restarts[k] == want.restart_count[k];
    checker_.check(same,
                   "cycle %llu %s: combiner depth %u/%d flip %u/%d combined %u/%u steps %u/%u corrections %u/%u "
                   "restarts %u,%u,%u,%u,%u,%u,%u,%u/%u,%u,%u,%u,%u,%u,%u,%u voided %u/%d",
                   ull(cycle_), where, dut_->acc_depth_o, want.depth, dut_->flip_o, want.flip, dut_->combined_count_o,
                   want.combined_count, dut_->step_count_o, want.step_count, dut_->correct_count_o,
                   want.correct_count, restarts[0], restarts[1], restarts[2], restarts[3], restarts[4], restarts[5],
                   restarts[6], restarts[7], want.restart_count[0], want.restart_count[1], want.restart_count[2],
                   want.restart_count[3], want.restart_count[4], want.restart_count[5], want.restart_count[6],
                   want.restart_count[7], dut_->comb_voided_o, comb.voided());
  }

  // Compare the framer's control pulses with the model's, in order. At rest every one must have come.
  void compare_ctl(bool at_rest) {
    while (!ctl_seen_.empty() && !ctl_model_.empty()) {
      const SeenCtl seen = ctl_seen_.front();
      const tlm::CombEvent want = ctl_model_.front().event;
      const bool phase_known = ctl_model_.front().phase_known;
      ctl_seen_.pop_front();
      ctl_model_.pop_front();
      ++ctl_compared_;
      const char* names[] = {"start", "drop", "finish"};
      bool ok = seen.kind == want.kind;
      if (ok && want.kind == tlm::CombEvent::Start)
        ok = seen.coasted == want.coasted && (!phase_known || seen.same_phase == want.same_phase) &&
             seen.cycle >= want.cycle && seen.cycle <= want.cycle + 8 && seen.cycle != want.cycle + 4;
      if (ok && want.kind == tlm::CombEvent::Finish)
        ok = seen.combined == want.combined && seen.content == want.content && seen.cycle == want.cycle;
      if (ok && want.kind == tlm::CombEvent::Drop) ok = seen.cycle >= want.cycle && seen.cycle <= want.cycle + 10;
      checker_.check(ok,
                     "control pulse %llu: %s at cycle %llu (coasted %d same_phase %d combined %d content %d), "
                     "expected %s at cycle %llu (coasted %d same_phase %d combined %d content %d)",
                     ull(ctl_compared_), names[seen.kind], ull(seen.cycle), seen.coasted, seen.same_phase,
                     seen.combined, seen.content, names[want.kind], ull(want.cycle), want.coasted, want.same_phase,
                     want.combined, want.content);
    }
    if (at_rest) {
      checker_.check(ctl_seen_.empty() && ctl_model_.empty(),
                     "cycle %llu: %zu control pulses not predicted, %zu missing", ull(cycle_), ctl_seen_.size(),
                     ctl_model_.size());
      ctl_seen_.clear();
      ctl_model_.clear();
    }
  }

  uint64_t completions_compared() const { return done_compared_; }
  uint64_t comb_compared() const { return comb_compared_; }
  uint64_t words_compared() const { return words_compared_; }

 private:
  struct ModelCtl {
    tlm::CombEvent event;
    bool phase_known = true;
  };

  void take_events() {
    for (const tlm::CombEvent& event : model_.take_comb_events()) {
      ctl_model_.push_back({event, !dropped_since_start_});
      if (event.kind == tlm::CombEvent::Drop) dropped_since_start_ = true;
      if (event.kind == tlm::CombEvent::Start) dropped_since_start_ = false;
    }
  }

  void drive_inputs_idle() {
    drive_config();
    dut_->watch_log2_i = kWatchLog2;
    dut_->framer_restart_i = 0;
    dut_->loop_restart_i = 0;
    dut_->apply_i = 0;
    drive_bit_idle();
    dut_->hold_i = 0;
    dut_->read_enable_i = 0;
    dut_->read_bank_i = 0;
    dut_->read_word_i = 0;
  }

  void pulse_slot() {
    const uint64_t at = std::max({cycle_, last_bit_ ? *last_bit_ + 20 : 0, last_event_ + 1});
    while (cycle_ < at) idle_tick();
  }

  void step_pulse() {
    last_event_ = cycle_;
    tick();
    dut_->framer_restart_i = 0;
    dut_->loop_restart_i = 0;
    dut_->apply_i = 0;
  }

  void idle_tick() {
    dut_->bit_valid_i = 0;
    const uint64_t idle = cycle_;
    tick();
    model_.idle_until(idle);
    take_events();
  }

  void tick() {
    drive_reads();
    clock(kCycleLimit);
    check_outputs();
  }

  // The voter stand-in reads the delivered bank word by word after each completion
  void drive_reads() {
    dut_->read_enable_i = 0;
    if (reads_.empty() || reads_.front().at > cycle_) return;
    const Read read = reads_.front();
    reads_.pop_front();
    dut_->read_enable_i = 1;
    dut_->read_bank_i = read.bank;
    dut_->read_word_i = read.word;
    read_due_ = cycle_ + 1;
    read_expect_ = read.expect;
    read_word_ = read.word;
  }

  void check_outputs() {
    if (read_due_ == cycle_) {
      ++words_compared_;
      checker_.check(dut_->read_data_o == read_expect_, "cycle %llu: bank word %d reads %016llx, expected %016llx",
                     ull(cycle_), read_word_, ull(dut_->read_data_o), ull(read_expect_));
    }
    check_done();
    check_comb();
    if (dut_->ctl_start_o || dut_->ctl_drop_o || dut_->ctl_finish_o) {
      last_ctl_ = cycle_;
      const int kinds = int(dut_->ctl_start_o) + int(dut_->ctl_drop_o) + int(dut_->ctl_finish_o);
      checker_.check(kinds == 1, "cycle %llu: %d control pulses in one cycle", ull(cycle_), kinds);
      SeenCtl seen;
      seen.cycle = cycle_;
      seen.kind = dut_->ctl_start_o ? tlm::CombEvent::Start
                                    : dut_->ctl_drop_o ? tlm::CombEvent::Drop : tlm::CombEvent::Finish;
      seen.coasted = dut_->ctl_coasted_o;
      seen.same_phase = dut_->ctl_same_phase_o;
      seen.combined = dut_->ctl_combined_o;
      seen.content = dut_->ctl_content_o;
      ctl_seen_.push_back(seen);
      compare_ctl(false);
    }
  }

  void check_done() {
    const bool due = !done_expected_.empty() && done_expected_.front().due == cycle_;
    if (!due) {
      checker_.check(!dut_->done_valid_o, "cycle %llu: done_o.valid not predicted", ull(cycle_));
      checker_.check(!dut_->ev_crc_fail_o, "cycle %llu: ev_crc_fail not predicted", ull(cycle_));
      return;
    }
    const tlm::FrameDone want = done_expected_.front().done;
    done_expected_.pop_front();
    ++done_compared_;
    log_.push_back(want);
    const bool held = want.stamp_held.value_or(false);
    const bool locked = want.stamp_locked.value_or(false);
    const bool ok = dut_->done_valid_o && dut_->done_depth_o == want.depth && dut_->done_bank_o == want.bank &&
                    bool(dut_->done_crc_ok_o) == want.crc_ok && bool(dut_->done_repeat_match_o) == want.repeat &&
                    dut_->done_sync_errors_o == want.sync_errors && dut_->done_quality_o == want.quality &&
                    dut_->done_stamp_o == want.stamp && bool(dut_->done_stamp_locked_o) == locked &&
                    bool(dut_->done_stamp_held_o) == held && bool(dut_->ev_crc_fail_o) == !want.crc_ok;
    checker_.check(ok,
                   "cycle %llu: completion of the sync at bit %llu: valid %u depth %u bank %u crc_ok %u repeat %u "
                   "sync errors %u quality %u stamp %llu locked %u held %u ev_crc_fail %u, expected depth %d bank %d "
                   "crc_ok %d repeat %d sync errors %d quality %u stamp %llu locked %d held %d (single ok %d, "
                   "combined ok %d, distance %d, accumulated %d, voided %d)",
                   ull(cycle_), ull(want.index + tlm::kSyncBits - 1), dut_->done_valid_o, dut_->done_depth_o,
                   dut_->done_bank_o, dut_->done_crc_ok_o, dut_->done_repeat_match_o, dut_->done_sync_errors_o,
                   dut_->done_quality_o, ull(dut_->done_stamp_o), dut_->done_stamp_locked_o, dut_->done_stamp_held_o,
                   dut_->ev_crc_fail_o, want.depth, want.bank, want.crc_ok, want.repeat, want.sync_errors,
                   want.quality, ull(want.stamp), locked, held, want.single_ok, want.merged_ok, want.distance,
                   want.accumulated, want.voided);

    // Read the delivered copy, and hold its bank now and then
    const tlm::BankWords words = tlm::bank_words(want.copy);
    checker_.check(model_.bank(want.bank) == words, "model bank %d differs from its delivered copy", want.bank);
    const uint64_t first = cycle_ + 1 + rng_() % 20;
    for (int w = 0; w < tlm::kBankWords; ++w) reads_.push_back({first + uint64_t(w), want.bank, w, words[w]});
    if (!hold_ && int(rng_() % 100) < hold_percent_) {
      hold_ = uint8_t(1u << want.bank);
      release_bit_ = bits_ + 1 + rng_() % uint64_t(hold_bits_);
      dut_->hold_i = hold_;
    }
  }

  void check_comb() {
    const bool due = !comb_expected_.empty() && comb_expected_.front().due == cycle_;
    if (!due) {
      checker_.check(!dut_->comb_valid_o, "cycle %llu: comb_o.valid not predicted", ull(cycle_));
      return;
    }
    const ExpectedComb e = comb_expected_.front();
    comb_expected_.pop_front();
    ++comb_compared_;
    // A control pulse between the bit and its combined bit may already have changed depth and voided
    const bool state_known = last_ctl_ <= e.bit_cycle && !e.out.step_cause;
    bool ok = dut_->comb_valid_o;
    if (e.out.in_repeat) ok = ok && bool(dut_->comb_bit_o) == e.out.value;
    if (state_known) ok = ok && dut_->comb_depth_o == e.out.depth && bool(dut_->comb_voided_o) == e.out.voided;
    checker_.check(ok, "cycle %llu: comb_o valid %u bit %u depth %u voided %u, expected position %d bit %d depth %d "
                       "voided %d",
                   ull(cycle_), dut_->comb_valid_o, dut_->comb_bit_o, dut_->comb_depth_o, dut_->comb_voided_o,
                   e.out.position, e.out.in_repeat ? int(e.out.value) : -1, e.out.depth, e.out.voided);
  }

  struct Read {
    uint64_t at;
    int bank;
    int word;
    uint64_t expect;
  };

  tlm::Framer model_;
  uint64_t stamp_ = 5000;
  uint64_t last_ctl_ = 0;
  uint8_t hold_ = 0;
  uint64_t release_bit_ = 0;
  int hold_percent_ = 0;
  int hold_bits_ = 1;
  std::deque<ExpectedDone> done_expected_;
  std::deque<ExpectedComb> comb_expected_;
  std::deque<Read> reads_;
  uint64_t read_due_ = ~uint64_t(0);
  uint64_t read_expect_ = 0;
  int read_word_ = 0;
  std::deque<SeenCtl> ctl_seen_;
  std::deque<ModelCtl> ctl_model_;
  bool dropped_since_start_ = true;
  std::vector<tlm::FrameDone> log_;
  uint64_t done_compared_ = 0;
  uint64_t comb_compared_ = 0;
  uint64_t words_compared_ = 0;
  uint64_t ctl_compared_ = 0;
};

// Noise, a preamble and repeats of a telegram at one Eb/N0
Stream passage(const tlm::Telegram& telegram, int repeats, tlm::SoftSource& source, int noise_bits = 0) {
  Stream stream;
  std::vector<int16_t> noise;
  for (int i = 0; i < noise_bits; ++i) noise.push_back(source.noise());
  stream.add(noise);
  stream.add(source.levels(tlm::air_sequence(telegram, repeats)));
  return stream;
}

struct Tally {
  int completions = 0;
  int valid = 0;
  int combined = 0;
  int coasted = 0;
  int repeats = 0;
};

Tally tally(const std::vector<tlm::FrameDone>& log) {
  Tally t;
  for (const tlm::FrameDone& done : log) {
    ++t.completions;
    t.valid += done.crc_ok;
    t.combined += done.depth >= 2;
    t.coasted += done.coasted;
    t.repeats += done.repeat;
  }
  return t;
}

void report(Chain& chain, const char* what) {
  const Tally t = tally(chain.log());
  const tlm::CombStatus s = chain.model().combiner().status();
  chain.checker().progress("%s: %d completions, %d valid, %d combined, %d coasted, %d repeats; steps %u corrections %u "
                           "restarts %u %u %u %u %u %u %u %u",
                           what, t.completions, t.valid, t.combined, t.coasted, t.repeats, s.step_count,
                           s.correct_count, s.restart_count[0], s.restart_count[1], s.restart_count[2],
                           s.restart_count[3], s.restart_count[4], s.restart_count[5], s.restart_count[6],
                           s.restart_count[7]);
}

// Reset to a configuration, run a stream until the chain is at rest, and report it
void run_stream(Chain& chain, const tlm::CombConfig& config, const Stream& stream, const char* what) {
  chain.reset(config);
  chain.run(stream);
  chain.drain();
  report(chain, what);
}

// Clean passages at 12 dB and passages at 6.2 dB, with and without holds
void test_basic(Chain& chain) {
  qf::Checker& checker = chain.checker();
  std::mt19937_64 rng(211);
  const tlm::Telegram telegram = tlm::make_telegram(0x0301, rng);

  checker.progress("12 dB passage at depth 4, no holds");
  tlm::SoftSource source = soft_source(223, 6000, 12.0);
  run_stream(chain, depth_config(4), passage(telegram, 10, source, 150), "12 dB");
  const Tally clean = tally(chain.log());
  checker.check(clean.completions == 10 && clean.valid == 10 && clean.combined == 0 && clean.repeats == 9,
                "12 dB passage: every single copy valid");

  checker.progress("6.2 dB passage at depth 4, holds at times");
  source.set_ebn0(6.2);
  chain.set_holds(50, 3000);
  run_stream(chain, depth_config(4), passage(telegram, 16, source, 200), "6.2 dB");
  const Tally noisy = tally(chain.log());
  checker.check(noisy.combined >= 6, "6.2 dB passage: %d combined copies delivered", noisy.combined);
}

// Long passages at 6.2 dB with several depths
void test_noise(Chain& chain) {
  qf::Checker& checker = chain.checker();
  std::mt19937_64 rng(227);
  for (int depth : {2, 8, 5, 1}) {
    const tlm::Telegram telegram = tlm::make_telegram(uint16_t(0x0310 + depth), rng);
    checker.progress("6.2 dB passage at depth %d", depth);
    tlm::SoftSource source = soft_source(229 + uint64_t(depth), 4000 + 1000 * depth, 6.2);
    chain.set_holds(30, 5000);
    run_stream(chain, depth_config(depth), passage(telegram, 24, source, 300 + 50 * depth), "6.2 dB");
    // One repeat in D is written after a depth restart, and about one single copy in seven is valid
    const Tally t = tally(chain.log());
    checker.check(t.combined * 2 * depth >= (depth - 1) * t.completions, "depth %d: %d of %d completions combined",
                  depth, t.combined, t.completions);
    if (depth == 1)
      checker.check(t.combined == 0 && chain.model().combiner().status() == tlm::CombStatus{1, false, 0, 0, 0, {}},
                    "depth 1 changes no combining count");
  }
}

// A carrier amplitude step and a 180 degree slip
void test_carrier(Chain& chain) {
  qf::Checker& checker = chain.checker();
  std::mt19937_64 rng(233);
  const tlm::Telegram telegram = tlm::make_telegram(0x0320, rng);

  for (double ebn0 : {6.2, 12.0}) {
    checker.progress("carrier steps down 12 dB and back at %.1f dB", ebn0);
    tlm::SoftSource source = soft_source(239, 8000, ebn0);
    const double sigma = tlm::noise_sigma(8000, ebn0);
    Stream stream;
    stream.add(source.levels(tlm::air_sequence(telegram, 3)));
    for (int r = 0; r < 6; ++r) {
      const tlm::Bits air = telegram.air_bits();
      for (int i = 0; i < tlm::kTelegramBits; ++i) {
        if (r == 1 && i == 400) source.set_amplitude(2000);
        if (r == 3 && i == 700) source.set_amplitude(8000);
        source.set_sigma(sigma);
        stream.add({source.next(air[size_t(i)])});
      }
    }
    run_stream(chain, depth_config(4), stream, "carrier step");

    checker.progress("180 degree slips at %.1f dB", ebn0);
    tlm::SoftSource slipping = soft_source(241, 7000, ebn0);
    Stream slips;
    const tlm::Bits air = tlm::air_sequence(telegram, 10);
    std::vector<int16_t> levels;
    for (size_t k = 0; k < air.size(); ++k) {
      if (k == repeat_start(0) + 32 + 300 || k == repeat_start(5) + 32 + 650) slipping.slip();
      levels.push_back(slipping.next(air[k]));
    }
    slips.add(levels);
    run_stream(chain, depth_config(8), slips, "slips");
    const tlm::CombStatus status = chain.model().combiner().status();
    checker.check(status.step_count >= 1, "slips declare steps: %u", status.step_count);
  }
}

// Content changes between repeats
void test_content(Chain& chain) {
  qf::Checker& checker = chain.checker();
  std::mt19937_64 rng(251);
  const tlm::Telegram telegram = tlm::make_telegram(0x0330, rng);
  tlm::Telegram one_bit = telegram;
  one_bit.payload[7] ^= uint64_t(1) << 11;
  one_bit.seal();
  const tlm::Telegram other = tlm::make_telegram(0x0331, rng);

  for (double ebn0 : {12.0, 6.2}) {
    checker.progress("content change of one bit and of many at %.1f dB", ebn0);
    tlm::SoftSource source = soft_source(257, 6000, ebn0);
    // Three repeats first, so that each change meets an accumulation of three or four
    Stream stream = passage(telegram, 3, source, 100);
    const std::vector<const tlm::Telegram*> changes = {&one_bit, &one_bit, &one_bit, &one_bit,
                                                       &other,   &other,   &other,   &other};
    for (const tlm::Telegram* next : changes) stream.add(source.levels(next->air_bits()));
    chain.set_holds(40, 2000);
    run_stream(chain, depth_config(4), stream, "content");
    const tlm::CombStatus status = chain.model().combiner().status();
    // At 6.2 dB the first repeat after a one-bit change can fail its single copy while the combined
    // copy still holds the old telegram within the distance, which is then delivered
    const unsigned want_restarts = ebn0 > 10 ? 2 : 1;
    checker.check(status.restart_count[tlm::kCauseContent] >= want_restarts, "content restarts: %u",
                  status.restart_count[tlm::kCauseContent]);
    int wrong = 0;
    for (const tlm::FrameDone& done : chain.log())
      wrong += done.crc_ok && !(done.copy == telegram) && !(done.copy == one_bit) && !(done.copy == other);
    checker.check(wrong == 0, "%d valid copies of no telegram sent", wrong);
  }
}

// Coasted repeats, and the hunt after a third missing sync
void test_coast(Chain& chain) {
  qf::Checker& checker = chain.checker();
  std::mt19937_64 rng(263);
  const tlm::Telegram telegram = tlm::make_telegram(0x0340, rng);
  for (double ebn0 : {6.2, 12.0}) {
    checker.progress("coasted repeats at %.1f dB", ebn0);
    tlm::SoftSource source = soft_source(269, 6000, ebn0);
    Stream stream = passage(telegram, 12, source, 80);
    const size_t first = 80 + tlm::kPreambleBits;
    for (int r : {4, 7, 8, 9})
      for (int b = 0; b < tlm::kSyncBits; b += 4) {
        int16_t& level = stream.levels[repeat_start(r, first) + size_t(b)];
        level = int16_t(-level);
      }
    run_stream(chain, depth_config(4), stream, "coast");
    const Tally t = tally(chain.log());
    checker.check(t.coasted >= 2, "coasted completions: %d", t.coasted);
    for (const tlm::FrameDone& done : chain.log())
      checker.check(!(done.coasted && done.combined), "coasted repeat at bit %llu delivered combined",
                    ull(done.index));
  }
}

// Carrier and timing lock drops and passage closes
void test_drops(Chain& chain) {
  qf::Checker& checker = chain.checker();
  std::mt19937_64 rng(271);
  const tlm::Telegram telegram = tlm::make_telegram(0x0350, rng);
  tlm::SoftSource source = soft_source(277, 6000, 6.2);
  Stream stream = passage(telegram, 14, source, 60);
  const size_t first = 60 + tlm::kPreambleBits;
  stream.flags[repeat_start(2, first) + 400].carrier_lock = false;
  stream.flags[repeat_start(4, first) + 12].timing_lock = false;
  stream.flags[repeat_start(6, first) + 800].timing_lock = false;
  stream.flags[repeat_start(8, first) + 100].open = false;
  for (size_t k = repeat_start(9, first) + 20; k < repeat_start(9, first) + 25; ++k) stream.flags[k].open = false;
  for (size_t k = repeat_start(11, first) + 300; k < repeat_start(11, first) + 340; ++k) stream.flags[k].open = false;

  checker.progress("lock and passage drops at 6.2 dB, depth 4");
  chain.set_holds(50, 1500);
  run_stream(chain, depth_config(4), stream, "drops");
  const tlm::CombStatus status = chain.model().combiner().status();
  checker.check(status.restart_count[tlm::kCauseLock] >= 2 && status.restart_count[tlm::kCausePassage] >= 2,
                "lock restarts %u, passage restarts %u", status.restart_count[tlm::kCauseLock],
                status.restart_count[tlm::kCausePassage]);
}

// Gap and fade time-outs, framer and loop restarts, and loads of a new depth
void test_timeout(Chain& chain) {
  qf::Checker& checker = chain.checker();
  std::mt19937_64 rng(281);
  const tlm::Telegram telegram = tlm::make_telegram(0x0360, rng);
  tlm::SoftSource source = soft_source(283, 6000, 6.2);
  Stream stream = passage(telegram, 16, source, 40);
  const size_t first = 40 + tlm::kPreambleBits;

  // Gaps, inside a capture and in the sync word
  stream.at(repeat_start(2, first) + 500, [&chain] { chain.gap(3000); });
  stream.at(repeat_start(4, first) + 10, [&chain] { chain.gap(2561); });
  stream.at(repeat_start(5, first) + 600, [&chain] { chain.gap(2560); });

  // A fade of 36 dB for 120 bits
  for (size_t k = repeat_start(7, first) + 200; k < repeat_start(7, first) + 320; ++k) stream.levels[k] /= 64;

  // Restarts of the framer and of the loops, and loads
  stream.at(repeat_start(9, first) + 700, [&chain] { chain.framer_restart(); });
  stream.at(repeat_start(11, first) + 200, [&chain] { chain.loop_restart(); });
  stream.at(repeat_start(12, first) + 5, [&chain] { chain.apply(depth_config(2)); });
  stream.at(repeat_start(13, first) + 500, [&chain] { chain.apply(depth_config(1)); });
  stream.at(repeat_start(14, first) + 900, [&chain] { chain.apply(depth_config(6, 20, 10)); });

  checker.progress("time-outs, restarts and loads at 6.2 dB");
  chain.set_holds(30, 800);
  run_stream(chain, depth_config(4), stream, "time-outs");
  const tlm::CombStatus status = chain.model().combiner().status();
  checker.check(chain.model().counters().timeout >= 3 && status.restart_count[tlm::kCauseFrame] >= 2 &&
                    status.restart_count[tlm::kCauseLoop] >= 1 && status.restart_count[tlm::kCauseConfig] >= 1,
                "time-outs %llu, frame restarts %u, loop restarts %u, config restarts %u",
                ull(chain.model().counters().timeout), status.restart_count[tlm::kCauseFrame],
                status.restart_count[tlm::kCauseLoop], status.restart_count[tlm::kCauseConfig]);
}

// Content distances of exactly one, against limits of 0, 1 and 32. Inverting the level of the last
// CRC bit changes only the last decoded bit.
void test_distance(Chain& chain) {
  qf::Checker& checker = chain.checker();
  std::mt19937_64 rng(293);
  const tlm::Telegram telegram = tlm::make_telegram(0x0370, rng);
  auto invert_last = [](Stream& stream, size_t first, int r, int16_t magnitude) {
    int16_t& level = stream.levels[repeat_start(r, first) + tlm::kTelegramBits - 1];
    level = int16_t(level > 0 ? -magnitude : magnitude);
  };

  checker.progress("valid single copy one bit from the combined copy");
  tlm::SoftSource source = soft_source(307, 6000);
  Stream wrong_end = passage(telegram, 6, source, 50);
  const size_t first = 50 + tlm::kPreambleBits;
  for (int r = 0; r < 3; ++r) invert_last(wrong_end, first, r, 6000);
  run_stream(chain, depth_config(4), wrong_end, "distance 1, valid single copy");
  const std::vector<tlm::FrameDone> held = chain.log();
  checker.check(held.size() == 6 && held[3].single_ok && held[3].distance == 1 && held[3].content,
                "content rule trips at distance 1 with a valid single copy");

  for (int limit : {1, 0}) {
    checker.progress("failed single copy one bit from a valid combined copy, distance limit %d", limit);
    tlm::SoftSource weak_source = soft_source(311, 6000);
    Stream weak_end = passage(telegram, 5, weak_source, 50);
    invert_last(weak_end, first, 2, 1500);
    run_stream(chain, depth_config(4, limit), weak_end, "distance 1, failed single copy");
    const std::vector<tlm::FrameDone> log = chain.log();
    const bool ok = log.size() == 5 && !log[2].single_ok && log[2].merged_ok && log[2].distance == 1 &&
                    log[2].combined == (limit == 1) && log[2].content == (limit == 0);
    checker.check(ok, "limit %d: combined copy delivered %d, content %d", limit, ok && log[2].combined,
                  ok && log[2].content);
  }
}

// Phase changes without a time-out: a sync-like pattern in the data, and a bit too many
void test_phase(Chain& chain) {
  qf::Checker& checker = chain.checker();
  std::mt19937_64 rng(313);
  for (int depth : {3, 1}) {
    checker.progress("sync-like pattern in the data, entry before it, depth %d", depth);
    tlm::Telegram planted = tlm::make_telegram(uint16_t(0x0380 + depth), rng);
    tlm::plant_bits(planted, 500, tlm::kSyncWord ^ 0x00010000u, tlm::kSyncBits);
    tlm::SoftSource source = soft_source(317, 6000, 12.0);
    const tlm::Bits repeated = tlm::air_sequence(planted, depth + 5, 0);
    Stream stream;
    stream.add(source.levels(tlm::Bits(repeated.begin() + 300, repeated.end())));
    run_stream(chain, depth_config(depth), stream, "false sync");
    std::optional<uint64_t> found;
    for (const tlm::FrameDone& done : chain.log())
      if (done.crc_ok && !found) found = done.index;
    checker.check(found && *found + tlm::kSyncBits - 1 <= 231 + uint64_t(tlm::kTelegramBits) * uint64_t(depth + 1),
                  "depth %d: true sync at bit %lld", depth, found ? static_cast<long long>(*found + 31) : -1LL);
  }

  checker.progress("one bit too many in the fourth repeat");
  const tlm::Telegram telegram = tlm::make_telegram(0x0390, rng);
  tlm::SoftSource source = soft_source(331, 6000, 12.0);
  Stream stream = passage(telegram, 10, source, 20);
  const size_t extra = 20 + repeat_start(3) + 500;
  stream.levels.insert(stream.levels.begin() + long(extra), stream.levels[extra]);
  stream.flags.push_back(Flags{});
  run_stream(chain, depth_config(4), stream, "bit slip");
  checker.check(chain.model().combiner().status().restart_count[tlm::kCauseFrame] >= 1,
                "the new phase restarts the accumulation");
}

}  // namespace

int main(int argc, char** argv) {
  const std::string test = qf::plusarg_string(argc, argv, "test", "basic");
  Chain chain(argc, argv, "comb_chain_" + test);
  qf::Checker& checker = chain.checker();
  try {
    if (test == "basic")
      test_basic(chain);
    else if (test == "noise")
      test_noise(chain);
    else if (test == "carrier")
      test_carrier(chain);
    else if (test == "content")
      test_content(chain);
    else if (test == "coast")
      test_coast(chain);
    else if (test == "drops")
      test_drops(chain);
    else if (test == "timeout")
      test_timeout(chain);
    else if (test == "distance")
      test_distance(chain);
    else if (test == "phase")
      test_phase(chain);
    else
      checker.check(false, "unknown test %s", test.c_str());
  } catch (const std::exception& error) {
    checker.check(false, "%s", error.what());
  }
  checker.progress("%llu completions, %llu combined bits and %llu bank words compared",
                   ull(chain.completions_compared()), ull(chain.comb_compared()), ull(chain.words_compared()));
  checker.check(chain.completions_compared() > 0, "no completion was compared");
  return checker.finish();
}
