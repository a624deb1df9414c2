// Safety monitor testbench

#include <algorithm>
#include <array>
#include <cstdint>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "Vtb_monitor_top.h"
#include "tb_check.h"
#include "tlm/qf_tlm_monitor.h"
#include "verilated.h"

namespace {

using qf::tlm::MonitorConfig;
using qf::tlm::MonitorInputs;
using qf::tlm::MonitorModel;
using qf::tlm::MonitorOutputs;
namespace mon = qf::tlm::mon;

constexpr uint64_t kBit = mon::kCyclesPerBit;
constexpr uint64_t kCycleLimit = 20'000'000;

unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

std::string describe(const MonitorOutputs& out) {
  char text[96];
  std::snprintf(text, sizeof text, "fault %08X healthy %u safe %d ev %d levels", out.fault, out.healthy,
                out.safe_state, out.ev_fault);
  std::string line = text;
  for (int c = 0; c < mon::kChannels; ++c) {
    for (int k = 0; k < mon::kCounts; ++k) {
      std::snprintf(text, sizeof text, "%s%u", k == 0 ? " " : "/", out.level[c][k]);
      line += text;
    }
  }
  return line;
}

class Bench {
 public:
  Bench(int argc, char** argv) : checker_("monitor") {
    context_.commandArgs(argc, argv);
    dut_ = new Vtb_monitor_top(&context_);
    dut_->clk_i = 0;
    dut_->rst_ni = 1;
    drive(MonitorInputs{});
    dut_->eval();
    dut_->rst_ni = 0;
    dut_->eval();
  }
  ~Bench() {
    dut_->final();
    delete dut_;
  }

  qf::Checker& checker() { return checker_; }
  MonitorInputs& in() { return in_; }
  const MonitorOutputs& expected() const { return model_.outputs(); }
  uint64_t cycle() const { return model_.cycle(); }
  uint64_t mismatches() const { return mismatches_; }
  uint32_t fired() const { return fired_; }
  uint64_t total() const { return total_; }
  void forget_fired() { fired_ = 0; }

  // A new window fault on the given channels, taken in turn from frozen, clip and stuck bits so
  // that events in consecutive cycles each show a rising edge
  void adc_event(uint8_t mask) {
    const unsigned turn = adc_turn_++;
    for (int c = 0; c < mon::kChannels; ++c) {
      if (!(mask >> c & 1u)) continue;
      if (turn % 3 == 0)
        in_.frozen |= uint8_t(1u << c);
      else if (turn % 3 == 1)
        in_.clip_fault |= uint8_t(1u << c);
      else
        in_.stuck_mask[c] |= uint16_t(1u << (turn % 12));
    }
  }

  // Hold reset for some cycles, checking the outputs that reset fixes
  void reset(int cycles) {
    dut_->rst_ni = 0;
    for (int i = 0; i < cycles; ++i) {
      drive(in_);
      dut_->eval();
      const MonitorOutputs got = read();
      checker_.check(got.safe_state && got.fault == 0 && !got.ev_fault,
                     "in reset: safe %d fault %08X ev %d, expected safe high and no fault", got.safe_state, got.fault,
                     got.ev_fault);
      edge();
    }
    dut_->rst_ni = 1;
    model_.reset();
  }

  // Assert reset between two edges, as an asynchronous reset may come
  void reset_between_edges(int cycles) {
    dut_->rst_ni = 0;
    dut_->eval();
    const MonitorOutputs got = read();
    checker_.check(got.safe_state && got.fault == 0, "at the reset edge: safe %d fault %08X", got.safe_state,
                   got.fault);
    reset(cycles);
  }

  // One cycle: drive, compare with the model, clock both
  MonitorOutputs step() {
    drive(in_);
    dut_->eval();
    const MonitorOutputs got = read();
    const MonitorOutputs& want = model_.outputs();
    if (got != want) {
      ++mismatches_;
      checker_.check(false, "cycle %llu: got %s", ull(model_.cycle()), describe(got).c_str());
      if (mismatches_ <= 40) checker_.progress("cycle %llu: expected %s", ull(model_.cycle()), describe(want).c_str());
    } else {
      checker_.check(true, "cycle match");
    }
    edge();
    model_.clock(model_inputs());
    fired_ |= model_.last_fire();
    clear_pulses();
    if (++total_ > kCycleLimit) throw std::runtime_error("cycle limit reached");
    return got;
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) step();
  }

  // Drop the one-cycle inputs after each cycle
  void clear_pulses() {
    in_.cr_ev_lock_loss = 0;
    in_.st_ev_lock_loss = 0;
    for (auto& event : in_.pass_event) event.valid = false;
    if (window_pulses_) {
      in_.frozen = 0;
      in_.clip_fault = 0;
      in_.stuck_mask.fill(0);
    }
    front_end_event_ = 0;
    in_.result = qf::tlm::MonitorResult{};
    combined = 0;
    conflict = false;
    in_.selftest_outside = false;
    in_.inj_ev_done = false;
    in_.inj_ev_abort = false;
    in_.ev_drop = false;
    in_.fault_clear = 0;
  }

  MonitorOutputs read() const {
    MonitorOutputs out;
    out.fault = dut_->fault_o;
    out.healthy = dut_->healthy_o & 7u;
    out.safe_state = dut_->safe_state_o;
    out.ev_fault = dut_->status_ev_fault_o;
    for (int c = 0; c < mon::kChannels; ++c) {
      const uint32_t level = dut_->level_o[c];
      out.level[c][mon::kCountAdc] = level >> 24 & 0xFF;
      out.level[c][mon::kCountLock] = level >> 16 & 0xFF;
      out.level[c][mon::kCountCrc] = level >> 8 & 0xFF;
      out.level[c][mon::kCountMissing] = level & 0xFF;
      out.level[c][mon::kCountStamp] = dut_->stamp_level_o >> (8 * c) & 0xFF;
    }
    // The status copies must equal the outputs in every cycle
    checker_.check((dut_->status_healthy_o & 7u) == out.healthy && dut_->status_safe_state_o == out.safe_state,
                   "status healthy %u safe %d differ from the outputs %u %d", dut_->status_healthy_o,
                   dut_->status_safe_state_o, out.healthy, out.safe_state);
    return out;
  }

 private:
  // The model predates combined copies. A combined copy that disagrees with the accepted telegram
  // neither fires FaultContent nor counts as a good telegram, which is what the model does for a
  // channel that is no member, so the model sees such a channel without its member bit.
  MonitorInputs model_inputs() const {
    MonitorInputs in = in_;
    in.result.member &= static_cast<uint8_t>(~(combined & ~in_.result.agree));
    return in;
  }

  void edge() {
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
  }

  void drive(const MonitorInputs& in) {
    const MonitorConfig& cfg = in.cfg;
    dut_->adc_limit_i = cfg.adc_limit;
    dut_->lock_limit_i = cfg.lock_limit;
    dut_->crc_limit_i = cfg.crc_limit;
    dut_->missing_limit_i = cfg.missing_limit;
    dut_->stamp_limit_i = cfg.stamp_limit;
    dut_->leak_period_i = cfg.leak_period;
    dut_->leak_telegrams_i = cfg.leak_telegrams;
    dut_->watchdog_time_i = cfg.watchdog_time;
    dut_->spread_limit_i = cfg.spread_limit;
    dut_->overdue_time_i = cfg.overdue_time;
    dut_->safe_mask_i = cfg.safe_mask;
    dut_->chan_enable_i = in.chan_enable;
    dut_->fe_ev_fault_i = front_end_event_;
    dut_->fe_frozen_i = in.frozen;
    dut_->fe_clip_fault_i = in.clip_fault;
    uint64_t stuck = 0;
    uint64_t early = 0;
    for (int c = 0; c < mon::kChannels; ++c) {
      stuck |= uint64_t(in.stuck_mask[c] & mon::kStuckMask) << (12 * c);
      early |= uint64_t(in.strobe_early_count[c]) << (16 * c);
    }
    dut_->fe_stuck_mask_i = stuck;
    dut_->fe_strobe_early_i = early;
    dut_->cr_lock_i = background_ >> 6 & 7u;
    dut_->cr_ev_lock_loss_i = in.cr_ev_lock_loss;
    dut_->cr_ev_slip_i = background_ >> 9 & 7u;
    dut_->st_lock_i = background_ >> 12 & 7u;
    dut_->st_ev_lock_loss_i = in.st_ev_lock_loss;
    dut_->chan_open_i = in.chan_open;
    dut_->passage_active_i = in.passage_active;
    uint8_t valid = 0;
    uint8_t kind = 0;
    for (int c = 0; c < mon::kChannels; ++c) {
      valid |= uint8_t(in.pass_event[c].valid) << c;
      kind |= uint8_t(in.pass_event[c].kind & 3u) << (2 * c);
    }
    dut_->pass_valid_i = valid;
    dut_->pass_kind_i = kind;
    dut_->pass_centre_valid_i = background_ >> 15 & 7u;
    dut_->pass_stamp0_i = in.pass_event[0].stamp;
    dut_->pass_stamp1_i = in.pass_event[1].stamp;
    dut_->pass_stamp2_i = in.pass_event[2].stamp;
    const qf::tlm::MonitorResult& r = in.result;
    dut_->result_valid_i = r.valid;
    dut_->result_combined_i = combined;
    dut_->result_conflict_i = conflict;
    dut_->result_accepted_i = r.accepted;
    dut_->result_selftest_i = r.selftest;
    dut_->result_eligible_i = r.eligible;
    dut_->result_joined_i = r.joined;
    dut_->result_member_i = r.member;
    dut_->result_crc_ok_i = r.crc_ok;
    dut_->result_agree_i = r.agree;
    dut_->result_expect_match_i = r.expect_match;
    dut_->result_stamp_apart_i = r.stamp_apart;
    // Two or more apart members leave no agreeing pair, which the voter marks as untrusted
    dut_->result_stamp_untrusted_i = __builtin_popcount(r.stamp_apart) >= 2;
    dut_->selftest_outside_i = in.selftest_outside;
    dut_->inj_active_i = background_ >> 18 & 1u;
    dut_->inj_ev_done_i = in.inj_ev_done;
    dut_->inj_ev_abort_i = in.inj_ev_abort;
    dut_->inj_last_aborted_i = in.inj_ev_abort;
    dut_->inj_last_pass_i = in.inj_last_pass;
    dut_->inj_last_fail_i = in.inj_last_fail;
    dut_->ev_drop_i = in.ev_drop;
    dut_->tvalid_i = in.tvalid;
    dut_->tready_i = in.tready;
    dut_->tlast_i = in.tlast;
    dut_->tdata_i = in.tdata;
    dut_->fault_clear_i = in.fault_clear;
  }

 public:
  // Result fields that the model does not carry, cleared with the result after each cycle
  uint8_t combined = 0;
  bool conflict = false;

