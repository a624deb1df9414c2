// Passage estimator testbench

#include <array>
#include <cmath>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vtb_passage_top.h"
#include "passage_model.h"
#include "tb_check.h"
#include "verilated.h"

namespace {

using qf::passage::Event;
using qf::passage::Record;

constexpr int kChannels = qf::passage::kChannels;
constexpr uint64_t kCyclesPerSample = 40;
constexpr uint64_t kSampleOffset = 7;
constexpr uint64_t kTimeOrigin = 1'000'000'000;
constexpr double kCentreTolerance = 11.0;
constexpr double kCentreStep = 10.0;
// Five times the noise share of the centre (at most 10 ticks RMS here) plus one 10-tick step
constexpr double kAxisTolerance = 60.0;
// Without the self-test rule the injected stretch moves the centre by more than 8 slots
constexpr double kSelfTestTolerance = 0.5;
constexpr uint64_t kLevelDelay = 5;
constexpr uint64_t kDecisionDelay = 6;
constexpr uint64_t kExitDelay = 12;
constexpr uint64_t kCentreDelay = 47;
constexpr uint32_t kEntryThresh = 2'000'000;
constexpr uint32_t kExitThresh = 1'000'000;
constexpr std::array<uint16_t, kChannels> kAnalogDelay = {0, 37, 1234};
constexpr double kPi = 3.14159265358979323846;

// Unpack the per-channel output fields
uint32_t event_kind(const Vtb_passage_top& dut, int c) { return (dut.event_kind_o >> (2 * c)) & 3u; }
uint64_t event_stamp(const Vtb_passage_top& dut, int c) {
  return static_cast<uint64_t>(dut.event_stamp_o[2 * c]) | (static_cast<uint64_t>(dut.event_stamp_o[2 * c + 1]) << 32);
}
uint32_t event_before(const Vtb_passage_top& dut, int c) { return dut.event_before_o[c]; }

struct ExpectedLevel {
  bool above_entry;
  bool below_exit;
  uint64_t sample_cycle;
};

struct Point {
  int slot;
  double power;
};

// Piecewise-linear power per channel over the envelope slots
struct Schedule {
  std::array<std::vector<double>, kChannels> power;
  std::map<int, std::function<void()>> actions;
  int slots = 0;

  void gap(int length) {
    for (auto& p : power) p.resize(slots + length, 0.0);
    slots += length;
  }

  void block(int length, const std::array<std::vector<Point>, kChannels>& shapes) {
    for (int c = 0; c < kChannels; ++c) {
      power[c].resize(slots + length, 0.0);
      const auto& points = shapes[c];
      for (size_t k = 0; k + 1 < points.size(); ++k) {
        for (int s = points[k].slot; s < points[k + 1].slot && s < length; ++s) {
          double f = static_cast<double>(s - points[k].slot) / (points[k + 1].slot - points[k].slot);
          power[c][slots + s] = points[k].power + f * (points[k + 1].power - points[k].power);
        }
      }
    }
    slots += length;
  }

  void at(int slot, std::function<void()> action) { actions[slot] = std::move(action); }
};

std::vector<Point> trapezoid(int start, int rise, int plateau, int fall, double peak) {
  return {{start, 0.0}, {start + rise, peak}, {start + rise + plateau, peak}, {start + rise + plateau + fall, 0.0}};
}

struct ExpectedEvent {
  Event event;
  uint64_t sample_cycle;
};

class Bench {
 public:
  Bench(Vtb_passage_top& dut, qf::Checker& checker, uint64_t seed)
      : dut_(dut), checker_(checker), rng_(seed), config_(make_config()), channels_{qf::passage::Channel(config_), qf::passage::Channel(config_), qf::passage::Channel(config_)} {}

  static qf::passage::Config make_config() {
    qf::passage::Config config;
    config.entry_thresh = kEntryThresh;
    config.exit_thresh = kExitThresh;
    config.entry_hold = 4;
    config.exit_hold = 4;
    config.stopped_limit = 300;
    return config;
  }

