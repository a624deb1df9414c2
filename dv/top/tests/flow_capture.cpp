// Framer capture time-out at the top level

#include "tests/flow_common.h"
#include "Vqf_top.h"

namespace qf::flow {
namespace {

// One channel's field drops in mid-telegram while the other two decode on
QF_TEST(flow_capture_timeout) {
  const int channel = static_cast<int>(tb.args().value("channel", 2));
  const int telegrams = 3;
  Scene scene = Scene::clean(tb.rng(), 2500.0);
  const double period = stim::kCarrierCyclesPerBit / (stim::kCarrierHz + scene.setup.carrier_offset_hz) * 1e9;
  const int64_t drop_bit = stim::kPreambleBits + stim::kTelegramBits + 200;
  scene.setup.field_off_ns =
      scene.setup.start_ns + (stim::kPreambleBits + int64_t(telegrams) * stim::kTelegramBits + 4) * period;
  scene.setup.channel[channel].fault = stim::Fault::NoSignal;
  scene.setup.channel[channel].fault_start_ns = scene.setup.start_ns + (drop_bit + 0.3) * period;
  scene.start(tb);
  tb.reset();
  scene.time_offset = measure_time_offset(tb);
  Invariants invariants(tb);
  scene.decide_all(scene.generator->field_off_ns());
  scene.last_bit[channel] = drop_bit - 1;
  scene.stopped[channel] = true;
  tb.checker().progress("channel %d loses its field at bit %lld, inside the second telegram", channel,
                        static_cast<long long>(drop_bit));

  // Run to the field end and compare every record with the model
  const uint64_t end = ns_to_cycle(scene.generator->field_off_ns()) + 40000;
  run(tb, end - tb.cycle(), "scene");
  std::vector<Record> records = collect(tb, invariants);
  tlm::Prediction prediction = scene.predict();
  const auto accepted = prediction.accepted();
  Compare compare;
  compare.check_odometer = false;
  compare_telegrams(tb, scene, records, accepted, {}, compare);
  check_all_delivered(tb, accepted, compare);
  tb.checker().check(accepted.size() == size_t(telegrams), "model accepts %zu telegrams, expected %d", accepted.size(),
                     telegrams);

  // The dropped capture counts as a time-out, never as a CRC failure
  const uint32_t crc = tb.apb_read(QF_FR_CRC_OFFSET(channel));
  const uint32_t repeat = tb.apb_read(QF_FR_REPEAT_OFFSET(channel));
  const uint32_t frame = tb.apb_read(QF_FR_STATUS_OFFSET(channel));
  const unsigned crc_ok = field(crc, QF_FR_CRC_OK_MASK, QF_FR_CRC_OK_LSB);
  const unsigned crc_fail = field(crc, QF_FR_CRC_FAIL_MASK, QF_FR_CRC_FAIL_LSB);
  const unsigned timeouts = field(repeat, QF_FR_REPEAT_TIMEOUT_MASK, QF_FR_REPEAT_TIMEOUT_LSB);
  const unsigned state = field(frame, QF_FR_STATUS_STATE_MASK, QF_FR_STATUS_STATE_LSB);
  const auto& counters = prediction.counters[channel];
  tb.checker().progress("channel %d framer: state %u, CRC ok %u, CRC failed %u, time-outs %u (model %llu, %llu, %llu)",
                        channel, state, crc_ok, crc_fail, timeouts, static_cast<unsigned long long>(counters.crc_ok),
                        static_cast<unsigned long long>(counters.crc_fail),
                        static_cast<unsigned long long>(counters.timeout));
  tb.checker().check(crc_fail == counters.crc_fail, "channel %d: %u CRC failures, model %llu", channel, crc_fail,
                     static_cast<unsigned long long>(counters.crc_fail));
  tb.checker().check(crc_ok == counters.crc_ok, "channel %d: %u CRC-valid, model %llu", channel, crc_ok,
                     static_cast<unsigned long long>(counters.crc_ok));
  tb.checker().check(timeouts == counters.timeout, "channel %d: %u time-outs, model %llu", channel, timeouts,
                     static_cast<unsigned long long>(counters.timeout));
  tb.checker().check(state == static_cast<unsigned>(tlm::FrameState::Hunt), "channel %d: framer state %u, expected hunt",
                     channel, state);
  for (int c = 0; c < kChannels; ++c) {
    if (c == channel) continue;
    const unsigned fail = field(tb.apb_read(QF_FR_CRC_OFFSET(c)), QF_FR_CRC_FAIL_MASK, QF_FR_CRC_FAIL_LSB);
    tb.checker().check(fail == 0, "channel %d: %u CRC failures on a clean stream", c, fail);
  }
}

}  // namespace
}  // namespace qf::flow
