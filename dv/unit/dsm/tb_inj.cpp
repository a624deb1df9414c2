// Injector testbench: offset ramp, abort hold and request timing

#include <algorithm>
#include <cstdint>
#include <memory>
#include <vector>

#include "Vtb_inj_top.h"
#include "tb_check.h"
#include "tlm/qf_tlm_selftest.h"
#include "verilated.h"

namespace {

constexpr int kRampLevels = 7;
constexpr uint64_t kEnvelopeCycles = 640;
constexpr uint64_t kFirstDacAfterPrepare = 965;
constexpr uint64_t kSettleCycles = 12'800;
constexpr uint64_t kCycleLimit = 50'000'000;

enum State : unsigned { kIdle = 0, kQuiet = 1, kPrepare = 2, kSend = 3, kSettle = 4 };

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

class Bench {
 public:
  Bench(int argc, char** argv) : checker_("dsm_injector") {
    context_.commandArgs(argc, argv);
    dut_ = std::make_unique<Vtb_inj_top>(&context_);
    dut_->clk_i = 0;
    dut_->rst_ni = 0;
    dut_->eval();
  }
  ~Bench() { dut_->final(); }

  qf::Checker& checker() { return checker_; }
  Vtb_inj_top& dut() { return *dut_; }
  uint64_t cycle() const { return cycle_; }

  // Channels whose envelope samples read above the entry threshold from now on
  uint8_t above = 0;
  uint8_t enable = 7;
  int ramp_step = 0;
  int abort_hold = 2;
  int repeat_count = 1;

  // Self-test vote results, driven for one cycle by the next step
  void vote(uint8_t expect_match, uint8_t combined) {
    vote_ = true;
    match_ = expect_match;
    combined_ = combined;
  }

  void reset(bool request = false) {
    dut_->rst_ni = 0;
    drive(request);
    for (int i = 0; i < 3; ++i) clock();
    dut_->rst_ni = 1;
    above = 0;
    clear_capture();
  }

  void clear_capture() {
    sums.clear();
    enable_rises = 0;
    first_enabled = last_enabled = prepare_start = active_fall = 0;
    done_pulses = abort_pulses = 0;
    abort_cycle = 0;
  }

  // One cycle with an envelope sample of every channel on each 640th cycle
  void step(bool request = false) {
    drive(request);
    dut_->eval();
    const bool was_active = dut_->active_o;
    const unsigned was_state = dut_->state_o;
    clock();
    vote_ = false;
    const bool enabled = dut_->dac_en_o;
    if (enabled) {
      if (!last_enable_) {
        ++enable_rises;
        first_enabled = cycle_;
      }
      last_enabled = cycle_;
      sums.push_back(static_cast<uint8_t>(__builtin_popcount(dut_->dac_unit_o)));
    } else {
      checker_.check(dut_->dac_unit_o == 0, "cycle %llu: elements 0x%04X set while disabled", ull(cycle_),
                     dut_->dac_unit_o);
    }
    if (dut_->state_o == kPrepare && was_state != kPrepare) prepare_start = cycle_;
    if (was_active && !dut_->active_o) active_fall = cycle_;
    if (dut_->ev_done_o) ++done_pulses;
    if (dut_->ev_abort_o) {
      ++abort_pulses;
      abort_cycle = cycle_;
    }
    last_enable_ = enabled;
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) step();
  }

  template <typename Done>
  bool run_until(Done done, uint64_t max_cycles) {
    for (uint64_t i = 0; i < max_cycles; ++i) {
      if (done()) return true;
      step();
    }
    return done();
  }

  std::vector<uint8_t> sums;
  uint64_t enable_rises = 0;
  uint64_t first_enabled = 0;
  uint64_t last_enabled = 0;
  uint64_t prepare_start = 0;
  uint64_t active_fall = 0;
  uint64_t done_pulses = 0;
  uint64_t abort_pulses = 0;
  uint64_t abort_cycle = 0;

 private:
  void drive(bool request) {
    const bool sample = cycle_ % kEnvelopeCycles == 0;
    dut_->ramp_step_i = static_cast<uint16_t>(ramp_step);
    dut_->abort_hold_i = static_cast<uint8_t>(abort_hold);
    dut_->repeat_count_i = static_cast<uint8_t>(repeat_count);
    dut_->quiet_time_i = 2;
    dut_->chan_enable_i = enable;
    dut_->request_i = request;
    dut_->level_valid_i = sample ? 7 : 0;
    dut_->level_above_entry_i = above;
    dut_->level_below_exit_i = static_cast<uint8_t>(7u & ~above);
    dut_->result_valid_i = vote_;
    dut_->result_accepted_i = vote_;
    dut_->result_selftest_i = vote_;
    dut_->result_expect_match_i = vote_ ? match_ : 0;
    dut_->result_combined_i = vote_ ? combined_ : 0;
  }

