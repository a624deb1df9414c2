// Time base testbench

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <deque>
#include <random>
#include <vector>

#include "Vtb_timebase_top.h"
#include "tb_check.h"
#include "verilated.h"

namespace {

constexpr uint32_t kNominal = 20000;
constexpr uint64_t kLatPps = 3;
constexpr uint64_t kLatOdometer = 3;
constexpr uint64_t kOdometerUpdate = 6;
constexpr uint64_t kHoldoverDelay = 14;
constexpr uint64_t kPulseHigh = 64;
constexpr double kTwo32 = 4294967296.0;
constexpr int32_t kIncrementLimit = 4294967;
constexpr uint64_t kCounterReset = 0x00000002FFFFE000ull;
// A good pulse sampled in cycle j updates the integral only if the enable is still set in cycle j + 16
constexpr uint64_t kIntegralKept = 17;
// A pulse taken in cycle j + 16 changes d in cycle j + 20, even if the enable is cleared before then
constexpr uint64_t kIncrementDue = 20;

struct PpsRecord {
  uint64_t start;
  uint64_t stamp;
};

class Bench {
 public:
  Bench(Vtb_timebase_top& dut, qf::Checker& checker, uint64_t seed)
      : dut_(dut), checker_(checker), rng_(seed) {}

  void configure(bool enable, uint32_t nominal, int kp, int ki) {
    dut_.pps_enable_i = enable;
    dut_.nominal_second_i = nominal;
    dut_.kp_shift_i = kp;
    dut_.ki_shift_i = ki;
  }

  // Assert reset for a few cycles while the pins keep moving
  void reset(int cycles) {
    dut_.rst_ni = 0;
    dut_.eval();
    for (int i = 0; i < cycles; ++i) step();
    dut_.rst_ni = 1;
    since_reset_ = 0;
    pps_records_.clear();
    odo_expect_.clear();
    odo_due_.clear();
    odo_pending_.clear();
    pps_pending_.clear();

    // A pin still high at release is first sampled high at the next edge
    if (cycle_ < odo_high_until_) odo_pending_.push_back(cycle_);
    if (cycle_ < pps_high_until_) pps_pending_.push_back(cycle_);
    odo_count_ = 0;
    odo_pulses_ = 0;
    last_fault_count_ = fault_count_;
  }

  void schedule(uint64_t first, double period, int count) {
    for (int k = 0; k < count; ++k) pps_starts_.push_back(first + static_cast<uint64_t>(std::llround(k * period)));
  }

  void schedule_one(uint64_t start) { pps_starts_.push_back(start); }

  void run_until(uint64_t target) {
    while (cycle_ < target) step();
  }

