// Safety monitor at the top level: channel faults

#include <algorithm>
#include <cmath>
#include <vector>

#include "tests/monitor_common.h"

namespace qf::montest {
namespace {

constexpr uint64_t kDrainCycles = 40000;

// Noise of this standard deviation keeps an empty channel's envelope near 1.8e6, well above the
// entry threshold, and clips fewer than one sample in a window
constexpr double kNoiseSigma = 500.0;

// Telegram records against the model, each matched to its vote
void compare_records(Harness& tb, const flow::Scene& scene, const std::vector<Record>& records,
                     const std::vector<const tlm::VoteResult*>& expected) {
  flow::Compare compare;
  compare.stamp_tolerance = 1.0;
  flow::compare_telegrams(tb, scene, records, expected, {}, compare);
  flow::check_all_delivered(tb, expected, compare);
}

// Start the watches at reset, measure the scene's time offset and decide every telegram
struct Watches {
  Watches(Harness& tb, flow::Scene& scene) : safe(tb), stream(tb), invariants(tb) {
    scene.time_offset = flow::measure_time_offset(tb);
    safe.forget();
    scene.decide_all(scene.generator->field_off_ns());
  }

  SafeWatch safe;
  StreamWatch stream;
  flow::Invariants invariants;
};

// One channel frozen at mid-code while the others decode. Part 1 selects its ADC fault for the safe state.
QF_TEST(monitor_frozen) {
  tb.set_cycle_limit(6'000'000);
  const int frozen = static_cast<int>(tb.args().value("channel", 1));
  const bool masked = tb.args().part == 1;
  flow::Scene scene = flow::Scene::clean(tb.rng(), 1500.0);
  end_after(scene, 3);
  scene.setup.channel[frozen].fault = stim::Fault::FrozenWord;
  scene.start(tb);
  tb.reset();
  Watches watch(tb, scene);
  scene.silence(frozen);

  tlm::MonitorConfig cfg = reset_config();
  if (masked) {
    cfg.safe_mask |= mon::chan_bit(frozen, mon::kAdc);
    configure(tb, cfg);
  }
  tb.checker().progress("frozen channel %d, safe mask %08X", frozen, cfg.safe_mask);

  // Run the field out and collect the records
  flow::run_until(tb, flow::ns_to_cycle(scene.generator->field_off_ns()) + kDrainCycles, "frozen");
  std::vector<Record> records = flow::collect(tb, watch.invariants);
  const tlm::Prediction prediction = scene.predict();
  const auto accepted = prediction.accepted();
  tb.checker().check(accepted.size() == 3, "model accepts %zu telegrams, expected 3", accepted.size());
  compare_records(tb, scene, records, accepted);
  for (const Record& record : records)
    if (record.is_telegram())
      tb.checker().check(!(record.member() >> frozen & 1u), "record %u: frozen channel is a member", record.sequence());

  // Model of the monitor over the same inputs
  Replay replay(cfg);
  replay.adc_fault(kFirstWindowEnd, frozen);
  const auto window = field_window(scene);
  for (int c = 0; c < kChannels; ++c)
    if (c != frozen) replay.open(c, window.first, window.second);
  replay.active(window.first, window.second);
  add_votes(replay, scene, prediction);
  for (const auto& end : watch.stream.ends()) replay.record(end);
  const HostView view = read_monitor(tb);
  const tlm::MonitorOutputs& want = replay.run_to(tb.cycle());
  check_view(tb, view, want, "after the field");
  tb.checker().check(want.fault == mon::chan_bit(frozen, mon::kAdc) && want.healthy == (7u & ~(1u << frozen)),
                     "model: fault %08X healthy %u", want.fault, want.healthy);

  // The safe state only when the mask selects the fault
  const uint64_t fault_at = kFirstWindowEnd;
  const SafeWatch& safe = watch.safe;
  if (masked) {
    tb.checker().check(safe.rises().size() == 1 && safe.falls().empty(), "safe_state_o rose %zu times, fell %zu",
                       safe.rises().size(), safe.falls().size());
    if (!safe.rises().empty())
      tb.checker().check(safe.rises()[0] > fault_at - 200 && safe.rises()[0] < fault_at + 200,
                         "safe_state_o rose in cycle %llu, frozen flag near %llu", ull(safe.rises()[0]), ull(fault_at));
  } else {
    tb.checker().check(safe.rises().empty() && !safe.level(), "safe_state_o rose %zu times without a selected fault",
                       safe.rises().size());
  }
  tb.checker().check(tb.apb_read(QF_IRQ_STATUS_OFFSET) & QF_IRQ_STATUS_FAULT_MASK, "FAULT interrupt cause not latched");
}

// One channel of noise only, above its exit threshold and never locking
QF_TEST(monitor_noise) {
  tb.set_cycle_limit(8'000'000);
  const int noisy = static_cast<int>(tb.args().value("channel", 2));
  const int telegrams = 6;
  flow::Scene scene = flow::Scene::clean(tb.rng(), -1000.0);
  end_after(scene, telegrams);
  stim::ChannelSetup& channel = scene.setup.channel[noisy];
  channel.fault = stim::Fault::NoiseOnly;
  channel.noise = true;
  channel.ebn0_db = 10.0 * std::log10(channel.amplitude * channel.amplitude * 16.0 / (kNoiseSigma * kNoiseSigma));
  scene.start(tb);
  tb.reset();
  Watches watch(tb, scene);
  scene.silence(noisy);
  const tlm::Prediction prediction = scene.predict();
  const auto accepted = prediction.accepted();
  tb.checker().check(accepted.size() == size_t(telegrams), "model accepts %zu telegrams, expected %d", accepted.size(),
                     telegrams);

  tlm::MonitorConfig cfg = reset_config();
  Replay replay(cfg);
  const auto window = field_window(scene);
  for (int c = 0; c < kChannels; ++c)
    if (c != noisy) replay.open(c, window.first, window.second);
  replay.open(noisy, 8 * kBit, ~0ull);
  replay.active(window.first, ~0ull);
  add_votes(replay, scene, prediction);

  // After each telegram record, the missing-copy count and the fault word against the model
  std::vector<Record> records;
  size_t telegram_records = 0;
  size_t fed = 0;
  const uint64_t end = flow::ns_to_cycle(scene.generator->field_off_ns()) + kDrainCycles;
  while (tb.cycle() < end) {
    Record record;
    if (!tb.wait_record(record, end - tb.cycle())) break;
    watch.invariants.check(record);
    records.push_back(record);
    if (!record.is_telegram()) continue;
    ++telegram_records;
    tb.step(64);
    const uint32_t pass = tb.apb_read(QF_PASS_STATUS_OFFSET);
    tb.checker().check(field(pass, QF_PASS_STATUS_CHAN_OPEN_MASK, QF_PASS_STATUS_CHAN_OPEN_LSB) >> noisy & 1u,
                       "noise-only channel %d is not open, so the case is not reached", noisy);
    const HostView view = read_monitor(tb);
    for (; fed < watch.stream.ends().size(); ++fed) replay.record(watch.stream.ends()[fed]);
    const tlm::MonitorOutputs& want = replay.run_to(tb.cycle());
    tb.checker().progress("telegram record %zu: missing level %u, expected %u", telegram_records,
                          view.level[noisy][mon::kCountMissing], want.level[noisy][mon::kCountMissing]);
    check_view(tb, view, want, "after a telegram record", false);
    tb.checker().check(view.level[noisy][mon::kCountMissing] == want.level[noisy][mon::kCountMissing],
                       "missing level %u, expected %u", view.level[noisy][mon::kCountMissing],
                       want.level[noisy][mon::kCountMissing]);

    // The stated limit: unhealthy exactly from the telegram that brings the count to it
    const bool due = telegram_records >= cfg.missing_limit;
    tb.checker().check(bool(want.fault & mon::chan_bit(noisy, mon::kMissing)) == due,
                       "model: missing fault %d after %zu telegrams with limit %u",
                       bool(want.fault & mon::chan_bit(noisy, mon::kMissing)), telegram_records, cfg.missing_limit);
  }
  tb.checker().check(telegram_records == size_t(telegrams), "%zu telegram records, expected %d", telegram_records,
                     telegrams);
  compare_records(tb, scene, records, accepted);
  tb.checker().check(watch.safe.rises().empty(), "safe_state_o rose with two healthy channels left");
  const HostView view = read_monitor(tb);
  tb.checker().check(view.healthy == (7u & ~(1u << noisy)), "healthy %s at the end",
                     flow::mask_text(view.healthy).c_str());
}

// A channel of receiver noise only, below the passage thresholds, while the others see a passage
QF_TEST(monitor_silent) {
  tb.set_cycle_limit(4'000'000);
  const int silent = static_cast<int>(tb.args().value("channel", 2));
  flow::Scene scene = flow::Scene::clean(tb.rng(), 800.0);
  end_after(scene, 2);
  stim::ChannelSetup& channel = scene.setup.channel[silent];
  channel.fault = stim::Fault::NoiseOnly;
  channel.noise = true;
  channel.ebn0_db = 10.0 * std::log10(channel.amplitude * channel.amplitude * 16.0 / (100.0 * 100.0));
  scene.start(tb);
  tb.reset();
  Watches watch(tb, scene);
  scene.silence(silent);

  flow::run_until(tb, flow::ns_to_cycle(scene.generator->field_off_ns()) + kDrainCycles, "silent");
  std::vector<Record> records = flow::collect(tb, watch.invariants);
  const tlm::Prediction prediction = scene.predict();
  compare_records(tb, scene, records, prediction.accepted());

  // Report the voter's and framers' counts for a failing case
  const uint32_t votes = tb.apb_read(QF_VOTE_COUNT_OFFSET);
  tb.checker().progress("votes accepted %u rejected %u, lost %u; CRC-valid copies %u %u %u",
                        field(votes, QF_VOTE_COUNT_ACCEPTED_MASK, QF_VOTE_COUNT_ACCEPTED_LSB),
                        field(votes, QF_VOTE_COUNT_REJECTED_MASK, QF_VOTE_COUNT_REJECTED_LSB),
                        field(tb.apb_read(QF_VOTE_LOST_OFFSET), QF_VOTE_LOST_COUNT_MASK, QF_VOTE_LOST_COUNT_LSB),
                        field(tb.apb_read(QF_FR_CRC_OFFSET(0)), QF_FR_CRC_OK_MASK, QF_FR_CRC_OK_LSB),
                        field(tb.apb_read(QF_FR_CRC_OFFSET(1)), QF_FR_CRC_OK_MASK, QF_FR_CRC_OK_LSB),
                        field(tb.apb_read(QF_FR_CRC_OFFSET(2)), QF_FR_CRC_OK_MASK, QF_FR_CRC_OK_LSB));

  // The passage ends without the silent channel ever opening
  Replay replay(reset_config());
  const auto window = field_window(scene);
  for (int c = 0; c < kChannels; ++c)
    if (c != silent) replay.open(c, window.first, window.second);
  replay.active(window.first, window.second);
  add_votes(replay, scene, prediction);
  for (const auto& end : watch.stream.ends()) replay.record(end);
  const HostView view = read_monitor(tb);
  const tlm::MonitorOutputs& want = replay.run_to(tb.cycle());
  check_view(tb, view, want, "after the passage");
  tb.checker().check(want.fault == mon::chan_bit(silent, mon::kPassage),
                     "model: fault %08X, expected the passage fault", want.fault);
  tb.checker().check(watch.safe.rises().empty(), "safe_state_o rose for an unmasked passage fault");
}

// Two channels frozen: fewer than two healthy channels give the safe state
QF_TEST(monitor_two_failed) {
  tb.set_cycle_limit(1'000'000);
  flow::Scene scene = quiet_scene(tb.rng());
  scene.setup.channel[1].fault = stim::Fault::FrozenWord;
  scene.setup.channel[2].fault = stim::Fault::FrozenWord;
  scene.start(tb);
  tb.reset();
  SafeWatch safe(tb);
  const tlm::MonitorConfig cfg = reset_config();
  Replay replay(cfg);
  replay.adc_fault(kFirstWindowEnd, 1);
  replay.adc_fault(kFirstWindowEnd, 2);
  tb.step(8);
  safe.forget();

  flow::run(tb, kFirstWindowEnd + 20000, "two frozen");
  HostView view = read_monitor(tb);
  check_view(tb, view, replay.run_to(tb.cycle()), "two channels frozen");
  tb.checker().check(view.safe_state && view.healthy == 1, "safe state %d healthy %s", view.safe_state,
                     flow::mask_text(view.healthy).c_str());
  tb.checker().check(safe.rises().size() == 1, "safe_state_o rose %zu times", safe.rises().size());
  if (!safe.rises().empty())
    tb.checker().check(safe.rises()[0] > kFirstWindowEnd - 200 && safe.rises()[0] < kFirstWindowEnd + 200,
                       "safe_state_o rose in cycle %llu", ull(safe.rises()[0]));

  // Both channels stay frozen, so a clear of both causes leaves the faults and the safe state
  const uint64_t pulse = tb.cycle() + 2;
  write_reg(tb, QF_FAULT_OFFSET, 0xFFFFFFFFu);
  replay.clear(pulse, 0xFFFFFFFFu);
  tb.step(4);
  tb.checker().check(safe.falls().empty() && tb.dut().safe_state_o,
                     "safe_state_o fell in cycle %llu after a clear pulse in cycle %llu with both channels frozen",
                     ull(safe.falls().empty() ? 0 : safe.falls().back()), ull(pulse));
  flow::run(tb, 3 * 4096 * kCyclesPerStrobe, "after the clear");
  view = read_monitor(tb);
  check_view(tb, view, replay.run_to(tb.cycle()), "after the clear");
}

// One channel decodes a neighbouring transponder: a CRC-valid copy with other content
QF_TEST(monitor_content) {
  tb.set_cycle_limit(6'000'000);
  const int odd = static_cast<int>(tb.args().value("channel", 2));
  flow::Scene scene = flow::Scene::clean(tb.rng(), 2000.0);
  end_after(scene, 3);
  stim::Setup neighbour = scene.setup;
  neighbour.telegrams = {stim::random_payload(tb.rng())};
  stim::Generator other(neighbour);
  scene.generator = std::make_unique<stim::Generator>(scene.setup);
  stim::Generator* main = scene.generator.get();
  tb.set_adc_source([main, &other, odd](uint64_t cycle) {
    std::array<int, kChannels> codes = main->sample(cycle);
    codes[odd] = other.sample(cycle)[odd];
    return codes;
  });
  tb.reset();
  Watches watch(tb, scene);

  // The odd channel's bits come from the neighbour
  std::array<tlm::ChannelBits, tlm::kChannels> bits;
  for (int c = 0; c < kChannels; ++c) {
    for (int64_t n = scene.first_bit[c]; n <= scene.last_bit[c]; ++n) {
      bits[c].bits.push_back(static_cast<uint8_t>(c == odd ? other.bit_value(n) : main->bit_value(n)));
      bits[c].boundary.push_back(static_cast<uint64_t>(std::llround(scene.boundary_ticks(c, n))));
    }
  }
  const tlm::Prediction all = tlm::predict(bits);
  bits[odd] = tlm::ChannelBits{};
  const tlm::Prediction without = tlm::predict(bits);
  const auto first = all.accepted();
  const auto later = without.accepted();
  if (!tb.checker().check(first.size() == 3 && later.size() == 3, "model accepts %zu and %zu telegrams", first.size(),
                          later.size()))
    return;
  tb.checker().check(first[0]->crc_ok >> odd & 1u && !(first[0]->agree >> odd & 1u),
                     "model: channel %d not a CRC-valid disagreeing member", odd);

  // The fault is latched when the first telegram record leaves
  Record record;
  bool got = tb.wait_record(record, 2'000'000);
  while (got) {
    watch.invariants.check(record);
    if (record.is_telegram()) break;
    got = tb.wait_record(record, 2'000'000);
  }
  tb.checker().check(got, "no telegram record");
  const uint32_t fault = tb.apb_read(QF_FAULT_OFFSET);
  tb.checker().check(fault == mon::chan_bit(odd, mon::kContent), "FAULT %08X after the first telegram, expected %08X",
                     fault, mon::chan_bit(odd, mon::kContent));

  flow::run_until(tb, flow::ns_to_cycle(scene.generator->field_off_ns()) + kDrainCycles, "content");
  std::vector<Record> records = {record};
  for (Record& r : flow::collect(tb, watch.invariants)) records.push_back(std::move(r));
  compare_records(tb, scene, records, {first[0], later[1], later[2]});

  Replay replay(reset_config());
  const auto window = field_window(scene);
  for (int c = 0; c < kChannels; ++c) replay.open(c, window.first, window.second);
  replay.active(window.first, window.second);
  add_votes(replay, scene, all);
  for (const auto& end : watch.stream.ends()) replay.record(end);
  check_view(tb, read_monitor(tb), replay.run_to(tb.cycle()), "after the field");
  tb.checker().check(watch.safe.rises().empty(), "safe_state_o rose for an unmasked content fault");
}

// One early strobe: a block fault that leaves every channel healthy and its ADC level at 0
QF_TEST(monitor_strobe) {
  tb.set_cycle_limit(1'000'000);
  const uint64_t extra = static_cast<uint64_t>(tb.args().value("cycle", 100'003));
  flow::Scene scene = quiet_scene(tb.rng());
  scene.start(tb);
  tb.set_strobe_schedule([extra](uint64_t cycle) { return cycle % kCyclesPerStrobe == 0 || cycle == extra; });
  tb.reset();
  SafeWatch safe(tb);
  tb.step(8);
  safe.forget();

  // Run past the strobe and the first window
  flow::run(tb, std::max(extra, kFirstWindowEnd) + 20000 - tb.cycle(), "early strobe");
  for (int c = 0; c < kChannels; ++c) {
    const uint32_t early = field(tb.apb_read(QF_FE_STROBE_EARLY_OFFSET(c)), QF_FE_STROBE_EARLY_COUNT_MASK,
                                 QF_FE_STROBE_EARLY_COUNT_LSB);
    tb.checker().check(early == 1, "channel %d: %u dropped strobes, expected 1, so the case is not reached", c, early);
  }

  // The front end's count steps a few cycles after the pin, which only moves the update cycle
  const tlm::MonitorConfig cfg = reset_config();
  Replay replay(cfg);
  replay.strobe_dropped(extra + 4);
  const HostView view = read_monitor(tb);
  const tlm::MonitorOutputs& want = replay.run_to(tb.cycle());
  check_view(tb, view, want, "after an early strobe");
  tb.checker().check(want.fault == 1u << mon::kStrobe && want.healthy == 7, "model: fault %08X healthy %u", want.fault,
                     want.healthy);
  tb.checker().check(safe.rises().empty(), "safe_state_o rose for an unmasked strobe fault");
  tb.checker().check(tb.apb_read(QF_IRQ_STATUS_OFFSET) & QF_IRQ_STATUS_FAULT_MASK, "FAULT interrupt cause not latched");
}

}  // namespace
}  // namespace qf::montest