  void start() {
    dut_.rst_ni = 0;
    dut_.eval();
    dut_.entry_thresh_i = config_.entry_thresh;
    dut_.exit_thresh_i = config_.exit_thresh;
    dut_.entry_hold_i = config_.entry_hold;
    dut_.exit_hold_i = config_.exit_hold;
    dut_.stopped_limit_i = config_.stopped_limit;
    dut_.chan_enable_i = enable_;
    dut_.selftest_i = selftest_;
    uint64_t delays = 0;
    for (int c = 0; c < kChannels; ++c) delays |= static_cast<uint64_t>(kAnalogDelay[c]) << (16 * c);
    dut_.analog_delay_i = delays;
    dut_.odo_count_i = 0;
    dut_.odo_stamp_i = 0;
    lat_envelope_ = dut_.lat_front_end_o +
                    (10 * (static_cast<int64_t>(dut_.fir_taps_o) - 1) - 40 * (16 - 1)) / 2;
    checker_.progress("LatEnvelope %lld cycles (front end %u, %u taps)", static_cast<long long>(lat_envelope_),
                      dut_.lat_front_end_o, dut_.fir_taps_o);
    reset(4);
  }

  // Hold the stream back, so the queue fills and drops later records
  void set_hold(bool hold) { hold_ = hold; }

  void set_selftest(bool selftest) {
    selftest_ = selftest;
    dut_.selftest_i = selftest;
  }

  void set_enable(unsigned enable) {
    enable_ = enable;
    dut_.chan_enable_i = enable;
  }

  // Reset the design and the model together
  void reset(int cycles) {
    dut_.rst_ni = 0;
    for (int i = 0; i < cycles; ++i) {
      clock();
      checker_.check(!dut_.rec_valid_o && !dut_.passage_active_o && dut_.open_o == 0,
                     "cycle %llu outputs active in reset (%d %d %d)", ull(cycle_), dut_.rec_valid_o,
                     dut_.passage_active_o, dut_.open_o);
    }
    dut_.rst_ni = 1;
    for (auto& e : envelopes_) e.reset();
    for (auto& c : channels_) c.reset();
    fusion_.reset();
    queue_.reset();
    for (auto& q : expected_events_) q.clear();
    for (auto& q : expected_levels_) q.clear();
    queued_ -= static_cast<int>(expected_records_.size());
    expected_records_.clear();
    words_.clear();
    ++resets_;
  }

  void run(Schedule& schedule) {
    uint64_t samples = static_cast<uint64_t>(schedule.slots) * 16;
    while (sample_ < samples) {
      bool valid = cycle_ % kCyclesPerSample == kSampleOffset;
      if (valid) {
        int slot = static_cast<int>(sample_ / 16);
        if (sample_ % 16 == 8) {
          auto it = schedule.actions.find(slot);
          if (it != schedule.actions.end()) it->second();
        }
        drive_sample(schedule, slot);
      }
      dut_.iq_valid_i = valid;
      step();
      if (valid) ++sample_;
    }
  }

  uint64_t cycle() const { return cycle_; }
  int records_of(int type) const { return record_types_[type]; }
  uint16_t passage_count() const { return dut_.status_passage_count_o; }
  uint16_t drop_count() const { return dut_.status_drop_count_o; }
  uint64_t last_exit_cycle(int c) const { return last_exit_cycle_[c]; }
  uint64_t active_fall_cycle() const { return active_fall_cycle_; }
  const std::vector<uint64_t>& last_record() const { return last_record_; }
  double max_centre_error() const { return max_centre_error_; }
  int centres_checked() const { return centres_checked_; }
  static unsigned long long ull(uint64_t v) { return static_cast<unsigned long long>(v); }