  void step() {
    // Drive the 1PPS pin
    if (!pps_starts_.empty() && pps_starts_.front() == cycle_) {
      pps_high_until_ = cycle_ + pps_width_;
      pps_pending_.push_back(cycle_);
      pps_starts_.pop_front();
    }
    dut_.pps_i = cycle_ < pps_high_until_;

    // Drive random odometer pulses
    if (odo_enable_ && cycle_ >= next_odo_) {
      uint64_t width = 2 + rng_() % 9;
      odo_high_until_ = cycle_ + width;
      next_odo_ = cycle_ + width + 3 + rng_() % 6000;
      odo_pending_.push_back(cycle_);
      ++odo_pulses_;
    }
    dut_.odo_pulse_i = cycle_ < odo_high_until_;

    // Check time in this cycle
    uint64_t now = dut_.time_o;
    if (dut_.rst_ni && since_reset_ >= 1) {
      uint64_t delta = now - previous_time_;
      checker_.check(delta <= 2, "cycle %llu time step %llu", ull(cycle_), ull(delta));
      if (since_reset_ >= 4) {
        checker_.check(now != earlier_time_, "cycle %llu time stood for two cycles", ull(cycle_));
      }
      if (delta > 2) ++step_errors_;
    }
    if (dut_.rst_ni && since_reset_ <= 3) {
      checker_.check(now == (since_reset_ == 3 ? 1u : 0u), "cycle %llu time %llu in cycle %llu after reset",
                     ull(cycle_), ull(now), ull(since_reset_));
    }
    earlier_time_ = previous_time_;
    previous_time_ = now;

    // Check the second counter bit for bit: it shows the value of two steps before
    if (dut_.rst_ni) {
      if (since_reset_ == 0) counter_values_.assign(3, static_cast<unsigned __int128>(kCounterReset) << 32);
      uint64_t expected = static_cast<uint64_t>(counter_values_.front() >> 32);
      if (!checker_.check(dut_.counter_time_o == expected, "cycle %llu counter %llx expected %llx", ull(cycle_),
                          ull(dut_.counter_time_o), ull(expected))) {
        counter_values_.assign(3, static_cast<unsigned __int128>(dut_.counter_time_o) << 32);
      }
      ++counter_checks_;
      int64_t offset = static_cast<int64_t>(rng_() % (2 * kIncrementLimit + 1)) - kIncrementLimit;
      uint64_t step = (uint64_t{1} << 32) + offset;
      dut_.counter_fraction_i = static_cast<uint32_t>(step);
      dut_.counter_whole_i = static_cast<uint32_t>(step >> 32) & 1;
      counter_values_.push_back(counter_values_.back() + step);
      counter_values_.pop_front();
    }

    // Take the expected compensated stamps three cycles after each edge is sampled
    while (!odo_pending_.empty() && odo_pending_.front() + kLatOdometer <= cycle_) {
      if (odo_pending_.front() + kLatOdometer == cycle_ && dut_.rst_ni) {
        odo_expect_.push_back(now - kLatOdometer);
        odo_due_.push_back(odo_pending_.front() + kOdometerUpdate);
      }
      odo_pending_.pop_front();
    }
    while (!pps_pending_.empty() && pps_pending_.front() + kLatPps <= cycle_) {
      if (pps_pending_.front() + kLatPps == cycle_ && dut_.rst_ni) {
        pps_records_.push_back({pps_pending_.front(), now - kLatPps});
      }
      pps_pending_.pop_front();
    }

    // Settle the inputs first, so assertions sample them in the right cycle
    dut_.eval();
    dut_.clk_i = 1;
    dut_.eval();
    dut_.clk_i = 0;
    dut_.eval();
    ++cycle_;
    ++since_reset_;

    // Check each odometer update against the next expected pulse
    if (dut_.rst_ni && dut_.odo_count_o != odo_count_) {
      checker_.check(dut_.odo_count_o == odo_count_ + 1, "cycle %llu odometer count %u after %u", ull(cycle_),
                     dut_.odo_count_o, odo_count_);
      if (checker_.check(!odo_expect_.empty(), "cycle %llu odometer update with no pulse", ull(cycle_))) {
        checker_.check(dut_.odo_stamp_o == odo_expect_.front(), "cycle %llu odometer stamp %llu expected %llu",
                       ull(cycle_), ull(dut_.odo_stamp_o), ull(odo_expect_.front()));
        checker_.check(cycle_ == odo_due_.front(), "cycle %llu odometer update due in cycle %llu", ull(cycle_),
                       ull(odo_due_.front()));
        odo_expect_.pop_front();
        odo_due_.pop_front();
      }
      odo_count_ = dut_.odo_count_o;
    }

    // Record faults and holdover edges
    if (dut_.ev_pps_fault_o) ++fault_count_;
    if (dut_.holdover_o && !holdover_) holdover_rise_ = cycle_;
    if (!dut_.holdover_o && holdover_) holdover_fall_ = cycle_;
    holdover_ = dut_.holdover_o;
  }