  void clock() {
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
    if (++cycle_ > kCycleLimit) throw std::runtime_error("cycle limit reached");
  }

  VerilatedContext context_;
  std::unique_ptr<Vtb_inj_top> dut_;
  qf::Checker checker_;
  uint64_t cycle_ = 0;
  bool last_enable_ = false;
  bool vote_ = false;
  uint8_t match_ = 0;
  uint8_t combined_ = 0;
};

// Element counts of a whole self-test: the ramp up, the conventional modulator's output plus 8,
// and the ramp down
std::vector<uint8_t> expected_counts(int ramp_step, int repeat_count) {
  qf::tlm::SelfTestConfig config;
  config.repeat_count = static_cast<uint8_t>(repeat_count);
  // Build the ramps here, apart from the model's own
  config.ramp_step = 0;
  std::vector<uint8_t> counts;
  for (int level = 1; level <= kRampLevels && ramp_step > 0; ++level) counts.insert(counts.end(), ramp_step, level);
  const std::vector<uint8_t> sent = qf::tlm::expected_sums(config);
  counts.insert(counts.end(), sent.begin(), sent.end());
  for (int level = kRampLevels; level >= 1 && ramp_step > 0; --level) counts.insert(counts.end(), ramp_step, level);
  return counts;
}

// A whole self-test with the given ramp step
void test_ramp(Bench& bench, int ramp_step) {
  qf::Checker& checker = bench.checker();
  bench.ramp_step = ramp_step;
  bench.reset();
  bench.run(10);
  bench.step(true);
  checker.check(bench.run_until([&] { return bench.active_fall != 0; }, 3'000'000), "ramp step %d: no end",
                ramp_step);
  bench.run(10);
  const std::vector<uint8_t> want = expected_counts(ramp_step, bench.repeat_count);
  const uint64_t span = 7ull * uint64_t(ramp_step);
  checker.progress("ramp step %d: prepare from cycle %llu, DAC on from %llu to %llu (%zu cycles, model %zu), "
                   "active falls in %llu",
                   ramp_step, ull(bench.prepare_start), ull(bench.first_enabled), ull(bench.last_enabled),
                   bench.sums.size(), want.size(), ull(bench.active_fall));
  checker.check(bench.enable_rises == 1 && bench.done_pulses == 1 && bench.abort_pulses == 0,
                "ramp step %d: %llu enable rises, %llu done, %llu aborts", ramp_step, ull(bench.enable_rises),
                ull(bench.done_pulses), ull(bench.abort_pulses));
  checker.check(bench.first_enabled == bench.prepare_start + kFirstDacAfterPrepare,
                "ramp step %d: DAC on %llu cycles after the prepare started, expected %llu", ramp_step,
                ull(bench.first_enabled - bench.prepare_start), ull(kFirstDacAfterPrepare));
  checker.check(bench.active_fall == bench.last_enabled + kSettleCycles,
                "ramp step %d: active fell %llu cycles after the last DAC cycle, expected %llu", ramp_step,
                ull(bench.active_fall - bench.last_enabled), ull(kSettleCycles));
  checker.check(bench.sums.size() == want.size(), "ramp step %d: %zu DAC cycles, expected %zu (ramps of %llu)",
                ramp_step, bench.sums.size(), want.size(), ull(span));
  size_t errors = 0;
  size_t first = 0;
  for (size_t i = 0; i < std::min(bench.sums.size(), want.size()); ++i)
    if (bench.sums[i] != want[i] && errors++ == 0) first = i;
  if (errors)
    checker.progress("ramp step %d: first difference in DAC cycle %zu, %u elements, expected %u", ramp_step, first,
                     bench.sums[first], want[first]);
  checker.check(errors == 0, "ramp step %d: %zu DAC cycles differ from the ramp and the conventional modulator",
                ramp_step, errors);
  checker.check(bench.dut().state_o == kIdle && !bench.dut().pending_o, "ramp step %d: state %u pending %d after",
                ramp_step, bench.dut().state_o, bench.dut().pending_o);
}