 private:
  void drive_sample(const Schedule& schedule, int slot) {
    uint64_t now = kTimeOrigin + cycle_;
    std::array<int16_t, kChannels> i_value{};
    std::array<int16_t, kChannels> q_value{};
    uint64_t i_word = 0;
    uint64_t q_word = 0;
    for (int c = 0; c < kChannels; ++c) {
      double amplitude = std::sqrt(schedule.power[c][slot]);
      double phase = uniform_(rng_) * 2.0 * kPi;
      double i = amplitude * std::cos(phase) + noise_(rng_);
      double q = amplitude * std::sin(phase) + noise_(rng_);
      i_value[c] = static_cast<int16_t>(std::lround(std::clamp(i, -32768.0, 32767.0)));
      q_value[c] = static_cast<int16_t>(std::lround(std::clamp(q, -32768.0, 32767.0)));
      i_word |= static_cast<uint64_t>(static_cast<uint16_t>(i_value[c])) << (16 * c);
      q_word |= static_cast<uint64_t>(static_cast<uint16_t>(q_value[c])) << (16 * c);
    }
    dut_.iq_i_i = i_word;
    dut_.iq_q_i = q_word;
    if (!dut_.rst_ni) return;

    // Run the model on each completed envelope sample
    std::array<bool, kChannels> has_event{};
    std::array<Event, kChannels> events{};
    bool completed = false;
    for (int c = 0; c < kChannels; ++c) {
      uint32_t envelope;
      uint64_t stamp;
      if (!envelopes_[c].add(i_value[c], q_value[c], now, envelope, stamp)) continue;
      completed = true;
      expected_levels_[c].push_back({envelope > config_.entry_thresh, envelope < config_.exit_thresh, cycle_});
      if (c == 0) slot_stamps_[static_cast<int>(sample_ / 16)] = stamp;
      has_event[c] = channels_[c].sample(envelope, stamp, events[c], selftest_);
      if (has_event[c]) expected_events_[c].push_back({events[c], cycle_});
    }
    if (!completed) return;

    // Entries and stops reach the fusion before the exits, which wait for the divider
    for (int pass = 0; pass < 2; ++pass) {
      for (int c = 0; c < kChannels; ++c) {
        if (!has_event[c] || ((events[c].kind == qf::passage::kExit) != (pass == 1))) continue;
        uint64_t compensated = events[c].stamp - static_cast<uint64_t>(lat_envelope_) - kAnalogDelay[c];
        fusion_.event(c, events[c], compensated, enable_);
      }
      std::deque<Record> fresh;
      fusion_.decide(enable_, odo_count_, odo_stamp_, fresh);
      for (const Record& record : fresh) {
        if (!queue_.offer()) {
          ++dropped_;
          continue;
        }
        expected_records_.push_back(record);
        ++queued_;
      }
    }
    status_check_at_ = cycle_ + 300;
  }

  void clock() {
    // Settle the inputs first, so assertions sample them in the right cycle
    dut_.eval();
    dut_.clk_i = 1;
    dut_.eval();
    dut_.clk_i = 0;
    dut_.eval();
    ++cycle_;
  }

