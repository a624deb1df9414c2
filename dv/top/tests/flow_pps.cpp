// 1PPS supervision at the top level

#include <cmath>
#include <cstdio>
#include <utility>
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

Replay replay(const tlm::PpsRules& rules, const std::vector<uint64_t>& pulses, uint64_t until,
              const std::vector<std::pair<uint64_t, bool>>& enables = {}) {
  Replay state{tlm::PpsSupervisor(rules), tlm::TimeCount()};
  for (const auto& change : enables) state.pps.set_enable(change.first, change.second);

  // Count up to a cycle, taking each new increment at its cycle. Changes queue up, because a
  // pulse can come before the loop delay of the one ahead of it has passed.
  int64_t increment = 0;
  std::vector<std::pair<uint64_t, int64_t>> changes;
  size_t next = 0;
  auto run_to = [&](uint64_t cycle) {
    for (; next < changes.size() && changes[next].first <= cycle; ++next) {
      state.count.run_to(changes[next].first, increment);
      increment = changes[next].second;
    }
    state.count.run_to(cycle, increment);
  };

  for (uint64_t pulse : pulses) {
    if (pulse + tlm::kPpsCaptureDelay >= until) break;
    run_to(pulse);
    state.pps.advance(pulse);

    // Stamp the edge, then let the new increment take hold after the loop delay
    run_to(pulse + tlm::kPpsCaptureDelay);
    const uint64_t stamp = state.count.time() - tlm::kPpsCaptureDelay;
    state.pps.edge(stamp, pulse);
    changes.push_back({pulse + static_cast<uint64_t>(rules.loop_delay), state.pps.increment()});
  }
  run_to(until);
  state.pps.advance(until);
  return state;
}

// pps_enable cleared around the decision cycle of a good pulse

constexpr uint32_t kShortestSecond = 16384;
constexpr int kClearKp = 3;
constexpr int kClearKi = 8;
constexpr int kPulseWidth = 3;

// A good edge sampled in cycle j shows its new d in TB_INCREMENT from cycle j + 20
constexpr uint64_t kIncrementArrival = 20;

// The loop by hand for e = 7 on N = 16,384 (bit length 15, so s = 17)
constexpr int64_t kTakenIntegral = -((int64_t(7) << 17) >> kClearKi);
constexpr int64_t kTakenIncrement = kTakenIntegral - ((int64_t(7) << 17) >> kClearKp);
static_assert(kTakenIntegral == -3584 && kTakenIncrement == -118272, "loop figures for e = 7");

struct ClearPulses {
  uint64_t seed = 1000;
  uint64_t steady = seed + kShortestSecond;
  uint64_t good = steady + kShortestSecond + 7;
  uint64_t restart = good + 400;  // seeds again after the enable returns
};

uint32_t time_control(bool enable) {
  return (enable ? QF_TB_CTRL_PPS_ENABLE_MASK : 0u) | uint32_t(kClearKp) << QF_TB_CTRL_KP_SHIFT_LSB |
         uint32_t(kClearKi) << QF_TB_CTRL_KI_SHIFT_LSB;
}

// Start a write or read with its setup phase in the given cycle
void step_to(Harness& tb, uint64_t cycle, const char* what) {
  if (!tb.checker().check(tb.cycle() <= cycle, "%s: setup wanted in cycle %llu, bus busy until %llu", what,
                          static_cast<unsigned long long>(cycle), static_cast<unsigned long long>(tb.cycle())))
    return;
  tb.step(cycle - tb.cycle());
}

// Write CTRL.APPLY with its access phase in the given cycle. The request is pending in the next
// cycle and loads at its closing edge, so the active configuration changes two cycles after the access.
void apply_at(Harness& tb, uint64_t access, const char* what) {
  step_to(tb, access - 1, what);
  write_reg(tb, QF_CTRL_OFFSET, QF_CTRL_APPLY_MASK);
}

struct ClearModel {
  int64_t held;      // d while the enable is clear
  int64_t integral;  // d after the next seed
  bool taken;
};