  // Check the loop has locked to a pulse period off by ppm
  void check_lock(const char* label, double ppm, double tolerance_ppm) {
    double expected = kTwo32 * (1.0 / (1.0 + ppm * 1e-6) - 1.0);
    int32_t increment = static_cast<int32_t>(dut_.increment_o);
    double error_ppm = (increment - expected) / kTwo32 * 1e6;
    checker_.check(std::fabs(error_ppm) <= tolerance_ppm, "%s: increment %d expected %.0f (%.1f ppm off)", label,
                   increment, expected, error_ppm);
    checker_.check(dut_.pps_valid_o, "%s: pps_valid low", label);
    checker_.check(!dut_.holdover_o, "%s: holdover high", label);
    size_t n = pps_records_.size();
    if (checker_.check(n >= 11, "%s: only %zu pulses", label, n)) {
      for (size_t k = n - 10; k < n; ++k) {
        int64_t interval = static_cast<int64_t>(pps_records_[k].stamp - pps_records_[k - 1].stamp);
        checker_.check(std::llabs(interval - static_cast<int64_t>(nominal_)) <= 3,
                       "%s: second %zu measured %lld ticks", label, k, static_cast<long long>(interval));
      }
    }
    progress("%s: increment %d (%.1f ppm from expected), last second %lld ticks", label, increment, error_ppm,
             n >= 2 ? static_cast<long long>(pps_records_[n - 1].stamp - pps_records_[n - 2].stamp) : 0LL);
  }

  template <typename... Args>
  void progress(const char* fmt, Args... args) {
    checker_.progress(fmt, args...);
  }

  static unsigned long long ull(uint64_t v) { return static_cast<unsigned long long>(v); }

  uint64_t cycle() const { return cycle_; }
  uint64_t fault_count() const { return fault_count_; }
  uint64_t holdover_rise() const { return holdover_rise_; }
  uint64_t holdover_fall() const { return holdover_fall_; }
  uint32_t odo_pulses() const { return odo_pulses_; }
  size_t odo_outstanding() const { return odo_expect_.size() + odo_pending_.size(); }
  void set_odometer(bool on) { odo_enable_ = on; }
  void set_pps_width(uint64_t width) { pps_width_ = width; }
  void set_nominal(uint32_t nominal) { nominal_ = nominal; }
  uint64_t step_errors() const { return step_errors_; }
  const std::vector<PpsRecord>& pps_records() const { return pps_records_; }

 private:
  Vtb_timebase_top& dut_;
  qf::Checker& checker_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t since_reset_ = 0;
  uint64_t previous_time_ = 0;
  uint64_t earlier_time_ = 0;
  std::deque<uint64_t> pps_starts_;
  std::deque<uint64_t> pps_pending_;
  uint64_t pps_high_until_ = 0;
  uint64_t pps_width_ = kPulseHigh;
  std::vector<PpsRecord> pps_records_;
  bool odo_enable_ = true;
  uint64_t next_odo_ = 100;
  uint64_t odo_high_until_ = 0;
  std::deque<uint64_t> odo_pending_;
  std::deque<uint64_t> odo_expect_;
  std::deque<uint64_t> odo_due_;
  uint32_t odo_count_ = 0;
  uint32_t odo_pulses_ = 0;
  uint64_t fault_count_ = 0;
  uint64_t last_fault_count_ = 0;
  bool holdover_ = false;
  uint64_t holdover_rise_ = 0;
  uint64_t holdover_fall_ = 0;
  uint32_t nominal_ = kNominal;
  uint64_t step_errors_ = 0;
  std::deque<unsigned __int128> counter_values_;
  uint64_t counter_checks_ = 0;

 public:
  uint64_t counter_checks() const { return counter_checks_; }
};

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  Vtb_timebase_top dut(&context);
  qf::Checker checker("timebase");
  Bench bench(dut, checker, qf::plusarg(argc, argv, "seed", 1));

  const double n = kNominal;
  dut.clk_i = 0;
  dut.pps_i = 0;
  dut.odo_pulse_i = 0;
  bench.configure(true, kNominal, 2, 6);
  bench.reset(5);

  // Lock to a 1PPS 500 ppm slow
  double period = n * (1.0 + 500e-6);
  uint64_t origin = 1000;
  bench.schedule(origin, period, 120);
  auto start = [&](int k) { return origin + static_cast<uint64_t>(std::llround(k * period)); };
  bench.run_until(start(119) + 200);
  bench.check_lock("lock +500 ppm", 500, 25);
  checker.check(dut.outlier_count_o == 0 && dut.missing_count_o == 0 && dut.reseed_count_o == 0,
                "lock: counters %u %u %u", dut.outlier_count_o, dut.missing_count_o, dut.reseed_count_o);