  void step() {
    // Hold the stream back at random
    if (hold_) {
      dut_.rec_ready_i = 0;
    } else if (stall_ > 0) {
      --stall_;
      dut_.rec_ready_i = 0;
    } else {
      dut_.rec_ready_i = (rng_() % 10) < 8;
      if (rng_() % 500 == 0) stall_ = 1 + rng_() % 150;
    }
    dut_.time_i = kTimeOrigin + cycle_;

    // Take the stream word in this cycle
    bool accept = dut_.rec_valid_o && dut_.rec_ready_i;
    uint64_t data = dut_.rec_data_o;
    bool last = dut_.rec_last_o;
    bool was_active = dut_.passage_active_o;

    clock();

    if (accept) {
      words_.push_back(data);
      checker_.check(last == (words_.size() == 8), "cycle %llu last on word %zu", ull(cycle_), words_.size());
      if (last || words_.size() == 8) {
        queue_.take();
        compare_record();
        words_.clear();
      }
    }
    if (was_active && !dut_.passage_active_o) active_fall_cycle_ = cycle_;

    // Compare each channel's raw event with the model
    for (int c = 0; c < kChannels; ++c) {
      if (!(dut_.event_valid_o >> c & 1)) continue;
      if (!checker_.check(!expected_events_[c].empty(), "cycle %llu channel %d unexpected event kind %d", ull(cycle_),
                          c, event_kind(dut_, c))) {
        continue;
      }
      const Event& want = expected_events_[c].front().event;
      bool centre_valid = dut_.event_centre_valid_o >> c & 1;
      checker_.check(event_kind(dut_, c) == static_cast<uint32_t>(want.kind), "channel %d kind %u expected %d", c,
                     event_kind(dut_, c), want.kind);
      checker_.check(event_stamp(dut_, c) == want.stamp, "channel %d stamp %llu expected %llu", c,
                     ull(event_stamp(dut_, c)), ull(want.stamp));
      checker_.check(centre_valid == want.centre_valid, "channel %d centre_valid %d expected %d", c, centre_valid,
                     want.centre_valid);
      if (centre_valid && want.centre_valid) {
        double error = static_cast<double>(event_before(dut_, c)) - want.centre_before;
        // The centre is truncated to whole steps of 10 ticks
        checker_.check(error > -kCentreStep - 1e-6 && error <= 1e-6, "channel %d centre_before %u expected %.2f", c,
                       event_before(dut_, c), want.centre_before);
        max_centre_error_ = std::max(max_centre_error_, std::fabs(error));
        ++centres_checked_;
      }
      if (event_kind(dut_, c) == qf::passage::kExit) last_exit_cycle_[c] = cycle_;
      uint64_t delay = cycle_ - expected_events_[c].front().sample_cycle;
      uint64_t want_delay = want.kind != qf::passage::kExit ? kDecisionDelay : (centre_valid ? kCentreDelay : kExitDelay);
      checker_.check(delay == want_delay, "channel %d event %u cycles after its sample, expected %llu", c,
                     static_cast<unsigned>(delay), ull(want_delay));
      expected_events_[c].pop_front();
    }

    // Compare the level flags of every envelope sample
    for (int c = 0; c < kChannels; ++c) {
      bool valid = dut_.level_valid_o >> c & 1;
      bool due = !expected_levels_[c].empty() && cycle_ - expected_levels_[c].front().sample_cycle >= kLevelDelay;
      if (!valid && !due) {
        if ((dut_.level_above_o >> c & 1) || (dut_.level_below_o >> c & 1)) {
          checker_.check(false, "cycle %llu channel %d level flags set without valid", ull(cycle_), c);
        }
        continue;
      }
      if (!checker_.check(valid && due, "cycle %llu channel %d level valid %d, expected %d", ull(cycle_), c, valid,
                          due)) {
        if (due) expected_levels_[c].pop_front();
        continue;
      }
      const ExpectedLevel& want = expected_levels_[c].front();
      bool above = dut_.level_above_o >> c & 1;
      bool below = dut_.level_below_o >> c & 1;
      checker_.check(above == want.above_entry && below == want.below_exit,
                     "cycle %llu channel %d level above %d below %d, expected %d %d", ull(cycle_), c, above, below,
                     want.above_entry, want.below_exit);
      ++levels_checked_;
      expected_levels_[c].pop_front();
    }

    // Check the open states and status away from the events
    if (cycle_ == status_check_at_) {
      for (int c = 0; c < kChannels; ++c) {
        checker_.check((dut_.open_o >> c & 1) == channels_[c].open(), "cycle %llu channel %d open %d expected %d",
                       ull(cycle_), c, dut_.open_o >> c & 1, channels_[c].open());
      }
      checker_.check(dut_.status_chan_open_o == dut_.open_o, "cycle %llu status chan_open", ull(cycle_));
      checker_.check(dut_.passage_active_o == fusion_.active() && dut_.status_active_o == fusion_.active(),
                     "cycle %llu active %d expected %d", ull(cycle_), dut_.passage_active_o, fusion_.active());
      checker_.check(dut_.status_stopped_o == fusion_.stopped(), "cycle %llu stopped %d expected %d", ull(cycle_),
                     dut_.status_stopped_o, fusion_.stopped());
      checker_.check(dut_.status_passage_count_o == fusion_.passage_count(), "cycle %llu passage count %u expected %u",
                     ull(cycle_), dut_.status_passage_count_o, fusion_.passage_count());
      checker_.check(dut_.status_drop_count_o == queue_.drop_count(), "cycle %llu drop count %u expected %u",
                     ull(cycle_), dut_.status_drop_count_o, queue_.drop_count());
      ++odo_count_;
      odo_stamp_ = kTimeOrigin + cycle_ * 3 + 11;
      dut_.odo_count_i = odo_count_;
      dut_.odo_stamp_i = odo_stamp_;
    }
    if (dut_.status_ev_passage_o) ++ev_passage_;
  }

 public:
  uint64_t ev_passage() const { return ev_passage_; }
  uint64_t levels_checked() const { return levels_checked_; }
  int64_t lat_envelope() const { return lat_envelope_; }

  // Raw stamp of the envelope sample that covers this slot, 0 when none was seen
  uint64_t slot_stamp(int slot) const {
    auto it = slot_stamps_.find(slot);
    return it == slot_stamps_.end() ? 0 : it->second;
  }
  int records() const { return records_; }
  int dropped() const { return dropped_; }
  int queued() const { return queued_; }

 private:

