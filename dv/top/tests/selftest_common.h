// Shared helpers of the self-test tests

#pragma once

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <vector>

#include "Vqf_top.h"
#include "tests/flow_common.h"
#include "tlm/qf_tlm_selftest.h"

namespace qf::selftest {

using flow::field;
using flow::write_reg;

using tlm::bit_start;
using tlm::dac_bit_start;
using tlm::dac_cycles;
using tlm::expected_sums;
using tlm::send_cycles;

constexpr uint32_t kFreqWordPer5kHz = 67'109;
constexpr uint64_t kPrepareCycles = 961;
constexpr uint64_t kLatInject = 4;
constexpr uint64_t kSettleCycles = 12'800;
constexpr uint64_t kEnvelopeCycles = 640;

inline unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

enum State : unsigned { kIdle = 0, kQuiet = 1, kPrepare = 2, kSend = 3, kSettle = 4 };

struct Status {
  unsigned state = 0;
  bool active = false;
  bool pending = false;
  bool last_aborted = false;
  unsigned last_pass = 0;
  unsigned last_fail = 0;
};

inline Status read_status(Harness& tb) {
  const uint32_t value = tb.apb_read(QF_INJ_STATUS_OFFSET);
  Status status;
  status.state = field(value, QF_INJ_STATUS_STATE_MASK, QF_INJ_STATUS_STATE_LSB);
  status.active = field(value, QF_INJ_STATUS_ACTIVE_MASK, QF_INJ_STATUS_ACTIVE_LSB);
  status.pending = field(value, QF_INJ_STATUS_PENDING_MASK, QF_INJ_STATUS_PENDING_LSB);
  status.last_aborted = field(value, QF_INJ_STATUS_LAST_ABORTED_MASK, QF_INJ_STATUS_LAST_ABORTED_LSB);
  status.last_pass = field(value, QF_INJ_STATUS_LAST_PASS_MASK, QF_INJ_STATUS_LAST_PASS_LSB);
  status.last_fail = field(value, QF_INJ_STATUS_LAST_FAIL_MASK, QF_INJ_STATUS_LAST_FAIL_LSB);
  return status;
}

// Read the status while the DAC is on, and say whether its state fits the time of the read. The
// ramp up belongs to InjPrepare, and InjSend starts LatInject cycles before its first bit reaches
// the DAC, so a read that straddles that change may see either state.
inline Status read_sending(Harness& tb, const tlm::SelfTestConfig& config, bool& state_ok) {
  const uint64_t send_from = tb.coupler().stats().first_enabled + config.ramp_cycles() - kLatInject;
  const uint64_t before = tb.cycle();
  const Status status = read_status(tb);
  const uint64_t after = tb.cycle();
  if (after < send_from)
    state_ok = status.state == kPrepare;
  else if (before >= send_from)
    state_ok = status.state == kSend;
  else
    state_ok = status.state == kPrepare || status.state == kSend;
  return status;
}

// Compare the host's view of the results with the model's counters
inline void check_results(Harness& tb, const tlm::SelfTestCounters& want, const char* when) {
  const Status status = read_status(tb);
  const uint32_t counts = tb.apb_read(QF_INJ_COUNT_OFFSET);
  const unsigned pass = field(counts, QF_INJ_COUNT_PASS_MASK, QF_INJ_COUNT_PASS_LSB);
  const unsigned fail = field(counts, QF_INJ_COUNT_FAIL_MASK, QF_INJ_COUNT_FAIL_LSB);
  const unsigned abort = field(tb.apb_read(QF_INJ_ABORT_OFFSET), QF_INJ_ABORT_COUNT_MASK, QF_INJ_ABORT_COUNT_LSB);
  tb.checker().progress("%s: passed %u failed %u aborted %u, last pass %s fail %s aborted %d", when, pass, fail, abort,
                        flow::mask_text(status.last_pass).c_str(), flow::mask_text(status.last_fail).c_str(),
                        status.last_aborted);
  tb.checker().check(pass == want.pass && fail == want.fail && abort == want.abort,
                     "%s: counts passed %u failed %u aborted %u, expected %u %u %u", when, pass, fail, abort, want.pass,
                     want.fail, want.abort);
  tb.checker().check(status.last_pass == want.last_pass && status.last_fail == want.last_fail &&
                         status.last_aborted == want.last_aborted,
                     "%s: last pass %s fail %s aborted %d, expected %s %s %d", when,
                     flow::mask_text(status.last_pass).c_str(), flow::mask_text(status.last_fail).c_str(),
                     status.last_aborted, flow::mask_text(want.last_pass).c_str(),
                     flow::mask_text(want.last_fail).c_str(), want.last_aborted);
}

// Framer state and counts of every channel, for reading a failure
inline void report_framers(Harness& tb, const char* when) {
  for (int c = 0; c < kChannels; ++c) {
    const uint32_t status = tb.apb_read(QF_FR_STATUS_OFFSET(c));
    const uint32_t crc = tb.apb_read(QF_FR_CRC_OFFSET(c));
    tb.checker().progress("%s: channel %d framer state %u, syncs %u, CRC ok %u fail %u", when, c,
                          field(status, QF_FR_STATUS_STATE_MASK, QF_FR_STATUS_STATE_LSB),
                          field(status, QF_FR_STATUS_SYNC_MASK, QF_FR_STATUS_SYNC_LSB),
                          field(crc, QF_FR_CRC_OK_MASK, QF_FR_CRC_OK_LSB), field(crc, QF_FR_CRC_FAIL_MASK, QF_FR_CRC_FAIL_LSB));
  }
}

// Every framer hunts again after a self-test ends or is aborted
inline void check_framers_restarted(Harness& tb, const char* when) {
  for (int c = 0; c < kChannels; ++c) {
    const unsigned state = field(tb.apb_read(QF_FR_STATUS_OFFSET(c)), QF_FR_STATUS_STATE_MASK, QF_FR_STATUS_STATE_LSB);
    tb.checker().check(state == 0, "%s: channel %d framer state %u, expected hunt", when, c, state);
  }
}

inline std::array<unsigned, kChannels> framer_timeouts(Harness& tb) {
  std::array<unsigned, kChannels> counts{};
  for (int c = 0; c < kChannels; ++c)
    counts[c] = field(tb.apb_read(QF_FR_REPEAT_OFFSET(c)), QF_FR_REPEAT_TIMEOUT_MASK, QF_FR_REPEAT_TIMEOUT_LSB);
  return counts;
}

// Loop coupler used by every self-test: 1 % element mismatch, a little noise, channels apart in coupling
inline CouplerSetup coupler_setup(uint64_t seed) {
  CouplerSetup setup;
  setup.enable = true;
  setup.mismatch_rms = 0.01;
  setup.coupling = {100.0, 85.0, 115.0};
  setup.noise_rms = {1.0, 1.0, 1.0};
  setup.seed = seed;
  return setup;
}

// Reset with the loop coupler in place and return the stamps' time offset
inline int64_t reset_with_coupler(Harness& tb, const CouplerSetup& setup) {
  tb.set_coupler(setup);
  tb.reset();
  return flow::measure_time_offset(tb);
}

// Write the injector's shadow configuration and apply it. A +ramp_step argument replaces the
// test's ramp step, so every configured self-test can be run with another ramp.
inline void configure(Harness& tb, tlm::SelfTestConfig& config) {
  config.ramp_step = static_cast<uint16_t>(tb.args().value("ramp_step", config.ramp_step) & 0xFFF);
  tb.checker().progress("injector ramp step %u cycles", config.ramp_step);
  write_reg(tb, QF_INJ_INTERVAL_OFFSET, config.interval);
  write_reg(tb, QF_INJ_CTRL_OFFSET,
            uint32_t(config.quiet_time) << QF_INJ_CTRL_QUIET_TIME_LSB |
                uint32_t(config.repeat_count & 0xF) << QF_INJ_CTRL_REPEAT_COUNT_LSB |
                uint32_t(config.header_low & 0xFFF) << QF_INJ_CTRL_HEADER_LOW_LSB);
  write_reg(tb, QF_INJ_AMPLITUDE_OFFSET, config.amplitude);
  write_reg(tb, QF_INJ_FREQ_OFFSET, config.freq_word);
  write_reg(tb, QF_INJ_SEED_OFFSET, config.prbs_seed);

  // Keep the abort hold that shares the ramp register
  const uint32_t ramp = tb.apb_read(QF_INJ_RAMP_OFFSET) & ~QF_INJ_RAMP_RAMP_STEP_MASK;
  write_reg(tb, QF_INJ_RAMP_OFFSET, ramp | uint32_t(config.ramp_step) << QF_INJ_RAMP_RAMP_STEP_LSB);
  tb.checker().check(flow::apply_config(tb), "injector configuration not applied");
}

// The request reaches the injector in the cycle after the write and shows in the status one
// cycle later, so the step lets a read that follows see it
inline void request(Harness& tb) {
  write_reg(tb, QF_CTRL_OFFSET, QF_CTRL_SELFTEST_MASK);
  tb.step(1);
}

// Clear the coupler's statistics and capture the DAC stream from here on
inline void start_capture(Harness& tb) {
  tb.coupler().stats() = CouplerStats();
  tb.coupler().stats().capture = true;
}

// Check what the DAC sent against the model, up to the cut of an aborted self-test
inline void check_waveform(Harness& tb, const tlm::SelfTestConfig& config, const CouplerStats& stats, bool complete) {
  Checker& checker = tb.checker();
  const std::vector<uint8_t> want = tlm::expected_sums(config);
  checker.progress("DAC enabled for %llu cycles from cycle %llu, model sends %zu", ull(stats.enabled_cycles),
                   ull(stats.first_enabled), want.size());
  checker.check(stats.enable_rises == 1, "DAC enable rose %llu times", ull(stats.enable_rises));
  checker.check(stats.idle_active == 0 && stats.idle_toggles == 0,
                "%llu cycles with elements set and %llu toggles while the DAC was disabled", ull(stats.idle_active),
                ull(stats.idle_toggles));
  checker.check(stats.last_enabled + 1 - stats.first_enabled == stats.enabled_cycles, "DAC enable not contiguous");
  if (complete)
    checker.check(stats.enabled_cycles == want.size(), "DAC enabled for %llu cycles, expected %zu",
                  ull(stats.enabled_cycles), want.size());
  else
    checker.check(stats.enabled_cycles < want.size(), "cut self-test sent %llu cycles of %zu",
                  ull(stats.enabled_cycles), want.size());
  const size_t length = std::min(stats.sums.size(), want.size());
  size_t errors = 0;
  size_t first = length;
  for (size_t i = 0; i < length; ++i)
    if (stats.sums[i] != want[i]) {
      if (errors == 0) first = i;
      ++errors;
    }
  if (errors)
    checker.progress("first element count mismatch in DAC cycle %zu: %u set, model %u", first, stats.sums[first],
                     want[first]);
  checker.check(errors == 0, "%zu of %zu DAC cycles differ from the conventional modulator's output", errors, length);

  // Check that each ramp cycle drives exactly the low elements of its level
  size_t ramp_errors = 0;
  size_t ramp_checked = 0;
  const size_t coded = std::min(stats.codes.size(), want.size());
  for (size_t i = 0; i < coded; ++i) {
    const int level = tlm::ramp_level(config, i);
    if (level == 0) continue;
    ++ramp_checked;
    if (stats.codes[i] != (1u << level) - 1) {
      if (ramp_errors == 0)
        checker.progress("first ramp code mismatch in DAC cycle %zu: elements 0x%04X, level %d", i, stats.codes[i],
                         level);
      ++ramp_errors;
    }
  }
  checker.check(ramp_errors == 0, "%zu of %zu ramp cycles drive other elements than the level's low ones",
                ramp_errors, ramp_checked);
}

// Stepping helpers

// Step until the DAC has been enabled, reporting progress
inline bool wait_send(Harness& tb, uint64_t max_cycles, const char* what) {
  const uint64_t slice = 100000;
  for (uint64_t done = 0; done < max_cycles; done += slice) {
    if (tb.step_until([&] { return tb.coupler().stats().enable_rises > 0; }, std::min(slice, max_cycles - done)))
      return true;
    tb.checker().progress("%s: cycle %llu", what, ull(tb.cycle()));
  }
  return tb.coupler().stats().enable_rises > 0;
}

// Request a self-test, wait until it sends and request again 5,000 cycles into the sending
inline void request_while_sending(Harness& tb) {
  start_capture(tb);
  request(tb);
  tb.checker().check(wait_send(tb, 100000, "waiting"), "no self-test sent");
  tb.step(5000);
  request(tb);
}

// Step through the sending and poll active until it falls, returning the cycle of the fall
inline uint64_t wait_end(Harness& tb, uint64_t max_cycles) {
  const uint64_t limit = tb.cycle() + max_cycles;
  const uint64_t slice = 250000;
  report_framers(tb, "sending starts");
  while (tb.dut().dac_en_o && tb.cycle() < limit) {
    tb.step_until([&] { return !tb.dut().dac_en_o; }, slice);
    tb.checker().progress("sending: cycle %llu", ull(tb.cycle()));
  }
  report_framers(tb, "sending ends");
  while (tb.cycle() < limit) {
    const uint64_t before = tb.cycle();
    if (!read_status(tb).active) return before;
  }
  tb.checker().check(false, "self-test still active at cycle %llu", ull(tb.cycle()));
  return tb.cycle();
}

// Build the vote of the channels in members, each holding a copy of the injected telegram
inline tlm::SelfTestVote agreeing_vote(const tlm::Telegram& injected, uint8_t members) {
  tlm::SelfTestVote vote;
  vote.member = vote.crc_ok = members;
  for (int c = 0; c < kChannels; ++c) {
    vote.channel[c] = injected;
    vote.has_copy[c] = (members >> c) & 1u;
  }
  return vote;
}

// Self-test records against the injected telegram
inline size_t check_selftest_records(Harness& tb, const std::vector<Record>& records, const tlm::Telegram& injected,
                                     unsigned members) {
  const tlm::SelfTestRecord want = tlm::expected_record(injected, true);
  size_t count = 0;
  for (const Record& record : records) {
    if (record.type() != tlm::kRecSelfTest) continue;
    ++count;
    const unsigned seq = record.sequence();
    bool payload = record.words.size() == tlm::kTelegramRecordWords;
    for (int j = 0; payload && j < tlm::kPayloadWords; ++j) payload = record.words[10 + j] == want.payload[j];
    tb.checker().check(payload, "record %u: self-test payload differs from the injected telegram", seq);
    tb.checker().check(record.received_crc() == want.crc, "record %u: CRC 0x%08X, injected 0x%08X", seq,
                       record.received_crc(), want.crc);
    // The untrusted flag follows the record's own masks, the other flags the injected telegram
    const unsigned untrusted = 1u << tlm::kFlagStampUntrusted;
    tb.checker().check((record.flags() & ~untrusted) == (want.flags & ~untrusted), "record %u: flags %u during a self-test",
                       seq, record.flags());
    tb.checker().check(record.stamp_untrusted() == ((record.agree() & ~record.prelock() & ~record.stamp_apart() & 7u) == 0),
                       "record %u: untrusted flag %d with agree %u prelock %u stamp_apart %u", seq,
                       record.stamp_untrusted(), record.agree(), record.prelock(), record.stamp_apart());
    tb.checker().check(record.member() == members && record.crc_ok() == members && record.agree() == members,
                       "record %u: member %s crc_ok %s agree %s, expected %s", seq,
                       flow::mask_text(record.member()).c_str(), flow::mask_text(record.crc_ok()).c_str(),
                       flow::mask_text(record.agree()).c_str(), flow::mask_text(members).c_str());
  }
  return count;
}

inline std::vector<Record> of_type(const std::vector<Record>& records, unsigned type) {
  std::vector<Record> out;
  for (const Record& record : records)
    if (record.type() == type) out.push_back(record);
  return out;
}

// Model prediction of a transponder scene and its match with the records. The match owns the
// prediction, because the accepted votes it hands out point into it.
struct TransponderMatch {
  tlm::Prediction prediction;
  flow::Compare compare;

  std::vector<const tlm::VoteResult*> accepted() const { return prediction.accepted(); }
};

// Decide the scene to its field end and compare its transponder records with the model
inline TransponderMatch match_transponder(Harness& tb, flow::Scene& scene, const std::vector<Record>& records,
                                          double stamp_tolerance = 20.0) {
  TransponderMatch match;
  scene.decide_all(scene.generator->field_off_ns());
  match.prediction = scene.predict();
  match.compare.stamp_tolerance = stamp_tolerance;
  match.compare.check_odometer = false;
  const std::vector<Record> telegrams = of_type(records, tlm::kRecTelegram);
  flow::compare_telegrams(tb, scene, telegrams, match.accepted(), {}, match.compare);
  tb.checker().progress("%zu transponder records, model accepts %zu", telegrams.size(),
                        match.compare.matched.size());
  return match;
}

}  // namespace qf::selftest