  // Fields the monitor must ignore, changed by the random phases
  uint32_t background_ = 0;
  // Front-end ev_fault, which the monitor must ignore
  uint8_t front_end_event_ = 0;
  // Window results drop back after each cycle in the directed tests
  bool window_pulses_ = true;

 private:
  VerilatedContext context_;
  Vtb_monitor_top* dut_ = nullptr;
  mutable qf::Checker checker_;
  MonitorModel model_;
  MonitorInputs in_;
  uint64_t mismatches_ = 0;
  uint64_t total_ = 0;
  uint32_t fired_ = 0;
  unsigned adc_turn_ = 0;
};

// Step until the model's fault word has all of the given bits, returning the cycle it first reads so
// Drive one record on the stream with TREADY high, a word per cycle, TLAST on the last
void send_record(Bench& bench, const std::vector<uint64_t>& words) {
  for (size_t i = 0; i < words.size(); ++i) {
    bench.in().tvalid = true;
    bench.in().tready = true;
    bench.in().tdata = words[i];
    bench.in().tlast = i + 1 == words.size();
    bench.step();
  }
  bench.in().tvalid = false;
  bench.in().tlast = false;
}

bool run_until_fault(Bench& bench, uint32_t bits, uint64_t max_cycles, uint64_t* at = nullptr) {
  for (uint64_t i = 0; i < max_cycles; ++i) {
    if ((bench.expected().fault & bits) == bits) {
      if (at) *at = bench.cycle();
      return true;
    }
    bench.step();
  }
  return false;
}

// Cycles from an input event to the cycle in which its fault bit first reads 1
uint64_t latency_to_fault(Bench& bench, const std::function<void(Bench&)>& event, uint32_t bit) {
  event(bench);
  const uint64_t start = bench.cycle();
  bench.step();
  uint64_t at = 0;
  if (!run_until_fault(bench, bit, 100, &at)) return ~0ull;
  return at - start;
}

MonitorInputs quiet_inputs() {
  MonitorInputs in;
  in.cfg.safe_mask = 0;
  in.cfg.leak_period = 0;
  in.cfg.leak_telegrams = 0;
  in.cfg.watchdog_time = 0;
  return in;
}

// Reset, then the safe state in and after reset
void test_reset(Bench& bench) {
  qf::Checker& checker = bench.checker();
  checker.progress("reset and the first cycles");
  bench.in() = quiet_inputs();
  bench.reset(4);
  MonitorOutputs first = bench.step();
  checker.check(first.safe_state, "safe state low in the first cycle after reset");
  MonitorOutputs second = bench.step();
  checker.check(!second.safe_state && second.fault == 0 && second.healthy == 7,
                "second cycle after reset: safe %d fault %08X healthy %u", second.safe_state, second.fault,
                second.healthy);

  // Two channels enabled keep the safe state low, one raises it
  bench.in().chan_enable = 3;
  bench.run(3);
  checker.check(!bench.step().safe_state, "safe state with two enabled healthy channels");
  bench.in().chan_enable = 4;
  bench.step();
  checker.check(bench.step().safe_state, "no safe state one cycle after only one channel is enabled");
  bench.in().chan_enable = 7;
  bench.run(4);

  // An event in the first cycle after reset counts
  bench.reset(2);
  bench.adc_event(2);
  bench.step();
  bench.run(2);
  checker.check(bench.expected().fault == mon::chan_bit(1, mon::kAdc), "first-cycle ADC event not latched");
  bench.run(5);
}

// Per-channel rules: latency, health and the safe state
void test_channel_rules(Bench& bench) {
  qf::Checker& checker = bench.checker();
  checker.progress("channel rules and latencies");
  bench.in() = quiet_inputs();
  bench.in().cfg.adc_limit = 1;
  bench.reset(3);
  bench.run(5);

  // ADC fault at once with limit 1: bit and health after two cycles, safe state only when masked
  uint64_t latency = latency_to_fault(
      bench, [](Bench& b) { b.adc_event(1); }, mon::chan_bit(0, mon::kAdc));
  checker.check(latency == 2, "ADC fault reads 1 after %llu cycles, expected 2", ull(latency));
  checker.check(bench.expected().healthy == 6, "channel 0 still healthy after its ADC fault");
  bench.run(4);
  checker.check(!bench.expected().safe_state, "safe state from an unmasked fault with two healthy channels");
  bench.in().cfg.safe_mask = mon::chan_bit(0, mon::kAdc);
  bench.step();
  checker.check(bench.step().safe_state, "safe state one cycle after the mask selects the fault");
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.step();
  bench.step();
  checker.check(bench.step().safe_state == false, "safe state still high two cycles after the clear");
  checker.check(bench.expected().healthy == 7, "channel 0 not healthy after the clear");

  // Event to safe state in three cycles
  bench.adc_event(1);
  bench.step();
  bench.step();
  bench.step();
  checker.check(bench.step().safe_state, "safe state not high three cycles after the event");
  bench.in().cfg.safe_mask = 0;
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(4);

  // Lock loss counts only while the channel's own passage is open
  bench.in().cfg.lock_limit = 3;
  for (int i = 0; i < 10; ++i) {
    bench.in().cr_ev_lock_loss = 2;
    bench.in().st_ev_lock_loss = 2;
    bench.in().chan_open = 5;
    bench.run(3);
  }
  checker.check(bench.expected().level[1][mon::kCountLock] == 0 && bench.expected().fault == 0,
                "lock loss outside the channel's open state was counted");
  bench.in().chan_open = 2;
  for (int i = 0; i < 3; ++i) {
    checker.check(bench.expected().fault == 0, "lock fault before the third counted loss");
    bench.in().st_ev_lock_loss = 2;
    bench.run(3);
  }
  checker.check(bench.expected().fault == mon::chan_bit(1, mon::kLock) && bench.expected().healthy == 5,
                "third lock loss in the open state: fault %08X", bench.expected().fault);

  // CRC failure needs another CRC-valid channel and the open state
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.in().chan_open = 7;
  bench.in().cfg.crc_limit = 2;
  bench.in().cfg.missing_limit = 0;
  auto vote = [&](bool accepted, uint8_t joined, uint8_t crc_ok, uint8_t agree) {
    qf::tlm::MonitorResult& r = bench.in().result;
    r.valid = true;
    r.accepted = accepted;
    r.eligible = 7;
    r.joined = joined;
    r.member = joined;
    r.crc_ok = crc_ok;
    r.agree = agree;
    bench.run(3);
  };
  vote(false, 5, 0, 0);
  vote(false, 4, 0, 0);
  checker.check(bench.expected().level[2][mon::kCountCrc] == 0, "CRC failure counted with no valid copy elsewhere");
  vote(false, 5, 1, 0);
  checker.check(bench.expected().level[2][mon::kCountCrc] == 1, "rejected group's CRC failure not counted");
  bench.in().chan_open = 3;
  vote(true, 7, 3, 3);
  checker.check(bench.expected().level[2][mon::kCountCrc] == 1, "CRC failure counted with the channel closed");
  bench.in().chan_open = 7;
  vote(true, 7, 3, 3);
  checker.check(bench.expected().fault == mon::chan_bit(2, mon::kCrc), "second CRC failure: fault %08X",
                bench.expected().fault);

  // Missing copies of accepted telegrams. The copy missed above, with the rule off, survives the
  // clear of the whole word because its bit was never set.
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.in().cfg.missing_limit = 3;
  bench.step();
  checker.check(bench.expected().level[2][mon::kCountMissing] == 1, "missing level %u after a clear of the word",
                bench.expected().level[2][mon::kCountMissing]);
  vote(true, 3, 3, 3);
  vote(false, 3, 1, 0);
  checker.check(bench.expected().level[2][mon::kCountMissing] == 2, "missing level %u after one more accepted telegram",
                bench.expected().level[2][mon::kCountMissing]);
  vote(true, 7, 3, 3);
  checker.check((bench.expected().fault & mon::chan_bit(2, mon::kMissing)) != 0, "second missing copy: fault %08X",
                bench.expected().fault);

  // A CRC-valid copy that differs from the accepted one is a fault at once
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.step();
  vote(true, 7, 7, 3);
  checker.check(bench.expected().fault == mon::chan_bit(2, mon::kContent), "content fault %08X",
                bench.expected().fault);
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(3);

  // Two unhealthy channels give the safe state whatever the mask
  bench.adc_event(3);
  bench.run(3);
  checker.check(bench.step().safe_state, "two unhealthy channels and no safe state");
  bench.in().fault_clear = mon::chan_bit(0, mon::kAdc);
  bench.step();
  bench.step();
  checker.check(!bench.step().safe_state, "safe state after clearing one of two unhealthy channels");
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(3);
}

// A CRC-valid combined copy that differs from the accepted telegram is no content fault, the same
// single copy is one, and a combined copy that agrees is a good telegram
void test_combined(Bench& bench) {
  qf::Checker& checker = bench.checker();
  checker.progress("combined copies and the content rule");
  bench.in() = quiet_inputs();
  bench.in().chan_open = 7;
  bench.reset(3);
  bench.run(5);
  const uint32_t content2 = mon::chan_bit(2, mon::kContent);

  // Drive one accepted result in cycle t and return the outputs of cycle t + 2
  auto vote = [&](uint8_t crc_ok, uint8_t agree, uint8_t combined, bool conflict) {
    qf::tlm::MonitorResult& r = bench.in().result;
    r.valid = true;
    r.accepted = true;
    r.eligible = 7;
    r.joined = 7;
    r.member = 7;
    r.crc_ok = crc_ok;
    r.agree = agree;
    bench.combined = combined;
    bench.conflict = conflict;
    bench.step();
    bench.step();
    return bench.step();
  };

  MonitorOutputs out = vote(7, 3, 4, false);
  checker.check((out.fault & content2) == 0 && out.healthy == 7,
                "combined copy of channel 2 that disagrees: fault %08X healthy %u, expected no content fault", out.fault,
                out.healthy);
  out = vote(7, 3, 4, true);
  checker.check((out.fault & content2) == 0 && out.healthy == 7,
                "combined copy that disagrees in a group in conflict: fault %08X healthy %u", out.fault, out.healthy);
  out = vote(7, 3, 5, false);
  checker.check(out.fault == 0, "combined copies of channels 0 and 2: fault %08X", out.fault);

  // The same copy as a single copy, and beside a combined copy of another channel
  out = vote(7, 3, 0, false);
  checker.check(out.fault == content2 && out.healthy == 3,
                "single copy of channel 2 that disagrees: fault %08X healthy %u, expected %08X and 3", out.fault,
                out.healthy, content2);
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(3);
  out = vote(7, 3, 1, false);
  checker.check(out.fault == content2, "single copy of channel 2 beside a combined copy of channel 0: fault %08X",
                out.fault);
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(3);

  // A CRC failure raises the crc level of channel 1, an agreeing combined copy of it leaks the level
  bench.in().cfg.crc_limit = 0;
  bench.in().cfg.leak_telegrams = 1;
  vote(5, 5, 0, false);
  bench.step();
  checker.check(bench.step().level[1][mon::kCountCrc] == 1, "crc level of channel 1 not raised by its CRC failure");
  out = vote(7, 7, 2, false);
  checker.check(out.level[1][mon::kCountCrc] == 0 && out.fault == 0,
                "agreeing combined copy of channel 1: crc level %u fault %08X, expected a leak to 0",
                out.level[1][mon::kCountCrc], out.fault);
  bench.run(3);
}