// Request a self-test from reset and wait until the injector sends
void start_sending(Bench& bench) {
  bench.reset();
  bench.run(10);
  bench.step(true);
  bench.checker().check(bench.run_until([&] { return bench.dut().state_o == kSend; }, 100'000), "no send");
}

// Aborts by the envelope: a single sample above entry does not abort with a hold of 2, two do,
// and an abort during the ramp switches every element off at once
void test_abort_hold(Bench& bench) {
  qf::Checker& checker = bench.checker();
  checker.progress("abort hold and an abort during the ramp");
  bench.ramp_step = 4095;
  bench.abort_hold = 2;
  start_sending(bench);
  bench.run(5 * kEnvelopeCycles);
  bench.above = 2;
  bench.run(kEnvelopeCycles);
  bench.above = 0;
  checker.check(bench.run_until([&] { return bench.active_fall != 0; }, 3'000'000), "no end after one sample");
  checker.check(bench.abort_pulses == 0 && bench.done_pulses == 1,
                "one sample above entry: %llu aborts, %llu completions", ull(bench.abort_pulses),
                ull(bench.done_pulses));

  // Two samples in a row during the ramp up
  bench.clear_capture();
  bench.run(10);
  bench.step(true);
  checker.check(bench.run_until([&] { return bench.dut().dac_en_o; }, 100'000), "second self-test sent nothing");
  const uint64_t ramp_from = bench.cycle();
  bench.above = 4;
  checker.check(bench.run_until([&] { return bench.abort_pulses != 0; }, 3 * kEnvelopeCycles), "no abort");
  const uint64_t samples = (bench.abort_cycle - ramp_from) / kEnvelopeCycles + 1;
  checker.progress("abort during the ramp up in cycle %llu, %llu samples above entry, DAC off in %llu",
                   ull(bench.abort_cycle), ull(samples), ull(bench.last_enabled + 1));
  checker.check(samples == 2, "abort after %llu samples above entry, expected 2", ull(samples));
  checker.check(bench.last_enabled + 1 == bench.abort_cycle && bench.last_enabled < ramp_from + 7 * 4095,
                "the ramp was not cut at the abort: last DAC cycle %llu, abort %llu", ull(bench.last_enabled),
                ull(bench.abort_cycle));
  checker.check(bench.dut().state_o == kQuiet && bench.dut().pending_o && !bench.dut().active_o,
                "after the abort: state %u pending %d active %d", bench.dut().state_o, bench.dut().pending_o,
                bench.dut().active_o);

  // A hold of 0 acts as 1
  bench.above = 0;
  bench.abort_hold = 0;
  bench.clear_capture();
  checker.check(bench.run_until([&] { return bench.dut().dac_en_o; }, 100'000), "retry sent nothing");
  const uint64_t retry_from = bench.cycle();
  bench.above = 1;
  checker.check(bench.run_until([&] { return bench.abort_pulses != 0; }, 2 * kEnvelopeCycles), "no abort");
  checker.check(bench.abort_cycle - retry_from < kEnvelopeCycles, "hold 0 aborted %llu cycles into the ramp",
                ull(bench.abort_cycle - retry_from));
  bench.above = 0;
  bench.abort_hold = 2;
  bench.run(3 * kEnvelopeCycles);
}

// With no channel enabled a request waits, and starts once a channel is enabled
void test_no_channel(Bench& bench) {
  qf::Checker& checker = bench.checker();
  checker.progress("request with no channel enabled");
  bench.ramp_step = 0;
  bench.enable = 0;
  bench.reset();
  bench.run(10);
  bench.step(true);
  bench.run(20 * kEnvelopeCycles);
  checker.check(bench.dut().state_o == kQuiet && bench.dut().pending_o && bench.prepare_start == 0,
                "no channel enabled: state %u pending %d, prepare in cycle %llu", bench.dut().state_o,
                bench.dut().pending_o, ull(bench.prepare_start));
  bench.enable = 2;
  checker.check(bench.run_until([&] { return bench.prepare_start != 0; }, 4 * kEnvelopeCycles),
                "no self-test after a channel was enabled");
  checker.check(bench.run_until([&] { return bench.active_fall != 0; }, 3'000'000), "no end");
  bench.enable = 7;
}

// A request in the cycle of an abort merges with the retry, and a request in reset is ignored
void test_request_timing(Bench& bench) {
  qf::Checker& checker = bench.checker();
  checker.progress("request in the cycle of an abort");
  bench.ramp_step = 0;
  bench.abort_hold = 2;
  start_sending(bench);
  bench.run(3 * kEnvelopeCycles);

  // Raise one channel above entry and request in the cycle of its second sample
  bench.above = 1;
  bench.run_until([&] { return bench.cycle() % kEnvelopeCycles == 0; }, kEnvelopeCycles);
  bench.run(kEnvelopeCycles);
  const uint64_t request_cycle = bench.cycle();
  bench.step(true);
  bench.step();
  checker.check(bench.abort_pulses == 1 && bench.abort_cycle == request_cycle + 1,
                "abort pulses %llu, last in cycle %llu, expected one in %llu", ull(bench.abort_pulses),
                ull(bench.abort_cycle), ull(request_cycle + 1));
  checker.check(bench.dut().state_o == kQuiet && bench.dut().pending_o && !bench.dut().active_o,
                "after the abort with a request: state %u pending %d active %d", bench.dut().state_o,
                bench.dut().pending_o, bench.dut().active_o);

  // Check that one self-test follows the quiet time, and no second one
  bench.above = 0;
  const uint64_t field_gone = bench.cycle();
  bench.clear_capture();
  checker.check(bench.run_until([&] { return bench.active_fall != 0; }, 3'000'000), "no retry");
  const uint64_t quiet_from = (field_gone / kEnvelopeCycles + 1) * kEnvelopeCycles;
  checker.progress("retry prepared in cycle %llu, field gone in %llu", ull(bench.prepare_start), ull(field_gone));
  checker.check(bench.prepare_start > quiet_from + kEnvelopeCycles,
                "retry started in cycle %llu, before two quiet samples from %llu", ull(bench.prepare_start),
                ull(quiet_from));
  bench.run(10 * kEnvelopeCycles);
  checker.check(bench.done_pulses == 1 && bench.abort_pulses == 0 && bench.dut().state_o == kIdle &&
                    !bench.dut().pending_o,
                "after the retry: %llu completions, %llu aborts, state %u pending %d", ull(bench.done_pulses),
                ull(bench.abort_pulses), bench.dut().state_o, bench.dut().pending_o);

  checker.progress("request during reset and in the first cycle after it");
  bench.reset(true);
  bench.run(4 * kEnvelopeCycles);
  checker.check(bench.dut().state_o == kIdle && !bench.dut().pending_o && bench.prepare_start == 0,
                "request held through reset: state %u pending %d", bench.dut().state_o, bench.dut().pending_o);
  bench.reset();
  bench.step(true);
  checker.check(bench.dut().state_o == kQuiet && bench.dut().pending_o,
                "request in the first cycle after reset: state %u pending %d", bench.dut().state_o,
                bench.dut().pending_o);
  checker.check(bench.run_until([&] { return bench.active_fall != 0; }, 3'000'000), "no self-test after reset");
  bench.abort_hold = 2;
}

// A channel passes only on an exact single copy. Votes during sending and settling mark the
// channels in expect_match with combined clear, and the result holds the enabled channels.
void test_results(Bench& bench) {
  qf::Checker& checker = bench.checker();
  checker.progress("self-test results from single and combined copies");
  bench.ramp_step = 0;
  bench.abort_hold = 2;
  bench.enable = 7;

  // Every channel matches, channels 0 and 2 only with combined copies
  start_sending(bench);
  bench.clear_capture();
  bench.run(100);
  bench.vote(7, 5);
  bench.step();
  checker.check(bench.run_until([&] { return bench.active_fall != 0; }, 3'000'000), "no end of the first self-test");
  checker.check(bench.done_pulses == 1 && bench.abort_pulses == 0, "first self-test: %llu completions, %llu aborts",
                ull(bench.done_pulses), ull(bench.abort_pulses));
  checker.check(bench.dut().last_pass_o == 2 && bench.dut().last_fail_o == 5,
                "combined copies of channels 0 and 2: pass %u fail %u, expected pass 2 fail 5", bench.dut().last_pass_o,
                bench.dut().last_fail_o);

  // A single copy after a combined one still passes, also in the settle time
  start_sending(bench);
  bench.clear_capture();
  bench.run(100);
  bench.vote(4, 4);
  bench.step();
  bench.vote(1, 0);
  bench.step();
  checker.check(bench.run_until([&] { return bench.dut().state_o == kSettle; }, 3'000'000), "no settle");
  bench.run(100);
  bench.vote(6, 2);
  bench.step();
  checker.check(bench.run_until([&] { return bench.active_fall != 0; }, 100'000), "no end of the second self-test");
  checker.check(bench.dut().last_pass_o == 5 && bench.dut().last_fail_o == 2,
                "single copies of channels 0 and 2, combined ones of 1 and 2: pass %u fail %u, expected pass 5 fail 2",
                bench.dut().last_pass_o, bench.dut().last_fail_o);

  // A single copy outside sending and settling is not seen
  bench.reset();
  bench.run(10);
  bench.step(true);
  bench.vote(7, 0);
  bench.step();
  checker.check(bench.run_until([&] { return bench.active_fall != 0; }, 3'000'000), "no end of the third self-test");
  checker.check(bench.dut().last_pass_o == 0 && bench.dut().last_fail_o == 7,
                "copies before sending: pass %u fail %u, expected pass 0 fail 7", bench.dut().last_pass_o,
                bench.dut().last_fail_o);
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  qf::Checker& checker = bench.checker();
  try {
    for (int step : {0, 1, 80, 4095}) test_ramp(bench, step);
    test_abort_hold(bench);
    test_no_channel(bench);
    test_request_timing(bench);
    test_results(bench);
  } catch (const std::exception& error) {
    checker.check(false, "exception: %s", error.what());
  }
  checker.progress("%llu cycles simulated", ull(bench.cycle()));
  return checker.finish();
}
