// Safety monitor at the top level: telegram-path watchdog and field edges

#include <cmath>
#include <memory>
#include <vector>

#include "tests/monitor_common.h"

namespace qf::montest {
namespace {

// Host stalls the stream during a passage until the buffer overflows
QF_TEST(monitor_stall) {
  tb.set_cycle_limit(12'000'000);
  const uint32_t watchdog_bits = static_cast<uint32_t>(tb.args().value("watchdog", 2048));
  const int telegrams = 11;
  flow::Scene scene = flow::Scene::clean(tb.rng(), -1500.0);
  end_after(scene, telegrams);
  scene.start(tb);
  tb.reset();
  SafeWatch safe(tb);
  StreamWatch stream(tb);
  scene.time_offset = flow::measure_time_offset(tb);
  tlm::MonitorConfig cfg = reset_config();
  cfg.watchdog_time = watchdog_bits;
  configure(tb, cfg);
  safe.forget();
  flow::Invariants invariants(tb);
  invariants.allow_gap(true);
  scene.decide_all(scene.generator->field_off_ns());
  const tlm::Prediction prediction = scene.predict();
  const auto accepted = prediction.accepted();
  if (!tb.checker().check(accepted.size() == size_t(telegrams), "model accepts %zu telegrams, expected %d",
                          accepted.size(), telegrams))
    return;

  // Take records until the first telegram has left, then stall
  Record record;
  while (tb.wait_record(record, 2'000'000)) {
    invariants.check(record);
    if (record.type() == tlm::kRecTelegram) break;
  }
  tb.set_ready_probability(0.0);
  const uint64_t last_end = record.last_cycle;
  const uint64_t expiry = last_end + uint64_t(watchdog_bits) * kBit;
  tb.checker().progress("stream stalled after the telegram record ending in cycle %llu, watchdog due in cycle %llu",
                        ull(last_end), ull(expiry));

  // Watchdog: the safe state rises three cycles after the expiry
  flow::run(tb, expiry + 1000 - tb.cycle(), "stalled");
  tb.checker().check(!safe.rises().empty() && safe.rises()[0] == expiry + 3,
                     "safe_state_o rose in cycle %llu, expected %llu", ull(safe.rises().empty() ? 0 : safe.rises()[0]),
                     ull(expiry + 3));
  HostView view = read_monitor(tb);
  tb.checker().check(view.fault == 1u << mon::kWatchdog, "FAULT %08X after the expiry, expected only the watchdog",
                     view.fault);

  // Eight telegram records fill the slots, the ninth is dropped
  const tlm::VoteResult* dropped = accepted[9];
  const uint64_t dropped_at = dropped->start_cycle + uint64_t(scene.time_offset) + 40000;
  flow::run(tb, dropped_at - tb.cycle(), "stalled");
  const uint32_t buffer = tb.apb_read(QF_BUF_STATUS_OFFSET);
  tb.checker().check(field(buffer, QF_BUF_STATUS_SLOTS_MASK, QF_BUF_STATUS_SLOTS_LSB) == 8 &&
                         field(buffer, QF_BUF_STATUS_OVERFLOW_MASK, QF_BUF_STATUS_OVERFLOW_LSB),
                     "buffer status 0x%08X, expected eight slots and an overflow", buffer);
  view = read_monitor(tb);
  Replay replay(cfg);
  const auto window = field_window(scene);
  for (int c = 0; c < kChannels; ++c) replay.open(c, window.first, window.second);
  replay.active(window.first, window.second);
  add_votes(replay, scene, prediction);
  for (const auto& end : stream.ends()) replay.record(end);
  replay.at(dropped->start_cycle + uint64_t(scene.time_offset) + kVoteDelay,
            [](tlm::MonitorInputs& in, const tlm::MonitorOutputs&) { in.ev_drop = true; });
  check_view(tb, view, replay.run_to(tb.cycle()), "stalled to the overflow", false);
  tb.checker().check(view.fault == (1u << mon::kWatchdog | 1u << mon::kOverflow) && view.safe_state,
                     "FAULT %08X safe %d, expected the watchdog and overflow faults and the safe state", view.fault,
                     view.safe_state);
  const uint32_t irq = tb.apb_read(QF_IRQ_STATUS_OFFSET);
  tb.checker().check((irq & QF_IRQ_STATUS_FAULT_MASK) && (irq & QF_IRQ_STATUS_OVERFLOW_MASK),
                     "IRQ_STATUS 0x%03X, expected FAULT and OVERFLOW", irq);

  // The host takes the records again; the safe state holds until the faults are cleared
  tb.set_ready_probability(1.0);
  tb.step(2000);
  tb.checker().check(tb.dut().safe_state_o, "safe_state_o fell before the clear");
  const uint64_t pulse = tb.cycle() + 2;
  write_reg(tb, QF_FAULT_OFFSET, 0xFFFFFFFFu);
  tb.step(4);
  tb.checker().check(!safe.falls().empty() && safe.falls().back() == pulse + 2,
                     "safe_state_o fell in cycle %llu after a clear pulse in cycle %llu",
                     ull(safe.falls().empty() ? 0 : safe.falls().back()), ull(pulse));
  flow::collect(tb, invariants);
}

// A channel 3 dB weaker than the others, losing lock and failing CRCs at the field edges
QF_TEST(monitor_edges) {
  tb.set_cycle_limit(60'000'000);
  const int weak = static_cast<int>(tb.args().value("channel", 2));
  const int passages = static_cast<int>(tb.args().value("passages", 8));
  const double speed = static_cast<double>(tb.args().value("speed_kmh", 500));
  const double gap_ns = 300'000.0;
  // Receiver noise of 210 codes puts about 3.2e5 into the envelope, between the exit threshold and
  // two thirds of it, so a channel closes on noise alone and a 3 dB weaker one leaves while the
  // others are still open
  const double sigma = static_cast<double>(tb.args().value("noise", 210));
  auto ebn0_db = [sigma](double amplitude) {
    return 10.0 * std::log10(16.0 * amplitude * amplitude / (sigma * sigma));
  };
  std::mt19937_64& rng = tb.rng();

  // One generator per passage, each with its own telegram
  std::vector<std::unique_ptr<stim::Generator>> generators;
  std::vector<std::pair<uint64_t, uint64_t>> fields;
  double start = 200'000.0;
  for (int p = 0; p < passages; ++p) {
    stim::Setup setup;
    setup.carrier_offset_hz = std::uniform_real_distribution<double>(-3000.0, 3000.0)(rng);
    setup.start_ns = start + std::uniform_real_distribution<double>(0.0, 31.25)(rng);
    setup.speed_kmh = speed;
    setup.seed = rng();
    setup.telegrams = {stim::random_payload(rng)};
    for (int c = 0; c < kChannels; ++c) {
      setup.path[c] = stim::AnalogPath::identity();
      setup.channel[c].amplitude = c == weak ? 600.0 / std::sqrt(2.0) : 600.0;
      setup.channel[c].noise = true;
      setup.channel[c].ebn0_db = ebn0_db(setup.channel[c].amplitude);
    }
    generators.push_back(std::make_unique<stim::Generator>(setup));
    const stim::Generator& g = *generators.back();
    fields.push_back({flow::ns_to_cycle(g.field_on_ns()), flow::ns_to_cycle(g.field_off_ns())});
    start = g.field_off_ns() + gap_ns;
  }
  tb.checker().progress(
      "%d passages at %.0f km/h, channel %d 3 dB weaker, plateau Eb/N0 %.1f and %.1f dB, field %.2f ms", passages,
      speed, weak, ebn0_db(600.0), ebn0_db(600.0 / std::sqrt(2.0)),
      (fields[0].second - fields[0].first) * kTickNs * 1e-6);

  // Between fields the current generator still supplies the receiver noise
  size_t current = 0;
  tb.set_adc_source([&generators, &current](uint64_t cycle) {
    while (current + 1 < generators.size() &&
           double(cycle) * kTickNs >= generators[current + 1]->field_on_ns() - 100'000.0)
      ++current;
    return generators[current]->sample(cycle);
  });
  tb.reset();
  SafeWatch safe(tb);
  tb.step(8);
  safe.forget();
  flow::Invariants invariants(tb);

  std::array<unsigned, kChannels> lock_losses{};
  std::array<unsigned, kChannels> crc_fails{};
  unsigned telegram_records = 0;
  unsigned entries = 0;
  unsigned exits = 0;
  for (int p = 0; p < passages; ++p) {
    flow::run(tb, fields[p].second + 100000 - tb.cycle(), "passage");
    unsigned in_passage = 0;
    for (const Record& record : flow::collect(tb, invariants)) {
      in_passage += record.type() == tlm::kRecTelegram;
      entries += record.type() == tlm::kRecPassEntry;
      exits += record.type() == tlm::kRecPassExit;
    }
    telegram_records += in_passage;
    tb.checker().check(in_passage >= 1, "passage %d left no telegram record", p);

    // Edge events of every channel and the monitor's view of them
    for (int c = 0; c < kChannels; ++c) {
      const uint32_t cr = tb.apb_read(QF_CR_COUNT_OFFSET(c));
      const uint32_t st = tb.apb_read(QF_ST_COUNT_OFFSET(c));
      const uint32_t crc = tb.apb_read(QF_FR_CRC_OFFSET(c));
      lock_losses[c] = field(cr, QF_CR_COUNT_LOCK_LOSS_MASK, QF_CR_COUNT_LOCK_LOSS_LSB) +
                       field(st, QF_ST_COUNT_LOCK_LOSS_MASK, QF_ST_COUNT_LOCK_LOSS_LSB);
      crc_fails[c] = field(crc, QF_FR_CRC_FAIL_MASK, QF_FR_CRC_FAIL_LSB);
    }
    const HostView view = read_monitor(tb);
    tb.checker().progress("passage %d: %u telegrams; lock losses %u %u %u, CRC failures %u %u %u", p, in_passage,
                          lock_losses[0], lock_losses[1], lock_losses[2], crc_fails[0], crc_fails[1], crc_fails[2]);
    tb.checker().check(view.fault == 0 && view.healthy == 7 && !view.safe_state,
                       "passage %d: FAULT %08X healthy %s safe %d, expected every channel healthy", p, view.fault,
                       flow::mask_text(view.healthy).c_str(), view.safe_state);
  }

  // The case is only reached when the weak channel did lose lock or fail a CRC at the edges
  tb.checker().check(lock_losses[weak] + crc_fails[weak] > 0,
                     "weak channel showed no lock loss and no CRC failure, so the edge case was not reached");
  tb.checker().check(entries == unsigned(passages) && exits == unsigned(passages), "%u entry and %u exit records",
                     entries, exits);
  tb.checker().check(safe.rises().empty(), "safe_state_o rose %zu times", safe.rises().size());
  tb.checker().progress("%u telegram records over %d passages", telegram_records, passages);
}

}  // namespace
}  // namespace qf::montest