  // Drop one pulse
  uint64_t faults = bench.fault_count();
  for (int k = 121; k <= 130; ++k) bench.schedule_one(start(k));
  bench.run_until(start(121) + 200);
  checker.check(dut.missing_count_o == 1, "missing: count %u", dut.missing_count_o);
  checker.check(bench.fault_count() == faults + 1, "missing: %llu faults", Bench::ull(bench.fault_count() - faults));
  {
    int64_t rise = static_cast<int64_t>(bench.holdover_rise() - start(119));
    checker.check(rise == static_cast<int64_t>(kNominal + kNominal / 2 + kHoldoverDelay),
                  "missing: holdover %lld cycles after the last pulse", static_cast<long long>(rise));
    checker.check(bench.holdover_fall() > start(121) && bench.holdover_fall() < start(121) + 40,
                  "missing: holdover not cleared by the next pulse");
  }
  bench.run_until(start(130) + 200);
  checker.check(dut.pps_valid_o && !dut.holdover_o, "missing: not valid again");
  bench.progress("missing pulse: missing %u, holdover for %llu cycles", dut.missing_count_o,
                 Bench::ull(bench.holdover_fall() - bench.holdover_rise()));

  // Early pulse between two good ones
  faults = bench.fault_count();
  bench.schedule_one(start(131));
  bench.schedule_one(start(131) + static_cast<uint64_t>(0.3 * period));
  for (int k = 132; k <= 140; ++k) bench.schedule_one(start(k));
  bench.run_until(start(140) + 200);
  checker.check(dut.outlier_count_o == 1, "early: outliers %u", dut.outlier_count_o);
  checker.check(dut.missing_count_o == 1, "early: missing %u", dut.missing_count_o);
  checker.check(bench.fault_count() == faults + 1, "early: %llu faults", Bench::ull(bench.fault_count() - faults));
  checker.check(dut.pps_valid_o, "early: lost valid");
  bench.progress("early pulse: outliers %u", dut.outlier_count_o);

  // Late pulse, so the next good one is two seconds on
  faults = bench.fault_count();
  bench.schedule_one(start(141) + 200);
  for (int k = 142; k <= 150; ++k) bench.schedule_one(start(k));
  bench.run_until(start(150) + 200);
  checker.check(dut.outlier_count_o == 2, "late: outliers %u", dut.outlier_count_o);
  checker.check(dut.missing_count_o == 2, "late: missing %u", dut.missing_count_o);
  checker.check(dut.reseed_count_o == 0, "late: reseeds %u", dut.reseed_count_o);
  bench.progress("late pulse: outliers %u, missing %u", dut.outlier_count_o, dut.missing_count_o);

  // Jump forward by one second
  for (int k = 152; k <= 165; ++k) bench.schedule_one(start(k));
  bench.run_until(start(165) + 200);
  checker.check(dut.missing_count_o == 3, "jump: missing %u", dut.missing_count_o);
  checker.check(dut.reseed_count_o == 0, "jump: reseeds %u", dut.reseed_count_o);
  bench.check_lock("after one-second jump", 500, 25);

  // Move the phase by 0.4 s, so three consistent outliers re-seed
  uint64_t shift = static_cast<uint64_t>(0.4 * period);
  faults = bench.fault_count();
  for (int k = 166; k <= 190; ++k) bench.schedule_one(start(k) + shift);
  bench.run_until(start(168) + shift + 200);
  checker.check(dut.outlier_count_o == 5, "phase jump: outliers %u", dut.outlier_count_o);
  checker.check(dut.reseed_count_o == 1, "phase jump: reseeds %u", dut.reseed_count_o);
  checker.check(!dut.pps_valid_o, "phase jump: still valid right after the re-seed");
  bench.run_until(start(190) + shift + 200);
  bench.check_lock("after re-seed", 500, 25);