// Run the scene's edges through the model with its enable schedule
ClearModel model_clear(const ClearPulses& pulses, uint64_t clear, uint64_t restore) {
  tlm::PpsRules rules;
  rules.second = kShortestSecond;
  rules.kp_shift = kClearKp;
  rules.ki_shift = kClearKi;
  tlm::PpsSupervisor pps(rules);
  pps.set_enable(clear, false);
  pps.set_enable(restore, true);

  tlm::TimeCount count;
  int64_t increment = 0;
  ClearModel model{};
  for (uint64_t pulse : {pulses.seed, pulses.steady, pulses.good, pulses.restart}) {
    count.run_to(pulse + tlm::kPpsCaptureDelay, increment);
    const tlm::PpsVerdict verdict = pps.edge(count.time() - tlm::kPpsCaptureDelay, pulse);
    increment = pps.increment();
    if (pulse == pulses.good) {
      model.taken = verdict == tlm::PpsVerdict::Good;
      model.held = pps.increment();
    }
  }
  model.integral = pps.increment();
  return model;
}

// One scene: the enable is clear in the active configuration from cycle j + offset, and
// TB_INCREMENT is first read with its setup phase in cycle j + probe
void clear_scene(Harness& tb, const ClearPulses& pulses, uint64_t offset, uint64_t probe) {
  Checker& check = tb.checker();
  const uint64_t j = pulses.good;
  const uint64_t clear = j + offset;
  const uint64_t restore_access = j + 203;
  const uint64_t restore = restore_access + 2;
  const ClearModel model = model_clear(pulses, clear, restore);
  const bool taken = offset > tlm::kPpsDecisionDelay;
  check.check(model.taken == taken, "clear at j + %llu: model %s the pulse", static_cast<unsigned long long>(offset),
              model.taken ? "takes" : "drops");
  check.check(model.held == (taken ? kTakenIncrement : 0) && model.integral == (taken ? kTakenIntegral : 0),
              "clear at j + %llu: model d %lld and integral %lld against the loop by hand",
              static_cast<unsigned long long>(offset), static_cast<long long>(model.held),
              static_cast<long long>(model.integral));
  char where[64];
  std::snprintf(where, sizeof where, "clear at j + %llu", static_cast<unsigned long long>(offset));

  // Reset and configure, checking the load cycle of the apply
  tb.reset();
  write_reg(tb, QF_TB_NOMINAL_SECOND_OFFSET, kShortestSecond);
  write_reg(tb, QF_TB_CTRL_OFFSET, time_control(true));
  const uint64_t first_access = tb.cycle() + 1;
  apply_at(tb, first_access, where);
  const uint32_t pending = tb.apb_read(QF_CFG_STATUS_OFFSET);
  check.check(pending & QF_CFG_STATUS_APPLY_PENDING_MASK, "%s: apply not pending in the cycle after its write", where);
  const uint32_t loaded = tb.apb_read(QF_CFG_STATUS_OFFSET);
  check.check((loaded & QF_CFG_STATUS_APPLY_PENDING_MASK) == 0 && (loaded & QF_CFG_STATUS_MATCH_MASK),
              "%s: configuration not loaded two cycles after the apply (CFG_STATUS 0x%X)", where, loaded);

  // Seed and one good pulse with e = 0
  step_to(tb, pulses.steady + 100, where);
  const int32_t steady = static_cast<int32_t>(tb.apb_read(QF_TB_INCREMENT_OFFSET));
  check.check(steady == 0, "%s: d %d after a pulse with e = 0", where, steady);

  // Clear the enable around the decision cycle of the pulse with e = 7
  step_to(tb, j - 200, where);
  write_reg(tb, QF_TB_CTRL_OFFSET, time_control(false));
  apply_at(tb, clear - 2, where);
  auto expect_at = [&](uint64_t cycle) -> int64_t {
    return taken && cycle >= j + kIncrementArrival ? kTakenIncrement : 0;
  };
  int32_t disabled_increment = 0;
  for (uint64_t setup : {j + probe, j + probe + 2, j + 100}) {
    step_to(tb, setup, where);
    const int32_t increment = static_cast<int32_t>(tb.apb_read(QF_TB_INCREMENT_OFFSET));
    disabled_increment = increment;
    check.check(increment == expect_at(setup), "%s: d %d in cycle j + %llu, expected %lld", where, increment,
                static_cast<unsigned long long>(setup - j), static_cast<long long>(expect_at(setup)));
  }
  const uint32_t disabled = tb.apb_read(QF_TB_STATUS_OFFSET);
  check.check((disabled & (QF_TB_STATUS_HOLDOVER_MASK | QF_TB_STATUS_PPS_VALID_MASK)) == 0,
              "%s: TB_STATUS 0x%X while disabled", where, disabled);
  const uint32_t cleared = tb.apb_read(QF_CFG_STATUS_OFFSET);
  check.check((cleared & QF_CFG_STATUS_APPLY_PENDING_MASK) == 0 && (cleared & QF_CFG_STATUS_MATCH_MASK),
              "%s: clearing apply not loaded (CFG_STATUS 0x%X)", where, cleared);

  // Enable again, then seed
  step_to(tb, restore_access - 3, where);
  write_reg(tb, QF_TB_CTRL_OFFSET, time_control(true));
  apply_at(tb, restore_access, where);
  tb.step();
  const uint32_t restored = tb.apb_read(QF_CFG_STATUS_OFFSET);
  check.check((restored & QF_CFG_STATUS_APPLY_PENDING_MASK) == 0 && (restored & QF_CFG_STATUS_MATCH_MASK),
              "%s: enabling apply not loaded two cycles after its write (CFG_STATUS 0x%X)", where, restored);
  const int32_t held = static_cast<int32_t>(tb.apb_read(QF_TB_INCREMENT_OFFSET));
  check.check(held == model.held, "%s: d %d after enabling and before the seed, expected %lld", where, held,
              static_cast<long long>(model.held));
  step_to(tb, pulses.restart + 100, where);
  const int32_t integral = static_cast<int32_t>(tb.apb_read(QF_TB_INCREMENT_OFFSET));
  const uint32_t counts = tb.apb_read(QF_TB_PPS_COUNT_OFFSET);
  const uint32_t reseeds = field(tb.apb_read(QF_TB_RESEED_OFFSET), QF_TB_RESEED_COUNT_MASK, QF_TB_RESEED_COUNT_LSB);
  check.check(integral == model.integral, "%s: d %d after the seed (the integral), expected %lld", where, integral,
              static_cast<long long>(model.integral));
  check.check(counts == 0 && reseeds == 0, "%s: TB_PPS_COUNT 0x%X and %u re-seeds, expected none", where, counts,
              reseeds);
  check.progress("%s, first read in j + %llu: pulse %s, d %d while disabled, integral %d", where,
                 static_cast<unsigned long long>(probe), taken ? "taken" : "dropped", disabled_increment, integral);
}

