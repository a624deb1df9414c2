// Host interface edge cases at the top level

#include <array>
#include <cmath>
#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vqf_top.h"
#include "tests/monitor_common.h"

namespace qf::host {
namespace {

using flow::field;
using flow::write_reg;
namespace mon = tlm::mon;

inline unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

// Step to a cycle exactly, so that the next APB call starts its setup phase there
bool step_to(Harness& tb, uint64_t cycle) {
  if (!tb.checker().check(cycle >= tb.cycle(), "step to cycle %llu from %llu", ull(cycle), ull(tb.cycle())))
    return false;
  tb.step(cycle - tb.cycle());
  return true;
}

// Cycles in which a pin rises, from the last forget()
class Rises {
 public:
  Rises(Harness& tb, std::function<bool(Vqf_top&)> pin) : pin_(std::move(pin)) {
    tb.add_monitor([this](Harness& h) {
      const bool level = pin_(h.dut());
      if (level && !last_) cycles_.push_back(h.cycle());
      last_ = level;
    });
  }
  void forget() { cycles_.clear(); }
  const std::vector<uint64_t>& cycles() const { return cycles_; }

 private:
  std::function<bool(Vqf_top&)> pin_;
  bool last_ = false;
  std::vector<uint64_t> cycles_;
};

// An APB transfer held in its access phase through a reset. While the pin is low and in the two
// release cycles PREADY stays low, the first cycle after reset is one wait state, and the
// transfer completes in the second.
QF_TEST(host_reset_access) {
  tb.set_cycle_limit(20'000);
  tb.reset();
  tb.step(40);
  Vqf_top& dut = tb.dut();
  Checker& checker = tb.checker();

  struct Transfer {
    const char* name;
    bool write;
    uint32_t address;
    uint32_t data;
  };
  const Transfer transfers[] = {
      {"write of IRQ_ENABLE", true, QF_IRQ_ENABLE_OFFSET, 0x2A5},
      {"read of ID", false, QF_ID_OFFSET, 0},
  };
  for (const Transfer& transfer : transfers) {
    checker.progress("%s held through a reset", transfer.name);

    // Open the transfer and enter its access phase
    dut.psel_i = 1;
    dut.penable_i = 0;
    dut.pwrite_i = transfer.write;
    dut.paddr_i = transfer.address;
    dut.pwdata_i = transfer.data;
    dut.pstrb_i = transfer.write ? 0xF : 0x0;
    dut.pprot_i = 0;
    tb.step();
    dut.penable_i = 1;
    dut.eval();
    checker.check(dut.pready_o, "%s: no PREADY in the access phase before the reset", transfer.name);

    // Pull the pin low between two edges and keep the transfer on the bus
    dut.rst_ni = 0;
    dut.eval();
    for (int i = 0; i < 4; ++i) {
      checker.check(!dut.pready_o && !dut.pslverr_o, "%s: PREADY %d PSLVERR %d with the pin low, cycle %d",
                    transfer.name, dut.pready_o, dut.pslverr_o, i);
      tb.step();
    }

    // Release the pin and follow PREADY cycle by cycle
    dut.rst_ni = 1;
    dut.eval();
    std::vector<int> ready;
    for (int i = 0; i < 5 && (ready.empty() || !ready.back()); ++i) {
      dut.eval();
      ready.push_back(dut.pready_o);
      if (dut.pready_o) {
        checker.check(!dut.pslverr_o, "%s: PSLVERR on completion", transfer.name);
        if (!transfer.write)
          checker.check(dut.prdata_o == flow::kIdValue, "%s: read data 0x%08X, expected 0x%08X", transfer.name,
                        dut.prdata_o, flow::kIdValue);
      }
      tb.step();
    }
    dut.psel_i = 0;
    dut.penable_i = 0;
    dut.pwrite_i = 0;

    // Expect two release cycles and one wait state, then the completion
    std::string levels;
    for (int level : ready) levels += level ? '1' : '0';
    checker.progress("%s: PREADY from the pin's rise %s", transfer.name, levels.c_str());
    checker.check(levels == "0001", "%s: PREADY from the pin's rise %s, expected 0001", transfer.name,
                  levels.c_str());
    tb.step(20);

    // Check the effect of a write, before the next reset clears it
    if (transfer.write) {
      const uint32_t value = tb.apb_read(transfer.address);
      checker.check(value == transfer.data, "%s: reads 0x%08X after the write that spanned the reset, expected 0x%08X",
                    transfer.name, value, transfer.data);
    }
  }
}

// Apply requests and shadow writes that meet the load of the active configuration at the end of a
// passage. The load edge is found from PASS_STATUS.ACTIVE, and every case replays the same field
// from reset.
class ApplyEdge {
 public:
  explicit ApplyEdge(Harness& tb) : tb_(tb), safe_(tb, [](Vqf_top& dut) { return dut.safe_state_o != 0; }) {
    scene_ = flow::Scene::clean(tb.rng(), 0.0);
    const double period = flow::bit_period_ns(0.0);
    scene_.setup.field_off_ns = scene_.setup.start_ns + 60 * period;
    request_at_ = flow::ns_to_cycle(scene_.setup.start_ns + 30 * period);
  }

  // Reset, then request an apply of a new stamp tolerance inside the passage
  void open() {
    Checker& checker = tb_.checker();
    scene_.start(tb_);
    tb_.reset();
    safe_.forget();
    step_to(tb_, request_at_);
    checker.check(field(tb_.apb_read(QF_PASS_STATUS_OFFSET), QF_PASS_STATUS_ACTIVE_MASK, QF_PASS_STATUS_ACTIVE_LSB),
                  "no passage at cycle %llu", ull(request_at_));
    write_reg(tb_, QF_VOTE_STAMP_OFFSET, kTolerance << QF_VOTE_STAMP_TOLERANCE_LSB);
    write_reg(tb_, QF_CTRL_OFFSET, QF_CTRL_APPLY_MASK);
    const uint32_t status = tb_.apb_read(QF_CFG_STATUS_OFFSET);
    checker.check(status == QF_CFG_STATUS_APPLY_PENDING_MASK, "CFG_STATUS 0x%X inside the passage, expected APPLY_PENDING",
                  status);
  }

  bool active_at(uint64_t setup) {
    step_to(tb_, setup);
    return field(tb_.apb_read(QF_PASS_STATUS_OFFSET), QF_PASS_STATUS_ACTIVE_MASK, QF_PASS_STATUS_ACTIVE_LSB);
  }

  // First cycle with the passage over, from back-to-back reads and one read between them
  uint64_t find_end() {
    Checker& checker = tb_.checker();
    open();
    uint64_t high = 0;
    uint64_t low = 0;
    const uint64_t limit = request_at_ + 200'000;
    while (tb_.cycle() < limit) {
      const uint64_t setup = tb_.cycle();
      if (!active_at(setup)) {
        low = setup;
        break;
      }
      high = setup;
    }
    if (!checker.check(low != 0 && low == high + 2, "passage end not found (last active %llu, first idle %llu)",
                       ull(high), ull(low)))
      return 0;
    open();
    const uint64_t end = active_at(high + 1) ? low : high + 1;
    checker.progress("passage active in cycle %llu, over from cycle %llu", ull(end - 1), ull(end));
    return end;
  }

  Harness& tb() { return tb_; }
  Rises& safe() { return safe_; }
  static constexpr uint32_t kTolerance = 0x11;

 private:
  Harness& tb_;
  Rises safe_;
  flow::Scene scene_;
  uint64_t request_at_ = 0;
};

QF_TEST(host_apply_edge) {
  tb.set_cycle_limit(1'500'000);
  Checker& checker = tb.checker();
  ApplyEdge edge(tb);
  const uint64_t end = edge.find_end();
  if (end == 0) return;
  auto cfg_status = [&] { return tb.apb_read(QF_CFG_STATUS_OFFSET); };
  auto ctrl_apply = [&] { return field(tb.apb_read(QF_CTRL_OFFSET), QF_CTRL_APPLY_MASK, QF_CTRL_APPLY_LSB); };

  // A shadow write one edge before the load is taken by it. One enabled channel requests the
  // safe state, which shows the active mask at the pin.
  checker.progress("shadow write completing one edge before the load");
  edge.open();
  step_to(tb, end - 2);
  write_reg(tb, QF_CHAN_ENABLE_OFFSET, 0x1);
  checker.check(!edge.active_at(end), "passage still active in cycle %llu on replay", ull(end));
  checker.check(cfg_status() == QF_CFG_STATUS_MATCH_MASK, "CFG_STATUS not MATCH after a write taken by the load");
  tb.step(20);
  checker.check(edge.safe().cycles().size() == 1 && edge.safe().cycles()[0] == end + 2,
                "safe_state_o rose %zu times, first in cycle %llu, expected once in cycle %llu for a mask loaded at "
                "the edge that ends cycle %llu",
                edge.safe().cycles().size(), ull(edge.safe().cycles().empty() ? 0 : edge.safe().cycles()[0]),
                ull(end + 2), ull(end));

  // A shadow write at the load edge stays in the shadow, and MATCH reads 0
  checker.progress("shadow write completing at the load edge");
  edge.open();
  step_to(tb, end - 1);
  write_reg(tb, QF_CHAN_ENABLE_OFFSET, 0x1);
  checker.check(ctrl_apply() == 0, "CTRL.APPLY reads 1 after the load");
  const uint32_t status = cfg_status();
  checker.check(status == 0, "CFG_STATUS 0x%X after a shadow write at the load edge, expected 0", status);
  const uint32_t enable = tb.apb_read(QF_CHAN_ENABLE_OFFSET);
  const uint32_t tolerance = field(tb.apb_read(QF_VOTE_STAMP_OFFSET), QF_VOTE_STAMP_TOLERANCE_MASK,
                                   QF_VOTE_STAMP_TOLERANCE_LSB);
  checker.check(enable == 0x1 && tolerance == ApplyEdge::kTolerance, "shadow holds CHAN_ENABLE 0x%X tolerance 0x%X",
                enable, tolerance);
  tb.step(200);
  checker.check(edge.safe().cycles().empty(), "safe_state_o rose in cycle %llu, the mask written at the load edge "
                "reached the active configuration", ull(edge.safe().cycles().empty() ? 0 : edge.safe().cycles()[0]));

  // Apply the shadow to show that the written mask does reach the pin
  checker.check(flow::apply_config(tb), "second apply not taken");
  checker.check(cfg_status() == QF_CFG_STATUS_MATCH_MASK, "no MATCH after the second apply");
  checker.check(tb.dut().safe_state_o, "safe_state_o low with one channel enabled");

  // A write of 1 to CTRL.APPLY at the load edge leaves a second load pending
  checker.progress("CTRL.APPLY written at the load edge");
  edge.open();
  step_to(tb, end - 1);
  write_reg(tb, QF_CTRL_OFFSET, QF_CTRL_APPLY_MASK);
  const uint32_t pending = ctrl_apply();
  const uint32_t later = ctrl_apply();
  checker.progress("CTRL.APPLY reads %u in cycle %llu and %u in cycle %llu", pending, ull(end + 1), later, ull(end + 3));
  checker.check(pending == 1, "CTRL.APPLY reads 0 in the cycle after the load, the request written at the load "
                "edge was lost");
  checker.check(later == 0, "CTRL.APPLY still reads 1 two cycles after the load");
  checker.check(cfg_status() == QF_CFG_STATUS_MATCH_MASK, "no MATCH after the second load");

  // A write of 1 one edge before the load merges with the pending request
  checker.progress("CTRL.APPLY written one edge before the load");
  edge.open();
  step_to(tb, end - 2);
  write_reg(tb, QF_CTRL_OFFSET, QF_CTRL_APPLY_MASK);
  tb.step();
  checker.check(ctrl_apply() == 0, "CTRL.APPLY reads 1 in the cycle after the load, with no request after it");
  checker.check(cfg_status() == QF_CFG_STATUS_MATCH_MASK, "no MATCH after the load");
}

// Bursts of a plain 4 MHz carrier on all three channels, with the ADC's own noise between them.
// Each burst opens and closes one passage, which gives an entry and an exit record.
struct Bursts {
  static constexpr uint64_t kFirst = 20'000;
  static constexpr uint64_t kPeriod = 40 * kCyclesPerBit;
  static constexpr uint64_t kLength = 20 * kCyclesPerBit;

  static bool on(uint64_t cycle) { return cycle >= kFirst && (cycle - kFirst) % kPeriod < kLength; }
  static uint64_t start(int burst) { return kFirst + uint64_t(burst) * kPeriod; }
  // A cycle after the exit record of the burst and before the next burst
  static uint64_t quiet_after(int burst) { return start(burst + 1) - 200; }
};

void drive_bursts(Harness& tb) {
  auto rng = std::make_shared<std::mt19937_64>(tb.rng()());
  tb.set_adc_source([rng](uint64_t cycle) {
    std::normal_distribution<double> noise(0.0, 1.0);
    const double phase = 2.0 * M_PI * double(cycle % 80) / 80.0;
    std::array<int, kChannels> codes{};
    for (int c = 0; c < kChannels; ++c) {
      const double carrier = Bursts::on(cycle) ? 700.0 * std::sin(phase + c) : 0.0;
      codes[c] = static_cast<int>(std::lround(carrier + noise(*rng)));
    }
    return codes;
  });
}

struct Buffer {
  unsigned slots = 0;
  bool overflow = false;
  unsigned lost = 0;
  unsigned next = 0;
};

Buffer read_buffer(Harness& tb) {
  Buffer buffer;
  const uint32_t status = tb.apb_read(QF_BUF_STATUS_OFFSET);
  buffer.slots = field(status, QF_BUF_STATUS_SLOTS_MASK, QF_BUF_STATUS_SLOTS_LSB);
  buffer.overflow = field(status, QF_BUF_STATUS_OVERFLOW_MASK, QF_BUF_STATUS_OVERFLOW_LSB);
  buffer.lost = field(status, QF_BUF_STATUS_LOST_MASK, QF_BUF_STATUS_LOST_LSB);
  buffer.next = field(tb.apb_read(QF_REC_SEQ_OFFSET), QF_REC_SEQ_NEXT_MASK, QF_REC_SEQ_NEXT_LSB);
  tb.checker().progress("cycle %llu: BUF_STATUS slots %u overflow %d lost %u, REC_SEQ %u", ull(tb.cycle()),
                        buffer.slots, buffer.overflow, buffer.lost, buffer.next);
  return buffer;
}

void expect_buffer(Harness& tb, const Buffer& want, const char* when) {
  const Buffer got = read_buffer(tb);
  tb.checker().check(got.slots == want.slots && got.overflow == want.overflow && got.lost == want.lost &&
                         got.next == want.next,
                     "%s: slots %u overflow %d lost %u next %u, expected %u %d %u %u", when, got.slots, got.overflow,
                     got.lost, got.next, want.slots, want.overflow, want.lost, want.next);
}

bool irq_cause(Harness& tb, uint32_t mask) { return (tb.apb_read(QF_IRQ_STATUS_OFFSET) & mask) != 0; }

// A stalled host: the buffer overflow flag is cleared by a written one while LOST keeps counting,
// the held records leave back to back once the host takes them, and reset clears the host state.
QF_TEST(host_overflow_clear) {
  tb.set_cycle_limit(1'000'000);
  Checker& checker = tb.checker();
  drive_bursts(tb);
  tb.set_ready_probability(0.0);
  tb.reset();
  flow::Invariants invariants(tb);
  invariants.allow_gap(true);

  // Fill the eight slots with the records of four passages
  step_to(tb, Bursts::quiet_after(3));
  expect_buffer(tb, {8, false, 0, 8}, "four passages held");
  checker.check(!irq_cause(tb, QF_IRQ_STATUS_OVERFLOW_MASK), "IRQ_STATUS.OVERFLOW set with no record dropped");

  // Clear the record cause, which a dropped record must not set again
  write_reg(tb, QF_IRQ_STATUS_OFFSET, QF_IRQ_STATUS_RECORD_MASK);
  checker.check(!irq_cause(tb, QF_IRQ_STATUS_RECORD_MASK), "IRQ_STATUS.RECORD not cleared by a written one");

  // Drop the entry record of the fifth passage
  step_to(tb, Bursts::start(4) + Bursts::kLength / 2);
  expect_buffer(tb, {8, true, 1, 9}, "fifth entry record dropped");
  checker.check(irq_cause(tb, QF_IRQ_STATUS_OVERFLOW_MASK), "IRQ_STATUS.OVERFLOW not set by the drop");

  // Check that a written zero keeps the flag and a written one clears only the flag
  checker.check(!tb.apb_write(QF_BUF_STATUS_OFFSET, 0), "write of 0 to BUF_STATUS answered with PSLVERR");
  expect_buffer(tb, {8, true, 1, 9}, "after writing 0");
  checker.check(!tb.apb_write(QF_BUF_STATUS_OFFSET, 0xFFFFFFFFu, 0xD),
                "write of 1s to BUF_STATUS without byte 1 answered with PSLVERR");
  expect_buffer(tb, {8, true, 1, 9}, "after writing 1s with byte 1 not strobed");
  checker.check(!tb.apb_write(QF_BUF_STATUS_OFFSET, 0xFFFFFFFFu), "write of 1s to BUF_STATUS answered with PSLVERR");
  expect_buffer(tb, {8, false, 1, 9}, "after writing 1s");
  checker.check(irq_cause(tb, QF_IRQ_STATUS_OVERFLOW_MASK), "IRQ_STATUS.OVERFLOW cleared through BUF_STATUS");
  write_reg(tb, QF_IRQ_STATUS_OFFSET, QF_IRQ_STATUS_OVERFLOW_MASK);
  checker.check(!irq_cause(tb, QF_IRQ_STATUS_OVERFLOW_MASK), "IRQ_STATUS.OVERFLOW not cleared by a written one");

  // The exit record drops too and sets both flags again
  step_to(tb, Bursts::quiet_after(4));
  expect_buffer(tb, {8, true, 2, 10}, "fifth exit record dropped");
  checker.check(irq_cause(tb, QF_IRQ_STATUS_OVERFLOW_MASK), "IRQ_STATUS.OVERFLOW not set again");

  // Run two more passages into the full buffer
  step_to(tb, Bursts::quiet_after(6));
  expect_buffer(tb, {8, true, 6, 14}, "seven passages");
  const uint32_t passage = tb.apb_read(QF_PASS_STATUS_OFFSET);
  const unsigned drops = field(tb.apb_read(QF_PASS_DROP_OFFSET), QF_PASS_DROP_COUNT_MASK, QF_PASS_DROP_COUNT_LSB);
  checker.check(field(passage, QF_PASS_STATUS_COUNT_MASK, QF_PASS_STATUS_COUNT_LSB) == 7 && drops == 0,
                "PASS_STATUS count %u, PASS_DROP %u, expected 7 passages and no fusion drop",
                field(passage, QF_PASS_STATUS_COUNT_MASK, QF_PASS_STATUS_COUNT_LSB), drops);
  const uint32_t fault = tb.apb_read(QF_FAULT_OFFSET);
  checker.progress("FAULT %08X", fault);
  checker.check(fault & (1u << mon::kOverflow), "FaultOverflow not latched by the drops");
  checker.check(!irq_cause(tb, QF_IRQ_STATUS_RECORD_MASK), "IRQ_STATUS.RECORD set by a dropped record");

  // Release the host and expect the eight held records back to back
  tb.set_ready_probability(1.0);
  tb.step(200);
  std::vector<Record> records = flow::collect(tb, invariants);
  checker.check(records.size() == 8, "%zu records after the release, expected 8", records.size());
  for (size_t i = 0; i < records.size(); ++i) {
    const Record& record = records[i];
    const unsigned type = i % 2 ? tlm::kRecPassExit : tlm::kRecPassEntry;
    checker.check(record.sequence() == i && record.type() == type, "held record %zu: number %u type %u, expected %zu %u",
                  i, record.sequence(), record.type(), i, type);
    checker.check(record.last_cycle - record.first_cycle + 1 == record.words.size(),
                  "record %u: %zu words over cycles %llu to %llu", record.sequence(), record.words.size(),
                  ull(record.first_cycle), ull(record.last_cycle));
    if (i > 0)
      checker.check(record.first_cycle == records[i - 1].last_cycle + 1,
                    "record %u starts in cycle %llu, the one before ended in %llu", record.sequence(),
                    ull(record.first_cycle), ull(records[i - 1].last_cycle));
  }
  expect_buffer(tb, {0, true, 6, 14}, "after the release");

  // The next passage continues the numbers after the gap
  step_to(tb, Bursts::quiet_after(7));
  records = flow::collect(tb, invariants);
  checker.check(records.size() == 2 && records[0].sequence() == 14 && records[1].sequence() == 15,
                "%zu records from the eighth passage, first number %u, expected 14 and 15", records.size(),
                records.empty() ? 0u : records[0].sequence());
  checker.check(irq_cause(tb, QF_IRQ_STATUS_RECORD_MASK), "IRQ_STATUS.RECORD not set by a stored record");

  // Reset with two records held and the flags set
  tb.set_ready_probability(0.0);
  step_to(tb, Bursts::quiet_after(8));
  expect_buffer(tb, {2, true, 6, 18}, "two records held before the reset");
  tb.reset();
  invariants.restart();
  expect_buffer(tb, {0, false, 0, 0}, "after the reset");
  const uint32_t causes = tb.apb_read(QF_IRQ_STATUS_OFFSET);
  checker.check(causes == 0, "IRQ_STATUS 0x%03X after the reset", causes);
  checker.check(tb.apb_read(QF_FAULT_OFFSET) == 0, "FAULT not cleared by the reset");

  // The first passage after reset gives numbers 0 and 1, and the held records never leave
  tb.set_ready_probability(1.0);
  step_to(tb, Bursts::quiet_after(0));
  records = flow::collect(tb, invariants);
  checker.check(records.size() == 2 && records[0].sequence() == 0 && records[1].sequence() == 1,
                "%zu records after the reset, first number %u, expected 0 and 1", records.size(),
                records.empty() ? 0u : records[0].sequence());
}

// Poll IRQ_STATUS back to back until a cause reads 1, giving the setup cycles of the last read
// without it and the first read with it
bool wait_cause(Harness& tb, uint32_t mask, uint64_t until, uint64_t* without, uint64_t* with) {
  *without = tb.cycle();
  while (tb.cycle() < until) {
    const uint64_t setup = tb.cycle();
    if (irq_cause(tb, mask)) {
      *with = setup;
      return true;
    }
    *without = setup;
    if (setup % 250'000 < 2) tb.checker().progress("waiting for IRQ_STATUS 0x%03X: cycle %llu", mask, ull(setup));
  }
  return false;
}

// Clear one cause with a written one and check that irq_o falls one cycle after the clear
void clear_cause(Harness& tb, uint32_t mask, const char* name) {
  Checker& checker = tb.checker();
  write_reg(tb, QF_IRQ_STATUS_OFFSET, mask);
  const bool after_clear = tb.dut().irq_o;
  tb.step();
  const bool next = tb.dut().irq_o;
  checker.check(after_clear && !next, "%s: irq_o %d in the cycle after the clear and %d one cycle later, expected 1 0",
                name, after_clear, next);
  checker.check(!irq_cause(tb, mask), "%s: cause still set after the clear", name);
}

// Interrupt causes of a 1PPS outlier, a rejected vote and the lock loss at the end of a field.
// Each one raises irq_o through its enable bit while the record and passage causes stay masked.
QF_TEST(host_irq_causes) {
  tb.set_cycle_limit(2'000'000);
  Checker& checker = tb.checker();
  flow::Scene scene = flow::Scene::clean(tb.rng(), 1500.0);
  montest::end_after(scene, 1);
  scene.start(tb);
  const uint64_t field_off = flow::ns_to_cycle(scene.setup.field_off_ns);
  const uint64_t pps_first = 1000;
  const uint64_t pps_second = 1200;
  tb.pps_at(pps_first);
  tb.pps_at(pps_second);
  tb.reset();
  Rises irq(tb, [](Vqf_top& dut) { return dut.irq_o != 0; });

  // Enable one channel, so that every group has one member and is rejected
  write_reg(tb, QF_CHAN_ENABLE_OFFSET, 0x1);
  checker.check(flow::apply_config(tb), "channel mask not applied");
  const uint32_t enabled = QF_IRQ_STATUS_PPS_MASK | QF_IRQ_STATUS_REJECT_MASK | QF_IRQ_STATUS_LOCK_LOSS_MASK;
  write_reg(tb, QF_IRQ_ENABLE_OFFSET, enabled);

  // Check that irq_o rose once, between the two reads around the cause's latch
  auto check_rise = [&](const char* name, uint64_t without, uint64_t with) {
    checker.progress("%s: IRQ_STATUS clear at setup %llu, set at %llu, irq_o rose at %llu", name, ull(without),
                     ull(with), ull(irq.cycles().empty() ? 0 : irq.cycles().back()));
    checker.check(irq.cycles().size() == 1 && irq.cycles()[0] >= without + 2 && irq.cycles()[0] <= with + 1,
                  "%s: irq_o rose %zu times, last in cycle %llu, expected once in cycles %llu to %llu", name,
                  irq.cycles().size(), ull(irq.cycles().empty() ? 0 : irq.cycles().back()), ull(without + 2),
                  ull(with + 1));
    irq.forget();
  };

  // The second 1PPS pulse, 200 cycles after the first, is an outlier
  uint64_t without = 0;
  uint64_t with = 0;
  irq.forget();
  checker.check(wait_cause(tb, QF_IRQ_STATUS_PPS_MASK, pps_second + 1000, &without, &with),
                "PPS cause not latched by the outlier");
  check_rise("PPS", without, with);
  const uint32_t pps_causes = tb.apb_read(QF_IRQ_STATUS_OFFSET);
  const unsigned outliers = field(tb.apb_read(QF_TB_PPS_COUNT_OFFSET), QF_TB_PPS_COUNT_OUTLIER_MASK,
                                  QF_TB_PPS_COUNT_OUTLIER_LSB);
  checker.check(pps_causes == QF_IRQ_STATUS_PPS_MASK && outliers == 1,
                "IRQ_STATUS 0x%03X with %u outliers, expected the PPS cause alone and one outlier", pps_causes,
                outliers);
  clear_cause(tb, QF_IRQ_STATUS_PPS_MASK, "PPS");

  // The first telegram completes on the one enabled channel, and its group is rejected
  irq.forget();
  checker.check(wait_cause(tb, QF_IRQ_STATUS_REJECT_MASK, field_off + 100'000, &without, &with),
                "REJECT cause not latched by the end of the first telegram");
  check_rise("REJECT", without, with);
  const uint32_t counts = tb.apb_read(QF_VOTE_COUNT_OFFSET);
  const unsigned accepted = field(counts, QF_VOTE_COUNT_ACCEPTED_MASK, QF_VOTE_COUNT_ACCEPTED_LSB);
  const unsigned rejected = field(counts, QF_VOTE_COUNT_REJECTED_MASK, QF_VOTE_COUNT_REJECTED_LSB);
  checker.check(accepted == 0 && rejected == 1, "VOTE_COUNT %u accepted %u rejected, expected 0 and 1", accepted,
                rejected);
  const uint32_t vote_causes = tb.apb_read(QF_IRQ_STATUS_OFFSET);
  const uint32_t masked = QF_IRQ_STATUS_RECORD_MASK | QF_IRQ_STATUS_PASSAGE_MASK;
  checker.check(vote_causes == (QF_IRQ_STATUS_REJECT_MASK | masked),
                "IRQ_STATUS 0x%03X at the rejection, expected 0x%03X (REJECT and the masked entry record causes)",
                vote_causes, QF_IRQ_STATUS_REJECT_MASK | masked);
  clear_cause(tb, QF_IRQ_STATUS_REJECT_MASK, "REJECT");

  // The carrier and timing loops lose lock once the field has gone
  irq.forget();
  const uint64_t lock_until = field_off + 700 * kCyclesPerBit;
  checker.check(wait_cause(tb, QF_IRQ_STATUS_LOCK_LOSS_MASK, lock_until, &without, &with),
                "LOCK_LOSS cause not latched within 700 bits of the field end");
  check_rise("LOCK_LOSS", without, with);
  unsigned losses = 0;
  for (int c = 0; c < kChannels; ++c) {
    const unsigned carrier = field(tb.apb_read(QF_CR_COUNT_OFFSET(c)), QF_CR_COUNT_LOCK_LOSS_MASK,
                                   QF_CR_COUNT_LOCK_LOSS_LSB);
    const unsigned timing = field(tb.apb_read(QF_ST_COUNT_OFFSET(c)), QF_ST_COUNT_LOCK_LOSS_MASK,
                                  QF_ST_COUNT_LOCK_LOSS_LSB);
    checker.progress("channel %d: %u carrier and %u timing lock losses", c, carrier, timing);
    losses += carrier + timing;
  }
  checker.progress("LOCK_LOSS latched %lld bits after the field end",
                   static_cast<long long>((int64_t(with) - int64_t(field_off)) / int64_t(kCyclesPerBit)));
  checker.check(losses > 0, "LOCK_LOSS latched with no lock loss counted on any channel");
  clear_cause(tb, QF_IRQ_STATUS_LOCK_LOSS_MASK, "LOCK_LOSS");
}

}  // namespace
}  // namespace qf::host
