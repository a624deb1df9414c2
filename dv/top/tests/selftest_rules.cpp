// Self-test rules against a live transponder

#include <algorithm>
#include <cmath>
#include <vector>

#include "Vqf_top.h"
#include "tests/monitor_common.h"
#include "tests/selftest_common.h"

namespace qf::selftest {
namespace {

// A quiet time longer than one telegram (1,024 envelope samples), so that a transponder that
// keeps sending holds every self-test back when its telegrams restart the count
constexpr uint16_t kLongQuiet = 1536;

// Transponder amplitudes below the exit threshold (0x80000, that is |I/Q| = 724 or A = 181 codes),
// as for a train standing beside a live transponder
constexpr std::array<double, kChannels> kWeakAmplitude{150.0, 160.0, 170.0};

// Injection at half the reset amplitude, so that the transponder stays about 9 dB above it on
// every channel and the sum of both stays below the entry threshold (A = 256 codes)
constexpr uint16_t kSoftInjection = 2048;

constexpr uint64_t kVoteSlack = 200;  // result to the first stream word, generous

// A transponder below the exit threshold from start_ns, for the given number of whole telegrams
// and cut_bits of the next one
flow::Scene weak_transponder(Harness& tb, double start_ns, int telegrams, int cut_bits) {
  flow::Scene scene = flow::Scene::clean(tb.rng(), 1200.0, 1);
  scene.setup.start_ns = start_ns;
  for (int c = 0; c < kChannels; ++c) scene.setup.channel[c].amplitude = kWeakAmplitude[c];
  const int64_t bits = stim::kPreambleBits + int64_t(telegrams) * stim::kTelegramBits + cut_bits;
  scene.setup.field_off_ns = start_ns + bits * flow::bit_period_ns(scene.setup.carrier_offset_hz);
  return scene;
}

// Cycle after the last bit of telegram k on air
uint64_t telegram_end(const flow::Scene& scene, int64_t k) {
  return flow::ns_to_cycle(scene.generator->boundary_ns(stim::kPreambleBits + (k + 1) * stim::kTelegramBits));
}

// Index of the transponder telegram whose sync a record stamps, or -1
int64_t telegram_of(const flow::Scene& scene, const Record& record) {
  for (int64_t k = 0; k < 64; ++k) {
    const double sync = scene.generator->sync_ns(k) / kTickNs - double(scene.time_offset);
    if (std::fabs(double(record.fused_stamp()) - sync) < 512.0 * kCyclesPerBit) return k;
  }
  return -1;
}

// Fault word, health and safe state: nothing may latch while a weak transponder meets a self-test
void check_monitor_clean(Harness& tb, const char* when) {
  const montest::HostView view = montest::read_monitor(tb);
  tb.checker().check(view.fault == 0, "%s: FAULT %08X, expected 0", when, view.fault);
  tb.checker().check(view.healthy == 7, "%s: healthy %s, expected 111", when, flow::mask_text(view.healthy).c_str());
  tb.checker().check(!view.safe_state && !tb.dut().safe_state_o, "%s: safe state requested", when);
}

// The field stays below the exit threshold, so it never opens a channel or a passage
void check_no_passage(Harness& tb, const char* when) {
  const uint32_t passage = tb.apb_read(QF_PASS_STATUS_OFFSET);
  const unsigned count = field(passage, QF_PASS_STATUS_COUNT_MASK, QF_PASS_STATUS_COUNT_LSB);
  const unsigned open = field(passage, QF_PASS_STATUS_CHAN_OPEN_MASK, QF_PASS_STATUS_CHAN_OPEN_LSB);
  tb.checker().check(count == 0 && open == 0, "%s: %u passages, channels open %s, expected none", when, count,
                     flow::mask_text(open).c_str());
}

// Telegram records against the model, from the first telegram the receiver may take
void compare_transponder(Harness& tb, flow::Scene& scene, const std::vector<Record>& records, int64_t from) {
  const TransponderMatch match = match_transponder(tb, scene, records);
  const auto accepted = match.accepted();
  for (size_t e = 0; e < accepted.size(); ++e) {
    const double sync = double(accepted[e]->fused);
    int64_t k = -1;
    for (int64_t n = 0; n < 64 && k < 0; ++n)
      if (std::fabs(scene.generator->sync_ns(n) / kTickNs - double(scene.time_offset) - sync) < 512.0 * kCyclesPerBit)
        k = n;
    if (k >= from)
      tb.checker().check(match.compare.matched[e] >= 0, "transponder telegram %lld has no record",
                         static_cast<long long>(k));
  }
  for (const Record& record : of_type(records, tlm::kRecTelegram))
    tb.checker().check((record.flags() & ~(1u << tlm::kFlagStampUntrusted)) == 0,
                       "record %u: transponder telegram with flags %u", record.sequence(), record.flags());
}

// A weak transponder below the exit threshold holds a pending self-test back, because every
// accepted telegram restarts the quiet time. The self-test starts a quiet time after the last
// accepted telegram, not after the field end and not at the request.
QF_TEST(selftest_quiet_restart) {
  tb.set_cycle_limit(9'000'000);
  const int64_t time_offset = reset_with_coupler(tb, coupler_setup(tb.args().seed + 101));
  flow::Invariants invariants(tb);
  tlm::SelfTestConfig config;
  config.quiet_time = kLongQuiet;
  config.repeat_count = 1;
  configure(tb, config);
  const tlm::Telegram injected = tlm::selftest_telegram(config);

  // Send three whole telegrams and 400 bits of a fourth, which is never accepted
  flow::Scene scene = weak_transponder(tb, 20000.0, 3, 400);
  scene.time_offset = time_offset;
  scene.start(tb);
  const uint64_t field_off = flow::ns_to_cycle(scene.generator->field_off_ns());
  tb.checker().progress("weak transponder from cycle %llu to %llu", ull(flow::ns_to_cycle(scene.setup.start_ns)),
                        ull(field_off));

  // Request after the second telegram, when the count since reset is far past the quiet time
  const uint64_t request_at = telegram_end(scene, 1) + 100 * kCyclesPerBit;
  flow::run(tb, request_at - tb.cycle(), "field");
  tb.checker().check(request_at > uint64_t(kLongQuiet) * kEnvelopeCycles + 20000,
                     "request in cycle %llu comes before a quiet time since reset", ull(request_at));
  start_capture(tb);
  request(tb);
  const Status waiting = read_status(tb);
  tb.checker().check(waiting.state == kQuiet && waiting.pending && !waiting.active,
                     "request with the weak field: state %u pending %d active %d", waiting.state, waiting.pending,
                     waiting.active);

  // Check that the request waits while the field lasts
  flow::run(tb, field_off + 1000 - tb.cycle(), "held");
  const Status held = read_status(tb);
  tb.checker().check(held.state == kQuiet && held.pending && !held.active, "at the field end: state %u pending %d active %d",
                     held.state, held.pending, held.active);
  tb.checker().check(tb.coupler().stats().enable_rises == 0, "self-test sent from cycle %llu during the weak field",
                     ull(tb.coupler().stats().first_enabled));
  std::vector<Record> records = flow::collect(tb, invariants);

  // Expect the start a quiet time after the last accepted telegram
  const Record* last = nullptr;
  for (const Record& record : records)
    if (record.type() == tlm::kRecTelegram) last = &record;
  if (!tb.checker().check(last != nullptr, "no transponder record before the field end")) return;
  const int64_t last_index = telegram_of(scene, *last);
  tb.checker().check(last_index == 2, "last transponder record is telegram %lld, expected 2",
                     static_cast<long long>(last_index));
  const uint64_t quiet = uint64_t(kLongQuiet) * kEnvelopeCycles;
  const uint64_t earliest = telegram_end(scene, 2) + quiet - kEnvelopeCycles + 1 + kPrepareCycles + kLatInject;
  const uint64_t latest = last->first_cycle + kVoteSlack + quiet + 1 + kPrepareCycles + kLatInject;
  tb.checker().check(wait_send(tb, latest + 1000 - tb.cycle(), "quiet time"), "no self-test after the weak field");
  const uint64_t first = tb.coupler().stats().first_enabled;
  tb.checker().progress("last accepted telegram ends on air in cycle %llu, its record from %llu, field off %llu",
                        ull(telegram_end(scene, 2)), ull(last->first_cycle), ull(field_off));
  tb.checker().progress("first DAC cycle %llu, expected %llu to %llu (a quiet time after the field end gives %llu)",
                        ull(first), ull(earliest), ull(latest), ull(field_off + quiet));
  tb.checker().check(first >= earliest && first <= latest, "first DAC cycle %llu, expected %llu to %llu", ull(first),
                     ull(earliest), ull(latest));

  // Check that the self-test then passes on every channel
  wait_end(tb, dac_cycles(config) + kSettleCycles + 100000);
  check_waveform(tb, config, tb.coupler().stats(), true);
  flow::drain(tb, 200000);
  const std::vector<Record> after = flow::collect(tb, invariants);
  records.insert(records.end(), after.begin(), after.end());
  tb.checker().check(check_selftest_records(tb, records, injected, 7) == 1, "one self-test record expected");
  compare_transponder(tb, scene, records, 1);
  tlm::SelfTestCounters want;
  want.last_pass = 7;
  want.pass = 1;
  check_results(tb, want, "after the self-test");
  check_no_passage(tb, "after the self-test");
  check_monitor_clean(tb, "after the self-test");
}

// A weak transponder starts during a self-test. Its first accepted telegram aborts the self-test
// uncounted without restarting the loops or framers, so the next telegram is delivered too. The
// request stays pending, and the retry follows a quiet time after the last accepted telegram and
// passes.
QF_TEST(selftest_real_abort) {
  tb.set_cycle_limit(12'000'000);
  const int64_t time_offset = reset_with_coupler(tb, coupler_setup(tb.args().seed + 103));
  flow::Invariants invariants(tb);
  tlm::SelfTestConfig config;
  config.quiet_time = kLongQuiet;
  config.repeat_count = 3;
  config.amplitude = kSoftInjection;
  configure(tb, config);
  const tlm::Telegram injected = tlm::selftest_telegram(config);
  start_capture(tb);
  request(tb);
  tb.checker().check(wait_send(tb, uint64_t(kLongQuiet + 8) * kEnvelopeCycles + 4000, "quiet time since reset"),
                     "no self-test sent");
  const uint64_t send_start = tb.coupler().stats().first_enabled;
  bool state_ok = false;
  const Status sending = read_sending(tb, config, state_ok);
  tb.checker().check(state_ok && sending.active, "before the field: state %u active %d", sending.state,
                     sending.active);

  // Start the transponder at the 20th bit of the self-test, for four telegrams
  const double onset_ns = (double(send_start) + double(dac_bit_start(20, config)) + 0.41) * kTickNs;
  flow::Scene scene = weak_transponder(tb, onset_ns, 4, 4);
  scene.time_offset = time_offset;
  scene.start(tb);
  const uint64_t field_off = flow::ns_to_cycle(scene.generator->field_off_ns());
  tb.checker().progress("self-test sends from cycle %llu, weak transponder from %llu to %llu", ull(send_start),
                        ull(flow::ns_to_cycle(onset_ns)), ull(field_off));

  // Step to the abort, keeping every record seen on the way
  const uint64_t send_end = send_start + dac_cycles(config);
  tb.step_until([&] { return !tb.dut().dac_en_o; }, send_end + 10 - tb.cycle());
  const uint64_t stop = tb.cycle();
  tb.checker().check(stop < send_end, "self-test sent to its end in cycle %llu, no abort", ull(stop));
  tb.step(4);
  const Status aborted = read_status(tb);
  tb.checker().check(!aborted.active && aborted.last_aborted && aborted.state == kQuiet && aborted.pending,
                     "after the abort: state %u active %d pending %d last_aborted %d", aborted.state, aborted.active,
                     aborted.pending, aborted.last_aborted);
  // Check that the loops and framers keep the transponder, because an abort by a real telegram
  // restarts neither
  for (int c = 0; c < kChannels; ++c) {
    const unsigned carrier = tb.apb_read(QF_CR_STATUS_OFFSET(c)) & QF_CR_STATUS_LOCK_MASK;
    const unsigned timing = tb.apb_read(QF_ST_STATUS_OFFSET(c)) & QF_ST_STATUS_LOCK_MASK;
    const unsigned framer = field(tb.apb_read(QF_FR_STATUS_OFFSET(c)), QF_FR_STATUS_STATE_MASK, QF_FR_STATUS_STATE_LSB);
    tb.checker().progress("after the abort: channel %d carrier lock %u timing lock %u framer state %u", c, carrier,
                          timing, framer);
    tb.checker().check(carrier && timing && framer == 2, "after the abort: channel %d carrier lock %u timing lock %u "
                       "framer state %u, expected both locks and a confirmed framer", c, carrier, timing, framer);
  }
  check_waveform(tb, config, tb.coupler().stats(), false);
  flow::drain(tb, 20000);
  std::vector<Record> records = flow::collect(tb, invariants);

  // Check that the abort follows the first accepted transponder telegram
  const Record* first_real = nullptr;
  for (const Record& record : records)
    if (record.type() == tlm::kRecTelegram && !first_real) first_real = &record;
  int64_t first_index = 0;
  if (tb.checker().check(first_real != nullptr, "self-test stopped in cycle %llu with no transponder record", ull(stop))) {
    const int64_t k = telegram_of(scene, *first_real);
    first_index = std::max<int64_t>(0, k);
    const uint64_t air_end = telegram_end(scene, first_index);
    tb.checker().progress("telegram %lld ends on air in cycle %llu, its record from %llu, DAC off in cycle %llu",
                          static_cast<long long>(k), ull(air_end), ull(first_real->first_cycle), ull(stop));
    tb.checker().check(k >= 0 && stop > air_end && stop <= first_real->first_cycle + 8,
                       "DAC off in cycle %llu, expected after telegram %lld ends (%llu) and by its record (%llu)",
                       ull(stop), static_cast<long long>(k), ull(air_end), ull(first_real->first_cycle));
    for (const Record& record : records)
      tb.checker().check(record.type() != tlm::kRecTelegram || record.first_cycle <= first_real->first_cycle,
                         "record %u: second transponder record before the abort", record.sequence());
  }
  const size_t cut_copies = of_type(records, tlm::kRecSelfTest).size();
  tb.checker().check(cut_copies == 0, "%zu self-test records from a self-test the transponder covered", cut_copies);
  tlm::SelfTestCounters want;
  want.add(tlm::selftest_outcome(injected, {}, 7, true), 7);
  check_results(tb, want, "after the abort");
  const uint32_t irq = tb.apb_read(QF_IRQ_STATUS_OFFSET);
  tb.checker().check(irq & QF_IRQ_STATUS_SELFTEST_MASK, "IRQ_STATUS.SELFTEST not set by the abort");
  check_monitor_clean(tb, "after the abort");

  // Check that the retry waits while the field lasts
  flow::run(tb, field_off + 1000 - tb.cycle(), "held");
  tb.checker().check(tb.coupler().stats().enable_rises == 1, "self-test sent again during the weak field");
  const Status held = read_status(tb);
  tb.checker().check(held.state == kQuiet && held.pending && !held.active, "at the field end: state %u pending %d active %d",
                     held.state, held.pending, held.active);
  const std::vector<Record> during = flow::collect(tb, invariants);
  records.insert(records.end(), during.begin(), during.end());
  const Record* last = nullptr;
  for (const Record& record : records)
    if (record.type() == tlm::kRecTelegram) last = &record;
  if (!tb.checker().check(last != nullptr, "no transponder record")) return;
  const int64_t last_index = telegram_of(scene, *last);
  tb.checker().check(last_index == 3, "last transponder record is telegram %lld, expected 3",
                     static_cast<long long>(last_index));

  // Expect the retry a quiet time after the last accepted telegram
  start_capture(tb);
  const uint64_t quiet = uint64_t(kLongQuiet) * kEnvelopeCycles;
  const uint64_t earliest = telegram_end(scene, 3) + quiet - kEnvelopeCycles + 1 + kPrepareCycles + kLatInject;
  const uint64_t latest = last->first_cycle + kVoteSlack + quiet + 1 + kPrepareCycles + kLatInject;
  tb.checker().check(wait_send(tb, latest + 1000 - tb.cycle(), "retry"), "no retry after the weak field");
  const uint64_t retry = tb.coupler().stats().first_enabled;
  tb.checker().progress("retry from cycle %llu, expected %llu to %llu", ull(retry), ull(earliest), ull(latest));
  tb.checker().check(retry >= earliest && retry <= latest, "retry from cycle %llu, expected %llu to %llu", ull(retry),
                     ull(earliest), ull(latest));
  wait_end(tb, dac_cycles(config) + kSettleCycles + 100000);
  check_waveform(tb, config, tb.coupler().stats(), true);
  flow::drain(tb, 200000);
  const std::vector<Record> retried = flow::collect(tb, invariants);
  records.insert(records.end(), retried.begin(), retried.end());
  const size_t copies = check_selftest_records(tb, retried, injected, 7);
  tb.checker().check(copies == size_t(config.copies()), "%zu self-test records from the retry, %d copies sent", copies,
                     config.copies());

  // Check the transponder records, the results and the monitor
  compare_transponder(tb, scene, records, first_index);
  const tlm::SelfTestVote vote = agreeing_vote(injected, 7);
  want.add(tlm::selftest_outcome(injected, {vote}, 7, false), 7);
  check_results(tb, want, "after the retry");
  const Status done = read_status(tb);
  tb.checker().check(done.state == kIdle && !done.pending, "after the retry: state %u pending %d", done.state,
                     done.pending);
  tb.checker().check(!(tb.apb_read(QF_IRQ_STATUS_OFFSET) & QF_IRQ_STATUS_SELFTEST_OUTSIDE_MASK),
                     "a self-test record was outside the self-test");
  check_no_passage(tb, "after the retry");
  check_monitor_clean(tb, "after the retry");
}

// Loop status of every channel: carrier and timing lock must both read 0 while a restart holds
void check_loops_restarted(Harness& tb, const char* when) {
  for (int c = 0; c < kChannels; ++c) {
    const uint32_t carrier = tb.apb_read(QF_CR_STATUS_OFFSET(c));
    const uint32_t timing = tb.apb_read(QF_ST_STATUS_OFFSET(c));
    const bool locked = (carrier & (QF_CR_STATUS_LOCK_MASK | QF_CR_STATUS_TRACKING_MASK)) ||
                        (timing & (QF_ST_STATUS_LOCK_MASK | QF_ST_STATUS_TRACKING_MASK));
    tb.checker().check(!locked, "%s: channel %d carrier status 0x%X timing status 0x%X, expected acquisition", when, c,
                       carrier & 3u, timing & 3u);
  }
}

// Lock losses counted by every channel's carrier and timing loops
std::array<unsigned, 2 * kChannels> lock_losses(Harness& tb) {
  std::array<unsigned, 2 * kChannels> counts{};
  for (int c = 0; c < kChannels; ++c) {
    counts[2 * c] = field(tb.apb_read(QF_CR_COUNT_OFFSET(c)), QF_CR_COUNT_LOCK_LOSS_MASK, QF_CR_COUNT_LOCK_LOSS_LSB);
    counts[2 * c + 1] = field(tb.apb_read(QF_ST_COUNT_OFFSET(c)), QF_ST_COUNT_LOCK_LOSS_MASK, QF_ST_COUNT_LOCK_LOSS_LSB);
  }
  return counts;
}

void check_no_new_losses(Harness& tb, const std::array<unsigned, 2 * kChannels>& before, const char* when) {
  const std::array<unsigned, 2 * kChannels> after = lock_losses(tb);
  for (int c = 0; c < kChannels; ++c)
    tb.checker().check(after[2 * c] == before[2 * c] && after[2 * c + 1] == before[2 * c + 1],
                       "%s: channel %d lock losses %u and %u, %u and %u before the restart", when, c, after[2 * c],
                       after[2 * c + 1], before[2 * c], before[2 * c + 1]);
}

// Two self-tests back to back at the shortest quiet time, the second prepared in the cycle after
// the first ends, and a transponder 10 kHz away from the self-test carrier that arrives just
// after the second ends. The loops restart at each end and through each preparation, so every
// channel passes both self-tests and decodes every telegram of the transponder. Part 0 sends the
// self-tests at +5 kHz and the transponder at -5 kHz, part 1 the other way round.
QF_TEST(selftest_loop_restart) {
  tb.set_cycle_limit(8'000'000);
  const int64_t time_offset = reset_with_coupler(tb, coupler_setup(tb.args().seed + 107));
  flow::Invariants invariants(tb);
  tlm::SelfTestConfig config;
  config.quiet_time = 0;
  config.repeat_count = 1;
  const int sign = tb.args().part == 1 ? -1 : 1;
  config.freq_word = uint32_t(53'687'091 + sign * int64_t(kFreqWordPer5kHz));
  configure(tb, config);
  const tlm::Telegram injected = tlm::selftest_telegram(config);
  const uint64_t send = dac_cycles(config);

  // Run the first self-test and request the second while it sends
  request_while_sending(tb);
  tb.step_until([&] { return !tb.dut().dac_en_o; }, send);
  const CouplerStats first = tb.coupler().stats();
  check_waveform(tb, config, first, true);
  start_capture(tb);

  // Check that the second prepares from the cycle after the first ends, with the loops in restart
  // and no lock loss counted for it
  const uint64_t first_end = first.last_enabled + kSettleCycles;
  flow::run(tb, first_end - 60 - tb.cycle(), "settling");
  const std::array<unsigned, 2 * kChannels> settled = lock_losses(tb);
  flow::run(tb, first_end + 200 - tb.cycle(), "restart");
  const Status preparing = read_status(tb);
  tb.checker().check(preparing.state == kPrepare && preparing.active && !preparing.pending,
                     "after the first self-test: state %u active %d pending %d", preparing.state, preparing.active,
                     preparing.pending);
  check_loops_restarted(tb, "preparing the second self-test");
  check_no_new_losses(tb, settled, "preparing the second self-test");
  tlm::SelfTestCounters want;
  want.last_pass = 7;
  want.pass = 1;
  check_results(tb, want, "after the first self-test");

  tb.checker().check(wait_send(tb, kPrepareCycles + 1000, "preparing"), "second self-test not sent");
  const uint64_t second_start = tb.coupler().stats().first_enabled;
  const uint64_t nominal = first.last_enabled + kSettleCycles + 1 + kPrepareCycles + kLatInject;
  tb.checker().progress("second self-test sends from cycle %llu, expected %llu", ull(second_start), ull(nominal));
  tb.checker().check(second_start == nominal, "second self-test sent from %llu, expected %llu", ull(second_start),
                     ull(nominal));

  // Start a transponder 10 kHz away 1,000 cycles after the second self-test ends
  const uint64_t second_end = second_start + send - 1 + kSettleCycles;
  flow::Scene scene = flow::Scene::clean(tb.rng(), -5000.0 * sign, 2);
  scene.setup.start_ns = double(second_end + 1000) * kTickNs + 0.61;
  const double period = flow::bit_period_ns(scene.setup.carrier_offset_hz);
  scene.setup.field_off_ns = scene.setup.start_ns + (stim::kPreambleBits + 3 * stim::kTelegramBits + 4) * period;
  scene.time_offset = time_offset;
  scene.start(tb);
  tb.checker().progress("second self-test ends near cycle %llu, transponder from cycle %llu", ull(second_end),
                        ull(flow::ns_to_cycle(scene.setup.start_ns)));

  flow::run(tb, second_end - 60 - tb.cycle(), "sending");
  const std::array<unsigned, 2 * kChannels> before_end = lock_losses(tb);
  const uint64_t ended = wait_end(tb, send + kSettleCycles + 100000);
  tb.checker().progress("second self-test ended in cycle %llu", ull(ended));
  tb.checker().check(ended + 4 >= second_end && ended <= second_end + 4, "second self-test ended in cycle %llu, "
                     "expected %llu", ull(ended), ull(second_end));
  check_loops_restarted(tb, "after the second self-test");
  check_no_new_losses(tb, before_end, "after the second self-test");
  check_waveform(tb, config, tb.coupler().stats(), true);
  want.pass = 2;
  check_results(tb, want, "after the second self-test");

  // Check that every telegram decodes on every channel, as after reset
  flow::run(tb, flow::ns_to_cycle(scene.generator->field_off_ns()) + 40000 - tb.cycle(), "transponder");
  flow::drain(tb, 400000);
  const std::vector<Record> records = flow::collect(tb, invariants);
  tb.checker().check(check_selftest_records(tb, records, injected, 7) == 2, "one self-test record per self-test");
  const TransponderMatch match = match_transponder(tb, scene, records, 1.0);
  const auto accepted = match.accepted();
  flow::check_all_delivered(tb, accepted, match.compare);
  tb.checker().check(accepted.size() == 3, "model accepts %zu telegrams, expected 3", accepted.size());
  for (const tlm::VoteResult* vote : accepted)
    tb.checker().check(vote->agree == 7, "model: agree %s, expected 111", flow::mask_text(vote->agree).c_str());
  tb.checker().check(!of_type(records, tlm::kRecPassEntry).empty() && !of_type(records, tlm::kRecPassExit).empty(),
                     "no passage records for the transponder");
  check_results(tb, want, "after the transponder");
  check_monitor_clean(tb, "after the transponder");
}

}  // namespace
}  // namespace qf::selftest
