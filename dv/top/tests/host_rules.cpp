// Host interface rules at the top level

#include <array>
#include <cmath>
#include <cstdint>
#include <memory>
#include <random>

#include "Vqf_top.h"
#include "tests/flow_common.h"

namespace qf::host_rules {
namespace {

using flow::field;
using flow::write_reg;

inline unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

constexpr uint32_t kFaultStrobe = 1u << 28;
constexpr uint64_t kEnvelopeCycles = 640;

// Strobe every tenth cycle, plus one early strobe at each given cycle
void early_strobes(Harness& tb, std::array<uint64_t, 2> extra) {
  tb.set_strobe_schedule([extra](uint64_t cycle) {
    return cycle % kCyclesPerStrobe == 0 || cycle == extra[0] || cycle == extra[1];
  });
}

// The ADC's own noise of about one code, with a plain 4 MHz carrier from the returned cycle on
std::shared_ptr<uint64_t> drive_carrier(Harness& tb) {
  auto rng = std::make_shared<std::mt19937_64>(tb.rng()());
  auto onset = std::make_shared<uint64_t>(UINT64_MAX);
  tb.set_adc_source([rng, onset](uint64_t cycle) {
    std::normal_distribution<double> noise(0.0, 1.0);
    const double phase = 2.0 * M_PI * double(cycle % 80) / 80.0;
    std::array<int, kChannels> codes{};
    for (int c = 0; c < kChannels; ++c) {
      const double carrier = cycle >= *onset ? 700.0 * std::sin(phase + c) : 0.0;
      codes[c] = static_cast<int>(std::lround(carrier + noise(*rng)));
    }
    return codes;
  });
  return onset;
}

bool wait_fault(Harness& tb, uint32_t bits) {
  return tb.step_until([&] { return (tb.apb_read(QF_FAULT_OFFSET) & bits) == bits; }, 2000);
}

// Writes with every byte strobe low change nothing and raise no error
QF_TEST(host_strobe_none) {
  tb.set_cycle_limit(50'000);
  Checker& checker = tb.checker();
  early_strobes(tb, {1003, 1003});
  tb.reset();

  // Configuration register, shadow and apply
  checker.progress("shadow register and CTRL");
  const uint32_t stamp = tb.apb_read(QF_VOTE_STAMP_OFFSET);
  checker.check(!tb.apb_write(QF_VOTE_STAMP_OFFSET, ~stamp, 0x0), "PSLVERR on VOTE_STAMP with no strobe");
  checker.check(tb.apb_read(QF_VOTE_STAMP_OFFSET) == stamp, "VOTE_STAMP changed by a write with no strobe");
  checker.check(!tb.apb_write(QF_CTRL_OFFSET, 0xFFFFFFFF, 0x0), "PSLVERR on CTRL with no strobe");
  tb.step(4);
  const uint32_t cfg = tb.apb_read(QF_CFG_STATUS_OFFSET);
  checker.check(cfg == QF_CFG_STATUS_MATCH_MASK, "CFG_STATUS 0x%X after a CTRL write with no strobe, expected MATCH", cfg);
  const uint32_t inj = tb.apb_read(QF_INJ_STATUS_OFFSET);
  checker.check(field(inj, QF_INJ_STATUS_STATE_MASK, QF_INJ_STATUS_STATE_LSB) == 0 &&
                    !field(inj, QF_INJ_STATUS_PENDING_MASK, QF_INJ_STATUS_PENDING_LSB),
                "INJ_STATUS 0x%X after a CTRL write with no strobe, expected idle and no request", inj);

  // Host register
  checker.check(!tb.apb_write(QF_IRQ_ENABLE_OFFSET, 0xFFFFFFFF, 0x0), "PSLVERR on IRQ_ENABLE with no strobe");
  checker.check(tb.apb_read(QF_IRQ_ENABLE_OFFSET) == 0, "IRQ_ENABLE changed by a write with no strobe");

  // Read-only and unmapped addresses still answer with an error
  const uint32_t version = tb.apb_read(QF_VERSION_OFFSET);
  checker.check(tb.apb_write(QF_VERSION_OFFSET, ~version, 0x0), "no PSLVERR on VERSION with no strobe");
  checker.check(tb.apb_read(QF_VERSION_OFFSET) == version, "VERSION changed by a write with no strobe");
  checker.check(tb.apb_write(0x03C, 0xFFFFFFFF, 0x0), "no PSLVERR on an unmapped address with no strobe");

  // Latch a strobe fault, then try to clear it and its cause without strobes
  checker.progress("clears of FAULT and IRQ_STATUS");
  checker.check(wait_fault(tb, kFaultStrobe), "no FaultStrobe after an early strobe");
  tb.step(4);
  const uint32_t fault = tb.apb_read(QF_FAULT_OFFSET);
  const uint32_t causes = tb.apb_read(QF_IRQ_STATUS_OFFSET);
  checker.check(causes & QF_IRQ_STATUS_FAULT_MASK, "IRQ_STATUS 0x%X without the FAULT cause", causes);
  checker.check(!tb.apb_write(QF_FAULT_OFFSET, 0xFFFFFFFF, 0x0), "PSLVERR on FAULT with no strobe");
  checker.check(!tb.apb_write(QF_IRQ_STATUS_OFFSET, 0xFFFFFFFF, 0x0), "PSLVERR on IRQ_STATUS with no strobe");
  checker.check(!tb.apb_write(QF_BUF_STATUS_OFFSET, 0xFFFFFFFF, 0x0), "PSLVERR on BUF_STATUS with no strobe");
  tb.step(4);
  checker.check(tb.apb_read(QF_FAULT_OFFSET) == fault, "FAULT changed by a write with no strobe");
  checker.check(tb.apb_read(QF_IRQ_STATUS_OFFSET) == causes, "IRQ_STATUS changed by a write with no strobe");

  // Clear both with their bytes strobed, so the writes above were able to act
  write_reg(tb, QF_FAULT_OFFSET, kFaultStrobe);
  write_reg(tb, QF_IRQ_STATUS_OFFSET, QF_IRQ_STATUS_FAULT_MASK);
  tb.step(4);
  checker.check(!(tb.apb_read(QF_FAULT_OFFSET) & kFaultStrobe), "FaultStrobe kept by a strobed write of 1");
  checker.check(!(tb.apb_read(QF_IRQ_STATUS_OFFSET) & QF_IRQ_STATUS_FAULT_MASK),
                "FAULT cause kept by a strobed write of 1");
}

// A read of FAULT or INJ_STATUS whose setup phase follows the write at once still shows the old
// state, and one idle cycle lets it show the new one
QF_TEST(host_clear_read) {
  tb.set_cycle_limit(50'000);
  Checker& checker = tb.checker();
  early_strobes(tb, {1003, 6003});
  tb.reset();

  // Clear a fault and read back at once, then again
  checker.progress("FAULT read right after the clear");
  checker.check(wait_fault(tb, kFaultStrobe), "no FaultStrobe after the first early strobe");
  tb.step(4);
  write_reg(tb, QF_FAULT_OFFSET, kFaultStrobe);
  const uint32_t at_once = tb.apb_read(QF_FAULT_OFFSET);
  const uint32_t later = tb.apb_read(QF_FAULT_OFFSET);
  checker.check(at_once & kFaultStrobe, "FAULT 0x%08X in the cycle after the clear, expected the bit still set",
                at_once);
  checker.check(!(later & kFaultStrobe), "FAULT 0x%08X in the next read, expected the bit cleared", later);

  // With one idle cycle the first read sees the clear
  checker.progress("FAULT read one idle cycle after the clear");
  if (tb.cycle() < 6003) tb.step(6003 - tb.cycle());
  checker.check(wait_fault(tb, kFaultStrobe), "no FaultStrobe after the second early strobe");
  tb.step(4);
  write_reg(tb, QF_FAULT_OFFSET, kFaultStrobe);
  tb.step(1);
  const uint32_t idle = tb.apb_read(QF_FAULT_OFFSET);
  checker.check(!(idle & kFaultStrobe), "FAULT 0x%08X one idle cycle after the clear, expected the bit cleared", idle);

  // A self-test request and INJ_STATUS, the same two ways
  for (int gap = 0; gap < 2; ++gap) {
    checker.progress("INJ_STATUS read %d idle cycles after CTRL.SELFTEST", gap);
    tb.reset();
    tb.step(100);
    write_reg(tb, QF_CTRL_OFFSET, QF_CTRL_SELFTEST_MASK);
    tb.step(gap);
    const uint32_t first = tb.apb_read(QF_INJ_STATUS_OFFSET);
    const uint32_t second = tb.apb_read(QF_INJ_STATUS_OFFSET);
    const bool first_pending = field(first, QF_INJ_STATUS_PENDING_MASK, QF_INJ_STATUS_PENDING_LSB);
    const unsigned first_state = field(first, QF_INJ_STATUS_STATE_MASK, QF_INJ_STATUS_STATE_LSB);
    const bool second_pending = field(second, QF_INJ_STATUS_PENDING_MASK, QF_INJ_STATUS_PENDING_LSB);
    const unsigned second_state = field(second, QF_INJ_STATUS_STATE_MASK, QF_INJ_STATUS_STATE_LSB);
    checker.progress("INJ_STATUS state %u pending %d, then state %u pending %d", first_state, first_pending,
                     second_state, second_pending);
    if (gap == 0)
      checker.check(first_state == 0 && !first_pending, "first read shows state %u pending %d, expected idle 0",
                    first_state, first_pending);
    else
      checker.check(first_state == 1 && first_pending, "first read shows state %u pending %d, expected quiet 1",
                    first_state, first_pending);
    checker.check(second_state == 1 && second_pending, "second read shows state %u pending %d, expected quiet 1",
                  second_state, second_pending);
  }
}

// A self-test aborted by a field, with the abort hold written above the passage entry hold. The
// same run is made with the abort hold equal to the entry hold and with a smaller one, and the
// DAC must stop in the same cycle for the first two.
uint64_t abort_after(Harness& tb, unsigned entry_hold, unsigned abort_hold) {
  Checker& checker = tb.checker();
  const std::shared_ptr<uint64_t> onset = drive_carrier(tb);
  tb.reset();

  // Configure a short quiet time and the two holds, then apply
  const uint32_t ramp = tb.apb_read(QF_INJ_RAMP_OFFSET) & QF_INJ_RAMP_RAMP_STEP_MASK;
  write_reg(tb, QF_INJ_RAMP_OFFSET, ramp | abort_hold << QF_INJ_RAMP_ABORT_HOLD_LSB);
  const uint32_t hold = tb.apb_read(QF_PASS_HOLD_OFFSET) & ~QF_PASS_HOLD_ENTRY_HOLD_MASK;
  write_reg(tb, QF_PASS_HOLD_OFFSET, hold | entry_hold << QF_PASS_HOLD_ENTRY_HOLD_LSB);
  const uint32_t ctrl = tb.apb_read(QF_INJ_CTRL_OFFSET) & ~QF_INJ_CTRL_QUIET_TIME_MASK;
  write_reg(tb, QF_INJ_CTRL_OFFSET, ctrl | 1u);
  checker.check(flow::apply_config(tb), "configuration not applied");
  const uint32_t read_back = field(tb.apb_read(QF_INJ_RAMP_OFFSET), QF_INJ_RAMP_ABORT_HOLD_MASK,
                                   QF_INJ_RAMP_ABORT_HOLD_LSB);
  checker.check(read_back == abort_hold, "INJ_RAMP.ABORT_HOLD reads %u, written %u", read_back, abort_hold);
  checker.check(tb.apb_read(QF_CFG_STATUS_OFFSET) == QF_CFG_STATUS_MATCH_MASK, "no MATCH after the apply");

  // Start a self-test and let the field come on while the DAC sends
  write_reg(tb, QF_CTRL_OFFSET, QF_CTRL_SELFTEST_MASK);
  const bool sending = tb.step_until([&] { return tb.dut().dac_en_o != 0; }, 20'000);
  checker.check(sending, "no self-test sent");
  *onset = tb.cycle() + 20'000;
  tb.step(*onset - tb.cycle());
  checker.check(tb.dut().dac_en_o, "DAC off before the field");

  // Wait for the abort, far longer than the largest hold
  const bool stopped = tb.step_until([&] { return tb.dut().dac_en_o == 0; }, 300 * kEnvelopeCycles);
  const uint64_t stop = tb.cycle();
  checker.check(stopped, "entry hold %u, abort hold %u: DAC still on %llu cycles after the field", entry_hold,
                abort_hold, ull(stop - *onset));
  tb.step(4);
  const unsigned aborts = field(tb.apb_read(QF_INJ_ABORT_OFFSET), QF_INJ_ABORT_COUNT_MASK, QF_INJ_ABORT_COUNT_LSB);
  checker.check(aborts == 1, "%u aborts counted, expected 1", aborts);
  checker.progress("entry hold %u, abort hold %u: DAC off %llu cycles after the field", entry_hold, abort_hold,
                   ull(stop - *onset));
  return stop - *onset;
}

QF_TEST(host_abort_clamp) {
  tb.set_cycle_limit(600'000);
  Checker& checker = tb.checker();
  constexpr unsigned kEntryHold = 6;
  const uint64_t clamped = abort_after(tb, kEntryHold, 200);
  const uint64_t equal = abort_after(tb, kEntryHold, kEntryHold);
  const uint64_t smaller = abort_after(tb, kEntryHold, 3);

  // The clamped hold acts as the entry hold, and a smaller hold stops exactly three samples earlier
  checker.check(clamped == equal, "abort hold 200 stops the DAC %llu cycles after the field, hold %u after %llu",
                ull(clamped), kEntryHold, ull(equal));
  checker.check(equal == smaller + 3 * kEnvelopeCycles, "abort hold %u after %llu cycles, hold 3 after %llu",
                kEntryHold, ull(equal), ull(smaller));
  checker.check(equal >= (kEntryHold - 1) * kEnvelopeCycles && equal <= (kEntryHold + 2) * kEnvelopeCycles,
                "abort hold %u: DAC off %llu cycles after the field", kEntryHold, ull(equal));
}

// A completion that arrives while the voter is busy with a vote is lost. Channel 2 receives the
// field later than the vote window, so its completion falls inside the vote of channels 0 and 1.
QF_TEST(host_vote_lost) {
  tb.set_cycle_limit(2'000'000);
  Checker& checker = tb.checker();
  constexpr uint64_t kSkew = 4000;
  constexpr uint64_t kWindow = kSkew - 30;
  flow::Scene scene = flow::Scene::clean(tb.rng(), 0.0);
  for (int c = 0; c < kChannels; ++c) scene.setup.channel[c].amplitude = 700.0;
  scene.setup.channel[2].delay_ns = double(kSkew) * kTickNs;
  scene.start(tb);
  tb.reset();

  // Shorten the window so that it closes before channel 2 completes
  const uint32_t vote = tb.apb_read(QF_VOTE_CFG_OFFSET) & ~QF_VOTE_CFG_WINDOW_CYCLES_MASK;
  write_reg(tb, QF_VOTE_CFG_OFFSET, vote | uint32_t(kWindow));
  checker.check(flow::apply_config(tb), "configuration not applied");

  // Wait for the first telegram record
  Record record;
  bool found = false;
  while (!found && tb.cycle() < 1'800'000) {
    if (!tb.wait_record(record, 250'000)) {
      checker.progress("waiting for a telegram: cycle %llu", ull(tb.cycle()));
      continue;
    }
    found = record.is_telegram();
  }
  if (!checker.check(found, "no telegram record")) return;
  checker.progress("telegram record %u: members %u, outliers %u, last word in cycle %llu", record.sequence(),
                   record.member(), record.outlier(), ull(record.last_cycle));

  // Let channel 2's late completion pass, then read the counts
  tb.step(2 * kSkew);
  const uint32_t counts = tb.apb_read(QF_VOTE_COUNT_OFFSET);
  const unsigned accepted = field(counts, QF_VOTE_COUNT_ACCEPTED_MASK, QF_VOTE_COUNT_ACCEPTED_LSB);
  const unsigned rejected = field(counts, QF_VOTE_COUNT_REJECTED_MASK, QF_VOTE_COUNT_REJECTED_LSB);
  const unsigned lost = field(tb.apb_read(QF_VOTE_LOST_OFFSET), QF_VOTE_LOST_COUNT_MASK, QF_VOTE_LOST_COUNT_LSB);
  checker.progress("VOTE_COUNT %u accepted, %u rejected, VOTE_LOST %u", accepted, rejected, lost);
  checker.check(record.member() == 0x3 && record.outlier() == 0, "members %u outliers %u, expected channels 0 and 1",
                record.member(), record.outlier());
  checker.check(accepted == 1 && rejected == 0, "VOTE_COUNT %u accepted %u rejected, expected 1 and 0", accepted,
                rejected);
  checker.check(lost == 1, "VOTE_LOST %u, expected channel 2's completion", lost);
}

}  // namespace
}  // namespace qf::host_rules