// Sweep the clear over j + 13 to j + 20, then place a read on the arrival cycle of each taken pulse
void enable_clear(Harness& tb) {
  const ClearPulses pulses;

  // Schedule the pulses once. The harness keeps them across reset and counts cycles from each
  // reset, so every scene sees the same pulses.
  for (uint64_t pulse : {pulses.seed, pulses.steady, pulses.good, pulses.restart}) tb.pps_at(pulse, kPulseWidth);
  tb.checker().progress("loop by hand for e = 7: integral %lld, d %lld", static_cast<long long>(kTakenIntegral),
                        static_cast<long long>(kTakenIncrement));

  for (uint64_t offset = 13; offset <= 20; ++offset) clear_scene(tb, pulses, offset, kIncrementArrival - 1);
  for (uint64_t offset = 17; offset <= 20; ++offset) clear_scene(tb, pulses, offset, kIncrementArrival);
}

// Chain ends and crowded pulses

struct ChainMark {
  int64_t at;  // read cycle from the seed pulse
  const char* what;
  unsigned outliers;
  unsigned missing;
  unsigned reseeds;
  int32_t increment;
  bool holdover;
};

struct ChainScene {
  const char* name;
  std::vector<uint64_t> pulses;  // from the seed pulse
  std::vector<ChainMark> marks;
};

constexpr uint64_t kSceneSpacing = 90000;
constexpr uint64_t kFirstSeed = 4000;
constexpr uint64_t kEnableLead = 1000;