// Levels: saturation, the leak schedule and one count per cycle
void test_levels(Bench& bench) {
  qf::Checker& checker = bench.checker();
  checker.progress("levels and leak");
  bench.in() = quiet_inputs();
  bench.in().cfg.adc_limit = 0;
  bench.reset(2);
  for (int i = 0; i < 300; ++i) {
    bench.adc_event(1);
    bench.step();
  }
  bench.run(3);
  checker.check(bench.expected().level[0][mon::kCountAdc] == 255 && bench.expected().fault == 0,
                "ADC level %u fault %08X after 300 events with the rule off", bench.expected().level[0][mon::kCountAdc],
                bench.expected().fault);

  // Leak every two bit periods: leak cycles 1279, 2559, ...
  bench.in().cfg.leak_period = 2;
  bench.reset(2);
  bench.run(5);
  for (int i = 0; i < 3; ++i) {
    bench.adc_event(4);
    bench.step();
  }
  bench.run(2 * kBit - 1 - bench.cycle());
  checker.check(bench.expected().level[2][mon::kCountAdc] == 3, "level %u before the first leak",
                bench.expected().level[2][mon::kCountAdc]);
  bench.step();
  checker.check(bench.expected().level[2][mon::kCountAdc] == 2, "level %u in the cycle after the first leak",
                bench.expected().level[2][mon::kCountAdc]);
  bench.run(4 * kBit - bench.cycle());
  checker.check(bench.expected().level[2][mon::kCountAdc] == 1, "level %u after the second leak",
                bench.expected().level[2][mon::kCountAdc]);

  // Carrier and timing lock loss in one cycle count once
  bench.in().chan_open = 2;
  bench.in().cr_ev_lock_loss = 2;
  bench.in().st_ev_lock_loss = 2;
  bench.run(3);
  checker.check(bench.expected().level[1][mon::kCountLock] == 1, "lock level %u after one cycle with both losses",
                bench.expected().level[1][mon::kCountLock]);
  bench.in().chan_open = 0;
  bench.run(3);
}

// Self-test results: two failures in a row, aborts in between
void test_selftest(Bench& bench) {
  qf::Checker& checker = bench.checker();
  checker.progress("self-test runs");
  bench.in() = quiet_inputs();
  bench.reset(3);
  bench.run(3);
  auto finish = [&](uint8_t pass, uint8_t fail, bool abort = false) {
    bench.in().inj_ev_done = !abort;
    bench.in().inj_ev_abort = abort;
    bench.in().inj_last_pass = pass;
    bench.in().inj_last_fail = fail;
    bench.run(4);
  };
  const uint32_t bit1 = mon::chan_bit(1, mon::kSelfTest);
  finish(5, 2);
  checker.check(bench.expected().fault == 0, "one failure latched a fault");
  finish(5, 2, true);
  finish(7, 0, true);
  checker.check(bench.expected().fault == 0, "an abort latched a fault");
  finish(5, 2);
  checker.check(bench.expected().fault == bit1, "two failures with aborts between: fault %08X", bench.expected().fault);
  bench.in().fault_clear = bit1;
  bench.run(3);
  finish(5, 2);
  checker.check(bench.expected().fault == 0, "one failure after the clear latched a fault");
  finish(7, 0);
  finish(5, 2);
  checker.check(bench.expected().fault == 0, "a failure after a pass latched a fault");
  finish(0, 0);
  finish(5, 2);
  checker.check(bench.expected().fault == bit1, "a finished test without channel 1 broke the run");
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(3);

  // Overdue: a passed self-test restarts the timer
  bench.in().cfg.overdue_time = 2;
  bench.reset(2);
  bench.run(2 * kBit - 200);
  const uint64_t passed = bench.cycle();
  finish(7, 0);
  uint64_t at = 0;
  checker.check(!run_until_fault(bench, 1u << mon::kOverdue, 2 * kBit - 100), "overdue before its time");
  checker.check(run_until_fault(bench, 1u << mon::kOverdue, 3 * kBit, &at), "overdue never fired");
  checker.check(at == passed + 2 * kBit + 2, "overdue fault read in cycle %llu, passed self-test in %llu", ull(at),
                ull(passed));

  // From reset the timer starts in the first cycle
  bench.in().cfg.overdue_time = 1;
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.reset(2);
  checker.check(run_until_fault(bench, 1u << mon::kOverdue, 2 * kBit, &at), "overdue never fired after reset");
  checker.check(at == kBit + 1, "overdue fault after reset read in cycle %llu, expected %llu", ull(at), ull(kBit + 1));
  bench.in().cfg.overdue_time = 0;
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(3);
}

// Watchdog: the exact expiry and a record that ends just in time
void test_watchdog(Bench& bench) {
  qf::Checker& checker = bench.checker();
  checker.progress("watchdog");
  bench.in() = quiet_inputs();
  bench.in().cfg.watchdog_time = 1;
  bench.reset(3);
  bench.run(10);
  bench.in().passage_active = true;
  bench.in().chan_open = 7;
  const uint64_t start = bench.cycle();
  uint64_t at = 0;
  checker.check(run_until_fault(bench, 1u << mon::kWatchdog, 2 * kBit, &at), "watchdog never fired");
  checker.check(at == start + kBit + 2, "watchdog fault read in cycle %llu, passage start %llu", ull(at), ull(start));
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.step();

  // A telegram record ending exactly at the expiry keeps it quiet
  const uint64_t restart = start + kBit;
  const uint64_t end = restart + kBit;
  bench.run(end - 2 - bench.cycle());
  send_record(bench, {uint64_t(mon::kRecTelegram) << 60, 5, 6});
  bench.run(kBit - 10);
  checker.check(bench.expected().fault == 0, "record ending at the expiry cycle tripped the watchdog");

  // A passage record does not feed it
  bench.run(5);
  send_record(bench, {uint64_t(3) << 60});
  checker.check(run_until_fault(bench, 1u << mon::kWatchdog, 100), "passage record fed the watchdog");
  bench.in().passage_active = false;
  bench.in().chan_open = 0;
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(200);
}

