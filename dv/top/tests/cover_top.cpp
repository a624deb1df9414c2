// Rare cases at the top level

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <map>
#include <memory>
#include <set>
#include <vector>

#include "Vqf_top.h"
#include "tests/monitor_common.h"

namespace qf::cover {
namespace {

using flow::field;
using flow::mask_text;
using flow::write_reg;
namespace mon = tlm::mon;

constexpr uint64_t kDrainCycles = 40000;
constexpr uint64_t kWindowCycles = 4096 * kCyclesPerStrobe;
constexpr double kCentreShare = 0.005;

inline unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

// Step to a cycle exactly, so that the next APB call starts its setup phase there
void step_to(Harness& tb, uint64_t cycle) {
  if (!tb.checker().check(cycle >= tb.cycle(), "step to cycle %llu from %llu", ull(cycle), ull(tb.cycle()))) return;
  if (cycle > tb.cycle() + 1000) flow::run(tb, cycle - 1000 - tb.cycle(), "stepping");
  tb.step(cycle - tb.cycle());
}

// A channel without a field: no carrier, only the ADC's own noise, so the word is not frozen
void silence_field(flow::Scene& scene, int channel) {
  scene.setup.channel[channel].amplitude = 0.0;
  scene.setup.channel[channel].floor_rms = 1.0;
}

// First cycle from now in which a DUT pin is high
class RiseWatch {
 public:
  RiseWatch(Harness& tb, std::function<bool(Vqf_top&)> pin) : pin_(std::move(pin)) {
    tb.add_monitor([this](Harness& h) {
      const bool level = pin_(h.dut());
      if (level && !last_ && armed_ && rise_ == 0) rise_ = h.cycle();
      last_ = level;
    });
  }
  void arm() {
    armed_ = true;
    rise_ = 0;
  }
  uint64_t rise() const { return rise_; }