// Counts, d and holdover are worked by hand from the 1PPS rules. With N = 16,384 the window W is 16
// and s is 17, so at kp_shift 4 and ki_shift 10 a first good pulse with e = 3 gives integral -384
// and d = -24,960, e = -4 gives 512 and 33,280, and e = 2 gives -256 and -16,640. A re-seed sets
// d to the integral. Holdover rises 24,590 cycles after the last accepted pulse.
std::vector<ChainScene> chain_scenes() {
  constexpr uint64_t n = kShortestSecond;
  std::vector<ChainScene> scenes;

  // Good pulse between the second and third outlier of a one-second rhythm
  scenes.push_back({"good pulse ends the chain",
                    {0, 4096, n, n + 4096, 2 * n + 4096, 3 * n + 4096},
                    {{-100, "before the seed", 0, 0, 0, 0, false},
                     {4196, "first outlier", 1, 0, 0, 0, false},
                     {int64_t(n) + 100, "good pulse", 1, 0, 0, 0, false},
                     {int64_t(2 * n) + 4196, "third outlier in the old rhythm", 3, 0, 0, 0, false},
                     {int64_t(3 * n) + 3996, "holdover before the new chain completes", 3, 0, 0, 0, true},
                     {int64_t(3 * n) + 4196, "third outlier after the good pulse", 4, 0, 1, 0, false}}});

  // Pulse counting a missing one between two chained outliers and the third
  scenes.push_back({"missing pulse ends the chain",
                    {0, 4096, n + 4096, 2 * n + 3, 2 * n + 4096, 3 * n + 4096, 4 * n + 4096},
                    {{-100, "before the seed", 0, 0, 0, 0, false},
                     {int64_t(n) + 4196, "two chained outliers", 2, 0, 0, 0, false},
                     {int64_t(2 * n) + 103, "missing pulse with e = 3", 2, 1, 0, -24960, false},
                     {int64_t(2 * n) + 4196, "third outlier in the old rhythm", 3, 1, 0, -24960, false},
                     {int64_t(3 * n) + 4196, "second of the new chain", 4, 1, 0, -24960, false},
                     {int64_t(4 * n) + 3996, "holdover before the new chain completes", 4, 1, 0, -24960, true},
                     {int64_t(4 * n) + 4196, "third of the new chain", 5, 1, 1, -384, false}}});

  // Crowded pulses after an outlier and after a good pulse. The pulse 16 cycles after the early
  // outlier is good only if the crowded pulse between them is not the spacing reference, and the
  // pulse 20 cycles after the good pulse starts a chain only if it is not crowded.
  scenes.push_back({"crowded pulses after an outlier and a good pulse",
                    {0, n - 20, n - 12, n - 4, n + 4, n + 16, 2 * n + 16, 3 * n + 16},
                    {{-100, "before the seed", 0, 0, 0, 0, false},
                     {int64_t(n) + 116, "good pulse past a crowded one, then crowded and ordinary outliers", 4, 0,
                      0, 33280, false},
                     {int64_t(2 * n) + 116, "second of the chain", 5, 0, 0, 33280, false},
                     {int64_t(3 * n) - 84, "holdover before the chain completes", 5, 0, 0, 33280, true},
                     {int64_t(3 * n) + 116, "third of the chain", 6, 0, 1, 512, false}}});

  // Chain a second apart with a crowded pulse after each of its first two members
  scenes.push_back({"crowded pulses inside a chain",
                    {0, 4096, 4104, n + 4096, n + 4106, 2 * n + 4096, 3 * n + 4098},
                    {{-100, "before the seed", 0, 0, 0, 0, false},
                     {4204, "first member and a crowded pulse", 2, 0, 0, 0, false},
                     {int64_t(n) + 4206, "second member and a crowded pulse", 4, 0, 0, 0, false},
                     {int64_t(2 * n) + 3996, "holdover before the third member", 4, 0, 0, 0, true},
                     {int64_t(2 * n) + 4196, "third member", 5, 0, 1, 0, false},
                     {int64_t(3 * n) + 4198, "good pulse with e = 2 from the re-seed", 5, 0, 1, -16640, false}}});
  return scenes;
}

uint32_t chain_control(bool enable) {
  return (enable ? QF_TB_CTRL_PPS_ENABLE_MASK : 0u) | QF_TB_CTRL_KP_SHIFT_RESET << QF_TB_CTRL_KP_SHIFT_LSB |
         QF_TB_CTRL_KI_SHIFT_RESET << QF_TB_CTRL_KI_SHIFT_LSB;
}