  void compare_record() {
    last_record_ = words_;
    if (!checker_.check(!expected_records_.empty(), "cycle %llu record with none expected (header %016llx)",
                        ull(cycle_), ull(words_[0]))) {
      return;
    }
    Record want = expected_records_.front();
    expected_records_.pop_front();
    record_types_[want.type]++;
    checker_.check(words_.size() == 8, "record of %zu words", words_.size());
    checker_.check(words_[0] == want.header(), "record header %016llx expected %016llx", ull(words_[0]),
                   ull(want.header()));
    checker_.check(words_[1] == static_cast<uint64_t>(want.event_time), "record event time %llu expected %.0f",
                   ull(words_[1]), want.event_time);
    bool exact = want.type != qf::passage::kRecExit;
    auto near = [&](uint64_t got, double expected) {
      if (expected == 0.0) return got == 0;
      if (exact) return got == static_cast<uint64_t>(expected);
      return std::fabs(static_cast<double>(got) - expected) <= kCentreTolerance;
    };
    checker_.check(near(words_[2], want.centre_time), "record centre %llu expected %.1f", ull(words_[2]),
                   want.centre_time);
    for (int c = 0; c < kChannels; ++c) {
      checker_.check(near(words_[3 + c], want.chan_time[c]), "record channel %d time %llu expected %.1f", c,
                     ull(words_[3 + c]), want.chan_time[c]);
    }
    checker_.check(words_[6] == want.odo_count, "record odometer count %llu expected %u", ull(words_[6]),
                   want.odo_count);
    checker_.check(words_[7] == want.odo_stamp, "record odometer stamp %llu expected %llu", ull(words_[7]),
                   ull(want.odo_stamp));
    ++records_;
  }

  Vtb_passage_top& dut_;
  qf::Checker& checker_;
  std::mt19937_64 rng_;
  std::uniform_real_distribution<double> uniform_{0.0, 1.0};
  std::normal_distribution<double> noise_{0.0, 20.0};
  qf::passage::Config config_;
  std::array<qf::passage::Envelope, kChannels> envelopes_{};
  std::array<qf::passage::Channel, kChannels> channels_;
  qf::passage::Fusion fusion_;
  qf::passage::RecordQueue queue_;
  std::array<std::deque<ExpectedEvent>, kChannels> expected_events_;
  std::array<std::deque<ExpectedLevel>, kChannels> expected_levels_;
  std::map<int, uint64_t> slot_stamps_;
  uint64_t levels_checked_ = 0;
  std::deque<Record> expected_records_;
  std::vector<uint64_t> words_;
  std::vector<uint64_t> last_record_;
  std::array<int, 8> record_types_{};
  std::array<uint64_t, kChannels> last_exit_cycle_{};
  uint64_t active_fall_cycle_ = 0;
  int64_t lat_envelope_ = 0;
  unsigned enable_ = 7;
  bool selftest_ = false;
  uint64_t cycle_ = 0;
  uint64_t sample_ = 0;
  uint64_t status_check_at_ = 0;
  uint32_t odo_count_ = 0;
  uint64_t odo_stamp_ = 0;
  uint64_t stall_ = 0;
  int records_ = 0;

  bool hold_ = false;
  int dropped_ = 0;
  int queued_ = 0;
  int resets_ = 0;
  uint64_t ev_passage_ = 0;
  double max_centre_error_ = 0;
  int centres_checked_ = 0;
};

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  Vtb_passage_top dut(&context);
  qf::Checker checker("passage");
  uint64_t seed = qf::plusarg(argc, argv, "seed", 1);
  Bench bench(dut, checker, seed);
  std::mt19937_64 rng(seed * 7 + 3);

  dut.clk_i = 0;
  dut.iq_valid_i = 0;
  dut.rec_ready_i = 1;
  bench.start();

  Schedule schedule;
  std::map<std::string, std::array<int, 2>> spans;
  auto mark = [&](const std::string& name, int begin) { spans[name] = {begin, schedule.slots}; };

  // Symmetric profiles on three channels
  schedule.gap(20);
  int begin = schedule.slots;
  schedule.block(200, {trapezoid(10, 40, 60, 40, 16e6), trapezoid(12, 40, 60, 40, 12e6),
                       trapezoid(9, 40, 60, 40, 9e6)});
  mark("symmetric", begin);

  // Long ramps through both thresholds: the centre must sit on the profile's axis
  schedule.gap(20);
  begin = schedule.slots;
  const std::array<std::array<int, 3>, kChannels> ramps = {{{10, 60, 20}, {12, 50, 30}, {9, 70, 10}}};
  schedule.block(180, {trapezoid(ramps[0][0], ramps[0][1], ramps[0][2], ramps[0][1], 9e6),
                       trapezoid(ramps[1][0], ramps[1][1], ramps[1][2], ramps[1][1], 6e6),
                       trapezoid(ramps[2][0], ramps[2][1], ramps[2][2], ramps[2][1], 12e6)});
  const int ramps_begin = begin;
  mark("ramps", begin);

