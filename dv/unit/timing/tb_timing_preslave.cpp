// Crossing loop before slaving

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <iterator>
#include <map>
#include <memory>
#include <random>
#include <set>
#include <vector>

#include "Vtb_timing_preslave_top.h"
#include "tb_check.h"
#include "verilated.h"

namespace {

constexpr int kCyclesPerIqSample = 40;
constexpr int kUnitsPerSample = 16;
constexpr int kUnitsPerBit = 256;
constexpr int kPreambleBits = 56;
constexpr int kLevel = 4096;
constexpr int kEdgeStep = 512;
constexpr int kStepShift = 1;
constexpr int kQualityBits = 16;
constexpr long kGainBit = 48;
constexpr uint64_t kFirstValid = 24;

struct PhaseStep {
  long bit;
  int units;
};

struct CaseConfig {
  const char* name;
  int kp_shift;
  double rate;  // bit period less 256 units
  long bits;
  int window_half;
  uint64_t seed;
  std::vector<PhaseStep> steps;
};

// Boundaries and real parts of the derotated samples, sample n lying at 16 n units
struct Stimulus {
  std::vector<long> boundary;
  std::vector<int> data;
  std::vector<int> real;
  int bounces = 0;
  int glitches = 0;
};

// Place every reversal between two samples whose magnitudes are multiples of 512 units summing to
// 8192, so that the crossing fraction is an exact sixteenth and no rounding of the division can
// differ from the specification.
Stimulus build_stimulus(const CaseConfig& config) {
  Stimulus stimulus;
  std::mt19937_64 rng(config.seed);
  std::uniform_int_distribution<int> coin(0, 1);
  std::uniform_int_distribution<int> small(-4, 4);
  std::uniform_int_distribution<int> wide(-6, 6);
  std::uniform_int_distribution<int> spike(17, 30);
  std::uniform_int_distribution<int> share(0, 5);

  // Draw the boundaries with the rate offset, the phase steps and the jitter
  double drift = 4.0 * kUnitsPerBit + 5.0;
  int stepped = 0;
  for (long bit = 0; bit < config.bits; ++bit) {
    for (const PhaseStep& step : config.steps)
      if (step.bit == bit) stepped += step.units;
    int jitter = small(rng);
    if (bit >= 100) {
      jitter = share(rng) == 0 ? (coin(rng) ? 1 : -1) * spike(rng) : wide(rng);
    }
    long position = std::lround(drift) + stepped + jitter;
    if (position % kUnitsPerSample == 0) ++position;
    stimulus.boundary.push_back(position);
    stimulus.data.push_back(bit < kPreambleBits ? 1 : coin(rng));
    drift += kUnitsPerBit + config.rate;
  }

  // Hold the level of each bit, with a reversal at every boundary of a one
  long samples = stimulus.boundary.back() / kUnitsPerSample + 2 * kUnitsPerSample;
  stimulus.real.assign(samples, kLevel);
  int polarity = 1;
  long next = 0;
  std::vector<int> bit_polarity;
  for (long bit = 0; bit < config.bits; ++bit) {
    if (stimulus.data[bit]) polarity = -polarity;
    bit_polarity.push_back(polarity);
  }
  for (long n = 0; n < samples; ++n) {
    while (next < config.bits && stimulus.boundary[next] < n * kUnitsPerSample) ++next;
    int sign = next == 0 ? 1 : bit_polarity[next - 1];
    stimulus.real[n] = sign * kLevel;
  }

  // Shape each reversal, and from bit 100 add bounces and glitches that give extra crossings
  std::uniform_int_distribution<int> extra(0, 9);
  for (long bit = 0; bit < config.bits; ++bit) {
    if (!stimulus.data[bit]) continue;
    long after = stimulus.boundary[bit] / kUnitsPerSample + 1;
    int fraction = static_cast<int>(stimulus.boundary[bit] - (after - 1) * kUnitsPerSample);
    int sign = bit_polarity[bit];
    stimulus.real[after - 1] = -sign * fraction * kEdgeStep;
    stimulus.real[after] = sign * (kUnitsPerSample - fraction) * kEdgeStep;
    if (bit < 100) continue;
    int pick = extra(rng);
    if (pick == 0 && fraction <= 8) {
      int magnitude = (kUnitsPerSample - fraction) * kEdgeStep;
      stimulus.real[after + 1] = -sign * magnitude;
      stimulus.real[after + 2] = sign * magnitude;
      ++stimulus.bounces;
    } else if (pick == 1) {
      stimulus.real[after + 7] = -stimulus.real[after + 7];
      ++stimulus.glitches;
    }
  }
  return stimulus;
}

struct CrossingRecord {
  long sample;
  int error;
  bool counted;
  bool clamped;
};

// Crossing loop of the specification on the bit phase with its 24 fraction bits. With a constant
// reference phase the mean reference step r is exactly zero. The error e is formed from the integer
// bit phase, and its arithmetic shift by kp keeps the bits shifted into the fraction.
class CrossingLoop {
 public:
  CrossingLoop(const std::vector<int>& fraction, const std::vector<bool>& crossing, int window_half)
      : fraction_(fraction), crossing_(crossing), window_half_(window_half) {}