 private:
  std::function<bool(Vqf_top&)> pin_;
  bool last_ = false;
  bool armed_ = false;
  uint64_t rise_ = 0;
};

// Telegram records against the model
void compare_all(Harness& tb, flow::Scene& scene, const std::vector<Record>& records, const tlm::Prediction& prediction,
                 double tolerance) {
  const auto accepted = prediction.accepted();
  flow::Compare compare;
  compare.stamp_tolerance = tolerance;
  compare.check_odometer = false;
  flow::compare_telegrams(tb, scene, records, accepted, {}, compare);
  flow::check_all_delivered(tb, accepted, compare);
}

// A stuck ADC bit on one channel from the start of a window in mid-passage. The window result
// flags exactly that bit, the ADC count latches FaultAdc of the channel at the reset limit of 1,
// the channel turns unhealthy and leaves the vote, and the others keep delivering.
QF_TEST(cover_stuck_bit) {
  tb.set_cycle_limit(4'000'000);
  const int stuck = static_cast<int>(tb.args().value("channel", 1));
  const int bit = static_cast<int>(tb.args().value("bit", 5));
  const uint64_t window = 20;
  const uint64_t fault_from = window * kWindowCycles;
  flow::Scene scene = flow::Scene::clean(tb.rng(), 1500.0);
  montest::end_after(scene, 3);
  stim::ChannelSetup& channel = scene.setup.channel[stuck];
  channel.fault = stim::Fault::StuckBit;
  channel.stuck_bit = bit;
  channel.stuck_value = 1;
  channel.fault_start_ns = (double(fault_from) - 5.0) * kTickNs;
  scene.start(tb);
  tb.reset();
  montest::StreamWatch stream(tb);
  RiseWatch irq(tb, [](Vqf_top& dut) { return dut.irq_o != 0; });
  scene.time_offset = flow::measure_time_offset(tb);
  flow::Invariants invariants(tb);
  write_reg(tb, QF_IRQ_ENABLE_OFFSET, QF_IRQ_STATUS_FAULT_MASK);
  irq.arm();
  tb.checker().progress("channel %d bit %d stuck at 1 from cycle %llu (window %llu)", stuck, bit, ull(fault_from),
                        ull(window));

  // Time the window result and the fault from the strobe of the window's last sample
  const uint64_t last_strobe = (window + 1) * kWindowCycles - kCyclesPerStrobe;
  const uint64_t status_at = last_strobe + 4;
  const uint64_t fault_at = status_at + 2;
  step_to(tb, status_at - 1);
  const uint32_t before = tb.apb_read(QF_FE_STATUS_OFFSET(stuck));
  tb.checker().check(field(before, QF_FE_STATUS_STUCK_MASK_MASK, QF_FE_STATUS_STUCK_MASK_LSB) == 0,
                     "stuck mask 0x%03X before the window ends",
                     field(before, QF_FE_STATUS_STUCK_MASK_MASK, QF_FE_STATUS_STUCK_MASK_LSB));
  step_to(tb, fault_at - 1);
  const uint32_t fault_before = tb.apb_read(QF_FAULT_OFFSET);
  const uint32_t fault_after = tb.apb_read(QF_FAULT_OFFSET);
  tb.checker().progress("FAULT %08X in cycle %llu, %08X in cycle %llu", fault_before, ull(fault_at - 1), fault_after,
                        ull(fault_at + 1));
  tb.checker().check(fault_before == 0 && fault_after == mon::chan_bit(stuck, mon::kAdc),
                     "FAULT %08X then %08X around cycle %llu, expected 0 then %08X", fault_before, fault_after,
                     ull(fault_at), mon::chan_bit(stuck, mon::kAdc));
  tb.step(8);
  tb.checker().progress("irq_o rose in cycle %llu, expected %llu", ull(irq.rise()), ull(fault_at + 2));
  tb.checker().check(irq.rise() == fault_at + 2, "irq_o for the FAULT cause rose in cycle %llu, expected %llu",
                     ull(irq.rise()), ull(fault_at + 2));

  // Read every channel's front-end status while the field still spans the stuck bit
  for (int c = 0; c < kChannels; ++c) {
    const uint32_t status = tb.apb_read(QF_FE_STATUS_OFFSET(c));
    const unsigned mask = field(status, QF_FE_STATUS_STUCK_MASK_MASK, QF_FE_STATUS_STUCK_MASK_LSB);
    const bool frozen = field(status, QF_FE_STATUS_FROZEN_MASK, QF_FE_STATUS_FROZEN_LSB);
    const bool clip = field(status, QF_FE_STATUS_CLIP_FAULT_MASK, QF_FE_STATUS_CLIP_FAULT_LSB);
    const unsigned want = c == stuck ? 1u << bit : 0u;
    tb.checker().check(mask == want && !frozen && !clip, "channel %d: stuck mask 0x%03X frozen %d clip %d, expected 0x%03X",
                       c, mask, frozen, clip, want);
  }
  const uint32_t irq_status = tb.apb_read(QF_IRQ_STATUS_OFFSET);
  tb.checker().check((irq_status & QF_IRQ_STATUS_ADC_FAULT_MASK) && (irq_status & QF_IRQ_STATUS_FAULT_MASK),
                     "IRQ_STATUS 0x%03X, expected ADC_FAULT and FAULT", irq_status);

  // Run the field out, with the stuck channel out of every vote decided after the fault
  flow::run_until(tb, flow::ns_to_cycle(scene.generator->field_off_ns()) + kDrainCycles, "stuck bit");
  flow::drain(tb, 400000);
  const std::vector<Record> records = flow::collect(tb, invariants);
  scene.decide_all(scene.generator->field_off_ns());
  const double unhealthy_ns = double(fault_at) * kTickNs;
  scene.last_bit[stuck] = scene.bit_at(unhealthy_ns) - 1;
  scene.stopped[stuck] = true;
  const tlm::Prediction prediction = scene.predict();
  const auto accepted = prediction.accepted();
  tb.checker().check(accepted.size() == 3, "model accepts %zu telegrams, expected 3", accepted.size());
  compare_all(tb, scene, records, prediction, 1.0);
  size_t after_fault = 0;
  for (const Record& record : records) {
    if (!record.is_telegram() || record.last_cycle < fault_at) continue;
    ++after_fault;
    tb.checker().check(!(record.member() >> stuck & 1u) && !(record.outlier() >> stuck & 1u),
                       "record %u: unhealthy channel %d joined (member %s outlier %s)", record.sequence(), stuck,
                       mask_text(record.member()).c_str(), mask_text(record.outlier()).c_str());
  }
  tb.checker().check(after_fault == 2, "%zu telegram records after the fault, expected 2", after_fault);
  const unsigned lost = field(tb.apb_read(QF_VOTE_LOST_OFFSET), QF_VOTE_LOST_COUNT_MASK, QF_VOTE_LOST_COUNT_LSB);
  tb.checker().check(lost == 0, "VOTE_LOST %u, the unhealthy channel's completions are not counted", lost);

  // Replay the monitor model over the same inputs
  montest::Replay replay(montest::reset_config());
  replay.adc_fault(status_at, stuck);
  const auto open = montest::field_window(scene);
  for (int c = 0; c < kChannels; ++c) replay.open(c, open.first, open.second);
  replay.active(open.first, open.second);
  montest::add_votes(replay, scene, prediction);
  for (const auto& end : stream.ends()) replay.record(end);
  const montest::HostView view = montest::read_monitor(tb);
  const tlm::MonitorOutputs& want = replay.run_to(tb.cycle());
  montest::check_view(tb, view, want, "after the field");
  tb.checker().check(want.fault == mon::chan_bit(stuck, mon::kAdc) && want.healthy == (7u & ~(1u << stuck)),
                     "model: fault %08X healthy %s", want.fault, mask_text(want.healthy).c_str());
}

// A write of 1 to IRQ_STATUS.ADC_FAULT in the cycle in which a dropped strobe sets it. The
// strobe's event cycle comes from the interrupt pin, and writes two cycles either side of it show
// that only a clear after the event wins.
QF_TEST(cover_irq_clear) {
  tb.set_cycle_limit(200'000);
  auto extra = std::make_shared<std::set<uint64_t>>();
  tb.set_strobe_schedule([extra](uint64_t cycle) { return cycle % kCyclesPerStrobe == 0 || extra->count(cycle); });
  tb.reset();
  RiseWatch irq(tb, [](Vqf_top& dut) { return dut.irq_o != 0; });
  flow::measure_time_offset(tb);
  write_reg(tb, QF_IRQ_ENABLE_OFFSET, QF_IRQ_STATUS_ADC_FAULT_MASK);
  const uint32_t bit = QF_IRQ_STATUS_ADC_FAULT_MASK;
  unsigned drops = 0;

  // Clear the cause and check that it reads 0
  auto clear = [&](const char* when) {
    tb.step(40);
    write_reg(tb, QF_IRQ_STATUS_OFFSET, bit);
    tb.step(4);
    const uint32_t status = tb.apb_read(QF_IRQ_STATUS_OFFSET);
    tb.checker().check(!(status & bit) && !tb.dut().irq_o, "%s: ADC_FAULT %u and irq_o %d after the clear", when,
                       status & bit ? 1u : 0u, tb.dut().irq_o);
  };

  // Find the event cycle of a strobe dropped in cycle t from the pin: set at the end of the
  // event cycle, irq_o one cycle after the bit reads 1
  const uint64_t t0 = (tb.cycle() / 10 + 20) * 10 + 5;
  extra->insert(t0);
  ++drops;
  irq.arm();
  tb.step(t0 + 40 - tb.cycle());
  const uint64_t event_lag = irq.rise() - 2 - t0;
  tb.checker().progress("strobe dropped in cycle %llu, irq_o from %llu, event %llu cycles after the strobe", ull(t0),
                        ull(irq.rise()), ull(event_lag));
  if (!tb.checker().check(irq.rise() > t0 && event_lag == 1,
                          "irq_o rose in cycle %llu for a strobe dropped in %llu, expected %llu", ull(irq.rise()),
                          ull(t0), ull(t0 + 3)))
    return;

  // Read the bit in the event cycle and in the cycle after it
  for (int offset = 0; offset < 2; ++offset) {
    clear("before the read trial");
    const uint64_t t = (tb.cycle() / 10 + 20) * 10 + 5;
    extra->insert(t);
    ++drops;
    step_to(tb, t + event_lag + offset);
    const uint32_t status = tb.apb_read(QF_IRQ_STATUS_OFFSET);
    const bool want = offset == 1;
    tb.checker().check(bool(status & bit) == want, "read %d cycles after the event: ADC_FAULT %d, expected %d", offset,
                       bool(status & bit), want);
  }

  // Write 1 at every distance from -2 to +2 cycles of the event
  for (int distance = -2; distance <= 2; ++distance) {
    clear("before the write trial");
    const uint64_t setup = (tb.cycle() / 10 + 20) * 10 + 5 + 1;
    const uint64_t access = setup + 1;
    const uint64_t event = access + distance;
    const uint64_t strobe = event - event_lag;
    extra->insert(strobe);
    ++drops;
    step_to(tb, setup);
    write_reg(tb, QF_IRQ_STATUS_OFFSET, bit);
    tb.step(4);
    const uint32_t status = tb.apb_read(QF_IRQ_STATUS_OFFSET);
    const bool want = distance >= 0;
    tb.checker().progress("write in cycle %llu, event in cycle %llu: ADC_FAULT %d, expected %d", ull(access), ull(event),
                          bool(status & bit), want);
    tb.checker().check(bool(status & bit) == want, "write %+d cycles from the event: ADC_FAULT %d, expected %d",
                       -distance, bool(status & bit), want);
    tb.checker().check(bool(tb.dut().irq_o) == want, "write %+d cycles from the event: irq_o %d, expected %d",
                       -distance, tb.dut().irq_o, want);
  }

  // Check that every extra strobe was dropped and counted
  for (int c = 0; c < kChannels; ++c) {
    const unsigned count = field(tb.apb_read(QF_FE_STROBE_EARLY_OFFSET(c)), QF_FE_STROBE_EARLY_COUNT_MASK,
                                 QF_FE_STROBE_EARLY_COUNT_LSB);
    tb.checker().check(count == drops, "channel %d: %u dropped strobes counted, %u sent", c, count, drops);
  }
  const uint32_t fault = tb.apb_read(QF_FAULT_OFFSET);
  tb.checker().check(fault == (1u << mon::kStrobe), "FAULT %08X, expected FaultStrobe only", fault);
}

// A passage with exactly one complete profile: one channel enabled, the others without a field.
// The exit record's centre is that channel's own centre.
QF_TEST(cover_one_profile) {
  tb.set_cycle_limit(5'000'000);
  const int only = static_cast<int>(tb.args().value("channel", 0));
  flow::Scene scene = flow::Scene::clean(tb.rng(), -2500.0);
  scene.setup.speed_kmh = 400.0;
  for (int c = 0; c < kChannels; ++c)
    if (c != only) silence_field(scene, c);
  scene.start(tb);
  tb.reset();
  scene.time_offset = flow::measure_time_offset(tb);
  flow::Invariants invariants(tb);

  // Enable one channel and turn the watchdog off, so that only the passage rules act
  write_reg(tb, QF_CHAN_ENABLE_OFFSET, 1u << only);
  write_reg(tb, QF_MON_WATCHDOG_OFFSET, 0);
  tb.checker().check(flow::apply_config(tb), "configuration not applied");
  tb.checker().progress("channel %d alone, contact %.3f ms from cycle %llu", only, scene.generator->contact_ns() * 1e-6,
                        ull(flow::ns_to_cycle(scene.generator->field_on_ns())));

  flow::run_until(tb, flow::ns_to_cycle(scene.generator->field_off_ns()) + kDrainCycles, "passage");
  flow::drain(tb, 200000);
  const std::vector<Record> records = flow::collect(tb, invariants);

  // Check the entry and exit records of the one member
  std::vector<const Record*> entries, exits;
  for (const Record& record : records) {
    if (record.type() == tlm::kRecPassEntry) entries.push_back(&record);
    if (record.type() == tlm::kRecPassExit) exits.push_back(&record);
    tb.checker().check(!record.is_telegram(), "record %u: telegram record with one channel enabled", record.sequence());
  }
  tb.checker().check(entries.size() == 1 && exits.size() == 1, "%zu entry and %zu exit records, expected one each",
                     entries.size(), exits.size());
  const unsigned member = 1u << only;
  if (!entries.empty())
    tb.checker().check(entries[0]->member() == member, "entry record: member %s, expected %s",
                       mask_text(entries[0]->member()).c_str(), mask_text(member).c_str());
  if (!exits.empty()) {
    const Record& exit = *exits[0];
    tb.checker().check(exit.member() == member && exit.agree() == member && (exit.flags() & 1u),
                       "exit record: member %s agree %s flags %u, expected %s %s and the centre flag",
                       mask_text(exit.member()).c_str(), mask_text(exit.agree()).c_str(), exit.flags(),
                       mask_text(member).c_str(), mask_text(member).c_str());
    for (int c = 0; c < kChannels; ++c)
      if (c != only)
        tb.checker().check(exit.passage_channel_time(c) == 0, "exit record: centre %llu for channel %d",
                           ull(exit.passage_channel_time(c)), c);
    tb.checker().check(exit.passage_centre() == exit.passage_channel_time(only) && exit.passage_centre() != 0,
                       "exit record: fused centre %llu, channel %d centre %llu", ull(exit.passage_centre()), only,
                       ull(exit.passage_channel_time(only)));
    const double error_ns =
        (double(int64_t(exit.passage_centre()) + scene.time_offset)) * kTickNs - scene.generator->centre_ns();
    const double share = error_ns / scene.generator->contact_ns();
    tb.checker().progress("centre error %+.1f ns, %+.4f %% of the contact", error_ns, 100.0 * share);
    tb.checker().check(std::fabs(share) <= kCentreShare, "centre error %+.4f %% of the contact", 100.0 * share);
  }

  // Check the other outcomes. No telegram can be accepted, the passage check finds nothing, and
  // one enabled channel is fewer than two, so the safe state is requested.
  const uint32_t counts = tb.apb_read(QF_VOTE_COUNT_OFFSET);
  const unsigned accepted = field(counts, QF_VOTE_COUNT_ACCEPTED_MASK, QF_VOTE_COUNT_ACCEPTED_LSB);
  const unsigned rejected = field(counts, QF_VOTE_COUNT_REJECTED_MASK, QF_VOTE_COUNT_REJECTED_LSB);
  tb.checker().progress("votes: %u accepted, %u rejected", accepted, rejected);
  tb.checker().check(accepted == 0 && rejected > 0, "%u accepted and %u rejected groups, expected none and some",
                     accepted, rejected);
  const uint32_t passage = tb.apb_read(QF_PASS_STATUS_OFFSET);
  tb.checker().check(field(passage, QF_PASS_STATUS_COUNT_MASK, QF_PASS_STATUS_COUNT_LSB) == 1 &&
                         !(passage & QF_PASS_STATUS_ACTIVE_MASK),
                     "PASS_STATUS 0x%08X, expected one passage and none active", passage);
  const montest::HostView view = montest::read_monitor(tb);
  tb.checker().check(view.fault == 0, "FAULT %08X, expected 0", view.fault);
  tb.checker().check(view.safe_state && tb.dut().safe_state_o, "safe state %d with one enabled channel",
                     view.safe_state);
}

// Telegram and passage exit records offered in the same cycle. The vote window sets the cycle in
// which the last telegram's record is offered, because the silent third channel never joins, while
// the exit record keeps its cycle. Each run resets the block and replays the same field.
struct SourcesRun {
  uint64_t telegram_first = 0;
  uint64_t passage_first = 0;
  unsigned telegram_sequence = 0;
  unsigned passage_sequence = 0;
  int64_t telegram_lag = -1;  // first stream word after the RECORD interrupt, -1 when not measured
  int64_t passage_lag = -1;
  bool complete = false;
  bool telegram_first_out() const { return passage_sequence == ((telegram_sequence + 1) & 0xFFFF); }
};

SourcesRun run_sources(Harness& tb, const stim::Setup& setup, uint32_t window) {
  SourcesRun out;
  flow::Scene scene;
  scene.setup = setup;
  scene.start(tb);
  tb.reset();
  tb.records().clear();
  scene.time_offset = flow::measure_time_offset(tb);
  flow::Invariants invariants(tb);
  write_reg(tb, QF_VOTE_CFG_OFFSET, window << QF_VOTE_CFG_WINDOW_CYCLES_LSB |
                                        QF_VOTE_CFG_JOIN_TOLERANCE_RESET << QF_VOTE_CFG_JOIN_TOLERANCE_LSB);
  tb.checker().check(flow::apply_config(tb), "vote window not applied");

  // Note every RECORD interrupt and clear it at once, so that records far apart each show one
  write_reg(tb, QF_IRQ_ENABLE_OFFSET, QF_IRQ_STATUS_RECORD_MASK);
  auto rises = std::make_shared<std::vector<uint64_t>>();
  auto last = std::make_shared<bool>(false);
  tb.add_monitor([rises, last](Harness& h) {
    const bool level = h.dut().irq_o;
    if (level && !*last) rises->push_back(h.cycle());
    *last = level;
  });
  const uint64_t end = flow::ns_to_cycle(scene.generator->field_off_ns()) + kDrainCycles;
  while (tb.cycle() < end) {
    tb.step(std::min<uint64_t>(64, end - tb.cycle()));
    if (tb.dut().irq_o) write_reg(tb, QF_IRQ_STATUS_OFFSET, QF_IRQ_STATUS_RECORD_MASK);
    if (tb.cycle() % 250000 < 66) tb.checker().progress("window %u: cycle %llu", window, ull(tb.cycle()));
  }
  flow::drain(tb, 100000);
  const std::vector<Record> records = flow::collect(tb, invariants);
  auto lag_of = [&](const Record& record) -> int64_t {
    uint64_t rise = 0;
    for (uint64_t cycle : *rises)
      if (cycle <= record.first_cycle) rise = cycle;
    return rise ? int64_t(record.first_cycle - rise) : -1;
  };
  const Record* telegram = nullptr;
  const Record* exit = nullptr;
  for (const Record& record : records) {
    if (record.type() == tlm::kRecTelegram) telegram = &record;
    if (record.type() == tlm::kRecPassExit) exit = &record;
  }
  if (!tb.checker().check(telegram && exit, "window %u: telegram record %d, exit record %d", window, telegram != nullptr,
                          exit != nullptr))
    return out;
  tb.checker().check(telegram->member() == 3 && telegram->agree() == 3, "window %u: last telegram member %s agree %s",
                     window, mask_text(telegram->member()).c_str(), mask_text(telegram->agree()).c_str());
  if (telegram->first_cycle + 200 < exit->first_cycle || exit->first_cycle + 200 < telegram->first_cycle) {
    out.telegram_lag = lag_of(*telegram);
    out.passage_lag = lag_of(*exit);
    tb.checker().progress("window %u: first stream word %lld cycles after the RECORD interrupt for the telegram, %lld "
                          "for the exit record", window, static_cast<long long>(out.telegram_lag),
                          static_cast<long long>(out.passage_lag));
  }
  out.telegram_first = telegram->first_cycle;
  out.passage_first = exit->first_cycle;
  out.telegram_sequence = telegram->sequence();
  out.passage_sequence = exit->sequence();
  out.complete = true;
  tb.checker().check(out.telegram_first_out() || telegram->sequence() == ((exit->sequence() + 1) & 0xFFFF),
                     "window %u: telegram record %u and exit record %u not adjacent", window, out.telegram_sequence,
                     out.passage_sequence);
  tb.checker().progress("window %u: telegram record %u from cycle %llu, exit record %u from cycle %llu", window,
                        out.telegram_sequence, ull(out.telegram_first), out.passage_sequence, ull(out.passage_first));
  return out;
}

// The turn of the order is the last window at which the voter still offers no later than the
// fusion, so the two offer in the same cycle there. A window of 0 runs the search; a window given
// with +window runs that one alone, so that a counted build shows where the cover point is hit.
QF_TEST(cover_sources_together) {
  tb.set_cycle_limit(30'000'000);
  const int silent = 2;
  flow::Scene scene = flow::Scene::clean(tb.rng(), 2000.0);
  montest::end_after(scene, 1);
  scene.setup.field_off_ns -= flow::bit_period_ns(scene.setup.carrier_offset_hz);
  silence_field(scene, silent);
  const long long only = tb.args().value("window", 0);
  if (only > 0) {
    const SourcesRun run = run_sources(tb, scene.setup, uint32_t(only));
    tb.checker().progress("window %lld: %s record first", only, run.telegram_first_out() ? "telegram" : "exit");
    return;
  }

  // Calibrate on two windows far below the meeting
  const uint32_t low = 600;
  const SourcesRun first = run_sources(tb, scene.setup, low);
  const SourcesRun second = run_sources(tb, scene.setup, low + 40);
  if (!first.complete || !second.complete) return;
  tb.checker().check(second.telegram_first == first.telegram_first + 40,
                     "telegram record moved %lld cycles for 40 more cycles of vote window",
                     static_cast<long long>(second.telegram_first) - static_cast<long long>(first.telegram_first));
  tb.checker().check(first.passage_first == second.passage_first, "exit record moved with the vote window");
  tb.checker().check(first.telegram_lag >= 0 && first.telegram_lag == first.passage_lag,
                     "the stream shows a telegram record %lld cycles after its RECORD interrupt and an exit record "
                     "%lld cycles after its own", static_cast<long long>(first.telegram_lag),
                     static_cast<long long>(first.passage_lag));

  // Estimate the meeting as if both records went one word per cycle. Idle cycles in the voter's
  // record only move the turn to a longer window.
  const int64_t gap = int64_t(first.passage_first - tlm::kPassageRecordWords) -
                      int64_t(first.telegram_first - tlm::kTelegramRecordWords);
  const int64_t meet = int64_t(low) + gap;
  tb.checker().progress("without idle cycles the records would meet at window %lld", static_cast<long long>(meet));
  if (!tb.checker().check(meet > low && meet + 512 < 65536, "meeting window %lld out of range",
                          static_cast<long long>(meet)))
    return;

  // Search the turn between a window where the telegram leads and one where the exit record leads
  std::map<int64_t, SourcesRun> runs;
  auto probe = [&](int64_t window) -> const SourcesRun& {
    auto found = runs.find(window);
    if (found == runs.end()) found = runs.emplace(window, run_sources(tb, scene.setup, uint32_t(window))).first;
    tb.checker().progress("window %lld: %s record first", static_cast<long long>(window),
                          found->second.telegram_first_out() ? "telegram" : "exit");
    return found->second;
  };
  int64_t lead = meet - 1;
  int64_t follow = meet + 256;
  if (!tb.checker().check(probe(lead).telegram_first_out(), "exit record first already at window %lld",
                          static_cast<long long>(lead)))
    return;
  if (!tb.checker().check(!probe(follow).telegram_first_out(), "telegram record still first at window %lld",
                          static_cast<long long>(follow)))
    return;
  while (follow - lead > 1) {
    const int64_t middle = (lead + follow) / 2;
    (probe(middle).telegram_first_out() ? lead : follow) = middle;
  }
  tb.checker().progress("telegram record first up to window %lld, %lld cycles after the meeting without idle cycles",
                        static_cast<long long>(lead), static_cast<long long>(lead - meet));

  // Check that at the turn the telegram leads and the exit record streams right behind it
  const SourcesRun& together = probe(lead);
  tb.checker().check(together.passage_first == together.telegram_first + tlm::kTelegramRecordWords,
                     "window %lld: exit record from cycle %llu, expected %llu behind the telegram record",
                     static_cast<long long>(lead), ull(together.passage_first),
                     ull(together.telegram_first + tlm::kTelegramRecordWords));

  // Check that one window later the fusion leads and its record keeps the cycle it has alone
  const SourcesRun& later = probe(follow);
  tb.checker().check(later.passage_first == first.passage_first, "window %lld: exit record from cycle %llu, expected "
                     "%llu as when alone", static_cast<long long>(follow), ull(later.passage_first),
                     ull(first.passage_first));
  tb.checker().check(later.telegram_first > later.passage_first + tlm::kPassageRecordWords,
                     "window %lld: telegram record from cycle %llu, not behind the exit record from %llu",
                     static_cast<long long>(follow), ull(later.telegram_first), ull(later.passage_first));
  probe(lead - 1);
  for (const auto& [window, run] : runs)
    tb.checker().check(run.telegram_first_out() == (window <= lead), "window %lld: %s record first, expected the %s",
                       static_cast<long long>(window), run.telegram_first_out() ? "telegram" : "exit",
                       window <= lead ? "telegram" : "exit");
}

// A joined channel beyond the join tolerance from the group median is dropped as an outlier and
// reported in the header and VOTE_CLASS. Part 0 delays channel 2 by 5.25 bits on air, part 1
// configures 3,360 ticks of analog delay on channel 0, which moves its compensated stamp early.
QF_TEST(cover_outlier) {
  tb.set_cycle_limit(4'000'000);
  const bool configured = tb.args().part == 1;
  const int outlier = configured ? 0 : 2;
  flow::Scene scene = flow::Scene::clean(tb.rng(), 1000.0);
  const double period = flow::bit_period_ns(scene.setup.carrier_offset_hz);
  const double skew_ticks = 3360.0;
  montest::end_after(scene, 3);
  if (configured) {
    scene.uncompensated_ns[outlier] = -skew_ticks * kTickNs;
  } else {
    scene.setup.channel[outlier].delay_ns = 5.25 * period;
    scene.uncompensated_ns[outlier] = 5.25 * period;
    scene.setup.field_off_ns += 6 * period;
  }
  scene.start(tb);
  tb.reset();
  montest::StreamWatch stream(tb);
  scene.time_offset = flow::measure_time_offset(tb);
  flow::Invariants invariants(tb);
  if (configured) {
    write_reg(tb, QF_CHAN_DELAY_OFFSET(outlier), uint32_t(skew_ticks) << QF_CHAN_DELAY_ANALOG_LSB);
    tb.checker().check(flow::apply_config(tb), "analog delay not applied");
  }
  tb.checker().progress("channel %d %s by %.0f ticks", outlier, configured ? "compensated early" : "late on air",
                        configured ? skew_ticks : 5.25 * period / kTickNs);

  flow::run_until(tb, flow::ns_to_cycle(scene.generator->field_off_ns()) + kDrainCycles, "skewed");
  flow::drain(tb, 400000);
  const std::vector<Record> records = flow::collect(tb, invariants);
  scene.decide_all(scene.generator->field_off_ns() - (configured ? 0.0 : 6 * period));
  const tlm::Prediction prediction = scene.predict();
  const auto accepted = prediction.accepted();
  const unsigned others = 7u & ~(1u << outlier);
  size_t dropped = 0;
  for (const tlm::VoteResult* vote : accepted) {
    tb.checker().check(vote->outlier == (1u << outlier) && vote->member == others,
                       "model: member %s outlier %s, expected %s %s", mask_text(vote->member).c_str(),
                       mask_text(vote->outlier).c_str(), mask_text(others).c_str(), mask_text(1u << outlier).c_str());
    dropped += vote->outlier != 0;
  }
  tb.checker().check(accepted.size() == 3, "model accepts %zu telegrams, expected 3", accepted.size());
  compare_all(tb, scene, records, prediction, 1.0);

  // Check the headers, and that the outlier's own stamp stays in the record
  for (const Record& record : records) {
    if (!record.is_telegram()) continue;
    tb.checker().check(record.outlier() == (1u << outlier) && record.member() == others && record.agree() == others,
                       "record %u: member %s agree %s outlier %s", record.sequence(), mask_text(record.member()).c_str(),
                       mask_text(record.agree()).c_str(), mask_text(record.outlier()).c_str());
    const int64_t apart = int64_t(record.channel_stamp(outlier)) - int64_t(record.fused_stamp());
    tb.checker().progress("record %u: outlier stamp %+lld ticks from the fused stamp", record.sequence(),
                          static_cast<long long>(apart));
    tb.checker().check(std::llabs(apart) > 2880 && record.disagree(outlier) == 0,
                       "record %u: outlier %lld ticks from the centre with %u disagreeing bits", record.sequence(),
                       static_cast<long long>(apart), record.disagree(outlier));
  }
  const unsigned counted = field(tb.apb_read(QF_VOTE_CLASS_OFFSET), QF_VOTE_CLASS_OUTLIER_MASK,
                                 QF_VOTE_CLASS_OUTLIER_LSB);
  tb.checker().check(counted == dropped, "VOTE_CLASS.OUTLIER %u, model drops %zu", counted, dropped);

  // Check the monitor. A CRC-valid outlier is no missing copy, so every channel stays healthy.
  const montest::HostView view = montest::read_monitor(tb);
  tb.checker().check(view.fault == 0 && view.healthy == 7 && !view.safe_state,
                     "FAULT %08X healthy %s safe %d, expected a healthy receiver", view.fault,
                     mask_text(view.healthy).c_str(), view.safe_state);
  for (int c = 0; c < kChannels; ++c)
    tb.checker().check(view.level[c][mon::kCountMissing] == 0 && view.level[c][mon::kCountCrc] == 0,
                       "channel %d: missing level %u CRC level %u", c, view.level[c][mon::kCountMissing],
                       view.level[c][mon::kCountCrc]);
}

}  // namespace
}  // namespace qf::cover
