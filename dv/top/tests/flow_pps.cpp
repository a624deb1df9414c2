// 1PPS supervision at the top level

#include <cmath>
#include <vector>

#include "tests/flow_common.h"
#include "Vqf_top.h"

namespace qf::flow {
namespace {

constexpr uint32_t kShortSecond = 100000;

struct TimeStatus {
  bool holdover = false;
  bool valid = false;
  unsigned outliers = 0;
  unsigned missing = 0;
  unsigned reseeds = 0;
  uint32_t increment = 0;  // signed offset d in 2^-32 tick per cycle
};

TimeStatus read_time_status(Harness& tb) {
  TimeStatus status;
  const uint32_t value = tb.apb_read(QF_TB_STATUS_OFFSET);
  status.holdover = field(value, QF_TB_STATUS_HOLDOVER_MASK, QF_TB_STATUS_HOLDOVER_LSB);
  status.valid = field(value, QF_TB_STATUS_PPS_VALID_MASK, QF_TB_STATUS_PPS_VALID_LSB);
  const uint32_t counts = tb.apb_read(QF_TB_PPS_COUNT_OFFSET);
  status.outliers = field(counts, QF_TB_PPS_COUNT_OUTLIER_MASK, QF_TB_PPS_COUNT_OUTLIER_LSB);
  status.missing = field(counts, QF_TB_PPS_COUNT_MISSING_MASK, QF_TB_PPS_COUNT_MISSING_LSB);
  status.reseeds = field(tb.apb_read(QF_TB_RESEED_OFFSET), QF_TB_RESEED_COUNT_MASK, QF_TB_RESEED_COUNT_LSB);
  status.increment = tb.apb_read(QF_TB_INCREMENT_OFFSET);
  return status;
}

uint64_t read_time(Harness& tb) {
  const uint32_t low = tb.apb_read(QF_TIME_LO_OFFSET);
  const uint32_t high = tb.apb_read(QF_TIME_HI_OFFSET);
  return uint64_t(high) << 32 | low;
}

// Replay the pulses up to a cycle through the model, tracking block time
struct Replay {
  tlm::PpsSupervisor pps;
  tlm::TimeCount count;
};

Replay replay(const tlm::PpsRules& rules, const std::vector<uint64_t>& pulses, uint64_t until) {
  Replay state{tlm::PpsSupervisor(rules), tlm::TimeCount()};
  int64_t increment = 0;
  for (uint64_t pulse : pulses) {
    if (pulse + tlm::kPpsCaptureDelay >= until) break;
    state.count.run_to(pulse, increment);
    state.pps.advance(pulse);

    // Stamp the edge, then let the new increment take hold after the loop delay
    state.count.run_to(pulse + tlm::kPpsCaptureDelay, increment);
    const uint64_t stamp = state.count.time() - tlm::kPpsCaptureDelay;
    state.pps.edge(stamp, pulse);
    const uint64_t change = pulse + static_cast<uint64_t>(rules.loop_delay);
    if (change < until) {
      state.count.run_to(change, increment);
      increment = state.pps.increment();
    }
  }
  state.count.run_to(until, increment);
  state.pps.advance(until);
  return state;
}

// Parts: 0 one missing pulse, 1 a jump of 0.4 s, 2 pulses stop, 3 a source 500 ppm fast
QF_TEST(flow_pps) {
  const int part = tb.args().part;
  tb.reset();
  write_reg(tb, QF_TB_NOMINAL_SECOND_OFFSET, kShortSecond);
  tb.checker().check(apply_config(tb), "nominal second not applied");
  tlm::PpsRules rules;
  rules.second = kShortSecond;

  // Lay out the pulses in cycles
  const uint64_t first = 50000;
  const uint64_t second = kShortSecond;
  std::vector<uint64_t> pulses;
  for (int k = 0; k < 14; ++k) {
    if (part == 0 && k == 3) continue;
    if (part == 2 && k > 3) break;
    uint64_t at = first + k * second;
    if (part == 1 && k >= 4) at += 4 * second / 10;
    if (part == 3) at = first + k * (second - 50);
    pulses.push_back(at);
  }
  for (uint64_t pulse : pulses) tb.pps_at(pulse);

  // Compare time and status with the model at a point
  uint64_t last_time = 0;
  auto at = [&](double seconds, const char* where) {
    const uint64_t target = first + static_cast<uint64_t>(seconds * second);
    if (target > tb.cycle()) tb.step(target - tb.cycle());
    const uint64_t setup = tb.cycle();
    const uint64_t time = read_time(tb);
    const TimeStatus got = read_time_status(tb);
    const Replay want = replay(rules, pulses, setup);
    const tlm::PpsStatus& model = want.pps.status();
    const int32_t increment = static_cast<int32_t>(got.increment);
    tb.checker().progress("%s: time %llu, increment %d, holdover %d valid %d outliers %u missing %u reseeds %u", where,
                          static_cast<unsigned long long>(time), increment, got.holdover, got.valid, got.outliers,
                          got.missing, got.reseeds);
    tb.checker().check(time > last_time, "%s: time %llu not above %llu", where, static_cast<unsigned long long>(time),
                       static_cast<unsigned long long>(last_time));
    last_time = time;
    tb.checker().check(std::llabs(int64_t(time) - int64_t(want.count.time())) <= 1, "%s: time %llu, model %llu", where,
                       static_cast<unsigned long long>(time), static_cast<unsigned long long>(want.count.time()));
    tb.checker().check(std::llabs(increment) <= tlm::kIncrementLimit, "%s: increment %d beyond 1000 ppm", where,
                       increment);
    tb.checker().check(increment == model.increment, "%s: increment %d, model %lld", where, increment,
                       static_cast<long long>(model.increment));
    tb.checker().check(got.holdover == model.holdover && got.valid == model.valid,
                       "%s: holdover %d valid %d, model %d %d", where, got.holdover, got.valid, model.holdover,
                       model.valid);
    tb.checker().check(got.outliers == model.outliers && got.missing == model.missing && got.reseeds == model.reseeds,
                       "%s: outliers %u missing %u reseeds %u, model %u %u %u", where, got.outliers, got.missing,
                       got.reseeds, model.outliers, model.missing, model.reseeds);
    return model;
  };

  // Walk the scenario through its events
  tlm::PpsStatus model = at(2.5, "three pulses");
  if (part == 0) {
    model = at(3.6, "gap");
    tb.checker().check(model.holdover, "scenario: no holdover in the gap");
    at(4.3, "after the gap");
    model = at(9.5, "end");
    tb.checker().check(model.missing == 1 && model.valid, "scenario: one missing pulse and a locked loop");
  } else if (part == 1) {
    model = at(5.6, "jumped");
    tb.checker().check(model.holdover, "scenario: no holdover while the pulses are outliers");
    model = at(13.6, "end");
    tb.checker().check(model.reseeds == 1 && model.outliers == 3 && model.valid, "scenario: one re-seed");
  } else if (part == 2) {
    at(4.4, "quiet");
    model = at(4.6, "holdover");
    tb.checker().check(model.holdover, "scenario: holdover not reached");
    at(8.0, "end");
  } else {
    model = at(13.5, "end");
    tb.checker().check(model.increment > 0, "scenario: increment not raised for a fast source");
  }
}

}  // namespace
}  // namespace qf::flow
