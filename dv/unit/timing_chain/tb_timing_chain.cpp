// Symbol timing through the channel chain

#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "Vtb_timing_chain_top.h"
#include "stim/stim.h"
#include "tb_check.h"
#include "verilated.h"

namespace {

constexpr int kCyclesPerStrobe = 10;
constexpr double kTickNs = qf::stim::kTickNs;
constexpr double kAdcSampleNs = kCyclesPerStrobe * kTickNs;
constexpr uint64_t kTimeOffset = 0x0000'1234'5678'9ABCull;
constexpr double kNoiseFreeTicks = 1.0;
constexpr double kTargetRmsNs = 25.0;
constexpr double kAcquisitionBits = 96.0;
constexpr double kAcquisitionShare = 0.95;
constexpr int kSyncMaxErrors = 2;
constexpr double kWindingGroupNs = 102 * kTickNs;
constexpr int kLatBoundary = 411;
constexpr double kIqSampleNs = 4 * kAdcSampleNs;
constexpr double kWindingQuality = 4.0;

// Lock hold at the implementation-loss level. The drop bound is two exit windows of 256 bits, the
// exit rule's worst case, and the rate is the requirement at 6.2 dB.
constexpr double kHoldEbn0Db = 6.2;
constexpr double kHoldDropBits = 512.0;
constexpr double kHoldRate = 1e-2;
constexpr double kHoldCoarseTicks = 40.0;

// Carrier ramps against the held bit timing. A locked stamp more than 20 ticks from its
// boundary, plus the tick of a noise-free stamp, lies a candidate off. No bit may be marked
// locked with its stamp a candidate off more than 128 reversals on air after the first bit whose
// stamp lies a candidate off, nor on random data more than 256 bits after it (interface
// specification, Symbol timing, Watch of a confirmed candidate). The return limit is the
// testbench's own, twice the latest first confirmation of the strobe study at 6.2 dB.
constexpr double kCandidateTicks = 20.0 + kNoiseFreeTicks;
constexpr long kWatchBoundReversals = 128;
constexpr double kWatchBoundBits = 256.0;
constexpr double kReturnLimitBits = 2048.0;
constexpr long kGapFewestBits = 16;
constexpr long kGapMostBits = 160;
constexpr double kReferenceSign = 1.0;

// Crossing step threshold of the low-pass path, set from the command line. A block whose other
// channels have a winding runs its low-pass channels with the winding's value.
int lowpass_step_shift = 1;

struct Passage {
  double offset_hz = 0.0;
  double start_ns = 20000.0;
  double lead_bits = 0.0;
  bool noise = false;
  double ebn0_db = 12.0;
  double amplitude = 700.0;
  bool winding = false;
  int analog_delay = 57;
  int phase_delay = 57;
  int crossing_offset = 0;
  int step_shift = lowpass_step_shift;
  double delay_ns = 57 * kTickNs;
  double bits = 200.0;
  double field_off_ns = -1.0;
  uint64_t seed = 1;
  const qf::stim::AnalogPath* path = nullptr;  // replaces the pure delay or the winding when set
};

struct Stamp {
  double cycle_bit = 0.0;  // bits since field onset when the stamp left
  long boundary = 0;
  double error_ticks = 0.0;
  double coarse_ticks = 0.0;  // shifted crossing estimate minus the true boundary
  double average_ticks = 0.0;  // averaged boundary phase minus the true boundary
  int16_t level = 0;
  int sent = 0;  // bit sent at this boundary
  bool locked = false;  // stamp formed under timing lock on a confirmed candidate
  bool timing_lock = false;  // timing lock when the stamp left
  bool slaved = false;
  unsigned watch_count = 0;  // withdrawals by the watch when the stamp left
};

struct Outcome {
  std::vector<Stamp> stamps;
  double cr_lock_bit = -1.0;
  double st_lock_bit = -1.0;
  double sync_bit = -1.0;
  bool sync_correct = false;
  int st_lock_rises = 0;
  int st_lock_falls = 0;
  std::vector<double> st_lock_fall_bits;
  double slaved_bit = -1.0;
  double locked_bit = -1.0;  // first stamp formed under lock on a confirmed candidate
  int slavings = 0;
  int moves = 0;
};

// Hooks into a running passage
class Observer {
 public:
  virtual ~Observer() = default;
  virtual void advance(qf::stim::Generator* generator, uint64_t cycle) = 0;
  virtual void reference(uint64_t cycle, uint16_t phase) = 0;
  virtual void moved() = 0;
  virtual void stamp(const Stamp& stamp) = 0;
  virtual bool done() const = 0;
};

double rms(const std::vector<double>& values) {
  double sum = 0.0;
  for (double value : values) sum += value * value;
  return values.empty() ? 0.0 : std::sqrt(sum / values.size());
}

double mean(const std::vector<double>& values) {
  double sum = 0.0;
  for (double value : values) sum += value;
  return values.empty() ? 0.0 : sum / values.size();
}

double max_abs(const std::vector<double>& values) {
  double worst = 0.0;
  for (double value : values) worst = std::max(worst, std::fabs(value));
  return worst;
}

// Time from a reversal at the antenna plane to the zero crossing of the in-phase envelope at
// the ADC, from the poles and residues of the analog path
double envelope_crossing_ns(const qf::stim::AnalogPath& path) {
  if (path.direct()) return 0.0;
  constexpr double kPi = 3.14159265358979323846;
  double omega = 2.0 * kPi * qf::stim::kCarrierHz * 1e-9;
  std::complex<double> steady = path.response(qf::stim::kCarrierHz);
  std::complex<double> axis = std::conj(steady) / std::abs(steady);
  auto in_phase = [&](double t_ns) {
    std::complex<double> envelope = steady;
    if (t_ns > 0.0) {
      for (size_t k = 0; k < path.poles().size(); ++k) {
        std::complex<double> rate = path.poles()[k] - std::complex<double>(0.0, omega);
        envelope -= 2.0 * path.residues()[k] * (std::exp(rate * t_ns) - 1.0) / rate;
      }
    }
    return (envelope * axis).real();
  };

  // Average two points an eighth of a carrier period either side, which cancels the term at
  // twice the carrier that the front end removes
  double eighth_ns = 0.125e9 / qf::stim::kCarrierHz;
  auto smoothed = [&](double t_ns) { return 0.5 * (in_phase(t_ns - eighth_ns) + in_phase(t_ns + eighth_ns)); };

  // Step to the first sign change, then bisect
  double step_ns = 0.1;
  double low = 0.0;
  while (smoothed(low + step_ns) > 0.0 && low < 1e5) low += step_ns;
  double high = low + step_ns;
  for (int i = 0; i < 50; ++i) {
    double middle = 0.5 * (low + high);
    if (smoothed(middle) > 0.0) {
      low = middle;
    } else {
      high = middle;
    }
  }
  return 0.5 * (low + high);
}

double percentile(std::vector<double> values, double fraction) {
  if (values.empty()) return -1.0;
  std::sort(values.begin(), values.end());
  size_t index = static_cast<size_t>(std::ceil(fraction * values.size())) - 1;
  return values[std::min(index, values.size() - 1)];
}

// Crossing step threshold for the winding, set from the command line
int winding_step_shift = 1;

class Chain {
 public:
  explicit Chain(VerilatedContext* context) : dut_(new Vtb_timing_chain_top(context)) {
    dut_->clk_i = 0;
    dut_->rst_ni = 0;
    dut_->adc_strobe_i = 0;
    dut_->eval();
    lat_boundary_ = static_cast<int>(dut_->lat_boundary_o);
  }

  ~Chain() { dut_->final(); }

  int lat_boundary() const { return lat_boundary_; }
  void set_trace(bool trace) { trace_ = trace; }
  void set_quality_trace(bool trace) { quality_trace_ = trace; }
  void set_phase_record(std::vector<std::pair<double, uint16_t>>* record) { phase_record_ = record; }
  void set_observer(Observer* observer) { observer_ = observer; }

