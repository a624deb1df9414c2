// Passage records and analog-path cases at the top level

#include <cmath>
#include <vector>

#include "tests/flow_common.h"
#include "Vqf_top.h"

namespace qf::flow {
namespace {

constexpr uint64_t kEnvelopeCycles = 640;
constexpr double kCentreShare = 0.005;

struct PassStatus {
  bool active = false;
  bool stopped = false;
  unsigned open = 0;
};

PassStatus read_pass(Harness& tb) {
  const uint32_t value = tb.apb_read(QF_PASS_STATUS_OFFSET);
  PassStatus status;
  status.active = field(value, QF_PASS_STATUS_ACTIVE_MASK, QF_PASS_STATUS_ACTIVE_LSB);
  status.stopped = field(value, QF_PASS_STATUS_STOPPED_MASK, QF_PASS_STATUS_STOPPED_LSB);
  status.open = field(value, QF_PASS_STATUS_CHAN_OPEN_MASK, QF_PASS_STATUS_CHAN_OPEN_LSB);
  return status;
}

std::vector<const Record*> of_type(const std::vector<Record>& records, unsigned type) {
  std::vector<const Record*> out;
  for (const Record& record : records)
    if (record.type() == type) out.push_back(&record);
  return out;
}

// A train stopped over the transponder, then moving off
QF_TEST(flow_stopped) {
  const uint32_t limit = static_cast<uint32_t>(tb.args().value("stopped_limit", 2000));
  Scene scene = Scene::clean(tb.rng(), 0.0);
  const double period = stim::kCarrierCyclesPerBit / stim::kCarrierHz * 1e9;
  scene.setup.field_off_ns = scene.setup.start_ns + (stim::kPreambleBits + 4 * stim::kTelegramBits + 4) * period;
  scene.start(tb);
  tb.reset();
  scene.time_offset = measure_time_offset(tb);
  Invariants invariants(tb);
  scene.decide_all(scene.generator->field_off_ns());

  // Shorten the stopped limit before the field arrives
  write_reg(tb, QF_PASS_STOPPED_LIMIT_OFFSET, limit);
  tb.checker().check(apply_config(tb), "stopped limit not applied");

  // Stopped while the field holds: every member has stopped, so the passage is no longer active
  const uint64_t off = ns_to_cycle(scene.generator->field_off_ns());
  run(tb, off - 20000 - tb.cycle(), "stopped");
  const PassStatus held = read_pass(tb);
  tb.checker().check(!held.active && held.stopped && held.open == 7, "before moving off: active %d stopped %d open %u",
                     held.active, held.stopped, held.open);

  // Moving off ends the passage
  run(tb, 80000, "moving off");
  const PassStatus after = read_pass(tb);
  tb.checker().check(!after.active && !after.stopped && after.open == 0, "after moving off: active %d stopped %d open %u",
                     after.active, after.stopped, after.open);
  std::vector<Record> records = collect(tb, invariants);

  // One entry, one stopped, one exit without a centre, in that order
  const auto entries = of_type(records, tlm::kRecPassEntry);
  const auto stops = of_type(records, tlm::kRecPassStopped);
  const auto exits = of_type(records, tlm::kRecPassExit);
  tb.checker().check(entries.size() == 1 && stops.size() == 1 && exits.size() == 1,
                     "%zu entry, %zu stopped and %zu exit records", entries.size(), stops.size(), exits.size());
  if (entries.size() == 1 && stops.size() == 1 && exits.size() == 1) {
    tb.checker().check(entries[0]->sequence() < stops[0]->sequence() && stops[0]->sequence() < exits[0]->sequence(),
                       "passage records out of order");
    tb.checker().check(stops[0]->passage_time() == entries[0]->passage_time(),
                       "stopped record entry time %llu, entry record %llu",
                       static_cast<unsigned long long>(stops[0]->passage_time()),
                       static_cast<unsigned long long>(entries[0]->passage_time()));
    tb.checker().check((exits[0]->flags() & 1u) == 0 && exits[0]->passage_centre() == 0 && exits[0]->agree() == 0,
                       "exit after a stop carries a centre");
    for (int c = 0; c < kChannels; ++c)
      tb.checker().check(exits[0]->passage_channel_time(c) == 0, "exit after a stop has channel %d centre %llu", c,
                         static_cast<unsigned long long>(exits[0]->passage_channel_time(c)));
    for (int c = 0; c < kChannels; ++c)
      tb.checker().check(stops[0]->passage_channel_time(c) == entries[0]->passage_channel_time(c),
                         "stopped record channel %d entry time differs from the entry record", c);
    tb.checker().check(entries[0]->member() == 7, "entry member %u", entries[0]->member());
    const double onset = scene.generator->field_on_ns() / kTickNs - double(scene.time_offset);
    tb.checker().progress("entry %llu ticks, onset %.0f ticks; exit %llu ticks, field end %.0f ticks",
                          static_cast<unsigned long long>(entries[0]->passage_time()), onset,
                          static_cast<unsigned long long>(exits[0]->passage_time()),
                          scene.generator->field_off_ns() / kTickNs);
    tb.checker().check(entries[0]->passage_time() + kEnvelopeCycles >= onset, "entry stamped before the onset");
  }

  // Telegram records still match the model
  const tlm::Prediction prediction = scene.predict();
  Compare compare;
  compare_telegrams(tb, scene, records, prediction.accepted(), {}, compare);
  check_all_delivered(tb, prediction.accepted(), compare);
}

// Channel C silent, A leaves three envelope samples before B
QF_TEST(flow_passage_split) {
  Scene scene = Scene::clean(tb.rng(), 0.0);
  scene.setup.speed_kmh = tb.args().value("speed_kmh", 400);
  const double lag_ns = 3 * kEnvelopeCycles * kTickNs;
  for (int c = 0; c < kChannels; ++c) scene.setup.channel[c].amplitude = 800.0;
  scene.setup.channel[1].delay_ns = lag_ns;
  scene.uncompensated_ns[1] = lag_ns;
  scene.setup.channel[2].fault = stim::Fault::NoSignal;
  scene.start(tb);
  tb.reset();
  scene.time_offset = measure_time_offset(tb);
  Invariants invariants(tb);
  scene.decide_all(scene.generator->field_off_ns());
  scene.silence(2);

  // Run to shortly before the field ends
  const uint64_t off = ns_to_cycle(scene.generator->field_off_ns());
  const uint64_t watch_from = off - static_cast<uint64_t>(0.3 * scene.generator->contact_ns() / kTickNs);
  run(tb, watch_from - tb.cycle(), "passage");

  // Watch the channel open states through the trailing edge
  const PassStatus before = read_pass(tb);
  tb.checker().check(before.active && before.open == 3, "on the plateau: active %d open %u", before.active,
                     before.open);
  uint64_t a_closed = 0;
  uint64_t b_closed = 0;
  uint64_t passage_closed = 0;
  bool active_seen = false;
  while (tb.cycle() < off + 40000 && !passage_closed) {
    const PassStatus status = read_pass(tb);
    active_seen |= status.active;
    if (!a_closed && !(status.open & 1u)) a_closed = tb.cycle();
    if (!b_closed && !(status.open & 2u)) b_closed = tb.cycle();
    if (active_seen && !status.active) passage_closed = tb.cycle();
  }
  tb.checker().progress("channel A closed at %llu, B at %llu, passage at %llu", static_cast<unsigned long long>(a_closed),
                        static_cast<unsigned long long>(b_closed), static_cast<unsigned long long>(passage_closed));
  tb.checker().check(active_seen, "passage not active before the trailing edge");
  tb.checker().check(a_closed && b_closed && a_closed < b_closed, "A did not close before B");
  tb.checker().check(passage_closed >= b_closed, "passage closed at %llu, before B at %llu",
                     static_cast<unsigned long long>(passage_closed), static_cast<unsigned long long>(b_closed));
  run(tb, 20000, "after the edge");
  std::vector<Record> records = collect(tb, invariants);

  // The exit record fuses A and B only
  const auto exits = of_type(records, tlm::kRecPassExit);
  if (tb.checker().check(exits.size() == 1, "%zu exit records, expected 1", exits.size())) {
    const Record& exit = *exits[0];
    tb.checker().check(exit.flags() & 1u, "centre not valid");
    tb.checker().check(exit.member() == 3 && exit.agree() == 3, "exit member %u complete %u, expected 3 and 3",
                       exit.member(), exit.agree());
    tb.checker().check(exit.passage_channel_time(2) == 0, "silent channel has centre %llu",
                       static_cast<unsigned long long>(exit.passage_channel_time(2)));
    const uint64_t a = exit.passage_channel_time(0);
    const uint64_t b = exit.passage_channel_time(1);
    const uint64_t mean = a + (b - a) / 2;
    tb.checker().check(exit.passage_centre() == mean, "fused centre %llu, mean of A and B %llu",
                       static_cast<unsigned long long>(exit.passage_centre()), static_cast<unsigned long long>(mean));

    // Centres against the truth, to the requirement's share of the contact duration
    const double truth = scene.generator->centre_ns() / kTickNs - double(scene.time_offset);
    const double allowed = kCentreShare * scene.generator->contact_ns() / kTickNs;
    const double lag = lag_ns / kTickNs;
    tb.checker().progress("centre A %llu, B %llu, truth %.0f (B %.0f), allowed %.0f", static_cast<unsigned long long>(a),
                          static_cast<unsigned long long>(b), truth, truth + lag, allowed);
    tb.checker().check(std::fabs(double(a) - truth) <= allowed, "centre of A off by %.0f ticks", double(a) - truth);
    tb.checker().check(std::fabs(double(b) - truth - lag) <= allowed, "centre of B off by %.0f ticks",
                       double(b) - truth - lag);
  }
  const auto entries = of_type(records, tlm::kRecPassEntry);
  tb.checker().check(entries.size() == 1 && entries[0]->member() == 3, "entry record with members A and B");
}

// A channel frozen at mid-code, with no stuck bit and no span
QF_TEST(flow_frozen) {
  Scene scene = Scene::clean(tb.rng(), 0.0);
  const int frozen = static_cast<int>(tb.args().value("channel", 1));
  scene.setup.channel[frozen].fault = stim::Fault::FrozenWord;
  scene.start(tb);
  tb.reset();

  // Several detection windows of 4,096 samples
  run(tb, 5 * 4096 * kCyclesPerStrobe, "frozen");
  for (int c = 0; c < kChannels; ++c) {
    const uint32_t status = tb.apb_read(QF_FE_STATUS_OFFSET(c));
    const bool flagged = field(status, QF_FE_STATUS_FROZEN_MASK, QF_FE_STATUS_FROZEN_LSB);
    tb.checker().check(flagged == (c == frozen), "channel %d frozen flag %d", c, flagged);
    tb.checker().check((status & 0xFFFu) == 0, "channel %d stuck-bit mask 0x%03X", c, status & 0xFFFu);
  }
  const uint32_t irq = tb.apb_read(QF_IRQ_STATUS_OFFSET);
  tb.checker().check(irq & QF_IRQ_STATUS_ADC_FAULT_MASK, "ADC fault cause not latched");
}

// Tuned winding: phase delay differs from group delay at the carrier
constexpr double kWindingQ = 4.0;

QF_TEST(flow_tuned) {
  Scene scene = Scene::clean(tb.rng(), static_cast<double>(tb.args().value("offset_hz", 0)));
  const double period = stim::kCarrierCyclesPerBit / (stim::kCarrierHz + scene.setup.carrier_offset_hz) * 1e9;
  scene.setup.field_off_ns = scene.setup.start_ns + (stim::kPreambleBits + 2 * stim::kTelegramBits + 4) * period;
  for (int c = 0; c < kChannels; ++c) scene.setup.path[c] = stim::AnalogPath::butterworth_with_winding(4, 11.0e6, kWindingQ);
  scene.start(tb);
  tb.reset();
  scene.time_offset = measure_time_offset(tb);
  Invariants invariants(tb);
  scene.decide_all(scene.generator->field_off_ns());

  // Configure each channel's delays from the path
  const auto& path = scene.setup.path[0];
  const double group_ns = path.group_delay_ns(stim::kCarrierHz);
  const double phase_ns = path.phase_delay_ns(stim::kCarrierHz);
  tb.checker().progress("group delay %.1f ns, phase delay %.1f ns", group_ns, phase_ns);
  const uint32_t analog = static_cast<uint32_t>(std::lround(group_ns / kTickNs)) & 0xFFFF;
  const uint32_t phase = static_cast<uint32_t>(std::lround(phase_ns / kTickNs)) & 0xFFFF;
  for (int c = 0; c < kChannels; ++c)
    write_reg(tb, QF_CHAN_DELAY_OFFSET(c), analog << QF_CHAN_DELAY_ANALOG_LSB | phase << QF_CHAN_DELAY_PHASE_LSB);

  // A reversal's envelope through the winding crosses zero at ln 2 of the winding's group delay
  // (2Q/w0), while the low-pass crosses at its own group delay, so the crossings lead by the rest
  const double winding_ns = 2.0 * kWindingQ / (2.0 * M_PI * stim::kCarrierHz) * 1e9;
  const uint32_t crossing = static_cast<uint32_t>(std::lround(winding_ns * (1.0 - std::log(2.0)) / kTickNs)) & 0xFFFF;
  tb.checker().progress("crossing offset %u ticks", crossing);
  for (int c = 0; c < kChannels; ++c) write_reg(tb, QF_CHAN_CROSSING_OFFSET(c), crossing << QF_CHAN_CROSSING_OFFSET_LSB);
  tb.checker().check(apply_config(tb), "delays not applied");

  // Every stamp within the 25 ns target
  const uint64_t end = ns_to_cycle(scene.generator->field_off_ns()) + 40000;
  run(tb, end - tb.cycle(), "tuned");
  std::vector<Record> records = collect(tb, invariants);
  const tlm::Prediction prediction = scene.predict();
  Compare compare;
  compare.stamp_tolerance = 25.0 / kTickNs;
  compare_telegrams(tb, scene, records, prediction.accepted(), {}, compare);
  check_all_delivered(tb, prediction.accepted(), compare);
  double worst = 0.0;
  for (double error : compare.stamp_errors) worst = std::max(worst, std::fabs(error));
  tb.checker().progress("worst stamp error %.2f ticks over %zu stamps", worst, compare.stamp_errors.size());
}

}  // namespace
}  // namespace qf::flow