  // Lose the pulses for five seconds, then take them back at the same phase
  faults = bench.fault_count();
  int32_t held_increment = static_cast<int32_t>(dut.increment_o);
  bench.run_until(start(190) + shift + static_cast<uint64_t>(1.5 * n) + 100);
  checker.check(dut.holdover_o && !dut.pps_valid_o, "holdover: not entered");
  checker.check(bench.fault_count() == faults + 1, "holdover: %llu faults", Bench::ull(bench.fault_count() - faults));
  bench.run_until(start(195) + shift);
  checker.check(static_cast<int32_t>(dut.increment_o) == held_increment, "holdover: increment moved");
  for (int k = 196; k <= 220; ++k) bench.schedule_one(start(k) + shift);
  bench.run_until(start(197) + shift + 200);
  checker.check(dut.holdover_o, "holdover: left before the re-seed");
  bench.run_until(start(198) + shift + 200);
  checker.check(!dut.holdover_o, "holdover: not left at the re-seed");
  checker.check(dut.reseed_count_o == 2, "holdover: reseeds %u", dut.reseed_count_o);
  checker.check(dut.outlier_count_o == 8, "holdover: outliers %u", dut.outlier_count_o);
  bench.run_until(start(220) + shift + 200);
  bench.check_lock("after holdover", 500, 25);

  // A second edge close behind a good one
  uint64_t base = start(220) + shift;
  bench.set_pps_width(1);
  bench.schedule_one(base + static_cast<uint64_t>(std::llround(period)));
  bench.schedule_one(base + static_cast<uint64_t>(std::llround(period)) + 3);
  bench.run_until(base + static_cast<uint64_t>(std::llround(period)) + 200);
  checker.check(dut.outlier_count_o == 9, "glitch: outliers %u", dut.outlier_count_o);
  checker.check(dut.missing_count_o == 3, "glitch: missing %u", dut.missing_count_o);
  bench.set_pps_width(kPulseHigh);

  // Ignore the pin while disabled
  bench.configure(false, kNominal, 2, 6);
  held_increment = static_cast<int32_t>(dut.increment_o);
  uint32_t outliers = dut.outlier_count_o;
  base = bench.cycle() + 500;
  bench.schedule(base, period * 0.7, 6);
  bench.run_until(base + static_cast<uint64_t>(6 * period));
  checker.check(dut.outlier_count_o == outliers && !dut.holdover_o && !dut.pps_valid_o,
                "disabled: pin not ignored");
  checker.check(static_cast<int32_t>(dut.increment_o) == held_increment, "disabled: increment moved");
  bench.progress("disabled: %u outliers, increment held at %d", dut.outlier_count_o, held_increment);
  checker.check(bench.odo_outstanding() <= 2, "odometer: %zu pulses not reported", bench.odo_outstanding());
  bench.progress("odometer: %u pulses, count %u", bench.odo_pulses(), dut.odo_count_o);