// Passage comparison: a channel that never opened, and stamps spread apart
void test_passage(Bench& bench) {
  qf::Checker& checker = bench.checker();
  checker.progress("passage checks");
  bench.in() = quiet_inputs();
  bench.in().cfg.spread_limit = 1000;
  bench.reset(3);
  bench.run(10);
  auto passage = [&](const std::array<int64_t, 3>& entry, const std::array<int64_t, 3>& exit, uint8_t opens) {
    const uint64_t base = 5'000'000 + bench.cycle() * 3;
    for (int c = 0; c < 3; ++c) {
      if (!(opens >> c & 1u)) continue;
      bench.in().pass_event[c] = {true, mon::kPassEntry, base + uint64_t(entry[c])};
    }
    bench.in().chan_open = opens;
    bench.in().passage_active = true;
    bench.run(300);
    for (int c = 0; c < 3; ++c) {
      if (!(opens >> c & 1u)) continue;
      bench.in().pass_event[c] = {true, mon::kPassExit, base + 50'000 + uint64_t(exit[c])};
    }
    bench.in().chan_open = 0;
    bench.in().passage_active = false;
    bench.run(80);
  };
  passage({0, 10, 900}, {0, 5, 20}, 7);
  checker.check(bench.expected().fault == 0, "agreeing passage gave fault %08X", bench.expected().fault);
  passage({0, 10, 20}, {0, 5, 2000}, 7);
  checker.check(bench.expected().fault == mon::chan_bit(2, mon::kPassage), "late exit: fault %08X",
                bench.expected().fault);
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.step();
  passage({0, 800, 1600}, {0, 0, 0}, 7);
  checker.check(bench.expected().fault == (mon::chan_bit(0, mon::kPassage) | mon::chan_bit(2, mon::kPassage)),
                "entries spread in a row: fault %08X", bench.expected().fault);
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.step();
  passage({0, 0, 0}, {0, 0, 0}, 3);
  checker.check(bench.expected().fault == mon::chan_bit(2, mon::kPassage), "channel that never opened: fault %08X",
                bench.expected().fault);
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.step();
  bench.in().chan_enable = 3;
  passage({0, 0, 0}, {0, 0, 0}, 3);
  checker.check(bench.expected().fault == 0, "disabled channel judged: fault %08X", bench.expected().fault);
  bench.in().chan_enable = 7;
  bench.run(10);
}

// A clear pulse swept across the update cycle of a firing rule
void test_clear_meets_set(Bench& bench) {
  qf::Checker& checker = bench.checker();
  checker.progress("clear meeting a set");
  const uint32_t bit = mon::chan_bit(0, mon::kAdc);
  for (int offset = -2; offset <= 2; ++offset) {
    bench.in() = quiet_inputs();
    bench.reset(2);
    bench.run(5);
    bench.adc_event(1);
    bench.step();
    bench.run(3);
    checker.check(bench.expected().fault == bit, "offset %d: first event did not latch", offset);

    // Second event in cycle t, its update cycle is t + 1
    bench.run(4);
    const uint64_t t = bench.cycle() + 3;
    const uint64_t clear_at = t + 1 + offset;
    for (uint64_t cycle = bench.cycle(); cycle <= t + 6; ++cycle) {
      if (cycle == t) bench.adc_event(1);
      if (cycle == clear_at) bench.in().fault_clear = bit;
      const MonitorOutputs out = bench.step();
      if (cycle == t + 2)
        checker.check(out.ev_fault == (offset <= 0), "offset %d: ev_fault %d in the cycle after the update", offset,
                      out.ev_fault);
    }
    const bool set = bench.expected().fault & bit;
    checker.check(set == (offset <= 0), "offset %d: bit %s after the clear", offset, set ? "set" : "clear");
    if (offset == 0)
      checker.check(bench.expected().level[0][mon::kCountAdc] == 1, "level %u after a clear met an event, expected 1",
                    bench.expected().level[0][mon::kCountAdc]);
  }
}

// Dropped strobes: a block fault that never touches a channel's ADC level
void test_strobe(Bench& bench) {
  qf::Checker& checker = bench.checker();
  checker.progress("dropped strobes and window faults");
  bench.in() = quiet_inputs();
  bench.in().cfg.adc_limit = 0;
  bench.reset(2);
  bench.run(10);
  const uint32_t strobe = 1u << mon::kStrobe;
  auto no_levels = [&bench]() {
    for (int c = 0; c < mon::kChannels; ++c)
      if (bench.expected().level[c][mon::kCountAdc] != 0) return false;
    return true;
  };

  // Step channel 1's count, with the front end's ev_fault pulse one cycle later
  bench.in().strobe_early_count[1] = 1;
  const uint64_t stepped = bench.cycle();
  bench.step();
  bench.front_end_event_ = 2;
  uint64_t at = 0;
  checker.check(run_until_fault(bench, strobe, 100, &at) && at == stepped + 2,
                "FaultStrobe read in cycle %llu, count stepped in %llu", ull(at), ull(stepped));
  bench.run(20);
  checker.check(bench.expected().fault == strobe && bench.expected().healthy == 7 && no_levels(),
                "after a dropped strobe: fault %08X healthy %u ADC levels %u %u %u", bench.expected().fault,
                bench.expected().healthy, bench.expected().level[0][mon::kCountAdc],
                bench.expected().level[1][mon::kCountAdc], bench.expected().level[2][mon::kCountAdc]);

  // A count that holds its value below saturation fires nothing
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(2000);
  checker.check(bench.expected().fault == 0, "FaultStrobe again from a count that held: fault %08X",
                bench.expected().fault);
  bench.in().strobe_early_count[2] = 0xFFFE;
  bench.run(5);
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(3000);
  checker.check(bench.expected().fault == 0, "count held at 0xFFFE fired: fault %08X", bench.expected().fault);

  // Safe state three cycles after the step when the mask selects the bit
  bench.in().cfg.safe_mask = strobe;
  bench.run(3);
  bench.in().strobe_early_count[0] = 7;
  bench.step();
  bench.step();
  bench.step();
  checker.check(bench.step().safe_state, "no safe state three cycles after a dropped strobe");
  bench.in().cfg.safe_mask = 0;
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(3);

  // The front end's ev_fault alone counts nothing
  for (int i = 0; i < 50; ++i) {
    bench.front_end_event_ = 7;
    bench.run(2);
  }
  checker.check(no_levels() && bench.expected().fault == 0, "front-end ev_fault pulses were counted");

  // A window fault held high counts once, a newly stuck bit beside it counts again
  bench.window_pulses_ = false;
  bench.in().frozen = 4;
  bench.run(1000);
  checker.check(bench.expected().level[2][mon::kCountAdc] == 1, "ADC level %u with frozen held high, expected 1",
                bench.expected().level[2][mon::kCountAdc]);
  bench.in().stuck_mask[2] = 0x010;
  bench.run(10);
  bench.in().stuck_mask[2] = 0x011;
  bench.run(10);
  bench.in().stuck_mask[2] = 0x001;
  bench.run(10);
  checker.check(bench.expected().level[2][mon::kCountAdc] == 3, "ADC level %u after two new stuck bits, expected 3",
                bench.expected().level[2][mon::kCountAdc]);
  bench.in().frozen = 0;
  bench.in().stuck_mask.fill(0);
  bench.window_pulses_ = true;
  bench.run(3);
}

// Watchdog after the passage: a passage that delivered no telegram record still fires, once
void test_watchdog_tail(Bench& bench) {
  qf::Checker& checker = bench.checker();
  checker.progress("watchdog after a passage");
  bench.in() = quiet_inputs();
  bench.in().cfg.watchdog_time = 1;
  bench.reset(3);
  bench.run(10);
  const uint32_t bit = 1u << mon::kWatchdog;
  auto passage = [&bench](uint64_t cycles) {
    bench.in().passage_active = true;
    bench.in().chan_open = 7;
    bench.run(cycles);
    bench.in().passage_active = false;
    bench.in().chan_open = 0;
  };
  auto record = [&bench](unsigned type) { send_record(bench, {uint64_t(type) << 60, 9}); };

  // A short passage with no record
  uint64_t start = bench.cycle();
  uint64_t at = 0;
  passage(300);
  checker.check(run_until_fault(bench, bit, 2 * kBit, &at), "watchdog never fired after a passage with no record");
  checker.check(at == start + kBit + 2, "watchdog fault read in cycle %llu, passage opened in %llu", ull(at),
                ull(start));
  bench.in().fault_clear = bit;
  bench.step();
  checker.check(!run_until_fault(bench, bit, 4 * kBit), "watchdog fired twice for one passage");

  // A non-telegram record after the passage does not stop it
  start = bench.cycle();
  passage(200);
  bench.run(100);
  record(3);
  checker.check(run_until_fault(bench, bit, 2 * kBit, &at) && at == start + kBit + 2,
                "passage record stopped the watchdog: fault read in cycle %llu, passage opened in %llu", ull(at),
                ull(start));
  bench.in().fault_clear = bit;
  bench.run(2 * kBit);

  // A late telegram record stops it, and so does one during the passage
  passage(200);
  bench.run(100);
  record(mon::kRecTelegram);
  checker.check(!run_until_fault(bench, bit, 3 * kBit), "watchdog fired after a late telegram record");
  bench.in().passage_active = true;
  bench.in().chan_open = 7;
  bench.run(100);
  record(mon::kRecTelegram);
  passage(100);
  checker.check(!run_until_fault(bench, bit, 3 * kBit), "watchdog fired after a passage with a telegram record");

  // A new passage restarts it before the expiry
  passage(300);
  bench.run(200);
  start = bench.cycle();
  passage(100);
  checker.check(run_until_fault(bench, bit, 2 * kBit, &at) && at == start + kBit + 2,
                "second passage: fault read in cycle %llu, passage opened in %llu", ull(at), ull(start));
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(3 * kBit);
}

// Overdue timer standing still while a passage is active
void test_overdue_passage(Bench& bench) {
  qf::Checker& checker = bench.checker();
  checker.progress("overdue timer across a passage");
  const uint32_t bit = 1u << mon::kOverdue;
  bench.in() = quiet_inputs();
  bench.in().cfg.overdue_time = 2;
  bench.reset(2);

  // The passage covers the expiry that a timer without it would see
  const uint64_t open = 1000;
  const uint64_t length = 1000;
  bench.run(open);
  bench.in().passage_active = true;
  uint64_t at = 0;
  checker.check(!run_until_fault(bench, bit, length), "overdue fired during the passage");
  bench.in().passage_active = false;
  checker.check(run_until_fault(bench, bit, 2 * kBit, &at), "overdue never fired after the passage");
  checker.check(at == 2 * kBit + length + 1, "overdue fault read in cycle %llu, expected %llu", ull(at),
                ull(2 * kBit + length + 1));

  // The next period after the expiry has no passage
  bench.in().fault_clear = bit;
  bench.step();
  const uint64_t expiry = at - 1;
  checker.check(run_until_fault(bench, bit, 2 * kBit + 10, &at) && at == expiry + 2 * kBit + 1,
                "second overdue fault read in cycle %llu, expected %llu", ull(at), ull(expiry + 2 * kBit + 1));
  bench.in().cfg.overdue_time = 0;
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(3);
}

// A passed self-test whose update cycle stands still restarts the overdue timer. That restart
// cycle is left out of the distance, so the expiry comes one cycle after the timer's own count.
void test_overdue_restart(Bench& bench) {
  qf::Checker& checker = bench.checker();
  checker.progress("overdue restart during a passage");
  const uint32_t bit = 1u << mon::kOverdue;
  bench.in() = quiet_inputs();
  bench.in().cfg.overdue_time = 1;
  bench.reset(2);
  bench.run(100);

  // Passage from cycle 100 to 399, self-test passed with ev_done in cycle 200
  bench.in().passage_active = true;
  bench.run(100);
  bench.in().inj_ev_done = true;
  bench.in().inj_last_pass = 7;
  bench.run(200);
  bench.in().passage_active = false;
  uint64_t at = 0;
  checker.check(run_until_fault(bench, bit, 2 * kBit, &at), "overdue never fired");
  const uint64_t want = 400 + kBit + 1 + 1;
  checker.check(at == want, "overdue fault read in cycle %llu, expected %llu", ull(at), ull(want));
  bench.in().cfg.overdue_time = 0;
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(3);
}

// The first cycle with an overdue time that is not 0 restarts the timer
void test_overdue_on(Bench& bench) {
  qf::Checker& checker = bench.checker();
  checker.progress("overdue time turned on");
  bench.in() = quiet_inputs();
  bench.reset(2);
  bench.run(1000);
  const uint64_t on = bench.cycle();
  bench.in().cfg.overdue_time = 2;
  uint64_t at = 0;
  checker.check(!run_until_fault(bench, 1u << mon::kOverdue, 2 * kBit), "overdue fired before its time");
  checker.check(run_until_fault(bench, 1u << mon::kOverdue, 10, &at) && at == on + 2 * kBit + 1,
                "overdue fault read in cycle %llu, limit set in cycle %llu", ull(at), ull(on));
  bench.in().cfg.overdue_time = 0;
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(3);
}

// An overdue time raised in the cycle of an expiry is used as it arrives, so the expiry moves to
// the new time: with 1 from reset and 2 from cycle 640, FaultOverdue reads 1 from cycle 1281. A time
// lowered to the elapsed time expires in that cycle.
void test_overdue_raise(Bench& bench) {
  qf::Checker& checker = bench.checker();
  checker.progress("overdue time raised in the cycle of an expiry");
  const uint32_t bit = 1u << mon::kOverdue;
  bench.in() = quiet_inputs();
  bench.in().cfg.overdue_time = 1;
  bench.reset(2);
  uint64_t first = 0;
  while (bench.cycle() < 3 * kBit && first == 0) {
    if (bench.cycle() == kBit) bench.in().cfg.overdue_time = 2;
    const uint64_t now = bench.cycle();
    if (bench.step().fault & bit) first = now;
  }
  checker.check(first == 2 * kBit + 1, "FaultOverdue reads 1 from cycle %llu, expected %llu", ull(first),
                ull(2 * kBit + 1));

  // Lower the time from 2 to 1 in cycle 640, one bit period after reset, so the timer expires there
  checker.progress("overdue time lowered in a bit-period boundary cycle");
  bench.in().cfg.overdue_time = 2;
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.reset(2);
  first = 0;
  while (bench.cycle() < 3 * kBit && first == 0) {
    if (bench.cycle() == kBit) bench.in().cfg.overdue_time = 1;
    const uint64_t now = bench.cycle();
    if (bench.step().fault & bit) first = now;
  }
  checker.check(first == kBit + 1, "FaultOverdue reads 1 from cycle %llu after the time was lowered, expected %llu",
                ull(first), ull(kBit + 1));
  bench.in().cfg.overdue_time = 0;
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(3);
}

// A watchdog time changed around an expiry. The expiry in cycle x is judged on the time of cycle x,
// and FaultWatchdog fires in x + 1 whatever the time is then.
void test_watchdog_raise(Bench& bench) {
  qf::Checker& checker = bench.checker();
  const uint32_t bit = 1u << mon::kWatchdog;

  // Open a passage in cycle s with a time of 1, set the new time in cycle s + change, and list the
  // cycles from s at which FaultWatchdog starts to read 1, clearing the bit after each
  auto fault_reads = [&](uint64_t change, uint32_t time, uint64_t cycles) {
    checker.progress("watchdog time 1 changed to %u in cycle %llu of a passage", time, ull(change));
    bench.in() = quiet_inputs();
    bench.in().cfg.watchdog_time = 1;
    bench.reset(2);
    bench.run(100);
    const uint64_t start = bench.cycle();
    bench.in().passage_active = true;
    bench.in().chan_open = 7;
    std::vector<uint64_t> reads;
    bool before = false;
    while (bench.cycle() < start + cycles) {
      if (bench.cycle() == start + change) bench.in().cfg.watchdog_time = time;
      const uint64_t now = bench.cycle();
      const bool set = bench.step().fault & bit;
      if (set && !before) reads.push_back(now - start);
      if (set) bench.in().fault_clear = bit;
      before = set;
    }
    bench.in().passage_active = false;
    bench.in().chan_open = 0;
    bench.in().cfg.watchdog_time = 0;
    bench.in().fault_clear = 0xFFFFFFFFu;
    bench.run(3);
    return reads;
  };
  auto text = [](const std::vector<uint64_t>& reads) {
    std::string line;
    for (uint64_t read : reads) line += " " + std::to_string(read);
    return line.empty() ? std::string(" none") : line;
  };

  // Raised to 2 in the expiry cycle s + 640: the expiries move to s + 1280 and s + 2560
  std::vector<uint64_t> reads = fault_reads(kBit, 2, 4 * kBit + 10);
  std::vector<uint64_t> want = {2 * kBit + 2, 4 * kBit + 2};
  checker.check(reads == want, "raised in the expiry cycle: FaultWatchdog reads 1 from%s, expected%s",
                text(reads).c_str(), text(want).c_str());

  // Raised to 2 in the firing cycle: the expiry in s + 640 stands, the next comes 2 bit periods on
  reads = fault_reads(kBit + 1, 2, 3 * kBit + 10);
  want = {kBit + 2, 3 * kBit + 2};
  checker.check(reads == want, "raised in the firing cycle: FaultWatchdog reads 1 from%s, expected%s",
                text(reads).c_str(), text(want).c_str());

  // Turned off in the firing cycle: the expiry in s + 640 still fires, then the timer holds no time
  reads = fault_reads(kBit + 1, 0, 4 * kBit);
  want = {kBit + 2};
  checker.check(reads == want, "turned off in the firing cycle: FaultWatchdog reads 1 from%s, expected%s",
                text(reads).c_str(), text(want).c_str());
}

// A leak period changed around a bit tick. The tick of cycle n steps the leak counter on the
// period of cycle n, so a change in the tick cycle already counts there.
void test_leak_raise(Bench& bench) {
  qf::Checker& checker = bench.checker();
  struct Change {
    uint64_t cycle;
    uint16_t period;
  };
  const uint64_t tick = 2 * kBit - 1;
  const uint64_t span = 7 * kBit + 10;

  // Fill the ADC level of channel 0 with its rule off, apply the changes, and list the cycles in
  // which the level leaks
  auto leak_cycles = [&](uint16_t period, const std::vector<Change>& changes) {
    bench.in() = quiet_inputs();
    bench.in().cfg.adc_limit = 0;
    bench.in().cfg.leak_period = period;
    bench.reset(2);
    bench.run(5);
    for (int i = 0; i < 10; ++i) {
      bench.adc_event(1);
      bench.step();
    }
    std::vector<uint64_t> leaks;
    int last = -1;
    while (bench.cycle() < span) {
      for (const Change& change : changes)
        if (bench.cycle() == change.cycle) bench.in().cfg.leak_period = change.period;
      const uint64_t now = bench.cycle();
      const int level = bench.step().level[0][mon::kCountAdc];
      if (last >= 0 && level < last) leaks.push_back(now - 1);
      last = level;
    }
    return leaks;
  };
  auto text = [](const std::vector<uint64_t>& cycles) {
    std::string line;
    for (uint64_t cycle : cycles) line += " " + std::to_string(cycle);
    return line.empty() ? std::string(" none") : line;
  };

  // Compare the leak cycles of one case with those of the tick rule
  auto check_case = [&](const char* name, uint16_t period, const std::vector<Change>& changes,
                        const std::vector<uint64_t>& want) {
    const std::vector<uint64_t> leaks = leak_cycles(period, changes);
    checker.progress("leak period %s: leaks in cycles%s", name, text(leaks).c_str());
    checker.check(leaks == want, "leak period %s: leaks in cycles%s, expected%s", name, text(leaks).c_str(),
                  text(want).c_str());
  };

  // Raise from 1 to 2. Tick 639 leaks on 1 and restarts the count, so 1279 is only its first step.
  check_case("raised from 1 to 2 in tick cycle 1279", 1, {{tick, 2}}, {639, 1919, 3199, 4479});
  check_case("raised from 1 to 2 in cycle 1278", 1, {{tick - 1, 2}}, {639, 1919, 3199, 4479});

  // Lower from 3 to 2, which the count reaches at tick 1279, and lower from 2 to 1 at the first tick
  check_case("lowered from 3 to 2 in tick cycle 1279", 3, {{tick, 2}}, {1279, 2559, 3839});
  check_case("lowered from 3 to 2 in cycle 1278", 3, {{tick - 1, 2}}, {1279, 2559, 3839});
  check_case("lowered from 2 to 1 in tick cycle 639", 2, {{kBit - 1, 1}}, {639, 1279, 1919, 2559, 3199, 3839, 4479});

  // Turn the leak off. A single cycle at 0 empties the count, which then needs two more ticks.
  check_case("turned off in tick cycle 1279 alone", 2, {{tick, 0}, {tick + 1, 2}}, {2559, 3839});
  check_case("turned off in cycle 1278 alone", 2, {{tick - 1, 0}, {tick, 2}}, {1919, 3199, 4479});
  check_case("turned off from tick cycle 1279", 1, {{tick, 0}}, {639});

  // Turn it on at 1, which leaks at the first tick with the new period
  check_case("turned on at 1 in tick cycle 1279", 0, {{tick, 1}}, {1279, 1919, 2559, 3199, 3839, 4479});
  check_case("turned on at 1 in cycle 1278", 0, {{tick - 1, 1}}, {1279, 1919, 2559, 3199, 3839, 4479});

  bench.in().cfg.leak_period = 0;
  bench.run(3);
}

// A watchdog time set after a passage without records starts the timer from 0
void test_watchdog_on(Bench& bench) {
  qf::Checker& checker = bench.checker();
  checker.progress("watchdog time turned on after a passage");
  bench.in() = quiet_inputs();
  bench.reset(2);
  bench.run(1000);
  bench.in().passage_active = true;
  bench.in().chan_open = 7;
  bench.run(300);
  bench.in().passage_active = false;
  bench.in().chan_open = 0;
  bench.run(300);
  const uint64_t on = bench.cycle();
  uint64_t at = 0;
  bench.in().cfg.watchdog_time = 1;
  checker.check(!run_until_fault(bench, 1u << mon::kWatchdog, kBit), "watchdog fired before its time");
  checker.check(run_until_fault(bench, 1u << mon::kWatchdog, 10, &at) && at == on + kBit + 1,
                "watchdog fault read in cycle %llu, limit set in cycle %llu", ull(at), ull(on));
  bench.in().cfg.watchdog_time = 0;
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(3);
}

// A clear empties a count or a self-test run only when its bit is set
void test_clear_unset(Bench& bench) {
  qf::Checker& checker = bench.checker();
  checker.progress("clears of bits that read 0");
  bench.in() = quiet_inputs();
  bench.in().cfg.adc_limit = 3;
  bench.in().cfg.lock_limit = 5;
  bench.reset(2);
  bench.run(5);

  // Counts below their limits survive a clear of the whole word
  for (int i = 0; i < 2; ++i) {
    bench.adc_event(1);
    bench.in().chan_open = 4;
    bench.in().cr_ev_lock_loss = 4;
    bench.run(3);
  }
  bench.in().chan_open = 0;
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(3);
  checker.check(bench.expected().level[0][mon::kCountAdc] == 2 && bench.expected().level[2][mon::kCountLock] == 2,
                "levels after a clear of the word: ADC %u lock %u, expected 2 and 2",
                bench.expected().level[0][mon::kCountAdc], bench.expected().level[2][mon::kCountLock]);
  bench.adc_event(1);
  bench.run(3);
  checker.check(bench.expected().fault == mon::chan_bit(0, mon::kAdc), "third ADC event after the clear: fault %08X",
                bench.expected().fault);

  // A clear of the set bit empties its count
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(3);
  checker.check(bench.expected().level[0][mon::kCountAdc] == 0 && bench.expected().level[2][mon::kCountLock] == 2,
                "levels after clearing the set ADC bit: ADC %u lock %u, expected 0 and 2",
                bench.expected().level[0][mon::kCountAdc], bench.expected().level[2][mon::kCountLock]);

  // A self-test run survives a clear of its bit while it reads 0
  auto finish = [&](uint8_t pass, uint8_t fail) {
    bench.in().inj_ev_done = true;
    bench.in().inj_last_pass = pass;
    bench.in().inj_last_fail = fail;
    bench.run(4);
  };
  finish(3, 4);
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(3);
  finish(3, 4);
  checker.check(bench.expected().fault == mon::chan_bit(2, mon::kSelfTest),
                "second failure after a clear of the unset bit: fault %08X", bench.expected().fault);
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(3);
  finish(3, 4);
  checker.check(bench.expected().fault == 0, "a clear of the set bit left the run: fault %08X",
                bench.expected().fault);
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(3);
}

// Clears while the cause persists. A window result that stays set and a saturated strobe count
// give no new event, so the bit must stay set through the clear.
void test_clear_persisting(Bench& bench) {
  qf::Checker& checker = bench.checker();
  checker.progress("clears while the cause persists");
  bench.in() = quiet_inputs();
  bench.window_pulses_ = false;
  const char* names[] = {"frozen", "clip_fault", "stuck bit"};

  // Hold one window result of a channel at the given level
  auto hold = [&bench](int cause, int channel, bool on) {
    const uint8_t bit = uint8_t(1u << channel);
    if (cause == 0) bench.in().frozen = on ? bit : 0;
    if (cause == 1) bench.in().clip_fault = on ? bit : 0;
    if (cause == 2) bench.in().stuck_mask[channel] = on ? 0x020 : 0;
  };

  // Watch a bit and the channel's health over some cycles
  auto watch = [&bench](uint32_t bit, uint8_t health, int cycles, bool* kept, bool* masked) {
    *kept = true;
    *masked = true;
    for (int i = 0; i < cycles; ++i) {
      const MonitorOutputs out = bench.step();
      *kept = *kept && (out.fault & bit);
      *masked = *masked && !(out.healthy & health);
    }
  };

  for (int cause = 0; cause < 3; ++cause) {
    for (uint8_t limit : {uint8_t(1), uint8_t(3)}) {
      const int channel = (cause + limit) % mon::kChannels;
      const uint32_t bit = mon::chan_bit(channel, mon::kAdc);
      const uint8_t health = uint8_t(1u << channel);
      bench.in().cfg.adc_limit = limit;
      bench.reset(2);
      bench.run(5);

      // Raise the result limit times and leave it set
      for (int i = 0; i < limit; ++i) {
        if (i > 0) {
          hold(cause, channel, false);
          bench.run(4);
        }
        hold(cause, channel, true);
        bench.run(4);
      }
      checker.check(bench.expected().fault == bit, "%s of channel %d at limit %u did not latch: fault %08X",
                    names[cause], channel, limit, bench.expected().fault);

      // Clear in cycle t: the bit and the mask stay in every cycle from t + 1, ev_fault in t + 1
      bench.run(50);
      bench.in().fault_clear = bit;
      bench.step();
      const MonitorOutputs next = bench.step();
      bool kept = false;
      bool masked = false;
      watch(bit, health, 2000, &kept, &masked);
      kept = kept && (next.fault & bit);
      masked = masked && !(next.healthy & health);
      checker.check(kept && masked, "%s of channel %d at limit %u, cleared while set: bit kept %d, mask kept %d",
                    names[cause], channel, limit, kept, masked);
      checker.check(next.ev_fault, "%s of channel %d at limit %u: no ev_fault in the cycle after the clear",
                    names[cause], channel, limit);

      // The result reads 0 from cycle d: a clear in d is still held, a clear in d + 1 takes
      hold(cause, channel, false);
      bench.in().fault_clear = bit;
      bench.step();
      bench.in().fault_clear = bit;
      const MonitorOutputs held = bench.step();
      const MonitorOutputs freed = bench.step();
      checker.check(held.fault & bit, "%s of channel %d: a clear in the cycle the result dropped took",
                    names[cause], channel);
      checker.check(!(freed.fault & bit) && (freed.healthy & health),
                    "%s of channel %d: a clear one cycle after the result dropped left fault %08X healthy %u",
                    names[cause], channel, freed.fault, freed.healthy);
    }
  }

  // With the rule off a clear takes even while the result stays
  bench.in().cfg.adc_limit = 1;
  bench.reset(2);
  bench.run(5);
  hold(0, 1, true);
  bench.run(4);
  bench.in().cfg.adc_limit = 0;
  bench.run(4);
  bench.in().fault_clear = mon::chan_bit(1, mon::kAdc);
  bench.step();
  const MonitorOutputs off = bench.step();
  checker.check(off.fault == 0 && off.healthy == 7, "clear with adc_limit 0 and frozen held: fault %08X healthy %u",
                off.fault, off.healthy);
  hold(0, 1, false);
  bench.run(4);

  // A dropped strobe below saturation is an event: the clear takes, the next drop sets the bit again
  const uint32_t strobe = 1u << mon::kStrobe;
  bench.in().cfg.adc_limit = 1;
  bench.reset(2);
  bench.run(5);
  bench.in().strobe_early_count[0] = 0xFFFE;
  bench.run(4);
  bench.in().fault_clear = strobe;
  bench.step();
  const MonitorOutputs cleared = bench.step();
  checker.check(!(cleared.fault & strobe), "FaultStrobe kept with the count at 0xFFFE: fault %08X", cleared.fault);
  bench.run(100);
  bench.in().strobe_early_count[0] = 0xFFFF;
  const uint64_t stepped = bench.cycle();
  uint64_t at = 0;
  checker.check(run_until_fault(bench, strobe, 100, &at) && at == stepped + 2,
                "FaultStrobe after the count saturated read in cycle %llu, count stepped in %llu", ull(at),
                ull(stepped));

  // A saturated count holds the bit through every clear until a reset
  bench.run(20);
  bench.in().fault_clear = strobe;
  bench.step();
  const MonitorOutputs renewed = bench.step();
  bool kept = false;
  bool masked = false;
  watch(strobe, 0, 3000, &kept, &masked);
  checker.check(kept && (renewed.fault & strobe), "FaultStrobe cleared with a saturated count");
  checker.check(renewed.ev_fault && renewed.healthy == 7, "clear of FaultStrobe at saturation: ev_fault %d healthy %u",
                renewed.ev_fault, renewed.healthy);
  bench.in().strobe_early_count.fill(0);
  bench.reset(2);
  bench.run(3);
  const MonitorOutputs after_reset = bench.step();
  checker.check(after_reset.fault == 0, "fault %08X after the reset that cleared the count", after_reset.fault);
  bench.window_pulses_ = true;
  bench.run(3);
}

// Passages at 400 km/h with four telegrams each, channel 2 losing three of them and channel 1
// one. Returns the passage in which channel 2 was first unhealthy, or 0.
int run_passages(Bench& bench, uint8_t leak_telegrams, int passages) {
  qf::Checker& checker = bench.checker();
  bench.in() = quiet_inputs();
  bench.in().cfg.leak_period = 16;
  bench.in().cfg.leak_telegrams = leak_telegrams;
  bench.reset(2);
  bench.run(100);
  int masked = 0;
  for (int passage = 1; passage <= passages; ++passage) {
    bench.in().passage_active = true;
    bench.in().chan_open = 7;
    bench.run(200);
    for (int telegram = 0; telegram < 4; ++telegram) {
      qf::tlm::MonitorResult& r = bench.in().result;
      r.valid = true;
      r.accepted = true;
      r.eligible = bench.expected().healthy;
      r.joined = r.eligible;
      r.member = r.eligible;
      r.crc_ok = r.eligible & (telegram == 1 ? 7u : 3u) & (telegram == 3 ? 5u : 7u);
      r.agree = r.crc_ok;
      bench.step();
      bench.run(2000);
    }
    bench.in().chan_open = 0;
    bench.in().passage_active = false;
    bench.run(60000);
    const auto& level = bench.expected().level;
    checker.progress("leak per %u telegrams, passage %d: channel 1 crc %u missing %u, channel 2 crc %u missing %u, "
                     "healthy %u",
                     leak_telegrams, passage, level[1][mon::kCountCrc], level[1][mon::kCountMissing],
                     level[2][mon::kCountCrc], level[2][mon::kCountMissing], bench.expected().healthy);
    if (masked == 0 && !(bench.expected().healthy & 4u)) masked = passage;
    checker.check((bench.expected().healthy & 3u) == 3u, "passage %d: channels 0 and 1 masked, healthy %u", passage,
                  bench.expected().healthy);
  }
  return masked;
}

// A channel that loses three of four telegrams per passage is masked by the telegram leak, while
// the time leak empties its counts between passages
void test_leak_passages(Bench& bench) {
  qf::Checker& checker = bench.checker();
  checker.progress("leak tied to good telegrams over passages at 400 km/h");
  const int with_telegrams = run_passages(bench, 1, 4);
  checker.check(with_telegrams == 2, "leak per good telegram: channel 2 first masked in passage %d, expected 2",
                with_telegrams);
  checker.check(bench.expected().fault == (mon::chan_bit(2, mon::kCrc) | mon::chan_bit(2, mon::kMissing)),
                "leak per good telegram: fault %08X, expected the CRC and missing faults of channel 2",
                bench.expected().fault);
  const int with_time = run_passages(bench, 0, 4);
  checker.check(with_time == 0, "time leak: channel 2 masked in passage %d, this rule should never mask it",
                with_time);
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(3);
}

// A self-test passes over the channels enabled and healthy at its end, so a masked channel that
// stays enabled and fails every self-test does not hold back the overdue timer
void test_selftest_masked(Bench& bench) {
  qf::Checker& checker = bench.checker();
  checker.progress("self-tests with a masked channel that stays enabled");
  const uint32_t overdue = 1u << mon::kOverdue;
  bench.in() = quiet_inputs();
  bench.in().cfg.overdue_time = 4;
  bench.reset(2);
  bench.run(10);

  // Mask channel 2 by a content fault
  qf::tlm::MonitorResult& r = bench.in().result;
  r.valid = true;
  r.accepted = true;
  r.eligible = r.joined = r.member = r.crc_ok = 7;
  r.agree = 3;
  bench.run(4);
  checker.check(bench.expected().healthy == 3, "content fault did not mask channel 2: healthy %u",
                bench.expected().healthy);

  // Self-tests every three bit periods, channels 0 and 1 pass, channel 2 fails
  auto finish = [&](uint8_t pass, uint8_t fail) {
    bench.in().inj_ev_done = true;
    bench.in().inj_last_pass = pass;
    bench.in().inj_last_fail = fail;
    bench.step();
  };
  for (int test = 0; test < 8; ++test) {
    bench.run(3 * kBit);
    finish(3, 4);
  }
  checker.check((bench.expected().fault & overdue) == 0, "overdue fired although channels 0 and 1 passed: fault %08X",
                bench.expected().fault);
  checker.check(bench.expected().fault & mon::chan_bit(2, mon::kSelfTest),
                "the masked channel's self-test failures latched no fault: %08X", bench.expected().fault);

  // One healthy channel passing is not a passed self-test
  bench.run(kBit);
  const uint64_t last_pass = bench.cycle() - kBit - 1;
  for (int test = 0; test < 3; ++test) {
    finish(1, 6);
    bench.run(kBit - 1);
  }
  uint64_t at = 0;
  checker.check(run_until_fault(bench, overdue, 2 * kBit, &at), "overdue never fired with one channel passing");
  checker.check(at == last_pass + 4 * kBit + 2, "overdue read in cycle %llu, last passed self-test in %llu",
                ull(at), ull(last_pass));
  bench.in().cfg.overdue_time = 0;
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(3);
}

// Stamp count of each channel. The expected values follow the counted-event rules by hand, and
// every channel stays closed, because the stamp count does not wait for the open state.
void test_stamp(Bench& bench) {
  qf::Checker& checker = bench.checker();
  checker.progress("stamp count");
  auto level = [](const MonitorOutputs& out, int channel) { return unsigned(out.level[channel][mon::kCountStamp]); };
  auto stamp_bit = [](int channel) { return mon::chan_bit(channel, mon::kStamp); };

  // Put one decided group on the result, every channel a CRC-valid member
  auto result = [&bench](uint8_t apart, bool accepted, bool selftest) {
    qf::tlm::MonitorResult& r = bench.in().result;
    r = qf::tlm::MonitorResult{};
    r.valid = true;
    r.accepted = accepted;
    r.selftest = accepted && selftest;
    r.eligible = 7;
    r.joined = 7;
    r.member = 7;
    r.crc_ok = 7;
    r.agree = accepted ? 7 : 0;
    r.stamp_apart = apart;
  };

  // Step a result in cycle t and return the outputs of cycles t to t + 3
  auto watch = [&bench](std::array<MonitorOutputs, 4>* out) {
    for (auto& cycle : *out) cycle = bench.step();
  };
  std::array<MonitorOutputs, 4> out{};

  // Reach the limit of 3 on channel 1: bit and health from t + 2, safe state stays low
  bench.in() = quiet_inputs();
  bench.in().cfg.stamp_limit = 3;
  bench.reset(2);
  bench.run(5);
  for (int event = 1; event <= 2; ++event) {
    result(2, true, false);
    watch(&out);
    checker.check(level(out[1], 1) == unsigned(event - 1) && level(out[2], 1) == unsigned(event) &&
                      out[3].fault == 0 && out[3].healthy == 7,
                  "stamp event %d on channel 1: level %u then %u, fault %08X healthy %u", event, level(out[1], 1),
                  level(out[2], 1), out[3].fault, out[3].healthy);
  }
  result(2, true, false);
  watch(&out);
  checker.check(out[1].fault == 0 && out[1].healthy == 7 && level(out[1], 1) == 2,
                "third stamp event, update cycle: fault %08X healthy %u level %u", out[1].fault, out[1].healthy,
                level(out[1], 1));
  checker.check(out[2].fault == stamp_bit(1) && out[2].healthy == 5 && out[2].ev_fault && level(out[2], 1) == 3,
                "third stamp event at the limit: fault %08X healthy %u ev %d level %u, expected FaultStamp of "
                "channel 1, healthy 5, ev 1, level 3",
                out[2].fault, out[2].healthy, out[2].ev_fault, level(out[2], 1));
  checker.check(out[3].fault == stamp_bit(1) && !out[3].ev_fault && !out[3].safe_state,
                "after the stamp fault: fault %08X ev %d safe %d", out[3].fault, out[3].ev_fault, out[3].safe_state);
  checker.check(level(out[3], 0) == 0 && level(out[3], 2) == 0, "stamp levels of channels 0 and 2: %u %u",
                level(out[3], 0), level(out[3], 2));

  // Clear the bit: the count empties and the channel returns
  bench.in().fault_clear = stamp_bit(1);
  watch(&out);
  checker.check(out[1].fault == 0 && out[1].healthy == 7 && level(out[1], 1) == 0,
                "clear of FaultStamp: fault %08X healthy %u level %u", out[1].fault, out[1].healthy,
                level(out[1], 1));

  // A rejected group and a result without valid add nothing
  result(7, false, false);
  bench.run(3);
  bench.in().result.stamp_apart = 7;
  bench.in().result.accepted = true;
  bench.run(3);
  checker.check(level(bench.read(), 0) == 0 && level(bench.read(), 1) == 0 && level(bench.read(), 2) == 0,
                "a rejected group or a result without valid was counted: levels %u %u %u", level(bench.read(), 0),
                level(bench.read(), 1), level(bench.read(), 2));

  // Two channels blamed at once by an untrusted stamp: both latch, safe state one cycle later
  bench.in().cfg.stamp_limit = 1;
  bench.run(2);
  result(3, true, false);
  watch(&out);
  checker.check(out[2].fault == (stamp_bit(0) | stamp_bit(1)) && out[2].healthy == 4 && !out[2].safe_state,
                "two apart channels: fault %08X healthy %u safe %d in t + 2", out[2].fault, out[2].healthy,
                out[2].safe_state);
  checker.check(out[3].safe_state, "two apart channels: no safe state in t + 3");
  bench.in().fault_clear = stamp_bit(0) | stamp_bit(1);
  watch(&out);
  checker.check(out[1].healthy == 7 && out[1].safe_state && !out[2].safe_state,
                "clear of both stamp faults: healthy %u, safe %d then %d", out[1].healthy, out[1].safe_state,
                out[2].safe_state);

  // A masked stamp fault of one channel requests the safe state in t + 3
  bench.in().cfg.safe_mask = stamp_bit(2);
  bench.run(2);
  result(4, true, false);
  watch(&out);
  checker.check(out[2].fault == stamp_bit(2) && !out[2].safe_state && out[3].safe_state,
                "masked stamp fault: fault %08X, safe %d in t + 2 and %d in t + 3", out[2].fault, out[2].safe_state,
                out[3].safe_state);
  bench.in().cfg.safe_mask = 0;
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(3);

  // Limit 0 turns the rule off, the level still counts and saturates at 255
  bench.in().cfg.stamp_limit = 0;
  bench.run(2);
  for (int event = 0; event < 300; ++event) {
    result(1, true, true);
    bench.step();
  }
  bench.run(2);
  checker.check(level(bench.read(), 0) == 255 && bench.read().fault == 0 && bench.read().healthy == 7,
                "300 stamp events with the limit 0: level %u fault %08X healthy %u", level(bench.read(), 0),
                bench.read().fault, bench.read().healthy);

  // A limit set while the level is full fires on the next event and holds the level
  bench.in().cfg.stamp_limit = 1;
  bench.step();
  result(1, true, true);
  watch(&out);
  checker.check(out[2].fault == stamp_bit(0) && level(out[2], 0) == 255,
                "event at a full level with limit 1: fault %08X level %u", out[2].fault, level(out[2], 0));
  bench.in().fault_clear = 0xFFFFFFFFu;
  watch(&out);
  checker.check(out[1].fault == 0 && level(out[1], 0) == 0, "clear at a full level: fault %08X level %u",
                out[1].fault, level(out[1], 0));

  // Self-test records count and never leak, good telegrams leak
  bench.in().cfg.stamp_limit = 5;
  bench.in().cfg.leak_telegrams = 1;
  bench.run(2);
  for (int event = 0; event < 2; ++event) {
    result(4, true, true);
    bench.run(3);
  }
  checker.check(level(bench.read(), 2) == 2, "two self-test records blaming channel 2: level %u, expected 2",
                level(bench.read(), 2));
  result(0, true, false);
  bench.run(3);
  checker.check(level(bench.read(), 2) == 1, "good telegram after level 2: level %u, expected 1",
                level(bench.read(), 2));

  // A telegram that blames channel 2 is not one of its good telegrams, so it adds 1 and never leaks
  result(4, true, false);
  bench.run(3);
  checker.check(level(bench.read(), 2) == 2, "telegram blaming channel 2 at level 1: level %u, expected 2",
                level(bench.read(), 2));
  result(0, true, false);
  bench.run(3);
  result(0, true, false);
  bench.run(3);
  checker.check(level(bench.read(), 2) == 0, "two good telegrams from level 2: level %u, expected 0",
                level(bench.read(), 2));
  result(4, true, false);
  bench.run(3);
  checker.check(level(bench.read(), 2) == 1, "telegram blaming channel 2 at level 0: level %u, expected 1",
                level(bench.read(), 2));

  // With a leak every second good telegram, the first keeps the level and the second leaks it
  bench.in().cfg.leak_telegrams = 2;
  bench.run(2);
  result(0, true, false);
  bench.run(3);
  checker.check(level(bench.read(), 2) == 1, "first of two good telegrams: level %u, expected 1",
                level(bench.read(), 2));
  result(0, true, false);
  bench.run(3);
  checker.check(level(bench.read(), 2) == 0, "second of two good telegrams: level %u, expected 0",
                level(bench.read(), 2));

  // Sweep a clear across the update cycle u of an event at the limit of 2
  for (int offset = -1; offset <= 1; ++offset) {
    bench.in() = quiet_inputs();
    bench.in().cfg.stamp_limit = 2;
    bench.reset(2);
    bench.run(5);
    for (int event = 0; event < 2; ++event) {
      result(4, true, false);
      bench.run(3);
    }
    checker.check(bench.read().fault == stamp_bit(2) && level(bench.read(), 2) == 2,
                  "offset %d: two events did not latch: fault %08X level %u", offset, bench.read().fault,
                  level(bench.read(), 2));
    bench.run(4);

    // Event in cycle t, so u = t + 1, clear in u + offset
    std::array<MonitorOutputs, 5> seen{};
    for (int cycle = 0; cycle < 5; ++cycle) {
      if (cycle == 0) result(4, true, false);
      if (cycle == 1 + offset) bench.in().fault_clear = stamp_bit(2);
      seen[cycle] = bench.step();
    }
    const MonitorOutputs& after = seen[4];
    if (offset < 0) {
      checker.check(seen[1].fault == 0 && after.fault == 0 && level(after, 2) == 1 && !seen[2].ev_fault,
                    "clear in t: fault %08X then %08X, level %u, ev %d, expected the bit cleared and level 1",
                    seen[1].fault, after.fault, level(after, 2), seen[2].ev_fault);
    } else if (offset == 0) {
      checker.check(seen[1].fault == stamp_bit(2) && seen[2].fault == stamp_bit(2) && after.fault == stamp_bit(2) &&
                        seen[2].ev_fault && level(seen[2], 2) == 1 && level(after, 2) == 1,
                    "clear in u: fault %08X %08X %08X, ev %d, level %u, expected the bit kept, ev 1 and level 1",
                    seen[1].fault, seen[2].fault, after.fault, seen[2].ev_fault, level(after, 2));
    } else {
      checker.check(seen[2].fault == stamp_bit(2) && !seen[2].ev_fault && level(seen[2], 2) == 3 &&
                        seen[3].fault == 0 && level(seen[3], 2) == 0,
                    "clear in u + 1: fault %08X then %08X, ev %d, level %u then %u, expected the bit cleared "
                    "and level 3 then 0",
                    seen[2].fault, seen[3].fault, seen[2].ev_fault, level(seen[2], 2), level(seen[3], 2));
    }
  }
  bench.in().fault_clear = 0xFFFFFFFFu;
  bench.run(3);
}

// Random event streams in phases of random configuration
void test_random(Bench& bench, std::mt19937_64& rng, uint64_t cycles) {
  qf::Checker& checker = bench.checker();
  checker.progress("random streams, %llu cycles", ull(cycles));
  auto chance = [&](double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; };
  auto below = [&](uint64_t n) { return n ? rng() % n : 0; };
  std::mt19937_64 copy = rng;
  std::mt19937_64 combine_rng(copy() ^ 0xC0B1u);
  uint64_t combined_apart = 0;

  bench.in() = MonitorInputs{};
  bench.window_pulses_ = false;
  bench.reset(3);
  uint64_t phase_end = 0;
  double density = 1.0;
  uint64_t passage_left = 500;
  uint8_t will_open = 7;
  std::array<int64_t, 3> open_at{};
  std::array<int64_t, 3> close_at{};
  uint64_t stamp_base = 1'000'000;
  int record_left = 0;
  bench.forget_fired();
  for (uint64_t done = 0; done < cycles; ++done) {
    MonitorInputs& in = bench.in();

    // New phase: configuration, densities and the fields the monitor ignores. The configuration
    // changes only between passages, because an apply waits for the passage to end.
    if (done >= phase_end && !in.passage_active) {
      phase_end = done + 5000 + below(40000);
      MonitorConfig& cfg = in.cfg;
      cfg.adc_limit = static_cast<uint8_t>(below(4));
      cfg.lock_limit = static_cast<uint8_t>(below(6));
      cfg.crc_limit = static_cast<uint8_t>(below(6));
      cfg.missing_limit = static_cast<uint8_t>(below(6));
      cfg.stamp_limit = static_cast<uint8_t>(below(6));
      if (chance(0.05)) cfg.lock_limit = 255;
      cfg.leak_period = static_cast<uint16_t>(below(5));
      cfg.leak_telegrams = static_cast<uint8_t>(chance(0.4) ? 0 : 1 + below(3));
      cfg.spread_limit = static_cast<uint32_t>(below(3000));
      // Turn the timers on only at a reset, because the first cycle with a new limit is the open
      // case of test_overdue_on and test_watchdog_on
      const bool reset_now = chance(0.1);
      const uint32_t overdue_time = chance(0.15) ? 0 : static_cast<uint32_t>(1 + below(5));
      if (reset_now || cfg.overdue_time != 0 || overdue_time == 0) cfg.overdue_time = overdue_time;
      const uint32_t watchdog_time = chance(0.1) ? 0 : static_cast<uint32_t>(1 + below(3));
      if (reset_now || cfg.watchdog_time != 0 || watchdog_time == 0) cfg.watchdog_time = watchdog_time;
      cfg.safe_mask = static_cast<uint32_t>(rng()) & (chance(0.5) ? 0x1F000000u : mon::kDefinedBits);
      in.chan_enable = chance(0.7) ? 7 : static_cast<uint8_t>(below(8));
      density = std::uniform_real_distribution<double>(0.2, 3.0)(rng);
      bench.background_ = static_cast<uint32_t>(rng());
      if (reset_now) {
        // Drop the front-end results with the reset, as the front end's own reset does
        checker.progress("reset in mid-traffic at cycle %llu", ull(bench.cycle()));
        in.frozen = 0;
        in.clip_fault = 0;
        in.stuck_mask.fill(0);
        in.strobe_early_count.fill(0);
        if (chance(0.5))
          bench.reset_between_edges(1 + static_cast<int>(below(3)));
        else
          bench.reset(1 + static_cast<int>(below(3)));
        record_left = 0;
        in.tvalid = false;
        in.tlast = false;
      }
      checker.progress(
          "phase of %llu cycles: limits %u %u %u %u %u leak %u per %u telegrams, watchdog %u spread %u overdue %u "
          "mask %08X enable %u",
          ull(phase_end - done), cfg.adc_limit, cfg.lock_limit, cfg.crc_limit, cfg.missing_limit, cfg.stamp_limit,
          cfg.leak_period,
          cfg.leak_telegrams, cfg.watchdog_time, cfg.spread_limit, cfg.overdue_time, cfg.safe_mask, in.chan_enable);
    }

    // Passages with per-channel open windows and stamps
    if (passage_left == 0) {
      in.passage_active = !in.passage_active;
      if (in.passage_active) {
        passage_left = 300 + below(4000);
        will_open = chance(0.8) ? 7 : static_cast<uint8_t>(below(8));
        for (int c = 0; c < 3; ++c) {
          open_at[c] = static_cast<int64_t>(below(passage_left / 3));
          close_at[c] = static_cast<int64_t>(passage_left) - static_cast<int64_t>(below(passage_left / 3));
        }
        stamp_base += 100'000;
      } else {
        passage_left = 100 + below(3000);
      }
    }
    --passage_left;
    in.chan_open = 0;
    if (in.passage_active) {
      for (int c = 0; c < 3; ++c) {
        const int64_t left = static_cast<int64_t>(passage_left);
        const bool open = (will_open >> c & 1u) && left <= close_at[c] && left >= open_at[c];
        if (open) in.chan_open |= uint8_t(1u << c);
      }
    }
    if (chance(0.02)) in.chan_open ^= uint8_t(1u << below(3));
    for (int c = 0; c < 3; ++c) {
      if (!chance(0.002 * density)) continue;
      const uint64_t jitter = chance(0.7) ? below(in.cfg.spread_limit + 1) : below(10000);
      in.pass_event[c] = {true, static_cast<uint8_t>(below(3)), stamp_base + jitter - (chance(0.5) ? 20000 : 0)};
    }

    // Channel events, with the window results as levels that change at random
    for (int c = 0; c < 3; ++c) {
      const uint8_t bit = uint8_t(1u << c);
      if (chance(0.0003 * density)) in.frozen ^= bit;
      if (chance(0.0003 * density)) in.clip_fault ^= bit;
      if (chance(0.0003 * density)) in.stuck_mask[c] ^= uint16_t(1u << below(12));
      if (chance(0.0003 * density)) bench.front_end_event_ |= bit;
      uint16_t& early = in.strobe_early_count[c];
      if (chance(0.00003 * density)) early = early == 0xFFFF ? early : uint16_t(early + 1);
      if (chance(0.000005) && early < 0xFFFE) early = 0xFFFE;
      if (chance(0.001 * density)) in.cr_ev_lock_loss |= bit;
      if (chance(0.001 * density)) in.st_ev_lock_loss |= bit;
    }

    // Vote outcomes
    if (chance(0.003 * density)) {
      qf::tlm::MonitorResult& r = in.result;
      r.valid = true;
      r.eligible = static_cast<uint8_t>(chance(0.7) ? 7 : below(8));
      r.joined = static_cast<uint8_t>(chance(0.6) ? 7 : below(8));
      r.member = r.joined & static_cast<uint8_t>(chance(0.8) ? 7 : below(8));
      r.crc_ok = r.joined & static_cast<uint8_t>(chance(0.6) ? 7 : below(8));
      r.accepted = __builtin_popcount(r.member & r.crc_ok) >= 2 && chance(0.9);
      r.agree = r.accepted ? (r.member & static_cast<uint8_t>(chance(0.8) ? 7 : below(8))) : 0;
      r.selftest = r.accepted && chance(0.1);
      r.expect_match = r.member & r.crc_ok & static_cast<uint8_t>(below(8));
      // Apart stamps come from agreeing members, with some outside that set and on rejected groups
      r.stamp_apart = static_cast<uint8_t>(r.member & r.agree & (chance(0.7) ? 0 : below(8)));
      if (chance(0.03)) r.stamp_apart = static_cast<uint8_t>(below(8));
      // Draw combined copies, which come only from CRC-valid members, from their own generator
      // to leave the stream of the other inputs as it was
      const uint64_t draw = combine_rng();
      bench.combined = draw % 2 == 0 ? static_cast<uint8_t>(r.member & r.crc_ok & (draw >> 8)) : 0;
      bench.conflict = (draw >> 16) % 20 == 0;
      if (r.accepted && (bench.combined & r.member & r.crc_ok & ~r.agree)) ++combined_apart;
    }

    // Block inputs and self-test ends
    if (chance(0.00005 * density)) in.ev_drop = true;
    if (chance(0.00005 * density)) in.selftest_outside = true;
    if (chance(0.0005 * density)) {
      // A self-test that ends during a passage is aborted here, because a passed one whose update
      // cycle stands still is the open case of test_overdue_restart
      in.inj_ev_done = !in.passage_active && chance(0.9);
      in.inj_ev_abort = !in.inj_ev_done || chance(0.05);
      in.inj_last_fail = static_cast<uint8_t>(chance(0.5) ? below(8) : 0);
      in.inj_last_pass = static_cast<uint8_t>(7u & ~in.inj_last_fail & (chance(0.8) ? 7 : below(8)));
    }

    // The record stream with backpressure
    in.tready = chance(0.7);
    if (record_left == 0 && chance(0.01 * density)) {
      record_left = 1 + static_cast<int>(below(25));
      in.tdata = (chance(0.6) ? uint64_t(1) : uint64_t(1 + below(5))) << 60 | below(1u << 20);
      in.tvalid = true;
    }
    in.tlast = record_left == 1;

    // Host clears, often of the whole word
    if (chance(0.0008)) in.fault_clear = chance(0.5) ? 0xFFFFFFFFu : static_cast<uint32_t>(rng());

    bench.step();

    // Advance the stream after a handshake
    MonitorInputs& next = bench.in();
    if (next.tvalid && next.tready) {
      --record_left;
      if (record_left == 0) {
        next.tvalid = false;
        next.tlast = false;
      } else {
        next.tdata = rng();
        next.tvalid = chance(0.9);
      }
    } else if (record_left > 0 && !next.tvalid) {
      next.tvalid = true;
    }
    if (done % 100000 == 0)
      checker.progress("cycle %llu, fault %08X, healthy %u, %llu mismatches", ull(bench.cycle()),
                       bench.expected().fault, bench.expected().healthy, ull(bench.mismatches()));
  }

  // Every rule must have fired on the random streams, and differing combined copies must have come
  checker.progress("%llu accepted results with a differing combined copy", ull(combined_apart));
  checker.check(combined_apart >= 100, "only %llu accepted results with a differing combined copy",
                ull(combined_apart));
  checker.check(bench.fired() == mon::kDefinedBits, "rules never fired on the random streams: %08X",
                mon::kDefinedBits & ~bench.fired());
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  qf::Checker& checker = bench.checker();
  std::mt19937_64 rng(static_cast<uint64_t>(qf::plusarg(argc, argv, "seed", 1)));
  const uint64_t random_cycles = static_cast<uint64_t>(qf::plusarg(argc, argv, "cycles", 2'000'000));
  try {
    const long long open_case = qf::plusarg(argc, argv, "open", 0);
    if (open_case != 0) {
      if (open_case == 1) test_overdue_restart(bench);
      if (open_case == 2) test_overdue_on(bench);
      if (open_case == 3) test_watchdog_on(bench);
      if (open_case == 4) test_leak_passages(bench);
      if (open_case == 5) test_selftest_masked(bench);
      if (open_case == 6) test_stamp(bench);
      if (open_case == 7) test_overdue_raise(bench);
      if (open_case == 8) test_watchdog_raise(bench);
      if (open_case == 9) test_leak_raise(bench);
      return checker.finish();
    }
    test_reset(bench);
    test_channel_rules(bench);
    test_combined(bench);
    test_levels(bench);
    test_selftest(bench);
    test_watchdog(bench);
    test_passage(bench);
    test_clear_meets_set(bench);
    test_strobe(bench);
    test_watchdog_tail(bench);
    test_overdue_passage(bench);
    test_clear_unset(bench);
    test_clear_persisting(bench);
    test_random(bench, rng, random_cycles);
  } catch (const std::exception& error) {
    checker.check(false, "exception: %s", error.what());
  }
  checker.progress("%llu cycles compared, %llu mismatches", ull(bench.total()), ull(bench.mismatches()));
  return checker.finish();
}