  // Run one passage from reset and score every compensated stamp
  Outcome run(const Passage& passage) {
    namespace stim = qf::stim;
    std::mt19937_64 rng(passage.seed);
    stim::Setup setup;
    setup.telegrams.push_back(stim::random_payload(rng));
    setup.carrier_offset_hz = passage.offset_hz;
    setup.start_ns = passage.start_ns;
    setup.field_off_ns = passage.field_off_ns;
    setup.seed = rng();
    for (int c = 0; c < 3; ++c) {
      setup.path[c] = passage.winding ? winding_path() : stim::AnalogPath::identity();
      if (passage.path != nullptr) setup.path[c] = *passage.path;
      setup.channel[c].amplitude = passage.amplitude;
      setup.channel[c].noise = passage.noise;
      setup.channel[c].ebn0_db = passage.ebn0_db;
      setup.channel[c].delay_ns = passage.delay_ns;
      setup.channel[c].dc_offset = 0.0;
    }
    stim::Generator generator(setup);
    double period_ns = generator.bit_period_ns();
    double onset_ns = generator.field_on_ns();

    dut_->analog_delay_i = passage.analog_delay;
    dut_->phase_delay_i = passage.phase_delay;
    dut_->crossing_offset_i = static_cast<uint16_t>(passage.crossing_offset);
    dut_->step_shift_i = passage.step_shift;
    cycle_ = 0;
    dut_->rst_ni = 0;
    for (int i = 0; i < 7; ++i) tick(0, 0);
    dut_->rst_ni = 1;

    Outcome outcome;
    uint64_t end = static_cast<uint64_t>((onset_ns + passage.bits * period_ns) / kTickNs);
    uint32_t shift = 0;
    int shifted = 0;
    int16_t last_level = 0;
    bool have_level = false;
    bool was_locked = false;
    bool was_slaved = false;
    bool was_carrier_locked = false;
    long last_boundary = -1000;
    unsigned last_quality = 0xFFFF;
    double coarse_minus_candidate = 0.0;
    double average_minus_candidate = 0.0;
    while (cycle_ < end && !(observer_ != nullptr && observer_->done())) {
      uint64_t cycle = cycle_;
      if (observer_ != nullptr) observer_->advance(&generator, cycle);
      bool strobe = cycle % kCyclesPerStrobe == 3;
      int code = strobe ? generator.sample(cycle)[0] : 0;
      tick(strobe, code);
      double bit_now = (static_cast<double>(cycle) * kTickNs - onset_ns) / period_ns;
      if (phase_record_ != nullptr && dut_->ref_valid_o) phase_record_->emplace_back(bit_now, dut_->ref_phase_o);
      if (observer_ != nullptr && dut_->ref_valid_o) observer_->reference(cycle_, dut_->ref_phase_o);
      if (observer_ != nullptr && dut_->st_moved_o) observer_->moved();

      if (dut_->cr_lock_o && outcome.cr_lock_bit < 0.0) outcome.cr_lock_bit = bit_now;
      if (dut_->st_lock_o && !was_locked) {
        ++outcome.st_lock_rises;
        if (outcome.st_lock_bit < 0.0) outcome.st_lock_bit = bit_now;
      }
      if (!dut_->st_lock_o && was_locked) {
        ++outcome.st_lock_falls;
        outcome.st_lock_fall_bits.push_back(bit_now);
      }
      was_locked = dut_->st_lock_o;
      if (trace_ && dut_->cr_lock_o != was_carrier_locked)
        std::printf("carrier lock %s at bit %.1f\n", dut_->cr_lock_o ? "declared" : "lost", bit_now);
      was_carrier_locked = dut_->cr_lock_o;
      if (trace_ && !dut_->st_slaved_o && was_slaved) std::printf("strobe released at bit %.1f\n", bit_now);
      if (dut_->st_slaved_o && !was_slaved) {
        ++outcome.slavings;
        if (outcome.slaved_bit < 0.0) outcome.slaved_bit = bit_now;
        if (trace_) std::printf("slaved at bit %.1f\n", bit_now);
      }
      was_slaved = dut_->st_slaved_o;
      if (dut_->st_moved_o) {
        ++outcome.moves;
        if (trace_) std::printf("strobe moved by one candidate at bit %.1f\n", bit_now);
      }
      if (quality_trace_ && dut_->st_quality_o != last_quality) {
        std::printf("quality bit %.1f value %u timing lock %d carrier lock %d\n", bit_now, dut_->st_quality_o,
                    dut_->st_lock_o ? 1 : 0, dut_->cr_lock_o ? 1 : 0);
        last_quality = dut_->st_quality_o;
      }

      // The candidate choice of a bit comes before its stamp leaves
      if (dut_->coarse_valid_o) {
        int delta = static_cast<int>(dut_->coarse_error_o & 0x7FFF);
        if (delta >= 0x4000) delta -= 0x8000;
        coarse_minus_candidate = -delta * 40.0 / 32768.0;
      }
      if (dut_->average_valid_o) {
        int choice = static_cast<int>(dut_->average_error_o & 0x7FFF);
        if (choice >= 0x4000) choice -= 0x8000;
        average_minus_candidate = -choice * 40.0 / 32768.0;
      }

      if (!dut_->comp_valid_o) continue;
      double antenna_ns = static_cast<double>(dut_->comp_stamp_o - kTimeOffset) * kTickNs;
      Stamp stamp;
      stamp.cycle_bit = bit_now;
      stamp.boundary = std::lround((antenna_ns - setup.start_ns) / period_ns);
      stamp.error_ticks = (antenna_ns - generator.boundary_ns(stamp.boundary)) / kTickNs;
      stamp.coarse_ticks = coarse_minus_candidate + stamp.error_ticks;
      stamp.average_ticks = average_minus_candidate + stamp.error_ticks;
      stamp.level = static_cast<int16_t>(dut_->comp_level_o);
      stamp.locked = dut_->comp_locked_o;
      stamp.timing_lock = dut_->st_lock_o;
      stamp.slaved = dut_->st_slaved_o;
      stamp.watch_count = dut_->st_watch_count_o;
      if (stamp.locked && outcome.locked_bit < 0.0) outcome.locked_bit = bit_now;
      stamp.sent = generator.bit_value(stamp.boundary);
      outcome.stamps.push_back(stamp);
      if (observer_ != nullptr) observer_->stamp(stamp);
      if (trace_)
        std::printf("stamp boundary %ld bit %d error %+.3f level %d lock %d\n", stamp.boundary,
                    generator.bit_value(stamp.boundary), stamp.error_ticks, stamp.level, stamp.locked ? 1 : 0);

      // Decode the bits differentially and look for the sync word
      if (have_level && stamp.boundary == last_boundary + 1) {
        shift = (shift << 1) | ((stamp.level < 0) != (last_level < 0) ? 1u : 0u);
        ++shifted;
      } else {
        shifted = 0;
      }
      if (outcome.sync_bit < 0.0 && shifted >= 32 &&
          stim::hamming_distance(shift, stim::kSyncWord) <= kSyncMaxErrors) {
        outcome.sync_bit = bit_now;
        long first = stamp.boundary - 31;
        outcome.sync_correct = first == stim::kPreambleBits && std::fabs(outcome.stamps.rbegin()[31].error_ticks) < 20.0;
      }
      last_level = stamp.level;
      last_boundary = stamp.boundary;
      have_level = true;
    }
    (void)passage.lead_bits;
    return outcome;
  }

  static qf::stim::AnalogPath winding_path() {
    // Tune the quality so the group delay at the carrier is exactly 102 ticks
    constexpr double kPi = 3.14159265358979323846;
    double quality = kPi * qf::stim::kCarrierHz * kWindingGroupNs * 1e-9;
    return qf::stim::AnalogPath::butterworth_with_winding(0, 11.0e6, quality);
  }

  // Configure the winding as a user would, with the crossing offset taken from its model
  static void set_winding(Passage* passage) {
    qf::stim::AnalogPath path = winding_path();
    double group_ns = path.group_delay_ns(qf::stim::kCarrierHz);
    passage->winding = true;
    passage->delay_ns = 0.0;
    passage->analog_delay = static_cast<int>(std::lround(group_ns / kTickNs));
    passage->phase_delay = 0;
    passage->crossing_offset = static_cast<int>(std::lround((group_ns - envelope_crossing_ns(path)) / kTickNs));
    passage->step_shift = winding_step_shift;
  }

 private:
  void tick(bool strobe, int code) {
    dut_->adc_strobe_i = strobe;
    dut_->adc_data_i = static_cast<uint32_t>(code) & 0xFFFu;
    dut_->time_i = cycle_ + kTimeOffset;
    dut_->eval();
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
    ++cycle_;
  }

