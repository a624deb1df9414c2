// Harness smoke test

#include <chrono>

#include "targets_common.h"

using namespace qf;

// Read the identity register, then run a clean stimulus and report the simulator's speed
QF_TEST(harness_smoke) {
  tb.reset();
  uint64_t read_cycle = tb.cycle() + 1;
  uint32_t time_low = tb.apb_read(QF_TIME_LO_OFFSET);
  tb.checker().progress("time base reads %u in the access cycle %llu after reset", time_low,
                        static_cast<unsigned long long>(read_cycle));
  tb.checker().check(time_low <= read_cycle + 1, "time base %u ahead of the harness cycle %llu", time_low,
                     static_cast<unsigned long long>(read_cycle));
  bool error = true;
  uint32_t id = tb.apb_read(QF_ID_OFFSET, &error);
  tb.checker().check(id == QF_ID_VALUE_RESET && !error, "ID reads 0x%08X, expected 0x%08X", id, QF_ID_VALUE_RESET);
  tb.apb_read(0xFFC, &error);
  tb.checker().check(error, "unmapped address 0xFFC answered without pslverr");

  // Run one telegram through and time the simulation
  std::mt19937_64 rng(tb.args().seed);
  stim::Setup setup = targets::base_setup(rng, 20.0, 0.0);
  int64_t time_lag = targets::time_offset(tb);
  stim::Generator generator(setup);
  targets::attach(tb, generator);
  uint64_t end = static_cast<uint64_t>((generator.sync_ns(1) + 40 * generator.bit_period_ns()) / kTickNs);
  auto start = std::chrono::steady_clock::now();
  Record record;
  bool found = false;
  while (!found && tb.cycle() < end) {
    if (!tb.wait_record(record, end - tb.cycle())) break;
    found = record.is_telegram();
  }
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  tb.checker().progress("%llu cycles in %.1f s: %.0f cycles per second", static_cast<unsigned long long>(tb.cycle()),
                        seconds, tb.cycle() / seconds);
  for (int c = 0; c < kChannels; ++c) {
    targets::ChannelStatus status = targets::read_status(tb, c);
    tb.checker().progress("channel %d: carrier lock %d, timing lock %d, frame state %u, syncs %u, CRC ok/fail 0x%08X", c,
                          status.carrier_lock, status.timing_lock, status.frame_state, status.syncs,
                          tb.apb_read(QF_FR_CRC_OFFSET(c)));
  }
  tb.checker().progress("vote count 0x%08X, buffer status 0x%08X, records seen %zu, stream words %llu",
                        tb.apb_read(QF_VOTE_COUNT_OFFSET), tb.apb_read(QF_BUF_STATUS_OFFSET), tb.records().size(),
                        static_cast<unsigned long long>(tb.stream_words()));
  tb.checker().check(found, "no telegram record by cycle %llu", static_cast<unsigned long long>(end));
  if (found) {
    int64_t telegram = 0;
    double error_ns = targets::stamp_error_ns(generator, record.fused_stamp(), time_lag, &telegram);
    tb.checker().progress("first record: type %u members %u crc_ok %u telegram %lld stamp error %.1f ns", record.type(),
                          record.member(), record.crc_ok(), static_cast<long long>(telegram), error_ns);
    tb.checker().check(record.payload() == generator.payload_of(telegram), "payload differs from the one sent");
  }
}