  // Run from a strobe at the given sample with the given whole bit phase, with a gain of one up to
  // the given sample and the case's gain from it on
  void run(long strobe, int phase, long gain_sample, int kp_shift) {
    phase_.clear();
    strobes_.assign(1, strobe);
    records_.clear();
    first_ = strobe;
    int64_t p = static_cast<int64_t>(phase) << kFraction;
    long samples = static_cast<long>(crossing_.size());
    for (long n = strobe; n < samples; ++n) {
      phase_.push_back(p);
      int64_t advance = int64_t{kUnitsPerSample} << kFraction;
      if (crossing_[n]) {
        int whole = static_cast<int>(p >> kFraction);
        int signed_phase = whole >= 128 ? whole - kUnitsPerBit : whole;
        int error = signed_phase + fraction_[n] - kUnitsPerSample;
        bool counted = std::abs(error) <= window_half_;
        int shift = n < gain_sample ? 0 : kp_shift;
        int64_t correction = counted ? (static_cast<int64_t>(error) << kFraction) >> shift : 0;
        int64_t limit = int64_t{15} << kFraction;
        int64_t limited = std::clamp(correction, -limit, limit);
        records_.push_back({n, error, counted, limited != correction});
        advance -= limited;
      }
      p += advance;
      if (p >= (int64_t{kUnitsPerBit} << kFraction)) {
        p -= int64_t{kUnitsPerBit} << kFraction;
        strobes_.push_back(n + 1);
      }
    }
  }

  int64_t phase_at(long sample) const { return phase_[sample - first_]; }
  double units_at(long sample) const { return std::ldexp(static_cast<double>(phase_at(sample)), -kFraction); }
  const std::vector<long>& strobes() const { return strobes_; }
  const std::vector<CrossingRecord>& records() const { return records_; }

 private:
  static constexpr int kFraction = 24;

  const std::vector<int>& fraction_;
  const std::vector<bool>& crossing_;
  int window_half_;
  long first_ = 0;
  std::vector<int64_t> phase_;
  std::vector<long> strobes_;
  std::vector<CrossingRecord> records_;
};

struct UnitBit {
  long strobe;
  int level;
  bool locked;
};

struct UnitRun {
  std::vector<UnitBit> bits;
  std::vector<std::pair<long, uint16_t>> quality;  // sample at which quality changed, new value
  long lock_sample = -1;
  long tracking_sample = -1;
  int loss_events = 0;
  uint16_t loss_count = 0;
  int misaligned = 0;
};

class Bench {
 public:
  Bench(VerilatedContext* context, int phase_before_reset)
      : dut_(new Vtb_timing_preslave_top(context)), phase_before_reset_(phase_before_reset) {}

  ~Bench() { dut_->final(); }