  std::unique_ptr<Vtb_timing_chain_top> dut_;
  int lat_boundary_ = 0;
  uint64_t cycle_ = 0;
  bool trace_ = false;
  bool quality_trace_ = false;
  std::vector<std::pair<double, uint16_t>>* phase_record_ = nullptr;
  Observer* observer_ = nullptr;
};

// Name of the path in messages, empty for the low-pass path at its own step_shift
std::string path_name(bool winding) {
  if (winding) return " winding";
  if (lowpass_step_shift == 1) return "";
  return " step_shift " + std::to_string(lowpass_step_shift);
}

// Stamps while timing lock is asserted, from the given boundary on
std::vector<double> locked_errors(const Outcome& outcome, long from_boundary) {
  std::vector<double> errors;
  for (const Stamp& stamp : outcome.stamps)
    if (stamp.locked && stamp.boundary >= from_boundary) errors.push_back(stamp.error_ticks);
  return errors;
}

// Noise-free stamps over one ADC sample of sub-sample positions and three offsets
void test_clean(qf::Checker& checker, Chain& chain, int positions, bool winding) {
  std::vector<double> all;
  for (double offset : {0.0, 5000.0, -5000.0}) {
    std::vector<double> sweep;
    for (int step = 0; step < positions; ++step) {
      Passage passage;
      passage.offset_hz = offset;
      passage.start_ns = 20000.0 + step * kAdcSampleNs / positions;
      passage.bits = 320.0;
      passage.seed = 100 + step;
      if (winding) Chain::set_winding(&passage);
      Outcome outcome = chain.run(passage);
      std::vector<double> errors = locked_errors(outcome, 0);
      int over = 0;
      for (double error : errors) over += std::fabs(error) > kNoiseFreeTicks;
      checker.progress("%+.0f Hz position %.3f ns: timing lock bit %.1f, %zu locked stamps, mean %+.2f, worst %.2f ticks",
                       offset, step * kAdcSampleNs / positions, outcome.st_lock_bit, errors.size(), mean(errors),
                       max_abs(errors));
      checker.check(errors.size() > 100, "%+.0f Hz position %d: only %zu locked stamps", offset, step, errors.size());
      checker.check(over == 0, "%+.0f Hz position %d: %d of %zu stamps off by more than %.0f tick (worst %.2f)", offset,
                    step, over, errors.size(), kNoiseFreeTicks, max_abs(errors));
      checker.check(outcome.st_lock_falls == 0, "%+.0f Hz position %d: %d lock losses", offset, step,
                    outcome.st_lock_falls);
      sweep.insert(sweep.end(), errors.begin(), errors.end());
    }
    checker.progress("%+.0f Hz: %zu stamps, mean %+.3f, rms %.3f, worst %.3f ticks", offset, sweep.size(), mean(sweep),
                     rms(sweep), max_abs(sweep));
    all.insert(all.end(), sweep.begin(), sweep.end());
  }
  checker.progress("%s noise-free: %zu stamps, mean %+.3f, rms %.3f, worst %.3f ticks", winding ? "winding" : "pure delay",
                   all.size(), mean(all), rms(all), max_abs(all));
}

// Stamp jitter of every locked boundary at 12 dB and the largest offsets
void test_noise(qf::Checker& checker, Chain& chain, long bits, bool winding) {
  std::string name = path_name(winding);
  const char* path = name.c_str();
  for (double offset : {5000.0, -5000.0}) {
    Passage passage;
    passage.offset_hz = offset;
    passage.noise = true;
    passage.ebn0_db = 12.0;
    passage.bits = static_cast<double>(bits);
    passage.start_ns = 20000.0 + (offset > 0 ? 7.3 : 21.9);
    passage.seed = offset > 0 ? 71 : 72;
    if (winding) Chain::set_winding(&passage);
    Outcome outcome = chain.run(passage);

    // Score the stamps and the crossing estimates behind them
    std::vector<double> errors_ns;
    std::vector<double> coarse;
    int over_20 = 0;
    int coarse_over_20 = 0;
    int candidate_far = 0;
    for (const Stamp& stamp : outcome.stamps) {
      if (stamp.locked) candidate_far += std::fabs(stamp.error_ticks) > 20.0;
      if (!stamp.locked || stamp.boundary < 100) continue;
      errors_ns.push_back(stamp.error_ticks * kTickNs);
      coarse.push_back(stamp.coarse_ticks);
      over_20 += std::fabs(stamp.error_ticks) > 20.0;
      coarse_over_20 += std::fabs(stamp.coarse_ticks) > 20.0;
    }
    long expected = bits - 100;
    checker.progress("12 dB %+.0f Hz%s: %zu locked stamps, rms %.2f ns, mean %+.2f ns, worst %.1f ns, %d beyond 20 ticks",
                     offset, path, errors_ns.size(), rms(errors_ns), mean(errors_ns), max_abs(errors_ns), over_20);
    checker.progress("12 dB %+.0f Hz%s: crossing estimate after the offset minus true boundary: mean %+.2f, rms %.2f "
                     "ticks, %d beyond 20 ticks",
                     offset, path, mean(coarse), rms(coarse), coarse_over_20);
    checker.progress("12 dB %+.0f Hz%s: timing lock first at bit %.1f, slaved at bit %.1f (%d times), first locked "
                     "stamp at bit %.1f, %d moves by one candidate",
                     offset, path, outcome.st_lock_bit, outcome.slaved_bit, outcome.slavings, outcome.locked_bit,
                     outcome.moves);
    checker.progress("12 dB %+.0f Hz%s: %zu locked stamps of %ld boundaries from bit 100, %d lock losses", offset, path,
                     errors_ns.size(), expected, outcome.st_lock_falls);

    checker.check(!errors_ns.empty() && rms(errors_ns) <= kTargetRmsNs,
                  "12 dB %+.0f Hz%s: stamp rms %.2f ns over %zu locked stamps, target %.0f ns", offset, path,
                  rms(errors_ns), errors_ns.size(), kTargetRmsNs);
    checker.check(errors_ns.size() > static_cast<size_t>(bits * 8 / 10),
                  "12 dB %+.0f Hz%s: timing lock held for only %zu of %ld boundaries", offset, path, errors_ns.size(),
                  expected);
    checker.check(outcome.st_lock_falls == 0, "12 dB %+.0f Hz%s: %d timing lock losses", offset, path,
                  outcome.st_lock_falls);
    checker.check(candidate_far == 0, "12 dB %+.0f Hz%s: %d locked stamps a candidate or more off", offset, path,
                  candidate_far);
  }
}

// Carrier lock, timing lock and sync after field onset at 10 dB
void test_lock(qf::Checker& checker, Chain& chain, int passages) {
  std::mt19937_64 rng(4242);
  std::vector<double> cr_bits;
  std::vector<double> st_bits;
  std::vector<double> sync_bits;
  std::vector<double> all_bits;
  int in_time = 0;
  std::string path = path_name(false);
  for (int index = 0; index < passages; ++index) {
    Passage passage;
    passage.offset_hz = std::uniform_real_distribution<double>(-5000.0, 5000.0)(rng);
    passage.lead_bits = std::uniform_real_distribution<double>(20.0, 60.0)(rng);
    passage.start_ns = 2000.0 * passage.lead_bits + std::uniform_real_distribution<double>(0.0, 125.0)(rng);
    passage.noise = true;
    passage.ebn0_db = 10.0;
    passage.bits = 110.0;
    passage.seed = 1000 + index;
    Outcome outcome = chain.run(passage);
    auto late = [](double bit) { return bit < 0.0 ? 1e9 : bit; };
    double worst = std::max({late(outcome.cr_lock_bit), late(outcome.st_lock_bit),
                             outcome.sync_correct ? late(outcome.sync_bit) : 1e9});
    cr_bits.push_back(late(outcome.cr_lock_bit));
    st_bits.push_back(late(outcome.st_lock_bit));
    sync_bits.push_back(outcome.sync_correct ? late(outcome.sync_bit) : 1e9);
    all_bits.push_back(worst);
    in_time += worst <= kAcquisitionBits;
    checker.progress("passage %d, %+.0f Hz: carrier lock %.1f, timing lock %.1f, sync %.1f (%s) bits after onset", index,
                     passage.offset_hz, outcome.cr_lock_bit, outcome.st_lock_bit, outcome.sync_bit,
                     outcome.sync_correct ? "correct" : "missing or wrong");
  }
  checker.progress("10 dB%s acquisition over %d passages, 95th percentile in bits: carrier lock %.1f, timing lock "
                   "%.1f, sync %.1f, all three %.1f",
                   path.c_str(), passages, percentile(cr_bits, 0.95), percentile(st_bits, 0.95),
                   percentile(sync_bits, 0.95), percentile(all_bits, 0.95));

  // Each channel of a passage must acquire, so the share of one channel is taken to the third power
  double share = static_cast<double>(in_time) / passages;
  double three_channel = share * share * share;
  checker.progress("10 dB%s acquisition: %d of %d passages within %.0f bits (%.2f%%), three-channel equivalent "
                   "%.1f%%",
                   path.c_str(), in_time, passages, kAcquisitionBits, 100.0 * share, 100.0 * three_channel);
  checker.check(three_channel >= kAcquisitionShare,
                "10 dB%s acquisition: three-channel equivalent %.1f%% (%d of %d passages within %.0f bits), target "
                "%.0f%%",
                path.c_str(), 100.0 * three_channel, in_time, passages, kAcquisitionBits, 100.0 * kAcquisitionShare);
}

// Lock losses, dropped or repeated bits and bit errors over long runs at 12 dB
void test_slip(qf::Checker& checker, Chain& chain, long bits, int runs, uint64_t seed) {
  std::mt19937_64 rng(seed);
  int total_falls = 0;
  int total_slips = 0;
  long total_errors = 0;
  long total_decided = 0;
  long total_locked = 0;
  long total_far = 0;
  long coarse_far = 0;
  std::vector<double> averaged;
  double worst_average = 0.0;
  double worst_average_bit = 0.0;
  int worst_average_run = 0;
  std::string path = path_name(false);
  for (int index = 0; index < runs; ++index) {
    Passage passage;
    double offsets[] = {273.0, -273.0, 5000.0, -5000.0};
    passage.offset_hz = index < 4 ? offsets[index] : std::uniform_real_distribution<double>(-5000.0, 5000.0)(rng);
    passage.start_ns = 20000.0 + std::uniform_real_distribution<double>(0.0, 125.0)(rng);
    passage.noise = true;
    passage.ebn0_db = 12.0;
    passage.bits = static_cast<double>(bits);
    passage.seed = seed + index;
    Outcome outcome = chain.run(passage);

    // Walk the stamps from first lock and classify each step
    int slips = 0;
    int far = 0;
    long errors = 0;
    long decided = 0;
    const Stamp* previous = nullptr;
    for (const Stamp& stamp : outcome.stamps) {
      if (outcome.st_lock_bit < 0.0 || stamp.cycle_bit < outcome.st_lock_bit) continue;
      if (stamp.locked) {
        ++total_locked;
        averaged.push_back(stamp.average_ticks);
        if (std::fabs(stamp.average_ticks) > std::fabs(worst_average)) {
          worst_average = stamp.average_ticks;
          worst_average_bit = stamp.cycle_bit;
          worst_average_run = index;
        }
        coarse_far += std::fabs(stamp.coarse_ticks) > 20.0;
      }
      if (stamp.locked && std::fabs(stamp.error_ticks) > 20.0 && ++far <= 8)
        checker.progress("run %d: boundary %ld at bit %.1f stamped %+.1f ticks off, crossing estimate %+.1f, "
                         "averaged %+.1f", index, stamp.boundary, stamp.cycle_bit, stamp.error_ticks,
                         stamp.coarse_ticks, stamp.average_ticks);
      if (previous != nullptr) {
        long step = stamp.boundary - previous->boundary;
        if (step != 1) {
          ++slips;
          checker.progress("run %d: stamps step from boundary %ld to %ld at bit %.1f, lock %d", index,
                           previous->boundary, stamp.boundary, stamp.cycle_bit, stamp.locked ? 1 : 0);
        } else if (stamp.boundary > qf::stim::kPreambleBits) {
          int decision = (stamp.level < 0) != (previous->level < 0) ? 1 : 0;
          errors += decision != stamp.sent;
          ++decided;
        }
      }
      previous = &stamp;
    }
    checker.progress("run %d, %+.0f Hz: timing lock at bit %.1f, slaved at bit %.1f (%d times), %d moves, %d lock "
                     "losses, %d slips, %d locked stamps beyond 20 ticks, %ld bit errors in %ld",
                     index, passage.offset_hz, outcome.st_lock_bit, outcome.slaved_bit, outcome.slavings, outcome.moves,
                     outcome.st_lock_falls, slips, far, errors, decided);
    checker.check(outcome.st_lock_bit >= 0.0, "run %d: no timing lock", index);
    checker.check(outcome.st_lock_falls == 0, "run %d: %d timing lock losses", index, outcome.st_lock_falls);
    checker.check(slips == 0, "run %d: %d dropped or repeated bits after lock", index, slips);
    checker.check(far == 0, "run %d: %d locked stamps beyond 20 ticks", index, far);
    total_falls += outcome.st_lock_falls;
    total_far += far;
    total_slips += slips;
    total_errors += errors;
    total_decided += decided;
  }
  checker.progress("12 dB%s over %d runs of %ld bits: %d lock losses, %d slips, bit error rate %.2e", path.c_str(),
                   runs, bits, total_falls, total_slips, total_decided ? double(total_errors) / total_decided : 0.0);
  checker.progress("12 dB%s candidate choice over %ld locked stamps: %ld off by a candidate; averaged boundary "
                   "phase rms %.2f, worst %.2f ticks against the 20-tick limit; single crossing estimate beyond 20 "
                   "ticks %ld times",
                   path.c_str(), total_locked, total_far, rms(averaged), max_abs(averaged), coarse_far);
  checker.progress("12 dB%s worst averaged boundary phase %+.2f ticks in run %d at bit %.1f", path.c_str(),
                   worst_average, worst_average_run, worst_average_bit);
  checker.check(total_locked >= 20000, "only %ld locked stamps, at least 20,000 needed", total_locked);
}

// Timing lock held through a long run at 6.2 dB and dropped once the field ends
void test_hold(qf::Checker& checker, Chain& chain, long bits, long tail) {
  for (double offset : {5000.0, -5000.0}) {
    Passage passage;
    passage.offset_hz = offset;
    passage.noise = true;
    passage.ebn0_db = kHoldEbn0Db;
    passage.amplitude = 250.0;
    passage.start_ns = 20000.0 + (offset > 0 ? 7.3 : 21.9);
    passage.seed = offset > 0 ? 81 : 82;
    passage.bits = static_cast<double>(bits + tail);
    double period_ns = qf::stim::kCarrierCyclesPerBit / (qf::stim::kCarrierHz + offset) * 1e9;
    passage.field_off_ns = passage.start_ns + bits * period_ns;
    checker.progress("%.1f dB %+.0f Hz: %ld bits of signal, then %ld bits of noise alone", kHoldEbn0Db, offset, bits,
                     tail);
    Outcome outcome = chain.run(passage);

    // Sort the lock losses into those under signal and the first one after the field ends
    int losses = 0;
    double drop_bit = -1.0;
    for (double bit : outcome.st_lock_fall_bits) {
      if (bit < static_cast<double>(bits)) {
        ++losses;
        checker.progress("%+.0f Hz: timing lock lost at bit %.1f under signal", offset, bit);
      } else if (drop_bit < 0.0) {
        drop_bit = bit;
      }
    }

    // Decide the bits while locked and score the loop's own boundary
    long errors = 0;
    long decided = 0;
    long coarse_far = 0;
    long locked = 0;
    const Stamp* previous = nullptr;
    long timing_locked = 0;
    long candidate_far = 0;
    for (const Stamp& stamp : outcome.stamps) {
      if (stamp.boundary >= bits) break;
      if (stamp.locked) {
        ++locked;
        candidate_far += std::fabs(stamp.error_ticks) > 20.0;
      }
      if (stamp.timing_lock) {
        ++timing_locked;
        coarse_far += std::fabs(stamp.coarse_ticks) > kHoldCoarseTicks;
        if (previous != nullptr && previous->timing_lock && stamp.boundary == previous->boundary + 1 &&
            stamp.boundary > qf::stim::kPreambleBits) {
          int decision = (stamp.level < 0) != (previous->level < 0) ? 1 : 0;
          errors += decision != stamp.sent;
          ++decided;
        }
      }
      previous = &stamp;
    }
    double rate = decided ? static_cast<double>(errors) / decided : 1.0;
    double drop_after = drop_bit < 0.0 ? -1.0 : drop_bit - static_cast<double>(bits);
    checker.progress("%+.0f Hz: timing lock at bit %.1f, slaved at bit %.1f (%d times), %d moves, %d losses under "
                     "signal, %ld boundaries under timing lock, %ld with the loop's boundary beyond %.0f ticks",
                     offset, outcome.st_lock_bit, outcome.slaved_bit, outcome.slavings, outcome.moves, losses,
                     timing_locked, coarse_far, kHoldCoarseTicks);
    checker.progress("%+.0f Hz: first locked stamp at bit %.1f, %ld locked stamps, %ld of them a candidate or more off",
                     offset, outcome.locked_bit, locked, candidate_far);
    checker.progress("%+.0f Hz: %ld bit errors in %ld decisions under timing lock, rate %.2e (limit %.0e)", offset,
                     errors, decided, rate, kHoldRate);
    checker.progress("%+.0f Hz: lock dropped %.1f bits after the field ended (limit %.0f)", offset, drop_after,
                     kHoldDropBits);
    // Lock must come within the first half of the signal so that the hold is measured
    double held = static_cast<double>(bits) - outcome.st_lock_bit;
    checker.check(outcome.st_lock_bit >= 0.0 && held >= bits / 2.0, "%+.0f Hz: timing lock at bit %.1f, after half of %ld",
                  offset, outcome.st_lock_bit, bits);
    checker.check(losses == 0, "%+.0f Hz: %d timing lock losses under signal", offset, losses);
    checker.check(decided >= held - 64.0, "%+.0f Hz: only %ld decisions under timing lock in the %.0f bits after lock", offset,
                  decided, held);
    checker.check(rate <= kHoldRate, "%+.0f Hz: bit error rate %.2e above %.0e", offset, rate, kHoldRate);
    checker.check(candidate_far == 0, "%+.0f Hz: %ld locked stamps a candidate or more off", offset, candidate_far);
    checker.check(drop_after >= 0.0 && drop_after <= kHoldDropBits,
                  "%+.0f Hz: lock dropped %.1f bits after the field ended, limit %.0f", offset, drop_after,
                  kHoldDropBits);
  }
}

// Noise-free stamps through the low-pass and the tuned winding at every tick of one IQ sample
// At zero offset every reversal meets the sample grid in the same place, so a position at which
// the crossings go unseen stays unseen. Every stamp from the first sync bit on is scored, locked
// or not, because the framer takes the bits either way.
void test_winding_exact(qf::Checker& checker, Chain& chain, int positions, double offset_hz) {
  const qf::stim::AnalogPath path = qf::stim::AnalogPath::butterworth_with_winding(4, 11.0e6, kWindingQuality);
  double group_ns = path.group_delay_ns(qf::stim::kCarrierHz);
  double phase_ns = path.phase_delay_ns(qf::stim::kCarrierHz);
  double crossing_ns = path.crossing_delay_ns(qf::stim::kCarrierHz);

  // Make the phase delay a whole number of ticks, so that its rounding in the configuration
  // does not bias the stamps
  double delay_ns = std::ceil(phase_ns / kTickNs) * kTickNs - phase_ns;
  int analog_delay = static_cast<int>(std::lround((group_ns + delay_ns) / kTickNs));
  int phase_delay = static_cast<int>(std::lround((phase_ns + delay_ns) / kTickNs));
  int crossing_offset = static_cast<int>(std::lround((group_ns - crossing_ns) / kTickNs));
  checker.progress("low-pass and Q = %.0f winding: group delay %.2f, phase delay %.2f, envelope crossing %.2f ticks; "
                   "analog_delay %d, phase_delay %d, crossing_offset %d",
                   kWindingQuality, (group_ns + delay_ns) / kTickNs, (phase_ns + delay_ns) / kTickNs,
                   (crossing_ns + delay_ns) / kTickNs, analog_delay, phase_delay, crossing_offset);

  std::vector<double> all;
  int failed_positions = 0;
  for (int step = 0; step < positions; ++step) {
    Passage passage;
    passage.path = &path;
    passage.offset_hz = offset_hz;
    passage.start_ns = 20000.0 + step * kIqSampleNs / positions;
    passage.amplitude = 330.0;
    passage.delay_ns = delay_ns;
    passage.analog_delay = analog_delay;
    passage.phase_delay = phase_delay;
    passage.crossing_offset = crossing_offset;
    passage.step_shift = winding_step_shift;
    passage.bits = 320.0;
    passage.seed = 500 + step;
    Outcome outcome = chain.run(passage);

    // Score every stamp from the first sync bit on
    std::vector<double> errors;
    int over = 0;
    int unlocked = 0;
    for (const Stamp& stamp : outcome.stamps) {
      if (stamp.boundary < qf::stim::kPreambleBits) continue;
      errors.push_back(stamp.error_ticks);
      over += std::fabs(stamp.error_ticks) > kNoiseFreeTicks;
      unlocked += !stamp.locked;
    }
    std::vector<double> locked = locked_errors(outcome, qf::stim::kPreambleBits);
    checker.progress("%+.0f Hz position %.3f ns: timing lock bit %.1f, %zu stamps (%d unlocked), mean %+.2f, "
                     "worst %.2f ticks",
                     offset_hz, step * kIqSampleNs / positions, outcome.st_lock_bit, errors.size(), unlocked,
                     mean(errors), max_abs(errors));
    bool good = outcome.st_lock_bit >= 0.0 && locked.size() > 100 && over == 0 && outcome.st_lock_falls == 0;
    failed_positions += !good;
    checker.check(outcome.st_lock_bit >= 0.0 && locked.size() > 100, "%+.0f Hz position %d: %zu locked stamps",
                  offset_hz, step, locked.size());
    checker.check(over == 0, "%+.0f Hz position %d: %d of %zu stamps off by more than %.0f tick (worst %.2f)", offset_hz,
                  step, over, errors.size(), kNoiseFreeTicks, max_abs(errors));
    checker.check(outcome.st_lock_falls == 0, "%+.0f Hz position %d: %d lock losses", offset_hz, step,
                  outcome.st_lock_falls);
    all.insert(all.end(), errors.begin(), errors.end());
  }
  checker.progress("%+.0f Hz winding noise-free over %d positions: %zu stamps, mean %+.3f, rms %.3f, worst %.3f ticks, "
                   "%d positions failed",
                   offset_hz, positions, all.size(), mean(all), rms(all), max_abs(all), failed_positions);
}

// Reference phase of the carrier loop at 12 dB against the same passage without noise
// The difference is the jitter that noise puts on the reference in tracking. It is written as
// one signed value per sample (65536 per turn) for the jitter cases of the reset testbench.
void record_jitter(qf::Checker& checker, Chain& chain, const std::string& file, long samples) {
  Passage passage;
  passage.offset_hz = 5000.0;
  passage.start_ns = 20000.0 + 7.3;
  passage.bits = 320.0 + samples / 16.0;
  passage.seed = 71;
  std::vector<std::pair<double, uint16_t>> clean;
  std::vector<std::pair<double, uint16_t>> noisy;
  chain.set_phase_record(&clean);
  Outcome clean_outcome = chain.run(passage);
  passage.noise = true;
  passage.ebn0_db = 12.0;
  chain.set_phase_record(&noisy);
  Outcome noisy_outcome = chain.run(passage);
  chain.set_phase_record(nullptr);
  checker.check(clean.size() == noisy.size(), "reference samples differ in number: %zu and %zu", clean.size(),
                noisy.size());
  checker.check(clean_outcome.st_lock_falls == 0 && noisy_outcome.st_lock_falls == 0, "timing lock lost");

  // Keep the samples from bit 300 on, when both carrier loops are in tracking
  std::vector<int> jitter;
  for (size_t n = 0; n < std::min(clean.size(), noisy.size()) && static_cast<long>(jitter.size()) < samples; ++n) {
    if (clean[n].first < 300.0) continue;
    // Compare modulo half a turn, because either loop may settle on the other half
    int difference = (noisy[n].second - clean[n].second) & 0x7FFF;
    jitter.push_back(difference >= 0x4000 ? difference - 0x8000 : difference);
  }
  std::vector<double> values(jitter.begin(), jitter.end());
  std::vector<double> steps;
  for (size_t n = 2; n < jitter.size(); ++n) steps.push_back(jitter[n] - jitter[n - 2]);
  checker.progress("12 dB +5000 Hz reference jitter over %zu samples: rms %.0f, mean %+.0f, worst %.0f units; "
                   "step over two samples rms %.0f, worst %.0f units (65536 per turn)",
                   jitter.size(), rms(values), mean(values), max_abs(values), rms(steps), max_abs(steps));
  checker.check(static_cast<long>(jitter.size()) == samples, "only %zu jitter samples", jitter.size());

  FILE* out = std::fopen(file.c_str(), "w");
  checker.check(out != nullptr, "cannot write %s", file.c_str());
  if (out == nullptr) return;
  std::fprintf(out, "# Generated by make timing-jitter-record from the timing chain testbench. Do not edit.\n");
  std::fprintf(out, "# Carrier loop reference phase at 12 dB, +5 kHz, minus the same passage without noise,\n");
  std::fprintf(out, "# one sample per line from bit 300, 65536 units per turn.\n");
  for (int value : jitter) std::fprintf(out, "%d\n", value);
  std::fclose(out);
  checker.progress("wrote %s", file.c_str());
}

// Carrier phase ramps of half a turn that the carrier loop tracks while the bit timing stays
// A tracked ramp turns the reference, and with it the slaved strobe, by one sample against the
// true boundaries. Each ramp starts a random number of bits after the locked mark has returned,
// so that every ramp meets a confirmed candidate at a random point of its windows. A ramp in the
// sense of the offset takes the loop's frequency past its clamp of 6 kHz, where only the
// proportional path follows it, so it is drawn longer than one against the offset.
struct RampCase {
  double ebn0_db = 12.0;
  double offset_hz = 5000.0;
  int ramps = 24;
  double against_bits[2] = {16.0, 32.0};
  double along_bits[2] = {32.0, 48.0};
  uint64_t seed = 1;
};

struct RampRecord {
  double start_bit = 0.0;  // antenna-plane position in bits from the first boundary
  double length_bits = 0.0;
  int direction = 1;
  double anchor = 0.0;     // reference departure from its trend over the bits before the ramp
  double half_bit = -1.0;  // reference a quarter turn on, so the strobe lies half a sample off
  double first_off_bit = -1.0;  // first stamp a candidate off, locked or not
  double settled_sum = 0.0;
  long settled_count = 0;
  bool settled = false;
  double turn = 0.0;  // reference turn after the ramp, in half turns
  double clear_bit = -1.0;
  bool by_watch = false;
  double return_bit = -1.0;
  bool returned_off = false;
  bool given_up = false;
  bool reported = false;
  int off_within = 0;
  int off_late = 0;
  long reversals = 0;  // bits sent as 1 since the first stamp off
  long counted_to = -1;
  double last_off_bits = -1.0;  // last locked stamp off after the first stamp off
  long last_off_reversals = -1;
  int moves = 0;