// Each scene resets the block and keeps the pin disabled until shortly before its seed, because the
// harness replays the pulses of every earlier scene after a reset
void chain_rules(Harness& tb) {
  Checker& check = tb.checker();
  const std::vector<ChainScene> scenes = chain_scenes();
  tlm::PpsRules rules;
  rules.second = kShortestSecond;

  // Schedule every scene's pulses once
  std::vector<uint64_t> pulses;
  for (size_t k = 0; k < scenes.size(); ++k)
    for (uint64_t offset : scenes[k].pulses) pulses.push_back(kFirstSeed + k * kSceneSpacing + offset);
  for (uint64_t pulse : pulses) tb.pps_at(pulse, kPulseWidth);

  for (size_t k = 0; k < scenes.size(); ++k) {
    const ChainScene& scene = scenes[k];
    const uint64_t seed = kFirstSeed + k * kSceneSpacing;
    check.progress("scene %zu: %s, seed in cycle %llu", k, scene.name, static_cast<unsigned long long>(seed));

    // Reset, set the short second and disable the pin
    tb.reset();
    write_reg(tb, QF_TB_NOMINAL_SECOND_OFFSET, kShortestSecond);
    write_reg(tb, QF_TB_CTRL_OFFSET, chain_control(false));
    check.check(apply_config(tb), "%s: disabling apply not loaded", scene.name);
    std::vector<std::pair<uint64_t, bool>> enables{{tb.cycle(), false}};

    // Enable the pin ahead of the seed
    step_to(tb, seed - kEnableLead, scene.name);
    write_reg(tb, QF_TB_CTRL_OFFSET, chain_control(true));
    check.check(apply_config(tb), "%s: enabling apply not loaded", scene.name);
    enables.push_back({tb.cycle(), true});

    // Read the status at each mark and compare with the model and the hand figures
    for (const ChainMark& mark : scene.marks) {
      step_to(tb, uint64_t(int64_t(seed) + mark.at), scene.name);
      const uint64_t setup = tb.cycle();
      const TimeStatus got = read_time_status(tb);
      const tlm::PpsStatus model = replay(rules, pulses, setup, enables).pps.status();
      const int32_t increment = static_cast<int32_t>(got.increment);
      check.progress("%s: outliers %u missing %u reseeds %u d %d holdover %d valid %d", mark.what, got.outliers,
                     got.missing, got.reseeds, increment, got.holdover, got.valid);
      check.check(model.outliers == mark.outliers && model.missing == mark.missing && model.reseeds == mark.reseeds &&
                      model.increment == mark.increment && model.holdover == mark.holdover && !model.valid,
                  "%s, %s: model outliers %u missing %u reseeds %u d %lld holdover %d valid %d, by hand %u %u %u "
                  "%d %d 0",
                  scene.name, mark.what, model.outliers, model.missing, model.reseeds,
                  static_cast<long long>(model.increment), model.holdover, model.valid, mark.outliers, mark.missing,
                  mark.reseeds, mark.increment, mark.holdover);
      check.check(got.outliers == model.outliers && got.missing == model.missing && got.reseeds == model.reseeds,
                  "%s, %s: outliers %u missing %u reseeds %u, model %u %u %u", scene.name, mark.what, got.outliers,
                  got.missing, got.reseeds, model.outliers, model.missing, model.reseeds);
      check.check(increment == model.increment, "%s, %s: d %d, model %lld", scene.name, mark.what, increment,
                  static_cast<long long>(model.increment));
      check.check(got.holdover == model.holdover && got.valid == model.valid, "%s, %s: holdover %d valid %d, model %d %d",
                  scene.name, mark.what, got.holdover, got.valid, model.holdover, model.valid);
    }
  }
}

// Parts: 0 one missing pulse, 1 a jump of 0.4 s, 2 pulses stop, 3 a source 500 ppm fast,
// 4 pps_enable cleared around the decision cycle, 5 chain ends and crowded pulses
QF_TEST(flow_pps) {
  const int part = tb.args().part;
  if (part == 4) {
    enable_clear(tb);
    return;
  }
  if (part == 5) {
    chain_rules(tb);
    return;
  }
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