  // Drive the stimulus with carrier lock held low and collect the bits and status
  UnitRun run(const CaseConfig& config, const Stimulus& stimulus, long gain_sample) {
    UnitRun result;
    dut_->carrier_lock_i = 0;
    set_gain(0);
    dut_->window_half_i = config.window_half;
    dut_->ref_valid_i = 0;
    dut_->ref_i_i = 0;
    dut_->ref_q_i = 0;
    cycle_ = 0;

    // Present one sample between two resets. The unit takes the first reference step after reset
    // against the phase of this sample, and it normally equals the constant phase of the stimulus,
    // so that the mean reference step starts at zero.
    reset(5);
    dut_->ref_valid_i = 1;
    dut_->ref_phase_i = static_cast<uint16_t>(phase_before_reset_);
    tick();
    dut_->ref_valid_i = 0;
    for (int i = 0; i < kCyclesPerIqSample; ++i) tick();
    dut_->ref_phase_i = 0;
    reset(5);
    cycle_ = 0;

    long samples = static_cast<long>(stimulus.real.size());
    uint64_t end = kFirstValid + static_cast<uint64_t>(samples) * kCyclesPerIqSample;
    uint16_t quality = dut_->quality_o;
    uint64_t gain_cycle = kFirstValid + static_cast<uint64_t>(gain_sample) * kCyclesPerIqSample - 20;
    while (cycle_ < end) {
      if (cycle_ == gain_cycle) set_gain(config.kp_shift);
      bool valid = cycle_ >= kFirstValid && (cycle_ - kFirstValid) % kCyclesPerIqSample == 0;
      dut_->ref_valid_i = valid;
      if (valid) dut_->ref_i_i = static_cast<int16_t>(stimulus.real[(cycle_ - kFirstValid) / kCyclesPerIqSample]);
      tick();

      // Map each bit to the sample of its strobe, two cycles before it
      long since = static_cast<long>(cycle_) - 2 - static_cast<long>(kFirstValid);
      long sample = since / kCyclesPerIqSample;
      if (dut_->bit_valid_o) {
        if (since % kCyclesPerIqSample != 0) ++result.misaligned;
        result.bits.push_back({sample, static_cast<int16_t>(dut_->bit_level_o), dut_->bit_locked_o != 0});
      }
      if (dut_->quality_o != quality) {
        quality = dut_->quality_o;
        result.quality.push_back({sample, quality});
      }
      if (dut_->lock_o && result.lock_sample < 0) result.lock_sample = sample;
      if (dut_->tracking_o && result.tracking_sample < 0) result.tracking_sample = sample;
      if (dut_->ev_lock_loss_o) ++result.loss_events;
    }
    result.loss_count = dut_->lock_loss_count_o;
    return result;
  }

 private:
  // Set one loop gain for acquisition and tracking alike
  void set_gain(int kp_shift) {
    dut_->kp_acq_shift_i = kp_shift;
    dut_->kp_trk_shift_i = kp_shift;
  }

  void reset(int cycles) {
    dut_->rst_ni = 0;
    for (int i = 0; i < cycles; ++i) tick();
    dut_->rst_ni = 1;
  }

  void tick() {
    dut_->time_i = cycle_;
    dut_->eval();
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
    ++cycle_;
  }