  // The loop at 6.2 dB can slip a further half turn or more on top of a ramp
  bool displaced() const { return settled && std::fabs(turn) >= 0.5; }
  bool tracked() const { return displaced() && std::fabs(turn) < 1.5; }
  bool closed() const { return settled && (return_bit >= 0.0 || given_up || (!displaced() && clear_bit < 0.0)); }
  double point() const { return first_off_bit >= 0.0 ? first_off_bit : (half_bit >= 0.0 ? half_bit : start_bit); }
};

class RampWatch : public Observer {
 public:
  RampWatch(qf::Checker* checker, const RampCase& ramp_case, int lat_boundary, int analog_delay)
      : checker_(checker), case_(ramp_case), rng_(ramp_case.seed * 7919 + 13), latency_(lat_boundary + analog_delay) {
    slope_ = kReferenceSign * ramp_case.offset_hz / kIqRateHz * 65536.0;
    gap_ = draw_gap();
  }

  void advance(qf::stim::Generator* generator, uint64_t cycle) override {
    if (period_ns_ == 0.0) {
      generator_ = generator;
      first_boundary_ns_ = generator->boundary_ns(0);
      period_ns_ = generator->bit_period_ns();
    }
    if (!pending_) return;
    pending_ = false;
    measuring_ = false;

    // Start the next ramp within a bit from now, so that no sample already taken changes
    RampRecord ramp;
    std::uniform_real_distribution<double> unit(0.0, 1.0);
    double start_ns = static_cast<double>(cycle) * kTickNs + unit(rng_) * period_ns_;
    int later = counted(1);
    int earlier = counted(-1);
    ramp.direction = later < earlier ? 1 : (earlier < later ? -1 : (records_.size() % 2 == 0 ? 1 : -1));
    const double* range = ramp.direction * case_.offset_hz > 0.0 ? case_.along_bits : case_.against_bits;
    ramp.length_bits = range[0] + unit(rng_) * (range[1] - range[0]);
    ramp.start_bit = (start_ns - first_boundary_ns_) / period_ns_;
    double sum = 0.0;
    for (double value : recent_) sum += value;
    ramp.anchor = sum / static_cast<double>(recent_.size());
    generator->add_carrier_ramp(0, {start_ns, ramp.length_bits * period_ns_, ramp.direction * 180.0});
    checker_->progress("ramp %zu: %+.0f degrees over %.1f bits from bit %.1f", records_.size(),
                       ramp.direction * 180.0, ramp.length_bits, ramp.start_bit);
    records_.push_back(ramp);
    held_ = 0;
    gap_ = draw_gap();
  }

