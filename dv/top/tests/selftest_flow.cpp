// Self-test injector at the top level

#include <cmath>
#include <functional>
#include <vector>

#include "Vqf_top.h"
#include "tests/selftest_common.h"

namespace qf::selftest {
namespace {

constexpr uint64_t kDrainCycles = 40000;
constexpr int kRealAmplitude = 700;

// First DAC cycle after a request that finds the channels quiet since reset: the last envelope
// sample of the quiet run, the step into preparing, then preparing and the inject latency
uint64_t earliest_send(uint16_t quiet_time) {
  return uint64_t(quiet_time) * kEnvelopeCycles + 1 + kPrepareCycles + kLatInject;
}

// A transponder field from the given time, for the given number of telegrams
flow::Scene transponder(Harness& tb, double start_ns, int telegrams) {
  flow::Scene scene = flow::Scene::clean(tb.rng(), 0.0, 2);
  scene.setup.start_ns = start_ns;
  for (int c = 0; c < kChannels; ++c) scene.setup.channel[c].amplitude = kRealAmplitude + 40.0 * c;
  const int64_t bits = stim::kPreambleBits + int64_t(telegrams) * stim::kTelegramBits + 4;
  scene.setup.field_off_ns = start_ns + bits * flow::bit_period_ns(0.0);
  return scene;
}

struct Run {
  uint64_t end_cycle = 0;
  std::vector<Record> records;
};

// Request a self-test and follow it to its end, checking the DAC stream and the end timing
Run run_selftest(Harness& tb, const tlm::SelfTestConfig& config, flow::Invariants& invariants,
                 const std::function<void()>& while_sending = nullptr) {
  Run run;
  Checker& checker = tb.checker();
  start_capture(tb);
  request(tb);
  const Status waiting = read_status(tb);
  checker.check((waiting.state == kQuiet && waiting.pending) || (waiting.state == kPrepare && !waiting.pending),
                "after the request: state %u pending %d", waiting.state, waiting.pending);

  const uint64_t send_limit = uint64_t(config.quiet_time + 4) * kEnvelopeCycles + 200000;
  checker.check(wait_send(tb, send_limit, "waiting for the quiet time"), "no self-test sent within %llu cycles",
                ull(send_limit));
  bool state_ok = false;
  const Status sending = read_sending(tb, config, state_ok);
  checker.check(state_ok && sending.active && !sending.pending, "while sending: state %u active %d pending %d",
                sending.state, sending.active, sending.pending);
  if (while_sending) while_sending();

  run.end_cycle = wait_end(tb, dac_cycles(config) + kSettleCycles + 100000);
  const CouplerStats& stats = tb.coupler().stats();
  check_waveform(tb, config, stats, true);
  const int64_t after = int64_t(run.end_cycle) - int64_t(stats.last_enabled);
  checker.progress("active fell %lld cycles after the last DAC cycle", static_cast<long long>(after));
  // The status register is read through the APB, so the fall is seen within a few cycles
  checker.check(after >= int64_t(kSettleCycles) - 2 && after <= int64_t(kSettleCycles) + 6,
                "active fell %lld cycles after the last DAC cycle, expected %llu", static_cast<long long>(after),
                ull(kSettleCycles));
  flow::drain(tb, 200000);
  run.records = flow::collect(tb, invariants);
  return run;
}

// Self-test at the reset configuration, all three channels decode and pass
QF_TEST(selftest_clean) {
  tb.set_cycle_limit(8'000'000);
  reset_with_coupler(tb, coupler_setup(tb.args().seed));
  flow::Invariants invariants(tb);
  const tlm::SelfTestConfig config;
  const tlm::Telegram injected = tlm::selftest_telegram(config);
  tb.checker().progress("injected header 0x%04X CRC 0x%08X, %d copies", injected.header(), injected.crc,
                        config.copies());

  // Nothing runs before the request
  const Status idle = read_status(tb);
  tb.checker().check(idle.state == kIdle && !idle.active && !idle.pending, "after reset: state %u active %d pending %d",
                     idle.state, idle.active, idle.pending);

  Run run = run_selftest(tb, config, invariants);

  // The quiet count runs from reset, so the first send follows the quiet time since reset
  const uint64_t first = tb.coupler().stats().first_enabled;
  tb.checker().progress("first DAC cycle %llu, quiet time since reset ends near %llu", ull(first),
                        ull(earliest_send(config.quiet_time)));
  tb.checker().check(first >= earliest_send(config.quiet_time) &&
                         first <= earliest_send(config.quiet_time) + 2 * kEnvelopeCycles,
                     "first DAC cycle %llu, expected from %llu", ull(first), ull(earliest_send(config.quiet_time)));

  // One self-test record per copy, all channels exact
  const size_t copies = check_selftest_records(tb, run.records, injected, 7);
  tb.checker().check(copies == size_t(config.copies()), "%zu self-test records, %d copies sent", copies,
                     config.copies());
  tb.checker().check(of_type(run.records, tlm::kRecTelegram).empty(), "transponder record without a transponder");
  const unsigned selftests = field(tb.apb_read(QF_VOTE_CLASS_OFFSET), QF_VOTE_CLASS_SELFTEST_MASK,
                                   QF_VOTE_CLASS_SELFTEST_LSB);
  tb.checker().check(selftests == copies, "VOTE_CLASS.SELFTEST %u, %zu records", selftests, copies);

  // Results and interrupt causes
  const tlm::SelfTestVote vote = agreeing_vote(injected, 7);
  tlm::SelfTestCounters want;
  want.add(tlm::selftest_outcome(injected, {vote}, 7, false), 7);
  check_results(tb, want, "after the self-test");
  const Status done = read_status(tb);
  tb.checker().check(done.state == kIdle && !done.active && !done.pending, "after the end: state %u active %d pending %d",
                     done.state, done.active, done.pending);
  const uint32_t irq = tb.apb_read(QF_IRQ_STATUS_OFFSET);
  tb.checker().check(irq & QF_IRQ_STATUS_SELFTEST_MASK, "IRQ_STATUS.SELFTEST not set after the self-test");
  tb.checker().check(!(irq & QF_IRQ_STATUS_SELFTEST_OUTSIDE_MASK), "self-test records counted as outside a self-test");
}

// Self-test with the carrier offset by +5 kHz or -5 kHz, a shorter quiet time and other header bits
QF_TEST(selftest_offset) {
  tb.set_cycle_limit(8'000'000);
  reset_with_coupler(tb, coupler_setup(tb.args().seed + 11));
  flow::Invariants invariants(tb);
  const long long offset_hz = tb.args().value("offset_hz", 5000);
  tlm::SelfTestConfig config;
  config.freq_word = static_cast<uint32_t>(int64_t(config.freq_word) + offset_hz / 5000 * int64_t(kFreqWordPer5kHz));
  config.quiet_time = 64;
  config.repeat_count = 2;
  config.header_low = 0x5A3;
  config.prbs_seed = 0x1234567;
  tb.checker().progress("offset %+lld Hz, frequency word %u", offset_hz, config.freq_word);
  configure(tb, config);
  const tlm::Telegram injected = tlm::selftest_telegram(config);

  // An apply during the self-test waits for its end
  auto apply_during = [&] {
    write_reg(tb, QF_INJ_AMPLITUDE_OFFSET, 0x0800);
    write_reg(tb, QF_CTRL_OFFSET, QF_CTRL_APPLY_MASK);
    tb.step(1000);
    const uint32_t cfg = tb.apb_read(QF_CFG_STATUS_OFFSET);
    tb.checker().check((cfg & QF_CFG_STATUS_APPLY_PENDING_MASK) && !(cfg & QF_CFG_STATUS_MATCH_MASK),
                       "apply during the self-test: CFG_STATUS 0x%X, expected pending and no match", cfg);
  };
  Run run = run_selftest(tb, config, invariants, apply_during);
  tb.step(16);
  const uint32_t applied = tb.apb_read(QF_CFG_STATUS_OFFSET);
  tb.checker().check(!(applied & QF_CFG_STATUS_APPLY_PENDING_MASK) && (applied & QF_CFG_STATUS_MATCH_MASK),
                     "apply after the self-test: CFG_STATUS 0x%X, expected done and matching", applied);
  const size_t copies = check_selftest_records(tb, run.records, injected, 7);
  tb.checker().check(copies == size_t(config.copies()), "%zu self-test records, %d copies sent", copies,
                     config.copies());
  tlm::SelfTestCounters want;
  want.last_pass = 7;
  want.pass = 1;
  check_results(tb, want, "after the self-test");
}

// One channel noise-only (part 0) or frozen (part 1) fails while the others pass
QF_TEST(selftest_channel_fault) {
  tb.set_cycle_limit(8'000'000);
  CouplerSetup setup = coupler_setup(tb.args().seed + 23);
  const int faulty = tb.args().part == 0 ? 1 : 2;
  if (tb.args().part == 0)
    setup.coupling[faulty] = 0.0;
  else
    setup.frozen[faulty] = true;
  tb.checker().progress("channel %d %s", faulty, tb.args().part == 0 ? "noise only" : "frozen");
  reset_with_coupler(tb, setup);
  flow::Invariants invariants(tb);
  tlm::SelfTestConfig config;
  config.quiet_time = 64;
  config.repeat_count = 2;
  configure(tb, config);
  const tlm::Telegram injected = tlm::selftest_telegram(config);

  Run run = run_selftest(tb, config, invariants);
  const unsigned good = 7u & ~(1u << faulty);
  const size_t copies = check_selftest_records(tb, run.records, injected, good);
  tb.checker().check(copies == size_t(config.copies()), "%zu self-test records, %d copies sent", copies,
                     config.copies());

  // The model's verdict from the copies each channel can deliver
  const tlm::SelfTestVote vote = agreeing_vote(injected, static_cast<uint8_t>(good));
  tlm::SelfTestCounters want;
  want.add(tlm::selftest_outcome(injected, {vote}, 7, false), 7);
  check_results(tb, want, "after the self-test");
}

// A transponder arrives during the second copy. The self-test is aborted uncounted, the
// transponder's telegrams leave as transponder records, and the retry passes after the field.
QF_TEST(selftest_abort) {
  tb.set_cycle_limit(10'000'000);
  const int64_t time_offset = reset_with_coupler(tb, coupler_setup(tb.args().seed + 37));
  flow::Invariants invariants(tb);
  tlm::SelfTestConfig config;
  config.quiet_time = 64;
  configure(tb, config);
  const tlm::Telegram injected = tlm::selftest_telegram(config);
  start_capture(tb);
  request(tb);
  tb.checker().check(wait_send(tb, 400000, "waiting for the quiet time"), "no self-test sent");

  // Start the transponder 1.5 copies into the self-test
  const uint64_t send_start = tb.coupler().stats().first_enabled;
  const double onset_ns = (double(send_start) + double(dac_bit_start(56 + 1536, config)) + 0.37) * kTickNs;
  flow::Scene scene = transponder(tb, onset_ns, 3);
  scene.time_offset = time_offset;
  scene.start(tb);
  const uint64_t onset = flow::ns_to_cycle(onset_ns);
  tb.checker().progress("self-test sends from cycle %llu, transponder from cycle %llu", ull(send_start), ull(onset));
  const std::array<unsigned, kChannels> timeouts_before = framer_timeouts(tb);
  tb.step_until([&] { return !tb.dut().dac_en_o; }, onset + 20 * kEnvelopeCycles - tb.cycle());
  const uint64_t stop = tb.cycle();
  tb.checker().progress("DAC off in cycle %llu, %lld cycles after the onset", ull(stop),
                        static_cast<long long>(stop) - static_cast<long long>(onset));
  tb.checker().check(stop > onset && stop <= onset + 4 * kEnvelopeCycles,
                     "DAC off in cycle %llu, transponder from %llu", ull(stop), ull(onset));
  // An abort leaves a retry pending
  const Status aborted = read_status(tb);
  tb.checker().check(!aborted.active && aborted.last_aborted && aborted.state == kQuiet && aborted.pending,
                     "after the abort: state %u active %d pending %d last_aborted %d", aborted.state, aborted.active,
                     aborted.pending, aborted.last_aborted);
  check_framers_restarted(tb, "after the abort");
  const std::array<unsigned, kChannels> timeouts_after = framer_timeouts(tb);
  for (int c = 0; c < kChannels; ++c)
    tb.checker().check(timeouts_after[c] == timeouts_before[c] + 1,
                       "channel %d: %u capture time-outs at the abort, expected the cut copy's one", c,
                       timeouts_after[c] - timeouts_before[c]);
  check_waveform(tb, config, tb.coupler().stats(), false);
  report_framers(tb, "at the abort");
  start_capture(tb);

  // Run the transponder to its end
  flow::run(tb, flow::ns_to_cycle(scene.generator->field_off_ns()) + kDrainCycles - tb.cycle(), "transponder");
  flow::drain(tb, 400000);
  report_framers(tb, "after the transponder");
  std::vector<Record> records = flow::collect(tb, invariants);

  // Expect the copy sent before the onset as a self-test record and the rest as telegrams
  const size_t copies = check_selftest_records(tb, records, injected, 7);
  tb.checker().check(copies == 1, "%zu self-test records, one copy sent before the transponder", copies);
  const TransponderMatch match = match_transponder(tb, scene, records);
  const size_t accepted = match.accepted().size();
  // The first telegram comes within the acquisition allowance of the onset, so it may be missed
  for (size_t e = 1; e < accepted; ++e)
    tb.checker().check(match.compare.matched[e] >= 0, "transponder telegram %zu has no record", e);
  tb.checker().check(accepted >= 2, "model accepts %zu transponder telegrams", accepted);
  tb.checker().check(!of_type(records, tlm::kRecPassEntry).empty(), "no passage entry record for the transponder");

  // Aborted, so neither passed nor failed (DR-2)
  tlm::SelfTestCounters want;
  want.add(tlm::selftest_outcome(injected, {}, 7, true), 7);
  check_results(tb, want, "after the transponder");
  const uint32_t irq = tb.apb_read(QF_IRQ_STATUS_OFFSET);
  tb.checker().check(irq & QF_IRQ_STATUS_SELFTEST_MASK, "IRQ_STATUS.SELFTEST not set by the abort");
  tb.checker().check(!(irq & QF_IRQ_STATUS_SELFTEST_OUTSIDE_MASK), "a self-test record was outside the self-test");

  // The retry waits for the quiet time after the field and then passes
  const uint64_t field_off = flow::ns_to_cycle(scene.generator->field_off_ns());
  const uint64_t earliest = field_off + uint64_t(config.quiet_time) * kEnvelopeCycles + kPrepareCycles + kLatInject;
  tb.checker().check(wait_send(tb, earliest + 8 * kEnvelopeCycles - std::min(tb.cycle(), earliest), "retry"),
                     "no retry after the transponder");
  const uint64_t first = tb.coupler().stats().first_enabled;
  tb.checker().progress("field off in cycle %llu, retry from cycle %llu", ull(field_off), ull(first));
  tb.checker().check(first >= earliest && first <= earliest + 6 * kEnvelopeCycles,
                     "retry sent from cycle %llu, expected from %llu", ull(first), ull(earliest));
  wait_end(tb, dac_cycles(config) + kSettleCycles + 100000);
  check_waveform(tb, config, tb.coupler().stats(), true);
  flow::drain(tb, 200000);
  const std::vector<Record> retried = flow::collect(tb, invariants);
  const size_t retry_copies = check_selftest_records(tb, retried, injected, 7);
  tb.checker().check(retry_copies == size_t(config.copies()), "%zu self-test records from the retry, %d copies sent",
                     retry_copies, config.copies());
  tb.checker().check(of_type(retried, tlm::kRecTelegram).empty(), "transponder record during the retry");
  const tlm::SelfTestVote vote = agreeing_vote(injected, 7);
  want.add(tlm::selftest_outcome(injected, {vote}, 7, false), 7);
  check_results(tb, want, "after the retry");
  const Status after = read_status(tb);
  tb.checker().check(after.state == kIdle && !after.pending, "after the retry: state %u pending %d", after.state,
                     after.pending);
}

// A request during a passage waits until every channel has been quiet for the quiet time
QF_TEST(selftest_passage_wait) {
  tb.set_cycle_limit(10'000'000);
  const int64_t time_offset = reset_with_coupler(tb, coupler_setup(tb.args().seed + 41));
  flow::Invariants invariants(tb);
  tlm::SelfTestConfig config;
  config.quiet_time = 256;
  config.repeat_count = 1;
  configure(tb, config);
  const tlm::Telegram injected = tlm::selftest_telegram(config);

  // A transponder field of two telegrams, and a request in its middle
  flow::Scene scene = transponder(tb, (double(tb.cycle()) + 20000.0) * kTickNs, 2);
  scene.time_offset = time_offset;
  scene.start(tb);
  const uint64_t field_off = flow::ns_to_cycle(scene.generator->field_off_ns());
  flow::run(tb, flow::ns_to_cycle(scene.setup.start_ns) + 600 * kCyclesPerBit - tb.cycle(), "field");
  start_capture(tb);
  request(tb);
  const uint32_t passage = tb.apb_read(QF_PASS_STATUS_OFFSET);
  tb.checker().check(passage & QF_PASS_STATUS_ACTIVE_MASK, "no passage active at the request");
  const Status waiting = read_status(tb);
  tb.checker().check(waiting.state == kQuiet && waiting.pending && !waiting.active,
                     "request during the passage: state %u pending %d active %d", waiting.state, waiting.pending,
                     waiting.active);

  // Nothing is sent before the field has been gone for the quiet time
  const uint64_t earliest = field_off + uint64_t(config.quiet_time) * kEnvelopeCycles + kPrepareCycles + kLatInject;
  tb.checker().check(wait_send(tb, earliest + 20 * kEnvelopeCycles - tb.cycle(), "waiting"), "no self-test sent");
  const uint64_t first = tb.coupler().stats().first_enabled;
  tb.checker().progress("field off in cycle %llu, first DAC cycle %llu, quiet time ends near %llu", ull(field_off),
                        ull(first), ull(earliest));
  tb.checker().check(first >= earliest && first <= earliest + 6 * kEnvelopeCycles,
                     "first DAC cycle %llu, field off %llu, expected from %llu", ull(first), ull(field_off),
                     ull(earliest));

  // The self-test then completes and passes
  const uint64_t end = wait_end(tb, dac_cycles(config) + kSettleCycles + 100000);
  tb.checker().progress("self-test ended in cycle %llu", ull(end));
  check_waveform(tb, config, tb.coupler().stats(), true);
  flow::drain(tb, 200000);
  const std::vector<Record> records = flow::collect(tb, invariants);
  tb.checker().check(check_selftest_records(tb, records, injected, 7) == 1, "one self-test record expected");

  // The transponder's telegrams all leave as transponder records
  const TransponderMatch match = match_transponder(tb, scene, records);
  const auto accepted = match.accepted();
  flow::check_all_delivered(tb, accepted, match.compare);
  tb.checker().check(accepted.size() == 2, "model accepts %zu transponder telegrams", accepted.size());

  tlm::SelfTestCounters want;
  want.last_pass = 7;
  want.pass = 1;
  check_results(tb, want, "after the self-test");
}

// Reset in mid-self-test, then a request in the first cycle after reset
QF_TEST(selftest_reset) {
  tb.set_cycle_limit(8'000'000);
  reset_with_coupler(tb, coupler_setup(tb.args().seed + 53));
  tlm::SelfTestConfig config;
  config.quiet_time = 64;
  config.repeat_count = 1;
  configure(tb, config);
  request(tb);
  tb.checker().check(wait_send(tb, 400000, "waiting"), "no self-test sent");
  flow::run(tb, 300000, "sending");
  tb.checker().check(tb.dut().dac_en_o, "self-test not sending before the reset");

  // Reset with the DAC running, which the harness checks is idle in reset and release
  tb.checker().progress("reset in cycle %llu of the sending", ull(tb.cycle() - tb.coupler().stats().first_enabled));
  tb.reset();
  tb.records().clear();
  start_capture(tb);

  // A request in the first cycle after reset is taken, at the reset configuration
  request(tb);
  const Status waiting = read_status(tb);
  tb.checker().check(waiting.state == kQuiet && waiting.pending && !waiting.active,
                     "first-cycle request: state %u pending %d active %d", waiting.state, waiting.pending,
                     waiting.active);
  const tlm::SelfTestConfig reset_config;
  tlm::SelfTestCounters none;
  check_results(tb, none, "after the reset");
  flow::Invariants invariants(tb);
  invariants.restart();

  // The reset configuration's quiet time counts from the reset
  tb.checker().check(wait_send(tb, earliest_send(reset_config.quiet_time) + 4 * kEnvelopeCycles, "waiting"),
                     "no self-test sent after the reset");
  const uint64_t first = tb.coupler().stats().first_enabled;
  tb.checker().check(first >= earliest_send(reset_config.quiet_time) &&
                         first <= earliest_send(reset_config.quiet_time) + 2 * kEnvelopeCycles,
                     "first DAC cycle %llu after the reset, expected from %llu", ull(first),
                     ull(earliest_send(reset_config.quiet_time)));
  wait_end(tb, dac_cycles(reset_config) + kSettleCycles + 100000);
  check_waveform(tb, reset_config, tb.coupler().stats(), true);
  flow::drain(tb, 200000);
  const std::vector<Record> records = flow::collect(tb, invariants);
  const size_t copies = check_selftest_records(tb, records, tlm::selftest_telegram(reset_config), 7);
  tb.checker().check(copies == size_t(reset_config.copies()), "%zu self-test records after the reset", copies);
  tlm::SelfTestCounters want;
  want.last_pass = 7;
  want.pass = 1;
  check_results(tb, want, "after the self-test");
}

// Self-tests on the interval alone, with no request from the host
QF_TEST(selftest_interval) {
  tb.set_cycle_limit(4'000'000);
  reset_with_coupler(tb, coupler_setup(tb.args().seed + 67));
  flow::Invariants invariants(tb);
  tlm::SelfTestConfig config;
  config.interval = 200;
  config.quiet_time = 16;
  config.repeat_count = 1;
  configure(tb, config);
  const uint64_t interval_cycles = uint64_t(config.interval) * kCyclesPerBit;
  tb.checker().progress("configured by cycle %llu, interval %llu cycles", ull(tb.cycle()), ull(interval_cycles));
  tb.checker().check(tb.cycle() < interval_cycles / 2, "configuration took until cycle %llu", ull(tb.cycle()));

  uint64_t start_from = 0;
  tlm::SelfTestCounters want;
  for (int round = 0; round < 2; ++round) {
    start_capture(tb);
    tb.checker().check(wait_send(tb, interval_cycles + 20 * kEnvelopeCycles, "waiting for the interval"),
                       "self-test %d not started by the interval", round);
    const uint64_t first = tb.coupler().stats().first_enabled;
    const uint64_t nominal = start_from + interval_cycles + 2 + kPrepareCycles + kLatInject;
    tb.checker().progress("self-test %d: first DAC cycle %llu, interval ends near %llu", round, ull(first),
                          ull(nominal));
    tb.checker().check(first + kCyclesPerBit >= nominal && first <= nominal + kCyclesPerBit,
                       "self-test %d: first DAC cycle %llu, expected within a bit of %llu", round, ull(first),
                       ull(nominal));
    start_from = wait_end(tb, dac_cycles(config) + kSettleCycles + 100000);
    // Framers restart at the end, so the next self-test is not framed at this one's phase
    check_framers_restarted(tb, "after the self-test");
    check_waveform(tb, config, tb.coupler().stats(), true);
    want.last_pass = 7;
    ++want.pass;
    check_results(tb, want, "after the interval's self-test");
  }
  flow::drain(tb, 200000);
  const std::vector<Record> records = flow::collect(tb, invariants);
  const tlm::Telegram injected = tlm::selftest_telegram(config);
  tb.checker().check(check_selftest_records(tb, records, injected, 7) == 2, "one self-test record per self-test");
}

// A request while a self-test sends leaves it undisturbed and starts the next one after it.
// A repeat count of 0 sends one copy.
QF_TEST(selftest_request_during) {
  tb.set_cycle_limit(3'000'000);
  reset_with_coupler(tb, coupler_setup(tb.args().seed + 79));
  flow::Invariants invariants(tb);
  tlm::SelfTestConfig config;
  config.quiet_time = 32;
  config.repeat_count = 0;
  configure(tb, config);

  // Second request while the first sends
  request_while_sending(tb);
  bool state_ok = false;
  const Status sending = read_sending(tb, config, state_ok);
  tb.checker().check(state_ok && sending.active && sending.pending,
                     "request while sending: state %u active %d pending %d", sending.state, sending.active,
                     sending.pending);
  tb.step_until([&] { return !tb.dut().dac_en_o; }, dac_cycles(config));
  const CouplerStats first = tb.coupler().stats();
  start_capture(tb);
  check_waveform(tb, config, first, true);
  const Status settling = read_status(tb);
  tb.checker().check(settling.state == kSettle && settling.active && settling.pending,
                     "settling with a request: state %u active %d pending %d", settling.state, settling.active,
                     settling.pending);

  // The quiet counts ran on during the self-test, so the pending one prepares one cycle after
  // the first ends, and active is low for that one cycle only
  tb.checker().check(wait_send(tb, kSettleCycles + 4000, "settling"), "pending self-test did not start");
  const uint64_t start = tb.coupler().stats().first_enabled;
  const uint64_t nominal = first.last_enabled + kSettleCycles + 1 + kPrepareCycles + kLatInject;
  tb.checker().progress("second self-test: first DAC cycle %llu, expected %llu", ull(start), ull(nominal));
  tb.checker().check(start == nominal, "second self-test sent from %llu, expected %llu", ull(start), ull(nominal));
  tlm::SelfTestCounters want;
  want.last_pass = 7;
  want.pass = 1;
  check_results(tb, want, "after the first self-test");

  wait_end(tb, dac_cycles(config) + kSettleCycles + 100000);
  check_waveform(tb, config, tb.coupler().stats(), true);
  flow::drain(tb, 200000);
  const std::vector<Record> records = flow::collect(tb, invariants);
  tb.checker().check(check_selftest_records(tb, records, tlm::selftest_telegram(config), 7) == 2,
                     "one self-test record per self-test");
  want.pass = 2;
  check_results(tb, want, "after both self-tests");
  const Status done = read_status(tb);
  tb.checker().check(done.state == kIdle && !done.pending, "after both: state %u pending %d", done.state, done.pending);
}

// Noise above the exit threshold on one channel holds a request in the quiet state. The
// self-test follows once the noise is gone (part 0) or once the channel is disabled (part 1),
// and a disabled channel neither passes nor fails.
QF_TEST(selftest_blocked) {
  tb.set_cycle_limit(3'000'000);
  CouplerSetup setup = coupler_setup(tb.args().seed + 83);
  const double quiet_noise = setup.noise_rms[2];
  const bool disable = tb.args().part == 1;
  // Noise of 450 LSB RMS keeps the channel's envelope above its exit threshold
  setup.noise_rms[2] = 450.0;
  reset_with_coupler(tb, setup);
  flow::Invariants invariants(tb);
  tlm::SelfTestConfig config;
  config.quiet_time = 64;
  config.repeat_count = 1;
  configure(tb, config);
  start_capture(tb);
  request(tb);
  flow::run(tb, 20 * uint64_t(config.quiet_time) * kEnvelopeCycles, "noisy channel");
  const Status held = read_status(tb);
  tb.checker().check(held.state == kQuiet && held.pending && !held.active, "with the noise: state %u pending %d active %d",
                     held.state, held.pending, held.active);
  tb.checker().check(tb.coupler().stats().enable_rises == 0, "self-test sent while a channel was above its exit level");

  // Quiet the channel again, or take it out of the configuration
  uint64_t earliest = 0;
  if (disable) {
    write_reg(tb, QF_CHAN_ENABLE_OFFSET, 0x3);
    tb.checker().check(flow::apply_config(tb), "channel enable not applied");
    earliest = tb.cycle() - 16 + kPrepareCycles + kLatInject;
    tb.checker().progress("channel 2 disabled by cycle %llu", ull(tb.cycle()));
  } else {
    setup.noise_rms[2] = quiet_noise;
    tb.set_coupler(setup);
    earliest = tb.cycle() + uint64_t(config.quiet_time) * kEnvelopeCycles + kPrepareCycles + kLatInject;
    tb.checker().progress("noise off in cycle %llu", ull(tb.cycle()));
  }
  tb.checker().check(wait_send(tb, uint64_t(config.quiet_time + 8) * kEnvelopeCycles + 2000, "released"),
                     "no self-test after the channel was released");
  const uint64_t first = tb.coupler().stats().first_enabled;
  tb.checker().progress("first DAC cycle %llu, expected from %llu", ull(first), ull(earliest));
  tb.checker().check(first >= earliest && first <= earliest + 4 * kEnvelopeCycles,
                     "first DAC cycle %llu, expected from %llu", ull(first), ull(earliest));
  wait_end(tb, dac_cycles(config) + kSettleCycles + 100000);
  check_waveform(tb, config, tb.coupler().stats(), true);
  flow::drain(tb, 200000);
  const std::vector<Record> records = flow::collect(tb, invariants);
  const unsigned members = disable ? 0x3 : 0x7;
  tb.checker().check(check_selftest_records(tb, records, tlm::selftest_telegram(config), members) == 1,
                     "one self-test record");

  // The model's verdict over the enabled channels
  const tlm::SelfTestVote vote = agreeing_vote(tlm::selftest_telegram(config), static_cast<uint8_t>(members));
  tlm::SelfTestCounters want;
  want.add(tlm::selftest_outcome(tlm::selftest_telegram(config), {vote}, static_cast<uint8_t>(members), false),
           static_cast<uint8_t>(members));
  check_results(tb, want, "after the self-test");
}

}  // namespace
}  // namespace qf::selftest