  // Near full scale, so the weight and moment sums carry across their 32-bit sections
  schedule.gap(20);
  begin = schedule.slots;
  schedule.block(160, {trapezoid(10, 20, 80, 20, 9.0e8), trapezoid(11, 20, 80, 20, 8.5e8),
                       trapezoid(9, 25, 70, 25, 9.5e8)});
  mark("full scale", begin);

  // Asymmetric profiles
  schedule.gap(20);
  begin = schedule.slots;
  schedule.block(200, {trapezoid(10, 15, 30, 90, 16e6), trapezoid(11, 15, 30, 90, 10e6),
                       trapezoid(10, 12, 35, 80, 20e6)});
  mark("asymmetric", begin);

  // Channel C silent, A leaves three samples before B
  schedule.gap(20);
  begin = schedule.slots;
  schedule.block(150, {trapezoid(10, 20, 40, 20, 9e6), trapezoid(10, 20, 43, 20, 9e6), {}});
  mark("review", begin);

  // A train stopped over the transponder, then moving off
  schedule.gap(20);
  begin = schedule.slots;
  schedule.block(560, {trapezoid(10, 20, 480, 20, 9e6), trapezoid(11, 20, 480, 20, 9e6),
                       trapezoid(12, 20, 480, 20, 9e6)});
  mark("stopped", begin);

  // Hysteresis: between the thresholds, a short burst, a dip between thresholds and a short drop
  schedule.gap(20);
  begin = schedule.slots;
  {
    std::vector<Point> shape = {{0, 0},        {5, 1.5e6},    {35, 1.5e6},   {36, 8e6},    {38, 8e6},
                                {39, 0},       {50, 0},       {55, 9e6},     {75, 9e6},    {76, 1.5e6},
                                {86, 1.5e6},   {87, 9e6},     {100, 9e6},    {101, 0.3e6}, {103, 0.3e6},
                                {104, 9e6},    {120, 9e6},    {130, 0},      {140, 0}};
    schedule.block(140, {shape, shape, shape});
  }
  mark("hysteresis", begin);

  // A field held between the thresholds past the stop limit restarts the closed window, then a passage
  schedule.gap(20);
  begin = schedule.slots;
  {
    std::vector<Point> shape = {{0, 0}, {5, 1.5e6}, {705, 1.5e6}, {735, 9e6}, {775, 9e6}, {805, 0}, {820, 0}};
    schedule.block(820, {shape, shape, shape});
  }
  mark("held between", begin);

  // An injected field between the thresholds through a self-test, which a passage cuts short
  schedule.gap(20);
  begin = schedule.slots;
  schedule.at(begin - 10, [&] { bench.set_selftest(true); });
  {
    std::vector<Point> shape = {{0, 0}, {5, 1.5e6}, {405, 1.5e6}, {445, 9e6}, {485, 9e6}, {525, 0}, {540, 0}};
    schedule.block(540, {shape, shape, shape});
  }
  schedule.at(begin + 410, [&] { bench.set_selftest(false); });
  const int selftest_begin = begin;
  mark("self-test", begin);

  // Reset in mid-passage
  schedule.gap(20);
  begin = schedule.slots;
  schedule.block(200, {trapezoid(10, 30, 100, 30, 9e6), trapezoid(10, 30, 100, 30, 9e6),
                       trapezoid(10, 30, 100, 30, 9e6)});
  schedule.at(begin + 90, [&] { bench.reset(5); });
  mark("reset", begin);

  // One channel enabled
  schedule.gap(20);
  begin = schedule.slots;
  schedule.at(begin - 10, [&] { bench.set_enable(1); });
  schedule.block(150, {trapezoid(10, 30, 40, 30, 9e6), trapezoid(10, 30, 40, 30, 9e6),
                       trapezoid(10, 30, 40, 30, 9e6)});
  mark("one enabled", begin);

  // Two enabled, one of them silent: no passage
  schedule.gap(20);
  begin = schedule.slots;
  schedule.at(begin - 10, [&] { bench.set_enable(3); });
  schedule.block(150, {trapezoid(10, 30, 40, 30, 9e6), {}, trapezoid(10, 30, 40, 30, 9e6)});
  mark("two enabled", begin);
  schedule.gap(20);
  schedule.at(schedule.slots - 10, [&] { bench.set_enable(7); });