  void reference(uint64_t cycle, uint16_t phase) override {
    if (have_phase_) {
      int step = static_cast<int16_t>(static_cast<uint16_t>(phase - last_phase_));
      unwrapped_ += step;
      if (measuring_) {
        step_sum_ += step;
        ++step_count_;
      }
    }
    last_phase_ = phase;
    have_phase_ = true;
    double departure = static_cast<double>(unwrapped_) - slope_ * static_cast<double>(samples_);
    recent_[static_cast<size_t>(samples_ % kAnchorSamples)] = departure;
    ++samples_;
    if (records_.empty() || period_ns_ == 0.0) return;

    // Follow the reference of the ramp under way against the truth of its start
    RampRecord& ramp = records_.back();
    double bit = position(static_cast<double>(cycle) - latency_);
    if (bit < ramp.start_bit) return;
    double turned = ramp.direction * (departure - ramp.anchor);
    if (ramp.half_bit < 0.0 && turned >= kQuarterTurn) ramp.half_bit = bit;
    double end = ramp.start_bit + ramp.length_bits + kSettleBits;
    if (!ramp.settled && bit >= end) {
      ramp.settled_sum += turned;
      ++ramp.settled_count;
      if (bit >= end + kSettleSpanBits) {
        ramp.settled = true;
        ramp.turn = ramp.settled_sum / ramp.settled_count / kHalfTurn;
      }
    }
  }

