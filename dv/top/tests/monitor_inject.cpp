// Safety monitor at the top level: self-test results

#include <cmath>

#include "tests/monitor_common.h"
#include "tests/selftest_common.h"

namespace qf::montest {
namespace {

constexpr unsigned kFlagSelfTestOutside = 0;

// One channel without coupling fails every self-test; the second failure in a row is a fault
QF_TEST(monitor_selftest) {
  tb.set_cycle_limit(6'000'000);
  const int faulty = static_cast<int>(tb.args().value("channel", 1));
  const uint8_t good = static_cast<uint8_t>(7u & ~(1u << faulty));
  const uint32_t bit = mon::chan_bit(faulty, mon::kSelfTest);
  CouplerSetup setup = selftest::coupler_setup(tb.args().seed + 71);
  setup.coupling[faulty] = 0.0;
  selftest::reset_with_coupler(tb, setup);
  flow::Invariants invariants(tb);
  tlm::SelfTestConfig config;
  config.quiet_time = 64;
  config.repeat_count = 1;
  selftest::configure(tb, config);
  Replay replay(reset_config());

  // Three self-tests, with FaultSelfTest cleared before the third
  for (int run = 0; run < 3; ++run) {
    if (run == 2) {
      replay.clear(tb.cycle() + 2, bit);
      write_reg(tb, QF_FAULT_OFFSET, bit);
    }
    tb.coupler().stats() = CouplerStats();
    selftest::request(tb);
    const uint64_t send_limit = uint64_t(config.quiet_time + 4) * selftest::kEnvelopeCycles + 200000;
    tb.checker().check(selftest::wait_send(tb, send_limit, "waiting for the quiet time"), "self-test %d never sent",
                       run);
    const uint64_t end = selftest::wait_end(tb, tlm::dac_cycles(config) + selftest::kSettleCycles + 100000);
    tb.step(64);
    flow::collect(tb, invariants);

    const selftest::Status status = selftest::read_status(tb);
    tb.checker().check(status.last_fail == (1u << faulty) && status.last_pass == good,
                       "self-test %d: last pass %s fail %s, expected channel %d to fail", run,
                       flow::mask_text(status.last_pass).c_str(), flow::mask_text(status.last_fail).c_str(), faulty);
    // The monitor sees the injector's own verdict, so the model takes that
    const uint8_t pass = static_cast<uint8_t>(status.last_pass);
    const uint8_t fail = static_cast<uint8_t>(status.last_fail);
    replay.at(end, [pass, fail](tlm::MonitorInputs& in, const tlm::MonitorOutputs&) {
      in.inj_ev_done = true;
      in.inj_last_pass = pass;
      in.inj_last_fail = fail;
    });
    const HostView view = read_monitor(tb);
    const tlm::MonitorOutputs& want = replay.run_to(tb.cycle());
    check_view(tb, view, want, run == 0 ? "after one failed self-test" : "after another failed self-test");
    tb.checker().check(bool(want.fault & bit) == (run == 1), "model: self-test fault %d after self-test %d",
                       bool(want.fault & bit), run);
  }
}

// A self-test aborted by a field while the group of its copy waits for an uncoupled channel. The
// group opened with the self-test active, so its record is not an outside one.
QF_TEST(monitor_selftest_abort) {
  tb.set_cycle_limit(4'000'000);
  const int uncoupled = static_cast<int>(tb.args().value("channel", 2));
  const uint64_t field_delay = static_cast<uint64_t>(tb.args().value("delay", 1200));
  const uint64_t field_length = 40000;
  const double amplitude = 600.0;
  CouplerSetup setup = selftest::coupler_setup(tb.args().seed + 71);
  setup.coupling[uncoupled] = 0.0;
  tb.set_coupler(setup);

  // A plain carrier on every channel once the field is switched on
  uint64_t field_on = ~0ull;
  tb.set_adc_source([&field_on, field_length, amplitude](uint64_t cycle) {
    std::array<int, kChannels> codes{};
    if (cycle >= field_on && cycle < field_on + field_length) {
      const double phase = 2.0 * M_PI * double(cycle % 80) / 80.0;
      codes.fill(static_cast<int>(std::lround(amplitude * std::cos(phase))));
    }
    return codes;
  });
  tb.reset();
  flow::measure_time_offset(tb);
  flow::Invariants invariants(tb);
  invariants.allow_gap(true);
  tlm::SelfTestConfig config;
  config.quiet_time = 64;
  config.repeat_count = 1;
  selftest::configure(tb, config);

  // Send, then wait for the coupled channels' copy at the framer
  const uint32_t crc_before = field(tb.apb_read(QF_FR_CRC_OFFSET(0)), QF_FR_CRC_OK_MASK, QF_FR_CRC_OK_LSB);
  selftest::request(tb);
  const uint64_t send_limit = uint64_t(config.quiet_time + 4) * selftest::kEnvelopeCycles + 200000;
  if (!tb.checker().check(selftest::wait_send(tb, send_limit, "waiting for the quiet time"), "self-test never sent"))
    return;
  const uint64_t copy_limit = tb.cycle() + tlm::dac_cycles(config) + 20000;
  uint64_t copy_done = 0;
  while (tb.cycle() < copy_limit && copy_done == 0)
    if (field(tb.apb_read(QF_FR_CRC_OFFSET(0)), QF_FR_CRC_OK_MASK, QF_FR_CRC_OK_LSB) != crc_before)
      copy_done = tb.cycle();
  if (!tb.checker().check(copy_done != 0, "channel 0 never completed the test copy")) return;

  // Switch the field on while the group waits out its window
  field_on = copy_done + field_delay;
  tb.checker().progress("copy completed near cycle %llu, field from cycle %llu", ull(copy_done), ull(field_on));
  uint64_t aborted = 0;
  while (tb.cycle() < field_on + 20000 && aborted == 0)
    if (selftest::read_status(tb).last_aborted) aborted = tb.cycle();
  tb.checker().check(aborted != 0, "the field did not abort the self-test");

  // The self-test record left after the abort, with the outside flag clear
  Record record;
  bool found = false;
  while (!found && tb.wait_record(record, 20000)) {
    invariants.check(record);
    found = record.type() == tlm::kRecSelfTest;
  }
  if (!tb.checker().check(found, "no self-test record")) return;
  tb.checker().progress("self-test aborted by cycle %llu, record from cycle %llu, flags 0x%02X", ull(aborted),
                        ull(record.first_cycle), record.flags());
  tb.checker().check(aborted + 200 < record.first_cycle,
                     "abort read in cycle %llu is not before the vote of the record from cycle %llu, so the case is "
                     "not reached",
                     ull(aborted), ull(record.first_cycle));
  tb.checker().check(!(record.flags() >> kFlagSelfTestOutside & 1u), "record flags 0x%02X mark an outside self-test",
                     record.flags());

  // No outside fault, no interrupt cause and no safe state
  flow::run(tb, field_on + field_length + 10000 - tb.cycle(), "after the field");
  flow::collect(tb, invariants);
  const uint32_t fault = tb.apb_read(QF_FAULT_OFFSET);
  const uint32_t irq = tb.apb_read(QF_IRQ_STATUS_OFFSET);
  tb.checker().progress("FAULT %08X IRQ_STATUS 0x%03X", fault, irq);
  tb.checker().check(!(fault >> mon::kSelfTestOutside & 1u), "FaultSelfTestOutside set: FAULT %08X", fault);
  tb.checker().check(!(irq & QF_IRQ_STATUS_SELFTEST_OUTSIDE_MASK), "SELFTEST_OUTSIDE interrupt cause set");
  tb.checker().check(!tb.dut().safe_state_o, "safe_state_o high");
}

}  // namespace
}  // namespace qf::montest
