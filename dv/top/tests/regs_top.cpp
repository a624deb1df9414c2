// Register tests at the top level

#include <map>
#include <set>
#include <string>
#include <vector>

#include "tests/flow_common.h"
#include "tests/regs_map.h"
#include "Vqf_top.h"

namespace qf::flow {
namespace {

constexpr const char* kHeaderPath = "sw/qf_regs.h";
constexpr const char* kSpecPath = "doc/interface.rst";

std::vector<regs::Field> header_fields(Harness& tb) {
  std::string error;
  std::vector<regs::Field> fields = regs::load_header(kHeaderPath, &error);
  tb.checker().check(error.empty(), "register header: %s", error.c_str());
  tb.checker().progress("%zu fields in the register header", fields.size());
  return fields;
}

std::map<uint32_t, std::vector<const regs::Field*>> by_offset(const std::vector<regs::Field>& fields) {
  std::map<uint32_t, std::vector<const regs::Field*>> out;
  for (const regs::Field& f : fields) out[f.offset].push_back(&f);
  return out;
}

// Header against the specification's register tables
QF_TEST(regs_spec) {
  const std::vector<regs::Field> header = header_fields(tb);
  std::string error;
  const std::string path = tb.args().text("spec", kSpecPath);
  const std::vector<regs::Field> spec = regs::load_spec(path, &error);
  tb.checker().check(error.empty(), "specification: %s", error.c_str());
  tb.checker().progress("%zu fields in the specification tables", spec.size());

  // Every specified field is in the header with the same layout, access and reset
  for (const regs::Field& s : spec) {
    const regs::Field* match = nullptr;
    for (const regs::Field& h : header)
      if (h.offset == s.offset && h.lsb == s.lsb && h.channel <= 0) match = &h;
    if (!tb.checker().check(match != nullptr, "specified %s.%s at 0x%03X bit %d is not in the header", s.reg.c_str(),
                            s.name.c_str(), s.offset, s.lsb))
      continue;
    tb.checker().check(match->width == s.width, "%s.%s: width %d in the header, %d specified", s.reg.c_str(),
                       s.name.c_str(), match->width, s.width);
    tb.checker().check(match->access == s.access, "%s.%s: access %s in the header, %s specified", s.reg.c_str(),
                       s.name.c_str(), regs::access_name(match->access), regs::access_name(s.access));
    if (s.reset)
      tb.checker().check(match->reset && *match->reset == *s.reset, "%s.%s: reset 0x%X in the header, 0x%X specified",
                         s.reg.c_str(), s.name.c_str(), match->reset ? *match->reset : 0xDEADu, *s.reset);
  }

  // Every header field of the first copy is specified
  for (const regs::Field& h : header) {
    if (h.channel > 0) continue;
    bool found = false;
    for (const regs::Field& s : spec) found |= s.offset == h.offset && s.lsb == h.lsb;
    tb.checker().check(found, "header field %s.%s at 0x%03X bit %d is not specified", h.reg.c_str(), h.name.c_str(),
                       h.offset, h.lsb);
  }

  // Timing fields reset to the values of the unit's own configuration table
  error.clear();
  const std::map<std::string, uint32_t> st_resets = regs::load_unit_resets(path, "st", &error);
  tb.checker().check(error.empty(), "specification: %s", error.c_str());
  unsigned st_checked = 0;
  for (const auto& [name, value] : st_resets) {
    const std::string tag = "(cfg.st." + name + ")";
    const regs::Field* spec_field = nullptr;
    for (const regs::Field& s : spec)
      if (s.meaning.find(tag) != std::string::npos) spec_field = &s;
    if (!tb.checker().check(spec_field != nullptr, "cfg.st.%s has no register field", name.c_str())) continue;
    const regs::Field* match = nullptr;
    for (const regs::Field& h : header)
      if (h.offset == spec_field->offset && h.lsb == spec_field->lsb && h.channel <= 0) match = &h;
    if (!match) continue;
    ++st_checked;
    tb.checker().check(match->reset && *match->reset == value, "%s.%s: reset 0x%X in the header, cfg.st.%s resets to 0x%X",
                       match->reg.c_str(), match->name.c_str(), match->reset ? *match->reset : 0xDEADu, name.c_str(),
                       value);
  }
  tb.checker().progress("%u timing fields checked against the cfg.st table", st_checked);
}

// Every field with a reset value reads it after reset
QF_TEST(regs_reset) {
  const std::vector<regs::Field> header = header_fields(tb);
  tb.reset();
  for (const auto& [offset, fields] : by_offset(header)) {
    bool error = false;
    const uint32_t value = tb.apb_read(offset, &error);
    tb.checker().check(!error, "read of 0x%03X (%s) answered with PSLVERR", offset, fields.front()->reg.c_str());
    for (const regs::Field* f : fields) {
      if (!f->reset) continue;
      const uint32_t got = (value & f->mask()) >> f->lsb;
      tb.checker().check(got == *f->reset, "%s.%s reads 0x%X after reset, expected 0x%X", f->reg.c_str(),
                         f->name.c_str(), got, *f->reset);
    }
  }
}

// Read-write fields hold what was written, read-only registers refuse writes, unmapped addresses answer PSLVERR
QF_TEST(regs_access) {
  const std::vector<regs::Field> header = header_fields(tb);
  const auto offsets = by_offset(header);
  tb.reset();

  for (const auto& [offset, fields] : offsets) {
    uint32_t rw_mask = 0;
    uint32_t ro_mask = 0;
    uint32_t field_mask = 0;
    bool writable = false;
    for (const regs::Field* f : fields) {
      field_mask |= f->mask();
      if (f->access == regs::Access::ReadWrite) rw_mask |= f->mask();
      if (f->access == regs::Access::ReadOnly) ro_mask |= f->mask();
      writable |= f->access != regs::Access::ReadOnly;
    }
    const std::string& name = fields.front()->reg;

    // Write-one registers are covered with their causes
    if (writable && rw_mask == 0) continue;

    if (!writable) {
      const uint32_t before = tb.apb_read(offset);
      const bool refused = tb.apb_write(offset, ~before);
      tb.checker().check(refused, "write to read-only %s at 0x%03X not answered with PSLVERR", name.c_str(), offset);
      if (name == "ID" || name == "VERSION") {
        const uint32_t after = tb.apb_read(offset);
        tb.checker().check(after == before, "%s changed by a refused write", name.c_str());
      }
      continue;
    }

    // Walk two complementary patterns through the writable bits, then restore
    const uint32_t original = tb.apb_read(offset);
    for (uint32_t pattern : {0xA5A5A5A5u, 0x5A5A5A5Au, 0xFFFFFFFFu, 0x00000000u}) {
      const bool refused = tb.apb_write(offset, pattern);
      tb.checker().check(!refused, "write to %s at 0x%03X answered with PSLVERR", name.c_str(), offset);
      const uint32_t back = tb.apb_read(offset);
      tb.checker().check((back & rw_mask) == (pattern & rw_mask), "%s reads 0x%08X after writing 0x%08X (mask 0x%08X)",
                         name.c_str(), back, pattern, rw_mask);
      tb.checker().check((back & ~field_mask) == 0, "%s reads 0x%08X in reserved bits after writing 0x%08X",
                         name.c_str(), back & ~field_mask, pattern);
    }
    tb.apb_write(offset, original);
    tb.checker().check((tb.apb_read(offset) & rw_mask) == (original & rw_mask), "%s not restored", name.c_str());
  }

  // Byte strobes write only their lanes
  const uint32_t vote = QF_VOTE_CFG_OFFSET;
  const uint32_t before = tb.apb_read(vote);
  tb.apb_write(vote, 0x12345678u, 0x1);
  const uint32_t strobed = tb.apb_read(vote);
  tb.checker().check((strobed & 0xFFu) == 0x78u && (strobed & 0xFFFFFF00u) == (before & 0xFFFFFF00u),
                     "byte strobe 0x1 gives 0x%08X from 0x%08X", strobed, before);
  tb.apb_write(vote, before);

  // An unaligned address answers PSLVERR and reads zero
  for (uint32_t address : {QF_ID_OFFSET + 1, QF_ID_OFFSET + 2, QF_VOTE_CFG_OFFSET + 3}) {
    bool error = false;
    const uint32_t value = tb.apb_read(address, &error);
    tb.checker().check(error && value == 0, "unaligned read of 0x%03X: error %d data 0x%08X", address, error, value);
  }

  // Every unmapped word address answers PSLVERR on read and write
  unsigned unmapped = 0;
  for (uint32_t address = 0; address < 0x1000; address += 4) {
    if (offsets.count(address)) continue;
    ++unmapped;
    bool error = false;
    const uint32_t value = tb.apb_read(address, &error);
    tb.checker().check(error && value == 0, "read of unmapped 0x%03X: error %d data 0x%08X", address, error, value);
    tb.checker().check(tb.apb_write(address, 0xFFFFFFFFu), "write to unmapped 0x%03X without PSLVERR", address);
  }
  tb.checker().progress("%u unmapped addresses checked", unmapped);
}

// A configuration applied during a passage waits for its end
QF_TEST(regs_shadow) {
  Scene scene = Scene::clean(tb.rng(), 0.0);
  const double period = stim::kCarrierCyclesPerBit / stim::kCarrierHz * 1e9;
  scene.setup.field_off_ns = scene.setup.start_ns + 400 * period;
  scene.start(tb);
  tb.reset();

  // Wait for the passage to open
  const bool opened = tb.step_until(
      [&] { return field(tb.apb_read(QF_PASS_STATUS_OFFSET), QF_PASS_STATUS_ACTIVE_MASK, QF_PASS_STATUS_ACTIVE_LSB); },
      200000);
  tb.checker().check(opened, "passage did not open");

  // Request a new join tolerance
  const uint32_t original = tb.apb_read(QF_VOTE_CFG_OFFSET);
  const uint32_t changed = original ^ (1u << QF_VOTE_CFG_JOIN_TOLERANCE_LSB);
  write_reg(tb, QF_VOTE_CFG_OFFSET, changed);
  write_reg(tb, QF_CTRL_OFFSET, QF_CTRL_APPLY_MASK);

  // Held while the passage is active
  unsigned polls = 0;
  unsigned held = 0;
  while (field(tb.apb_read(QF_PASS_STATUS_OFFSET), QF_PASS_STATUS_ACTIVE_MASK, QF_PASS_STATUS_ACTIVE_LSB) &&
         tb.cycle() < ns_to_cycle(scene.generator->field_off_ns()) + 100000) {
    const uint32_t status = tb.apb_read(QF_CFG_STATUS_OFFSET);
    ++polls;
    held += field(status, QF_CFG_STATUS_APPLY_PENDING_MASK, QF_CFG_STATUS_APPLY_PENDING_LSB) &&
            !field(status, QF_CFG_STATUS_MATCH_MASK, QF_CFG_STATUS_MATCH_LSB);
    tb.step(500);
  }
  tb.checker().progress("apply held in %u of %u polls during the passage", held, polls);
  tb.checker().check(polls > 0 && held == polls, "apply not held through the passage (%u of %u)", held, polls);

  // Applied once the passage has ended
  const bool applied = tb.step_until(
      [&] {
        const uint32_t status = tb.apb_read(QF_CFG_STATUS_OFFSET);
        return !field(status, QF_CFG_STATUS_APPLY_PENDING_MASK, QF_CFG_STATUS_APPLY_PENDING_LSB) &&
               field(status, QF_CFG_STATUS_MATCH_MASK, QF_CFG_STATUS_MATCH_LSB);
      },
      20000);
  tb.checker().check(applied, "configuration not applied after the passage");
  tb.checker().check(tb.apb_read(QF_VOTE_CFG_OFFSET) == changed, "shadow value lost");

  // Change each strobe move field alone, which must clear MATCH until an apply
  struct MoveField {
    const char* name;
    uint32_t mask;
    uint32_t lsb;
  };
  const MoveField move_fields[] = {
      {"CONFIRM_WINDOW_LOG2", QF_ST_MOVE_CONFIRM_WINDOW_LOG2_MASK, QF_ST_MOVE_CONFIRM_WINDOW_LOG2_LSB},
      {"MOVE_WINDOW_LOG2", QF_ST_MOVE_MOVE_WINDOW_LOG2_MASK, QF_ST_MOVE_MOVE_WINDOW_LOG2_LSB},
      {"MOVE_MARGIN", QF_ST_MOVE_MOVE_MARGIN_MASK, QF_ST_MOVE_MOVE_MARGIN_LSB},
  };
  const uint32_t move_original = tb.apb_read(QF_ST_MOVE_OFFSET);
  for (const MoveField& f : move_fields) {
    const uint32_t move_changed = move_original ^ (1u << f.lsb);
    write_reg(tb, QF_ST_MOVE_OFFSET, move_changed);
    const uint32_t status = tb.apb_read(QF_CFG_STATUS_OFFSET);
    tb.checker().check(!field(status, QF_CFG_STATUS_MATCH_MASK, QF_CFG_STATUS_MATCH_LSB),
                       "MATCH reads 1 with ST_MOVE.%s changed in the shadow", f.name);
    tb.checker().check(flow::apply_config(tb), "ST_MOVE.%s not applied", f.name);
    const uint32_t back = tb.apb_read(QF_ST_MOVE_OFFSET);
    tb.checker().check((back & f.mask) == (move_changed & f.mask), "ST_MOVE.%s reads 0x%X after the apply, written 0x%X",
                       f.name, field(back, f.mask, f.lsb), field(move_changed, f.mask, f.lsb));
    tb.checker().check(tb.apb_read(QF_CFG_STATUS_OFFSET) == QF_CFG_STATUS_MATCH_MASK,
                       "no MATCH after applying ST_MOVE.%s", f.name);
    write_reg(tb, QF_ST_MOVE_OFFSET, move_original);
    tb.checker().check(flow::apply_config(tb), "ST_MOVE.%s not restored", f.name);
  }
  tb.checker().progress("ST_MOVE fields held in the shadow until applied");
}

// An apply that clamps the abort hold still reads back the written value and MATCH
QF_TEST(regs_clamp) {
  tb.reset();
  const uint32_t hold = tb.apb_read(QF_PASS_HOLD_OFFSET);
  const uint32_t ramp = tb.apb_read(QF_INJ_RAMP_OFFSET);
  const uint32_t entry = 3;
  const uint32_t abort = 9;
  write_reg(tb, QF_PASS_HOLD_OFFSET, (hold & ~QF_PASS_HOLD_ENTRY_HOLD_MASK) | entry << QF_PASS_HOLD_ENTRY_HOLD_LSB);
  write_reg(tb, QF_INJ_RAMP_OFFSET, (ramp & ~QF_INJ_RAMP_ABORT_HOLD_MASK) | abort << QF_INJ_RAMP_ABORT_HOLD_LSB);
  tb.checker().check(flow::apply_config(tb), "configuration with abort hold %u over entry hold %u not applied", abort,
                     entry);
  const uint32_t status = tb.apb_read(QF_CFG_STATUS_OFFSET);
  const uint32_t back = field(tb.apb_read(QF_INJ_RAMP_OFFSET), QF_INJ_RAMP_ABORT_HOLD_MASK, QF_INJ_RAMP_ABORT_HOLD_LSB);
  tb.checker().progress("after the apply: CFG_STATUS 0x%X, ABORT_HOLD reads %u", status, back);
  tb.checker().check(back == abort, "ABORT_HOLD reads %u after the apply, written %u", back, abort);
  tb.checker().check(status == QF_CFG_STATUS_MATCH_MASK, "CFG_STATUS 0x%X after a clamping apply, expected MATCH only",
                     status);

  // Raising the entry hold in the shadow leaves the active pair behind until the next apply
  write_reg(tb, QF_PASS_HOLD_OFFSET, (hold & ~QF_PASS_HOLD_ENTRY_HOLD_MASK) | 12u << QF_PASS_HOLD_ENTRY_HOLD_LSB);
  tb.checker().check(!field(tb.apb_read(QF_CFG_STATUS_OFFSET), QF_CFG_STATUS_MATCH_MASK, QF_CFG_STATUS_MATCH_LSB),
                     "MATCH reads 1 with a new entry hold in the shadow");
  tb.checker().check(flow::apply_config(tb), "raised entry hold not applied");
  tb.checker().check(tb.apb_read(QF_CFG_STATUS_OFFSET) == QF_CFG_STATUS_MATCH_MASK, "no MATCH after the second apply");
}

// Reading the low word of the time latches the high word
QF_TEST(regs_latch) {
  tb.reset();
  tb.step(1000);
  uint32_t last = 0;
  for (int i = 0; i < 8; ++i) {
    const uint64_t cycle = tb.cycle();
    const uint32_t low = tb.apb_read(QF_TIME_LO_OFFSET);
    tb.step(97 * i);
    const uint32_t high = tb.apb_read(QF_TIME_HI_OFFSET);
    tb.checker().check(high == 0, "time high word %u below 2^32 ticks", high);
    tb.checker().check(low > last && low >= cycle - 4 && low <= cycle + 4, "time low word %u read in cycle %llu", low,
                       static_cast<unsigned long long>(cycle));
    last = low;
  }
}

// Interrupt causes latch, gate the pin through the applied enable, and clear on a written one
QF_TEST(regs_irq) {
  Scene scene = Scene::clean(tb.rng(), 0.0);
  const double period = stim::kCarrierCyclesPerBit / stim::kCarrierHz * 1e9;
  scene.setup.field_off_ns = scene.setup.start_ns + 300 * period;
  scene.start(tb);
  tb.reset();
  tb.set_ready_probability(0.0);
  const uint32_t both = QF_IRQ_STATUS_RECORD_MASK | QF_IRQ_STATUS_PASSAGE_MASK;

  // A written enable acts at once, without an apply
  write_reg(tb, QF_IRQ_ENABLE_OFFSET, QF_IRQ_STATUS_RECORD_MASK);
  tb.checker().check(tb.apb_read(QF_IRQ_ENABLE_OFFSET) == QF_IRQ_STATUS_RECORD_MASK, "interrupt enable not written");

  // The passage entry builds a record and raises both causes
  const bool raised = tb.step_until([&] { return (tb.apb_read(QF_IRQ_STATUS_OFFSET) & both) == both; }, 200000);
  tb.checker().check(raised, "record and passage causes not raised");
  tb.step(2);
  tb.checker().check(tb.dut().irq_o, "interrupt pin low with the record cause set and enabled");

  // Writing zero leaves the cause, writing one clears only that cause
  write_reg(tb, QF_IRQ_STATUS_OFFSET, 0);
  tb.checker().check(tb.apb_read(QF_IRQ_STATUS_OFFSET) & QF_IRQ_STATUS_RECORD_MASK, "record cause cleared by a zero");
  write_reg(tb, QF_IRQ_STATUS_OFFSET, QF_IRQ_STATUS_RECORD_MASK);
  const uint32_t after = tb.apb_read(QF_IRQ_STATUS_OFFSET);
  tb.checker().check(!(after & QF_IRQ_STATUS_RECORD_MASK), "record cause not cleared by a one");
  tb.checker().check(after & QF_IRQ_STATUS_PASSAGE_MASK, "clearing the record cause cleared the passage cause");
  tb.step(2);
  tb.checker().check(!tb.dut().irq_o, "interrupt pin high with only a disabled cause set");

  // An enable written during the passage acts at once and raises no apply request
  write_reg(tb, QF_IRQ_ENABLE_OFFSET, QF_IRQ_STATUS_PASSAGE_MASK);
  tb.step(2);
  const uint32_t pass = tb.apb_read(QF_PASS_STATUS_OFFSET);
  const uint32_t pending = tb.apb_read(QF_CFG_STATUS_OFFSET);
  const uint32_t causes_now = tb.apb_read(QF_IRQ_STATUS_OFFSET);
  tb.checker().progress("inside the passage: PASS_STATUS 0x%08X CFG_STATUS 0x%08X IRQ_STATUS 0x%02X irq %d", pass,
                        pending, causes_now, tb.dut().irq_o);
  tb.checker().check(field(pass, QF_PASS_STATUS_ACTIVE_MASK, QF_PASS_STATUS_ACTIVE_LSB), "passage not active");
  tb.checker().check(tb.dut().irq_o, "passage enable did not act at once inside the passage");
  tb.checker().check(!field(pending, QF_CFG_STATUS_APPLY_PENDING_MASK, QF_CFG_STATUS_APPLY_PENDING_LSB),
                     "interrupt enable raised an apply request");

  // Clearing every cause drops the pin
  write_reg(tb, QF_IRQ_STATUS_OFFSET, 0xFF);
  tb.step(2);
  tb.checker().check(!tb.dut().irq_o, "interrupt pin high after every cause cleared");
  tb.checker().check((tb.apb_read(QF_IRQ_STATUS_OFFSET) & both) == 0, "causes still set after clearing");
}

}  // namespace
}  // namespace qf::flow