  void moved() override {
    if (!records_.empty() && records_.back().return_bit < 0.0) ++records_.back().moves;
  }

  void stamp(const Stamp& stamp) override {
    // Count dropped or repeated bits while timing lock holds with the strobe slaved
    // A bit is placed by the time it left, less the lag of the first locked bit, because an
    // unlocked stamp may lie far enough off to name the wrong boundary.
    bool calibrated = seen_locked_;
    if (stamp.locked && !seen_locked_) lag_bits_ = stamp.cycle_bit - static_cast<double>(stamp.boundary);
    seen_locked_ = seen_locked_ || stamp.locked;
    long index = std::lround(stamp.cycle_bit - lag_bits_);
    bool held = stamp.timing_lock && stamp.slaved;
    if (calibrated && held && last_held_ && index != last_index_ + 1 && ++steps_ <= 4)
      checker_->progress("bits step from %ld to %ld at boundary %ld, stamped %+.1f ticks off", last_index_, index,
                         stamp.boundary, stamp.error_ticks);
    last_index_ = index;
    last_held_ = held;

    bool off = std::fabs(stamp.error_ticks) > kCandidateTicks;
    bool clear = was_locked_ && !stamp.locked;
    bool cleared_off = last_locked_off_;
    bool by_watch = stamp.watch_count != watch_count_;
    watch_count_ = stamp.watch_count;
    was_locked_ = stamp.locked;
    locked_stamps_ += stamp.locked;
    if (stamp.locked) last_locked_off_ = off;
    double bit = static_cast<double>(stamp.boundary);
    RampRecord* ramp = records_.empty() ? nullptr : &records_.back();
    bool under_way = ramp != nullptr && bit >= ramp->start_bit;

    // Count the reversals on air since the first stamp off after the ramp
    if (under_way && off && ramp->first_off_bit < 0.0) {
      ramp->first_off_bit = bit;
      ramp->counted_to = stamp.boundary;
    }
    if (under_way && ramp->first_off_bit >= 0.0) {
      for (long n = ramp->counted_to + 1; n <= stamp.boundary; ++n) ramp->reversals += generator_->bit_value(n);
      ramp->counted_to = std::max(ramp->counted_to, stamp.boundary);
    }

    // Hold each locked stamp a candidate off to the bound after the first stamp off
    if (stamp.locked && off) {
      if (!under_way) {
        if (++off_quiet_ <= 4)
          checker_->progress("boundary %ld locked %+.1f ticks off with no ramp under way", stamp.boundary,
                             stamp.error_ticks);
      } else {
        double bits_after = bit - ramp->first_off_bit;
        ramp->last_off_bits = bits_after;
        ramp->last_off_reversals = ramp->reversals;
        if (ramp->reversals > kWatchBoundReversals || bits_after > kWatchBoundBits) {
          if (++ramp->off_late <= 2)
            checker_->progress("ramp %zu: boundary %ld locked %+.1f ticks off, %.0f bits and %ld reversals after the "
                               "first stamp off",
                               records_.size() - 1, stamp.boundary, stamp.error_ticks, bits_after, ramp->reversals);
        } else {
          ++ramp->off_within;
        }
      }
    }

    // Sort the clears of the locked mark
    if (clear) {
      if (!under_way || ramp->return_bit >= 0.0) {
        if (!cleared_off) {
          false_clear_bits_.push_back(bit);
          false_by_watch_ += by_watch;
          checker_->progress("locked mark cleared at boundary %ld with the strobe on its candidate and no ramp "
                             "under way%s", stamp.boundary, by_watch ? ", by the watch" : "");
        }
      } else if (ramp->clear_bit < 0.0) {
        ramp->clear_bit = bit;
        ramp->by_watch = by_watch;
      }
    }
    if (under_way && stamp.locked && ramp->clear_bit >= 0.0 && ramp->return_bit < 0.0) {
      ramp->return_bit = bit;
      ramp->returned_off = off;
    }
    if (under_way && !ramp->closed() && !ramp->given_up && bit - ramp->point() > kReturnLimitBits) {
      ramp->given_up = true;
      checker_->progress("ramp %zu: locked mark %s %.0f bits after the ramp", records_.size() - 1,
                         ramp->clear_bit < 0.0 ? "never cleared" : "not back", kReturnLimitBits);
    }
    if (ramp != nullptr && ramp->closed() && !ramp->reported) report(records_.size() - 1);

    // Arm the next ramp once the mark has held on its candidate for a random number of bits
    bool quiet = ramp == nullptr || ramp->closed();
    measuring_ = seen_locked_ && quiet && !pending_;
    held_ = quiet && stamp.locked && !off ? held_ + 1 : 0;
    if (!complete() && held_ >= gap_ && !pending_) pending_ = true;
  }