  // Stream held across two passages, then a reset with records still queued
  begin = schedule.slots;
  schedule.at(begin + 2, [&] { bench.set_hold(true); });
  schedule.block(120, {trapezoid(10, 20, 30, 20, 9e6), trapezoid(10, 20, 30, 20, 9e6), {}});
  schedule.block(120, {trapezoid(10, 20, 30, 20, 9e6), {}, trapezoid(10, 20, 30, 20, 9e6)});
  schedule.at(schedule.slots - 5, [&] { bench.set_hold(false); });
  mark("backlog", begin);
  schedule.gap(20);

  // Stream held across a stopped passage: entry and stopped records wait, the exit is dropped
  begin = schedule.slots;
  schedule.at(begin + 2, [&] { bench.set_hold(true); });
  schedule.block(560, {trapezoid(10, 20, 480, 20, 9e6), trapezoid(11, 20, 480, 20, 9e6),
                       trapezoid(12, 20, 480, 20, 9e6)});
  schedule.at(schedule.slots - 5, [&] { bench.set_hold(false); });
  mark("held stop", begin);
  schedule.gap(20);
  begin = schedule.slots;
  schedule.at(begin + 2, [&] { bench.set_hold(true); });
  schedule.block(120, {trapezoid(10, 20, 30, 20, 9e6), trapezoid(10, 20, 30, 20, 9e6), {}});
  schedule.at(schedule.slots - 8, [&] { bench.reset(3); });
  schedule.at(schedule.slots - 5, [&] { bench.set_hold(false); });
  mark("reset with records queued", begin);
  schedule.gap(20);

  // Random passages
  begin = schedule.slots;
  for (int p = 0; p < 8; ++p) {
    schedule.gap(10 + static_cast<int>(rng() % 20));
    int rise = 5 + static_cast<int>(rng() % 60);
    int plateau = static_cast<int>(rng() % 120);
    int fall = 5 + static_cast<int>(rng() % 60);
    std::array<std::vector<Point>, kChannels> shapes;
    int silent = (rng() % 4 == 0) ? static_cast<int>(rng() % 3) : -1;
    for (int c = 0; c < kChannels; ++c) {
      if (c == silent) continue;
      double peak = 3e6 + static_cast<double>(rng() % 20'000'000);
      int offset = 5 + static_cast<int>(rng() % 8);
      int extra = static_cast<int>(rng() % 9) - 4;
      shapes[c] = trapezoid(offset, rise + extra / 2, std::max(0, plateau + extra), fall, peak);
    }
    schedule.block(rise + plateau + fall + 30, shapes);
  }
  mark("random", begin);
  schedule.gap(30);