  // Clear the enable at every cycle up to the arrival of d after a good pulse
  // A pulse taken in cycle j + 16 changes both the integral and d, and d in cycle j + 20 even when
  // the enable is cleared before then. A pulse dropped changes neither. d is watched on every cycle
  // while the enable is clear, and the integral is read from d after the next seed.
  {
    constexpr int kp = 2;
    constexpr int ki = 6;
    constexpr int scale = 17;
    auto clamp = [](int64_t value) {
      return std::max<int64_t>(-kIncrementLimit, std::min<int64_t>(kIncrementLimit, value));
    };
    for (uint64_t cut = 0; cut <= kIncrementDue; ++cut) {
      bench.configure(true, kNominal, kp, ki);
      bench.reset(3);
      uint64_t first = bench.cycle() + 300;
      uint64_t second = first + kNominal + 7;
      uint64_t third = second + kNominal + 3;
      bench.schedule_one(first);
      bench.schedule_one(second);
      bench.schedule_one(third);
      bench.run_until(second + 100);
      const auto& records = bench.pps_records();
      if (!checker.check(records.size() == 2, "cut %llu: %zu pulses recorded", Bench::ull(cut), records.size())) {
        break;
      }
      int64_t error = static_cast<int64_t>(records[1].stamp - records[0].stamp) - kNominal;
      int64_t integral_before = clamp(-((error << scale) >> ki));
      int64_t increment_before = clamp(integral_before - ((error << scale) >> kp));
      checker.check(static_cast<int32_t>(dut.increment_o) == increment_before,
                    "cut %llu: d %d after the good pulse, expected %lld", Bench::ull(cut),
                    static_cast<int32_t>(dut.increment_o), static_cast<long long>(increment_before));

      // Watch d on every cycle from the edge to well after the clear
      std::vector<int32_t> seen;
      bench.run_until(third);
      for (uint64_t c = third; c < third + cut + 40; ++c) {
        if (c == third + cut) bench.configure(false, kNominal, kp, ki);
        seen.push_back(static_cast<int32_t>(dut.increment_o));
        bench.step();
      }
      bench.configure(true, kNominal, kp, ki);
      uint64_t seed = third + 3000;
      bench.schedule_one(seed);
      bench.run_until(seed + 100);
      if (!checker.check(records.size() == 4, "cut %llu: %zu pulses recorded", Bench::ull(cut), records.size())) {
        break;
      }
      error += static_cast<int64_t>(records[2].stamp - records[1].stamp) - kNominal;
      int64_t integral_after = clamp(integral_before - ((error << scale) >> ki));
      int64_t increment_after = clamp(integral_after - ((error << scale) >> kp));
      bool taken = cut >= kIntegralKept;

      // Both updates, or neither
      int64_t integral_seen = static_cast<int32_t>(dut.increment_o);
      bool integral_taken = integral_seen == integral_after && integral_after != integral_before;
      bool increment_taken = seen.back() == increment_after && increment_after != increment_before;
      checker.check(integral_taken == taken && increment_taken == taken,
                    "cut %llu cycles after the edge: integral %s, d %s, both expected %s", Bench::ull(cut),
                    integral_taken ? "taken" : "not taken", increment_taken ? "taken" : "not taken",
                    taken ? "taken" : "dropped");
      checker.check(integral_seen == (taken ? integral_after : integral_before),
                    "cut %llu: d %lld after the seed, expected the integral %lld", Bench::ull(cut),
                    static_cast<long long>(integral_seen),
                    static_cast<long long>(taken ? integral_after : integral_before));

      // d moves in cycle j + 20 and not before, and holds while the enable stays clear
      for (uint64_t offset = 0; offset < seen.size(); ++offset) {
        int64_t expected = (taken && offset >= kIncrementDue) ? increment_after : increment_before;
        if (!checker.check(seen[offset] == expected, "cut %llu: d %d in cycle j + %llu, expected %lld",
                           Bench::ull(cut), seen[offset], Bench::ull(offset), static_cast<long long>(expected))) {
          break;
        }
      }
      bench.progress("enable cleared %llu cycles after a good edge: integral %s, d %d in cycle j + %llu",
                     Bench::ull(cut), integral_taken ? "taken" : "held", seen.back(),
                     Bench::ull(seen.size() - 1));
    }
  }

  // Reset in mid-traffic, then lock to a fast 1PPS
  bench.configure(true, kNominal, 2, 6);
  bench.reset(3);
  checker.check(dut.outlier_count_o == 0 && dut.reseed_count_o == 0 && dut.odo_count_o == 0 &&
                    dut.increment_o == 0 && !dut.pps_valid_o,
                "reset: state not cleared");
  period = n * (1.0 - 500e-6);
  origin = bench.cycle() + 777;
  bench.schedule(origin, period, 120);
  bench.run_until(origin + static_cast<uint64_t>(119 * period) + 200);
  bench.check_lock("lock -500 ppm", -500, 25);

  // Default gains, a longer pull-in
  bench.configure(true, kNominal, 4, 10);
  bench.reset(3);
  period = n * (1.0 + 300e-6);
  origin = bench.cycle() + 333;
  bench.schedule(origin, period, 400);
  bench.run_until(origin + static_cast<uint64_t>(399 * period) + 200);
  bench.check_lock("lock +300 ppm, default gains", 300, 25);
  checker.check(dut.outlier_count_o == 0 && dut.missing_count_o == 0, "default gains: outliers %u missing %u",
                dut.outlier_count_o, dut.missing_count_o);

  checker.check(dut.increment_o == static_cast<uint32_t>(dut.increment_o) &&
                    std::abs(static_cast<int32_t>(dut.increment_o)) <= kIncrementLimit,
                "increment outside the clamp");
  bench.progress("second counter checked on %llu cycles across the section carry", Bench::ull(bench.counter_checks()));
  bench.progress("done at cycle %llu", Bench::ull(bench.cycle()));
  dut.final();
  return checker.finish();
}