  bool done() const override { return complete() && !records_.empty() && records_.back().closed(); }

  // Tracked ramps of one direction, or of both
  int counted(int direction = 0) const {
    int count = 0;
    for (const RampRecord& ramp : records_)
      count += ramp.closed() && ramp.tracked() && (direction == 0 || ramp.direction == direction);
    return count;
  }

  bool complete() const { return 2 * std::min(counted(1), counted(-1)) >= case_.ramps; }

  void finish(const Outcome& outcome) {
    const char* label = case_.offset_hz > 0 ? "+5 kHz" : "-5 kHz";
    char name[64];
    std::snprintf(name, sizeof name, "%.1f dB %s", case_.ebn0_db, label);

    // Sum the ramps that turned the reference, and so the strobe, by half a turn
    int tracked = 0;
    int untracked = 0;
    int further = 0;
    int watch_clears = 0;
    int put_off = 0;
    int early = 0;
    int never_cleared = 0;
    int not_back = 0;
    int back_off = 0;
    int off_within = 0;
    int off_late = 0;
    int without_move = 0;
    std::vector<double> from_half;
    std::vector<double> from_first;
    std::vector<double> returns;
    double last_off_bits = -1.0;
    long last_off_reversals = -1;
    for (const RampRecord& ramp : records_) {
      off_within += ramp.off_within;
      off_late += ramp.off_late;
      last_off_bits = std::max(last_off_bits, ramp.last_off_bits);
      last_off_reversals = std::max(last_off_reversals, ramp.last_off_reversals);
      put_off += ramp.first_off_bit >= 0.0;
      if (ramp.clear_bit >= 0.0 && ramp.return_bit < 0.0) ++not_back;
      if (ramp.return_bit >= 0.0) {
        back_off += ramp.returned_off;
        without_move += ramp.displaced() && ramp.moves == 0;
      }
      if (!ramp.settled) continue;
      if (!ramp.displaced()) {
        ++untracked;
        continue;
      }
      tracked += ramp.tracked();
      further += !ramp.tracked();
      if (ramp.clear_bit < 0.0) {
        ++never_cleared;
        continue;
      }
      watch_clears += ramp.by_watch;
      if (ramp.half_bit >= 0.0) from_half.push_back(ramp.clear_bit - ramp.half_bit);
      if (ramp.first_off_bit >= 0.0) from_first.push_back(ramp.clear_bit - ramp.first_off_bit);
      early += ramp.half_bit < 0.0 || ramp.clear_bit < ramp.half_bit;
      if (ramp.return_bit >= 0.0) returns.push_back(ramp.return_bit - ramp.point());
    }
    auto worst = [](const std::vector<double>& values) {
      return values.empty() ? 0.0 : *std::max_element(values.begin(), values.end());
    };
    double mean_step = step_count_ ? static_cast<double>(step_sum_) / step_count_ : 0.0;
    checker_->progress("%s: reference step %.3f units a sample over %ld samples between ramps (offset %.3f)", name,
                       mean_step, step_count_, slope_);
    checker_->progress("%s: %zu ramps, %d tracked by the carrier loop, %d with further slips, %d not followed, %d "
                       "put a stamp a candidate off; timing lock losses %d, %d moves",
                       name, records_.size(), tracked, further, untracked, put_off, outcome.st_lock_falls,
                       outcome.moves);
    checker_->progress("%s: clear of the locked mark after the strobe lay half a sample off: worst %+.1f bits, "
                       "median %+.1f, %d before it, %d never, %d by the watch",
                       name, worst(from_half), percentile(from_half, 0.5), early, never_cleared, watch_clears);
    checker_->progress("%s: clear of the locked mark after the first stamp a candidate off: worst %+.1f bits, "
                       "median %+.1f; last locked stamp off %.0f bits and %ld reversals after it at worst (bound "
                       "%.0f bits and %ld reversals)",
                       name, worst(from_first), percentile(from_first, 0.5), last_off_bits, last_off_reversals,
                       kWatchBoundBits, kWatchBoundReversals);
    checker_->progress("%s: locked stamps a candidate off: %d within the bound, %d after it, %d with no ramp "
                       "under way",
                       name, off_within, off_late, off_quiet_);
    checker_->progress("%s: %zu false clears (%d by the watch) in %ld locked stamps, mark back after a median %.1f "
                       "and at most %.1f bits, %d not back, %d back off its candidate, %d back with no move seen",
                       name, false_clear_bits_.size(), false_by_watch_, locked_stamps_, percentile(returns, 0.5),
                       worst(returns), not_back, back_off, without_move);
    checker_->progress("%s: %d dropped or repeated bits while locked with the strobe slaved", name, steps_);
    std::printf("ramp sums %s: ramps %d further %d untracked %d watch_clears %d from_half_worst %.1f "
                "from_first_worst %.1f last_off_bits %.0f last_off_reversals %ld off_within %d off_late %d "
                "off_quiet %d false_clears %zu locked %ld never_cleared %d not_back %d back_off %d steps %d\n",
                name, tracked, further, untracked, watch_clears, worst(from_half), worst(from_first), last_off_bits,
                last_off_reversals, off_within, off_late, off_quiet_, false_clear_bits_.size(), locked_stamps_,
                never_cleared, not_back, back_off, steps_);

    checker_->check(std::fabs(mean_step - slope_) < kTrendTolerance,
                    "%s: reference steps %.3f units a sample between ramps, the offset gives %.3f", name,
                    mean_step, slope_);
    checker_->check(complete(), "%s: only %d and %d tracked ramps of each direction, %d needed in all", name,
                    counted(1), counted(-1), case_.ramps);
    checker_->check(off_late == 0, "%s: %d locked stamps a candidate off later than %ld reversals or %.0f bits after "
                    "the first stamp off", name, off_late, kWatchBoundReversals, kWatchBoundBits);
    checker_->check(off_quiet_ == 0, "%s: %d locked stamps a candidate off with no ramp under way", name,
                    off_quiet_);
    checker_->check(not_back == 0, "%s: locked mark not back within %.0f bits after %d ramps", name,
                    kReturnLimitBits, not_back);
    checker_->check(back_off == 0, "%s: locked mark back off its candidate after %d ramps", name, back_off);
    checker_->check(steps_ == 0, "%s: %d dropped or repeated bits while locked with the strobe slaved", name, steps_);
  }

 private:
  static constexpr double kTickNs = qf::stim::kTickNs;
  static constexpr double kIqRateHz = 8.0e6;
  static constexpr double kHalfTurn = 32768.0;
  static constexpr double kQuarterTurn = 16384.0;
  static constexpr size_t kAnchorSamples = 512;
  static constexpr double kSettleBits = 48.0;
  static constexpr double kSettleSpanBits = 16.0;
  // The spans between ramps give the mean step to well under a unit a sample, although the
  // reference wanders by some thousand units over each span at 6.2 dB
  static constexpr double kTrendTolerance = 1.0;

  double position(double antenna_cycle) const {
    return (antenna_cycle * kTickNs - first_boundary_ns_) / period_ns_;
  }

  long draw_gap() { return std::uniform_int_distribution<long>(kGapFewestBits, kGapMostBits)(rng_); }

