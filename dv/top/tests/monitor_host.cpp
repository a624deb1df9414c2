// Safety monitor at the top level: host clears and reset

#include <vector>

#include "tests/monitor_common.h"

namespace qf::montest {
namespace {

// A FAULT clear swept over the cycle in which the frozen channel's ADC fault latches
QF_TEST(monitor_clear) {
  tb.set_cycle_limit(1'000'000);
  const int frozen = 0;
  const uint32_t bit = mon::chan_bit(frozen, mon::kAdc);
  tlm::MonitorConfig cfg = reset_config();
  cfg.safe_mask = bit;
  flow::Scene scene = quiet_scene(tb.rng());
  scene.setup.channel[frozen].fault = stim::Fault::FrozenWord;

  // Find the update cycle from the safe state, which rises two cycles after it
  auto start = [&]() {
    scene.start(tb);
    tb.reset();
    configure(tb, cfg);
  };
  SafeWatch safe(tb);
  start();
  safe.forget();
  tb.step_until([&] { return !safe.rises().empty(); }, kFirstWindowEnd + 2000);
  if (!tb.checker().check(!safe.rises().empty(), "safe_state_o never rose for the frozen channel")) return;
  const uint64_t update = safe.rises()[0] - 2;
  tb.checker().progress("ADC fault of channel %d: update cycle %llu", frozen, ull(update));

  // The bit reads 1 one cycle before the safe state rises
  for (int before = 2; before >= 1; --before) {
    start();
    const uint64_t setup = update + 2 - before;
    tb.step(setup - tb.cycle());
    const uint32_t fault = tb.apb_read(QF_FAULT_OFFSET);
    tb.checker().check(bool(fault & bit) == (before == 1), "FAULT 0x%08X read %d cycles before the safe state rose",
                       fault, before);
  }

  // Replay with the clear's pulse, one cycle after the write's access phase, in cycles update - 1
  // to update + 1
  for (int offset = -1; offset <= 1; ++offset) {
    start();
    safe.forget();
    const uint64_t pulse = update + offset;
    const uint64_t access = pulse - 1;
    tb.step(access - 1 - tb.cycle());
    write_reg(tb, QF_FAULT_OFFSET, bit);
    tb.step(20);
    Replay replay(cfg);
    replay.adc_fault(update - 1, frozen);
    replay.clear(pulse, bit);
    const HostView view = read_monitor(tb);
    const tlm::MonitorOutputs& want = replay.run_to(tb.cycle());
    check_view(tb, view, want,
               offset < 0    ? "clear before the set"
               : offset == 0 ? "clear meeting the set"
                             : "clear after the set");
    // The channel stays frozen, so a clear after the set meets the persisting result and the bit stays
    tb.checker().check(want.fault & bit, "model: bit clear after a clear at offset %d", offset);
    tb.checker().check(!safe.rises().empty() && safe.rises()[0] == update + 2,
                       "offset %d: safe_state_o rose in cycle %llu, expected %llu as in the first run", offset,
                       ull(safe.rises().empty() ? 0 : safe.rises()[0]), ull(update + 2));
  }
}

// A clear while the channel stays frozen leaves the ADC fault and the mask, and sets the FAULT cause again
QF_TEST(monitor_clear_held) {
  tb.set_cycle_limit(1'000'000);
  const int frozen = 2;
  const uint32_t bit = mon::chan_bit(frozen, mon::kAdc);
  const uint8_t others = uint8_t(7u & ~(1u << frozen));
  const tlm::MonitorConfig cfg = reset_config();
  flow::Scene scene = quiet_scene(tb.rng());
  scene.setup.channel[frozen].fault = stim::Fault::FrozenWord;
  scene.start(tb);
  tb.reset();

  // Latch the fault with the first window
  flow::run(tb, kFirstWindowEnd + 2000 - tb.cycle(), "first window");
  HostView view = read_monitor(tb);
  tb.checker().check(view.fault == bit && view.healthy == others, "frozen channel %d: fault %08X healthy %s", frozen,
                     view.fault, flow::mask_text(view.healthy).c_str());

  // Clear the interrupt cause, then the fault bit
  write_reg(tb, QF_IRQ_STATUS_OFFSET, QF_IRQ_STATUS_FAULT_MASK);
  tb.checker().check(!(tb.apb_read(QF_IRQ_STATUS_OFFSET) & QF_IRQ_STATUS_FAULT_MASK), "FAULT cause not cleared");
  const uint64_t pulse = tb.cycle() + 2;
  write_reg(tb, QF_FAULT_OFFSET, bit);
  tb.checker().progress("FAULT clear pulse in cycle %llu", ull(pulse));

  // Read from the first cycle the clear can show in, and again later
  tb.step();
  for (uint64_t wait : {0, 1000, 20000}) {
    tb.step(wait);
    view = read_monitor(tb);
    tb.checker().check(view.fault == bit && view.healthy == others,
                       "%llu cycles after the clear: fault %08X healthy %s, expected the ADC fault and mask to stay",
                       ull(tb.cycle() - pulse), view.fault, flow::mask_text(view.healthy).c_str());
  }
  tb.checker().check(tb.apb_read(QF_IRQ_STATUS_OFFSET) & QF_IRQ_STATUS_FAULT_MASK,
                     "FAULT cause not set again by the held bit");

  Replay replay(cfg);
  replay.adc_fault(kFirstWindowEnd, frozen);
  replay.clear(pulse, bit);
  check_view(tb, read_monitor(tb), replay.run_to(tb.cycle()), "after the clear");
}

// Reset in the middle of a passage with a fault latched and the safe state high
QF_TEST(monitor_reset) {
  tb.set_cycle_limit(3'000'000);
  const int frozen = 1;
  tlm::MonitorConfig cfg = reset_config();
  cfg.safe_mask |= mon::chan_bit(frozen, mon::kAdc);
  flow::Scene scene = flow::Scene::clean(tb.rng(), 500.0);
  end_after(scene, 3);
  scene.setup.channel[frozen].fault = stim::Fault::FrozenWord;
  scene.start(tb);
  tb.reset();
  SafeWatch safe(tb);
  StreamWatch stream(tb);
  configure(tb, cfg);
  flow::Invariants invariants(tb);
  invariants.allow_gap(true);

  // Into the passage, with the fault latched
  flow::run(tb, 400000, "before the reset");
  flow::collect(tb, invariants);
  HostView view = read_monitor(tb);
  tb.checker().check(view.fault == mon::chan_bit(frozen, mon::kAdc) && view.safe_state && tb.dut().safe_state_o,
                     "before the reset: fault %08X safe %d", view.fault, view.safe_state);
  const uint32_t pass = tb.apb_read(QF_PASS_STATUS_OFFSET);
  tb.checker().check(field(pass, QF_PASS_STATUS_ACTIVE_MASK, QF_PASS_STATUS_ACTIVE_LSB),
                     "no passage active at the reset");

  // The pin falls between two edges; safe_state_o stays high through the reset
  const size_t records_before = stream.ends().size();
  tb.dut().rst_ni = 0;
  tb.dut().eval();
  tb.checker().check(tb.dut().safe_state_o, "safe_state_o low as the reset pin falls");
  for (int i = 0; i < 4; ++i) {
    tb.step();
    tb.checker().check(tb.dut().safe_state_o, "safe_state_o low with the reset pin low");
  }
  tb.reset(2);
  invariants.restart();
  tb.checker().check(tb.dut().safe_state_o, "safe_state_o low in the first cycle after reset");
  safe.forget();
  tb.step();
  tb.checker().check(!tb.dut().safe_state_o, "safe_state_o high in the second cycle after reset");

  // Reset cleared the word, the counts, the health and the configuration; the stimulus starts again
  // with the time base
  scene.start(tb);
  view = read_monitor(tb);
  check_view(tb, view, Replay(reset_config()).run_to(tb.cycle()), "after the reset");
  const uint32_t mask = tb.apb_read(QF_MON_SAFE_MASK_OFFSET);
  tb.checker().check(mask == QF_MON_SAFE_MASK_MASK_RESET, "MON_SAFE_MASK 0x%08X after the reset", mask);
  configure(tb, cfg);
  Replay replay(cfg);
  replay.adc_fault(kFirstWindowEnd, frozen);

  // The frozen channel is flagged again by its first window after reset
  flow::run(tb, kFirstWindowEnd + 10000 - tb.cycle(), "after the reset");
  view = read_monitor(tb);
  const auto window = field_window(scene);
  for (int c = 0; c < kChannels; ++c)
    if (c != frozen) replay.open(c, window.first, window.second);
  replay.active(window.first, window.second);
  for (size_t i = records_before; i < stream.ends().size(); ++i) replay.record(stream.ends()[i]);
  check_view(tb, view, replay.run_to(tb.cycle()), "after the first window");
  tb.checker().check(safe.rises().size() == 1, "safe_state_o rose %zu times after the reset", safe.rises().size());
}

// Accesses in the first cycle after reset
QF_TEST(monitor_first_cycle) {
  tb.set_cycle_limit(100'000);
  // Power-up: the pin is low from construction. Follow safe_state_o through the two release cycles.
  std::vector<int> levels;
  for (int i = 0; i < 3; ++i) {
    tb.step();
    levels.push_back(tb.dut().safe_state_o);
  }
  tb.dut().rst_ni = 1;
  for (int i = 0; i < 4; ++i) {
    levels.push_back(tb.dut().safe_state_o);
    tb.step();
  }
  tb.checker().progress("safe_state_o with the pin low %d %d %d, then from the pin's rise %d %d %d %d", levels[0],
                        levels[1], levels[2], levels[3], levels[4], levels[5], levels[6]);
  tb.checker().check(levels[0] && levels[1] && levels[2], "safe_state_o low with the reset pin low");
  tb.checker().check(levels[3] && levels[4] && levels[5] && !levels[6],
                     "safe_state_o in the release cycles and the two cycles after them: %d %d %d %d, expected 1 1 1 0",
                     levels[3], levels[4], levels[5], levels[6]);

  tb.reset();
  tb.checker().check(tb.dut().safe_state_o, "safe_state_o low in the first cycle after reset");
  bool error = true;
  const uint32_t status = tb.apb_read(QF_MON_STATUS_OFFSET, &error);
  tb.checker().check(!error, "MON_STATUS read in the first cycle refused");
  tb.checker().check(field(status, QF_MON_STATUS_SAFE_STATE_MASK, QF_MON_STATUS_SAFE_STATE_LSB) == 1 &&
                         field(status, QF_MON_STATUS_HEALTHY_MASK, QF_MON_STATUS_HEALTHY_LSB) == 7,
                     "MON_STATUS 0x%08X in the first cycle, expected safe state 1 and every channel healthy", status);
  tb.checker().check(!tb.dut().safe_state_o, "safe_state_o high after the first cycle");

  // A clear and a mask write in the first cycle
  tb.reset();
  const bool refused = tb.apb_write(QF_FAULT_OFFSET, 0xFFFFFFFFu);
  tb.checker().check(!refused, "FAULT write in the first cycle refused");
  const uint32_t fault = tb.apb_read(QF_FAULT_OFFSET, &error);
  tb.checker().check(fault == 0 && !error, "FAULT 0x%08X error %d after a first-cycle clear", fault, error);
  tb.reset();
  tb.checker().check(!tb.apb_write(QF_MON_SAFE_MASK_OFFSET, 0x0000'0101u),
                     "MON_SAFE_MASK write in the first cycle refused");
  const uint32_t mask = tb.apb_read(QF_MON_SAFE_MASK_OFFSET);
  tb.checker().check(mask == 0x0000'0101u, "MON_SAFE_MASK reads 0x%08X after a first-cycle write", mask);
  const HostView view = read_monitor(tb);
  tlm::MonitorOutputs want;
  want.fault = 0;
  want.healthy = 7;
  want.safe_state = false;
  check_view(tb, view, want, "after the first-cycle writes");
}

// The overdue check turned on by the host: its first expiry comes a whole period after the apply
QF_TEST(monitor_overdue_on) {
  tb.set_cycle_limit(1'000'000);
  const uint32_t periods = static_cast<uint32_t>(tb.args().value("overdue", 2));
  flow::Scene scene = quiet_scene(tb.rng());
  scene.start(tb);
  tb.reset();
  flow::run(tb, 20000, "before the apply");
  tlm::MonitorConfig cfg = reset_config();
  cfg.overdue_time = periods;
  configure(tb, cfg);
  const uint64_t applied = tb.cycle();

  // The new limit reaches the monitor a few cycles before the apply returns, which moves the
  // expiry by as much and no more
  Replay replay(reset_config());
  replay.configure_at(applied, cfg);
  const uint64_t before = applied + periods * kBit - 100;
  flow::run(tb, before - tb.cycle(), "after the apply");
  HostView view = read_monitor(tb);
  check_view(tb, view, replay.run_to(tb.cycle()), "one period after the apply");
  const uint64_t after = applied + periods * kBit + 200;
  flow::run(tb, after - tb.cycle(), "past the expiry");
  view = read_monitor(tb);
  const tlm::MonitorOutputs& want = replay.run_to(tb.cycle());
  check_view(tb, view, want, "past the expiry");
  tb.checker().check(want.fault == 1u << mon::kOverdue, "model: fault %08X", want.fault);
}

}  // namespace
}  // namespace qf::montest