  // Report each part as it finishes
  std::map<int, std::string> ends;
  for (const auto& [name, span] : spans) ends[span[1] + 10] = name;
  std::array<int, 8> before_types{};
  uint16_t before_count = 0;
  uint16_t before_drops = 0;
  for (const auto& [slot, name] : ends) {
    std::string part = name;
    auto previous = schedule.actions.find(slot);
    std::function<void()> chained = previous != schedule.actions.end() ? previous->second : std::function<void()>();
    schedule.at(slot, [&, part, chained] {
      if (chained) chained();
      std::array<int, 8> types{};
      for (int t = 3; t <= 5; ++t) types[t] = bench.records_of(t) - before_types[t];
      // The count restarts at a reset
      uint16_t passages = bench.passage_count() >= before_count ? static_cast<uint16_t>(bench.passage_count() - before_count)
                                                                 : bench.passage_count();
      uint16_t drops = bench.drop_count() >= before_drops ? static_cast<uint16_t>(bench.drop_count() - before_drops)
                                                          : bench.drop_count();
      checker.progress("%s: %u passages, records entry %d stopped %d exit %d dropped %u, centre error max %.2f ticks over %d",
                       part.c_str(), passages, types[3], types[5], types[4], drops, bench.max_centre_error(),
                       bench.centres_checked());
      if (part == "review") {
        const auto& r = bench.last_record();
        checker.check(types[3] == 1 && types[4] == 1, "review: one entry and one exit expected");
        checker.check(r.size() == 8 && (r[0] >> 23 & 7) == 3 && (r[0] >> 29 & 7) == 3,
                      "review: members and profiles should be A and B");
        checker.check(r.size() == 8 && std::llabs(static_cast<long long>(r[2] - (r[3] + r[4]) / 2)) <= 1,
                      "review: centre is not the mean of A and B");
        checker.check(bench.last_exit_cycle(1) > bench.last_exit_cycle(0) + 3 * 640 - 100,
                      "review: A did not leave three samples before B");
        checker.check(bench.active_fall_cycle() > bench.last_exit_cycle(1), "review: passage closed before B left");
      }
      if (part == "ramps") {
        // A ramp of r slots, then the peak for p + 1 slots, is symmetric about slot r + p / 2
        const auto& r = bench.last_record();
        uint64_t origin = bench.slot_stamp(ramps_begin);
        checker.check(types[4] == 1 && r.size() == 8 && origin != 0, "ramps: one exit record expected");
        for (int c = 0; c < kChannels && r.size() == 8 && origin != 0; ++c) {
          double axis = ramps[c][0] + ramps[c][1] + ramps[c][2] / 2.0;
          double want = static_cast<double>(origin) + axis * 640.0 - bench.lat_envelope() - kAnalogDelay[c];
          double error = static_cast<double>(r[3 + c]) - want;
          checker.progress("ramps: channel %d centre %+.1f ticks from the axis", c, error);
          checker.check(std::fabs(error) <= kAxisTolerance, "ramps: channel %d centre %.1f ticks from the axis", c,
                        error);
        }
      }
      if (part == "stopped") {
        checker.check(types[3] == 1 && types[5] == 1 && types[4] == 1, "stopped: entry, stopped and exit expected");
        const auto& r = bench.last_record();
        checker.check(r.size() == 8 && (r[0] >> 32 & 1) == 0 && r[2] == 0, "stopped: exit with a centre");
      }
      if (part == "backlog") {
        checker.check(types[3] == 1 && types[4] == 1 && bench.dropped() == 2 && drops == 2,
                      "backlog: the first two records should pass and two drop (dropped %d, counted %u)",
                      bench.dropped(), drops);
      }
      if (part == "held stop") {
        checker.check(types[3] == 1 && types[5] == 1 && types[4] == 0 && drops == 1,
                      "held stop: entry and stopped should pass and the exit drop (counted %u)", drops);
      }
      if (part == "reset with records queued") {
        checker.check(types[3] + types[4] + types[5] == 0, "reset with records queued: records after reset");
      }
      if (part == "hysteresis") checker.check(passages == 1, "hysteresis: %u passages", passages);
      if (part == "self-test") {
        // Weight the noise-free profile from its first slot above the entry threshold
        const auto& r = bench.last_record();
        uint64_t origin = bench.slot_stamp(selftest_begin);
        checker.check(passages == 1 && types[4] == 1 && r.size() == 8 && origin != 0,
                      "self-test: one passage with an exit record expected");
        for (int c = 0; c < kChannels && r.size() == 8 && origin != 0; ++c) {
          const auto& power = schedule.power[c];
          int first = selftest_begin;
          while (power[first] <= kEntryThresh) ++first;
          double weight = 0.0;
          double moment = 0.0;
          for (int j = first; j < selftest_begin + 540; ++j) {
            double w = std::max(power[j] - kExitThresh, 0.0);
            weight += w;
            moment += w * (j - selftest_begin);
          }
          double want = moment / weight;
          double slot = (static_cast<double>(r[3 + c]) + bench.lat_envelope() + kAnalogDelay[c] -
                         static_cast<double>(origin)) / 640.0;
          checker.progress("self-test: channel %d centre at slot %.2f, expected %.2f", c, slot, want);
          checker.check(std::fabs(slot - want) <= kSelfTestTolerance, "self-test: channel %d centre at slot %.2f",
                        c, slot);
        }
      }
      if (part == "held between") {
        checker.check(passages == 1 && types[5] == 0, "held between: %u passages, %d stopped", passages, types[5]);
      }
      if (part == "two enabled") checker.check(passages == 0, "two enabled: %u passages", passages);
      if (part == "one enabled") checker.check(passages == 1, "one enabled: %u passages", passages);
      for (int t = 3; t <= 5; ++t) before_types[t] = bench.records_of(t);
      before_count = bench.passage_count();
      before_drops = bench.drop_count();
    });
  }
  before_count = 0;

  bench.run(schedule);
  // Two records were queued before the reset and never sent
  checker.check(bench.ev_passage() == static_cast<uint64_t>(bench.queued()) + 2,
                "ev_passage pulsed %llu times for %d queued records", Bench::ull(bench.ev_passage()), bench.queued());
  checker.check(bench.records() == bench.queued(), "%d records received, %d queued", bench.records(), bench.queued());
  checker.check(bench.levels_checked() > 0, "no level flags checked");
  checker.progress("%llu level flags checked", Bench::ull(bench.levels_checked()));
  checker.progress("done at cycle %llu", Bench::ull(bench.cycle()));
  dut.final();
  return checker.finish();
}