  std::unique_ptr<Vtb_timing_preslave_top> dut_;
  int phase_before_reset_;
  uint64_t cycle_ = 0;
};

int soft_level(const Stimulus& stimulus, long first, long next) {
  long sum = 0;
  for (long n = first; n < next; ++n) sum += stimulus.real[n];
  long shifted = sum >= 0 ? sum / 16 : -((-sum + 15) / 16);
  return static_cast<int>(std::clamp(shifted, -32767L, 32767L));
}

void run_case(Bench* bench, qf::Checker* checker, const CaseConfig& config) {
  const char* name = config.name;
  Stimulus stimulus = build_stimulus(config);
  long samples = static_cast<long>(stimulus.real.size());

  // Decide every crossing and its fraction from the samples alone, with a margin on the step
  // threshold so that the rounding of the running mean cannot matter
  std::vector<bool> crossing(samples, false);
  std::vector<int> fraction(samples, 0);
  double mean = 0.0;
  int undecided = 0;
  for (long n = 0; n < samples; ++n) {
    double before = mean;
    mean += (std::abs(stimulus.real[n]) - mean) / 16.0;
    if (n == 0 || (stimulus.real[n] < 0) == (stimulus.real[n - 1] < 0)) continue;
    int previous = std::abs(stimulus.real[n - 1]);
    int present = std::abs(stimulus.real[n]);
    double step = previous + present;
    double threshold = std::max(before, mean) / (1 << kStepShift);
    if (step < 1.5 * threshold || (16 * previous) % (previous + present) != 0) {
      ++undecided;
      continue;
    }
    crossing[n] = true;
    fraction[n] = 16 * previous / (previous + present);
  }
  checker->check(undecided == 0, "%s: %d sign changes too close to the step threshold or off a sixteenth", name,
                 undecided);

  checker->progress("%s: %ld bits, %ld samples, rate %+.2f units per bit, kp shift %d, %d bounces, %d glitches",
                    name, config.bits, samples, config.rate, config.kp_shift, stimulus.bounces, stimulus.glitches);
  // Run with a gain of one up to bit 48, which takes every start phase to one, then with the case's gain
  long gain_sample = stimulus.boundary[kGainBit] / kUnitsPerSample;
  UnitRun unit = bench->run(config, stimulus, gain_sample);
  checker->check(unit.misaligned == 0, "%s: %d bits not two cycles after a sample", name, unit.misaligned);
  checker->check(unit.bits.size() > 2, "%s: only %zu bits output", name, unit.bits.size());
  if (unit.bits.size() <= 2) return;

  // The handover left a whole bit phase at the second strobe within [0, 31). Start the loop from
  // every such phase within the window of the true boundary, and take the prediction only when all
  // of them have come to one phase at the change of gain.
  long start = unit.bits.front().strobe;
  long bit_now = std::upper_bound(stimulus.boundary.begin(), stimulus.boundary.end(), start * kUnitsPerSample) -
                 stimulus.boundary.begin() - 1;
  long true_phase = bit_now < 0 ? -1 : start * kUnitsPerSample - stimulus.boundary[bit_now];
  checker->check(bit_now >= 0 && bit_now < 32, "%s: first bit output at bit %ld", name, bit_now);
  if (bit_now < 0) return;

  long settle = gain_sample;
  std::vector<std::unique_ptr<CrossingLoop>> loops;
  std::set<int64_t> settled;
  for (int phase = 0; phase < 31; ++phase) {
    long offset = ((phase - true_phase) % kUnitsPerBit + kUnitsPerBit + 128) % kUnitsPerBit - 128;
    if (std::abs(offset) > config.window_half) continue;
    auto loop = std::make_unique<CrossingLoop>(fraction, crossing, config.window_half);
    loop->run(start, phase, gain_sample, config.kp_shift);
    settled.insert(loop->phase_at(settle));
    loops.push_back(std::move(loop));
  }
  checker->progress("%s: first strobe at sample %ld (bit %ld, true bit phase %ld), %zu start phases reach %zu phase%s "
                    "by sample %ld",
                    name, start, bit_now, true_phase, loops.size(), settled.size(), settled.size() == 1 ? "" : "s",
                    settle);
  checker->check(!loops.empty() && settled.size() == 1, "%s: reference loop not settled on one phase (%zu)", name,
                 settled.size());
  if (loops.empty() || settled.size() != 1) return;
  const CrossingLoop& reference = *loops.front();

  // Compare the strobes from the settling point to the last one the unit could have output
  long last = samples - 2;
  std::vector<long> expected;
  for (long strobe : reference.strobes())
    if (strobe >= settle && strobe <= last) expected.push_back(strobe);
  std::vector<long> seen;
  std::map<long, const UnitBit*> by_strobe;
  for (const UnitBit& bit : unit.bits) {
    if (bit.strobe >= settle && bit.strobe <= last) seen.push_back(bit.strobe);
    by_strobe[bit.strobe] = &bit;
  }
  std::vector<long> missing;
  std::vector<long> extra;
  std::set_difference(expected.begin(), expected.end(), seen.begin(), seen.end(), std::back_inserter(missing));
  std::set_difference(seen.begin(), seen.end(), expected.begin(), expected.end(), std::back_inserter(extra));
  for (size_t index = 0; index < std::min<size_t>(4, missing.size()); ++index)
    checker->progress("%s: strobe expected at sample %ld (bit phase %.4f before it) not seen", name,
                      missing[index], reference.units_at(missing[index] - 1));
  for (size_t index = 0; index < std::min<size_t>(4, extra.size()); ++index)
    checker->progress("%s: strobe seen at sample %ld, reference bit phase %.4f there", name, extra[index],
                      reference.units_at(extra[index]));
  checker->check(expected.size() > 300, "%s: only %zu strobes to compare", name, expected.size());
  checker->check(missing.empty() && extra.empty(), "%s: %zu strobes missing and %zu extra of %zu", name,
                 missing.size(), extra.size(), expected.size());

  // Compare the soft value of every bit between two expected strobes
  int level_faults = 0;
  int levels = 0;
  for (size_t index = 1; index < expected.size(); ++index) {
    auto found = by_strobe.find(expected[index]);
    if (found == by_strobe.end() || !by_strobe.count(expected[index - 1])) continue;
    int want = soft_level(stimulus, expected[index - 1], expected[index]);
    ++levels;
    if (found->second->level != want && ++level_faults <= 4)
      checker->progress("%s: bit ending at sample %ld level %d, expected %d", name, expected[index],
                        found->second->level, want);
  }
  checker->check(levels > 300, "%s: only %d soft values compared", name, levels);
  checker->check(level_faults == 0, "%s: %d of %d soft values differ", name, level_faults, levels);

  // Quality of each window of 16 bits, aligned on the first change after the change of gain. A
  // window ends on the strobe that completes it, so it takes the crossings from the sample after
  // one closing strobe up to the next closing strobe.
  const std::vector<long>& strobes = reference.strobes();
  long aligned = -1;
  for (const auto& change : unit.quality) {
    if (change.first < settle + kQualityBits * kUnitsPerSample) continue;
    for (size_t index = 0; index < strobes.size(); ++index)
      if (strobes[index] <= change.first + 1) aligned = static_cast<long>(index);
    break;
  }
  checker->check(aligned >= 0, "%s: no quality window closed after the settling point", name);
  int windows = 0;
  int quality_faults = 0;
  for (long close = aligned; aligned >= 0 && close < static_cast<long>(strobes.size()); close += kQualityBits) {
    if (close < kQualityBits || strobes[close] > last) continue;
    long open_sample = strobes[close - kQualityBits];
    long close_sample = strobes[close];
    long sum = 0;
    long count = 0;
    for (const CrossingRecord& record : reference.records()) {
      if (record.sample <= open_sample || record.sample > close_sample) continue;
      if (std::abs(record.error) > 2 * config.window_half) continue;
      sum += std::abs(record.error);
      ++count;
    }
    long want = count == 0 ? 0xFFFF : std::min(0xFFFFL, 16 * sum / count);
    uint16_t read = 0xFFFF;
    for (const auto& change : unit.quality)
      if (change.first <= close_sample + 2) read = change.second;
    ++windows;
    if (read != want && ++quality_faults <= 4)
      checker->progress("%s: quality window closed at sample %ld read %u, expected %ld", name, close_sample, read,
                        want);
  }
  checker->check(windows > 15, "%s: only %d quality windows compared", name, windows);
  checker->check(quality_faults == 0, "%s: %d of %d quality windows differ", name, quality_faults, windows);

  // Show that the stimulus reaches the parts of the loop it is meant to
  int edge_counted = 0;
  int edge_dropped = 0;
  int clamped = 0;
  int far = 0;
  for (const CrossingRecord& record : reference.records()) {
    if (record.sample < settle) continue;
    int magnitude = std::abs(record.error);
    edge_counted += record.counted && magnitude > config.window_half - 8;
    edge_dropped += !record.counted && magnitude <= 2 * config.window_half;
    far += magnitude > 2 * config.window_half;
    clamped += record.clamped;
  }
  checker->progress("%s: %zu strobes and %d soft values compared, %d quality windows, crossings counted near the "
                    "window edge %d, measured outside it %d, far %d, clamped %d",
                    name, expected.size(), levels, windows, edge_counted, edge_dropped, far, clamped);
  checker->check(edge_counted > 10 && edge_dropped > 10 && far > 10, "%s: stimulus misses the window edges", name);
  if (config.kp_shift == 0) checker->check(clamped > 10, "%s: only %d clamped corrections", name, clamped);

  // The strobe is never slaved with carrier lock low, so no bit may be marked locked
  int locked = 0;
  for (const UnitBit& bit : unit.bits) locked += bit.locked;
  checker->progress("%s: timing lock at sample %ld, tracking at sample %ld, %d lock losses", name, unit.lock_sample,
                    unit.tracking_sample, unit.loss_events);
  checker->check(unit.lock_sample >= 0 && unit.lock_sample < settle, "%s: timing lock at sample %ld", name,
                 unit.lock_sample);
  checker->check(unit.loss_events == 0 && unit.loss_count == 0, "%s: %d lock losses, count %u", name,
                 unit.loss_events, unit.loss_count);
  checker->check(locked == 0, "%s: %d bits marked locked with carrier lock low", name, locked);
}

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  qf::Checker checker("timing_preslave");
  uint64_t seed = qf::plusarg(argc, argv, "seed", 1);
  long bits = qf::plusarg(argc, argv, "bits", 700);
  int phase_before_reset = static_cast<int>(qf::plusarg(argc, argv, "phase_before_reset", 0));
  checker.progress("reference phase 0, phase %d in reset", phase_before_reset);
  Bench bench(&context, phase_before_reset);

  // Acquisition and tracking gains, a faster bit rate with phase steps either way, and a gain of
  // one whose corrections reach the 15-unit limit
  std::vector<CaseConfig> cases = {
      {"kp 2, +0.32 units per bit", 2, 0.32, bits, 24, seed + 1, {{250, 20}, {380, -22}, {500, 26}}},
      {"kp 4, -0.32 units per bit", 4, -0.32, bits, 24, seed + 2, {{250, -20}, {380, 22}, {500, -26}}},
      {"kp 0, +0.16 units per bit", 0, 0.16, bits, 24, seed + 3, {{300, 18}, {450, -18}}},
  };
  for (const CaseConfig& config : cases) run_case(&bench, &checker, config);
  return checker.finish();
}