  void report(size_t index) {
    RampRecord& ramp = records_[index];
    ramp.reported = true;
    auto since = [](double bit, double from) { return bit < 0.0 || from < 0.0 ? -1.0 : bit - from; };
    checker_->progress("ramp %zu: %+.0f degrees over %.1f bits from bit %.1f, reference turned %+.2f half turns; "
                       "strobe half a sample off %.1f and first stamp off %.1f bits into it; mark cleared%s %.1f and "
                       "back %.1f bits after that stamp; %d locked stamps a candidate off, %d moves",
                       index, ramp.direction * 180.0, ramp.length_bits, ramp.start_bit, ramp.turn * ramp.direction,
                       since(ramp.half_bit, ramp.start_bit), since(ramp.first_off_bit, ramp.start_bit),
                       ramp.by_watch ? " by the watch" : "", since(ramp.clear_bit, ramp.first_off_bit),
                       since(ramp.return_bit, ramp.first_off_bit),
                       ramp.off_within + ramp.off_late, ramp.moves);
  }

  qf::Checker* checker_;
  const qf::stim::Generator* generator_ = nullptr;
  RampCase case_;
  std::mt19937_64 rng_;
  double latency_;
  double slope_ = 0.0;
  double first_boundary_ns_ = 0.0;
  double period_ns_ = 0.0;
  std::vector<RampRecord> records_;
  std::array<double, kAnchorSamples> recent_{};
  long samples_ = 0;
  uint16_t last_phase_ = 0;
  bool have_phase_ = false;
  long long unwrapped_ = 0;
  bool measuring_ = false;
  long long step_sum_ = 0;
  long step_count_ = 0;
  bool seen_locked_ = false;
  double lag_bits_ = 0.0;
  long last_index_ = 0;
  bool last_held_ = false;
  bool was_locked_ = false;
  bool last_locked_off_ = false;
  bool pending_ = false;
  long held_ = 0;
  long gap_ = 0;
  int steps_ = 0;
  int off_quiet_ = 0;
  unsigned watch_count_ = 0;
  int false_by_watch_ = 0;
  long locked_stamps_ = 0;
  std::vector<double> false_clear_bits_;
};

void test_ramp(qf::Checker& checker, Chain& chain, const RampCase& ramp_case, long bits) {
  Passage passage;
  std::mt19937_64 rng(ramp_case.seed);
  passage.offset_hz = ramp_case.offset_hz;
  passage.noise = true;
  passage.ebn0_db = ramp_case.ebn0_db;
  passage.amplitude = ramp_case.ebn0_db < 10.0 ? 250.0 : 700.0;
  passage.start_ns = 20000.0 + std::uniform_real_distribution<double>(0.0, 125.0)(rng);
  passage.seed = ramp_case.seed;
  passage.bits = static_cast<double>(bits);
  checker.progress("%.1f dB %+.0f Hz: %d ramps of 180 degrees, over %.0f to %.0f bits against the offset and %.0f to "
                   "%.0f bits along it, at most %ld bits, seed %llu",
                   ramp_case.ebn0_db, ramp_case.offset_hz, ramp_case.ramps, ramp_case.against_bits[0],
                   ramp_case.against_bits[1], ramp_case.along_bits[0], ramp_case.along_bits[1], bits,
                   static_cast<unsigned long long>(ramp_case.seed));
  RampWatch watch(&checker, ramp_case, chain.lat_boundary(), passage.analog_delay);
  chain.set_observer(&watch);
  Outcome outcome = chain.run(passage);
  chain.set_observer(nullptr);
  checker.progress("%.1f dB %+.0f Hz: carrier lock at bit %.1f, timing lock at bit %.1f, slaved at bit %.1f, first "
                   "locked stamp at bit %.1f, %zu stamps",
                   ramp_case.ebn0_db, ramp_case.offset_hz, outcome.cr_lock_bit, outcome.st_lock_bit,
                   outcome.slaved_bit, outcome.locked_bit, outcome.stamps.size());
  watch.finish(outcome);
}

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  std::string test = qf::plusarg_string(argc, argv, "test", "clean");
  qf::Checker checker(("timing_chain_" + test).c_str());
  Chain chain(&context);
  checker.progress("LatBoundary %d cycles", chain.lat_boundary());
  checker.check(chain.lat_boundary() == kLatBoundary, "LatBoundary %d cycles, specified %d", chain.lat_boundary(),
                kLatBoundary);
  chain.set_trace(qf::plusarg(argc, argv, "trace", 0) != 0);
  chain.set_quality_trace(qf::plusarg(argc, argv, "quality", 0) != 0);

  // Take the low-pass path's step_shift, which the winding cases read for the winding instead
  if (test != "winding" && test != "winding_exact") {
    lowpass_step_shift = static_cast<int>(qf::plusarg(argc, argv, "step_shift", 1));
    if (lowpass_step_shift != 1)
      checker.progress("%s: step_shift %d on the low-pass path", test.c_str(), lowpass_step_shift);
  }

  if (test == "clean") {
    test_clean(checker, chain, static_cast<int>(qf::plusarg(argc, argv, "positions", 10)), false);
  } else if (test == "noise") {
    test_noise(checker, chain, qf::plusarg(argc, argv, "bits", 1600), false);
  } else if (test == "lock") {
    test_lock(checker, chain, static_cast<int>(qf::plusarg(argc, argv, "passages", 40)));
  } else if (test == "slip") {
    test_slip(checker, chain, qf::plusarg(argc, argv, "bits", 4000), static_cast<int>(qf::plusarg(argc, argv, "runs", 4)),
              static_cast<uint64_t>(qf::plusarg(argc, argv, "seed", 2000)));
  } else if (test == "winding") {
    winding_step_shift = static_cast<int>(qf::plusarg(argc, argv, "step_shift", 1));
    checker.progress("winding: step_shift %d", winding_step_shift);
    qf::stim::AnalogPath path = Chain::winding_path();
    Passage winding;
    Chain::set_winding(&winding);
    double crossing_ns = envelope_crossing_ns(path);
    checker.progress("winding: group delay %.2f ticks, phase delay %.2f ticks, envelope crossing %.2f ticks "
                     "(%.3f of the group delay), crossing_offset %d ticks",
                     path.group_delay_ns(qf::stim::kCarrierHz) / kTickNs,
                     path.phase_delay_ns(qf::stim::kCarrierHz) / kTickNs, crossing_ns / kTickNs,
                     crossing_ns / path.group_delay_ns(qf::stim::kCarrierHz), winding.crossing_offset);
    test_clean(checker, chain, static_cast<int>(qf::plusarg(argc, argv, "positions", 4)), true);
    test_noise(checker, chain, qf::plusarg(argc, argv, "bits", 800), true);
  } else if (test == "hold") {
    test_hold(checker, chain, qf::plusarg(argc, argv, "bits", 20000), qf::plusarg(argc, argv, "tail", 1536));
  } else if (test == "winding_exact") {
    winding_step_shift = static_cast<int>(qf::plusarg(argc, argv, "step_shift", 1));
    checker.progress("winding_exact: step_shift %d", winding_step_shift);
    int positions = static_cast<int>(qf::plusarg(argc, argv, "positions", 40));
    for (double offset : {0.0, 5000.0, -5000.0})
      test_winding_exact(checker, chain, offset == 0.0 ? positions : positions / 8, offset);
  } else if (test == "ramp") {
    RampCase ramp_case;
    ramp_case.ebn0_db = qf::plusarg(argc, argv, "ebn0_centi_db", 1200) / 100.0;
    ramp_case.offset_hz = static_cast<double>(qf::plusarg(argc, argv, "offset_hz", 5000));
    ramp_case.ramps = static_cast<int>(qf::plusarg(argc, argv, "ramps", 24));
    // Take the ramps about three times as slow at 6.2 dB, where the loop's noise slips faster
    // ones back or a further half turn on
    bool weak = ramp_case.ebn0_db < 10.0;
    ramp_case.against_bits[0] = static_cast<double>(qf::plusarg(argc, argv, "against_shortest", weak ? 48 : 16));
    ramp_case.against_bits[1] = static_cast<double>(qf::plusarg(argc, argv, "against_longest", weak ? 96 : 32));
    ramp_case.along_bits[0] = static_cast<double>(qf::plusarg(argc, argv, "along_shortest", weak ? 96 : 32));
    ramp_case.along_bits[1] = static_cast<double>(qf::plusarg(argc, argv, "along_longest", weak ? 128 : 48));
    ramp_case.seed = static_cast<uint64_t>(qf::plusarg(argc, argv, "seed", 3000));
    test_ramp(checker, chain, ramp_case, qf::plusarg(argc, argv, "bits", 12000));
  } else if (test == "jitter") {
    record_jitter(checker, chain, qf::plusarg_string(argc, argv, "jitter_file", "reference_jitter.txt"),
                  qf::plusarg(argc, argv, "samples", 8192));
  } else {
    checker.check(false, "unknown test %s", test.c_str());
  }
  return checker.finish();
}
