// Symbol timing after reset and under a jittering reference

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <memory>
#include <vector>

#include "Vtb_timing_reset_top.h"
#include "tb_check.h"
#include "timing_model.h"
#include "verilated.h"

namespace {

constexpr int kCyclesPerAdcSample = 10;
constexpr int kCyclesPerIqSample = 40;
constexpr double kPi = 3.14159265358979323846;
constexpr long kSyncFirstBit = 56;

// A locked stamp more than 20 ticks from its boundary, plus the tick of a noise-free stamp, lies a
// candidate off. No bit may be marked locked with its stamp a candidate off more than 128
// reversals on air after the first bit whose stamp lies a candidate off, nor on random data more
// than 256 bits after it (interface specification, Symbol timing, Watch of a confirmed candidate).
constexpr double kCandidateTicks = 21.0;
constexpr long kWatchBoundReversals = 128;
constexpr double kWatchBoundBits = 256.0;
constexpr int kQuarterTurn = 16384;

struct Stamp {
  uint64_t cycle = 0;
  double antenna = 0.0;
  bool lock = false;    // timing lock when the bit left
  bool locked = false;  // the bit's own flag, stamped under lock on a confirmed candidate
};

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : dut_(new Vtb_timing_reset_top(context)) {
    dut_->clk_i = 0;
    dut_->rst_ni = 0;
    dut_->restart_i = 0;
    dut_->carrier_lock_i = 0;
    dut_->ref_valid_i = 0;
    dut_->eval();
    chain_.fir_taps = static_cast<int>(dut_->fir_taps_o);
    chain_.lat_front_end = static_cast<int>(dut_->lat_front_end_o);
    chain_.lat_carrier = static_cast<int>(dut_->lat_carrier_o);
    chain_.lat_boundary = static_cast<int>(dut_->lat_boundary_o);
  }

  ~Bench() { dut_->final(); }

  const qf::ChainConstants& chain() const { return chain_; }
  uint64_t cycle() const { return cycle_; }
  long samples() const { return sample_; }
  double last_capture() const { return last_capture_; }
  double now() const { return static_cast<double>(cycle_ + time_offset_); }

  // Start a passage whose first sample reaches the unit a few cycles from now, with the sample
  // count of the jitter cases from zero
  std::unique_ptr<qf::TimingStimulus> start(qf::TimingStimulusConfig config) {
    uint64_t begin = cycle_ + 7;
    config.first_boundary += static_cast<double>(begin + time_offset_);
    first_valid_ = begin + 3 * kCyclesPerAdcSample + chain_.lat_front_end + chain_.lat_carrier;
    sample_ = 0;
    return std::make_unique<qf::TimingStimulus>(config, chain_);
  }

  // Capture time of the ADC sample that completes the next derotated sample
  double next_capture() const {
    uint64_t cycle = cycle_;
    if (cycle < first_valid_) cycle = first_valid_;
    uint64_t late = (cycle - first_valid_) % kCyclesPerIqSample;
    if (late != 0) cycle += kCyclesPerIqSample - late;
    return static_cast<double>(cycle - chain_.lat_front_end - chain_.lat_carrier + time_offset_);
  }

  // Run one cycle, with a sample in its slot, rotated against a reference offset of jitter(n)
  template <typename Jitter>
  bool step(qf::TimingStimulus* stimulus, Jitter jitter, Stamp* stamp) {
    dut_->ref_valid_i = 0;
    if (stimulus != nullptr && cycle_ >= first_valid_ && (cycle_ - first_valid_) % kCyclesPerIqSample == 0) {
      double capture = static_cast<double>(cycle_ - chain_.lat_front_end - chain_.lat_carrier) + time_offset_;
      qf::RefSample ref = stimulus->next(capture);
      int offset = jitter(sample_);
      double angle = offset * 2.0 * kPi / 65536.0;
      double i = ref.i * std::cos(angle) + ref.q * std::sin(angle);
      double q = ref.q * std::cos(angle) - ref.i * std::sin(angle);
      dut_->ref_valid_i = 1;
      dut_->ref_i_i = static_cast<int16_t>(std::lround(i));
      dut_->ref_q_i = static_cast<int16_t>(std::lround(q));
      dut_->ref_phase_i = static_cast<uint16_t>(ref.phase + offset);
      last_capture_ = capture;
      ++sample_;
    }
    dut_->time_i = cycle_ + time_offset_;
    dut_->eval();
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
    ++cycle_;
    if (!dut_->bit_valid_o) return false;
    stamp->cycle = cycle_;
    stamp->antenna = static_cast<double>(dut_->bit_stamp_o) - chain_.lat_boundary;
    stamp->lock = dut_->lock_o;
    stamp->locked = dut_->bit_locked_o;
    return true;
  }

  void set_reset(bool active) { dut_->rst_ni = active ? 0 : 1; }
  void set_restart(bool active) { dut_->restart_i = active ? 1 : 0; }
  void set_carrier_lock(bool active) { dut_->carrier_lock_i = active ? 1 : 0; }
  bool lock() const { return dut_->lock_o; }
  bool slaved() const { return dut_->slaved_o; }
  unsigned quality() const { return dut_->quality_o; }
  bool window_divide() const { return dut_->window_divide_o; }

 private:
  std::unique_ptr<Vtb_timing_reset_top> dut_;
  qf::ChainConstants chain_;
  uint64_t cycle_ = 0;
  uint64_t first_valid_ = 0;
  uint64_t time_offset_ = 0x0000'7654'3210'0000ull;
  long sample_ = 0;
  double last_capture_ = 0.0;
};

qf::TimingStimulusConfig clean_stimulus(double position, double offset_hz, long bits, uint64_t seed) {
  qf::TimingStimulusConfig config;
  config.first_boundary = 4.0 * 640.0 + position;
  config.offset_hz = offset_hz;
  config.total_bits = bits;
  config.seed = seed;
  return config;
}

int no_jitter(long) { return 0; }

// Print every stamp of the jitter cases, set from the command line
bool trace = false;

// Reference error that the residual angle still corrects, 22.5 degrees in units of 65536 per turn
constexpr int kResidualLimit = 4096;
constexpr int kHalfTurn = 32768;

bool beyond_residual(int offset) {
  int folded = ((offset % kHalfTurn) + kHalfTurn) % kHalfTurn;
  return std::min(folded, kHalfTurn - folded) > kResidualLimit;
}

// Bound the stamp n bits after the last estimate window that held the reference beyond 22.5 degrees
// The walk stays in the mean reference step, which takes each step with weight 1/32, so half a
// turn leaves at most 2^15 / 32 units (1.25 ticks) a bit in it, decaying by 31/32 a bit. With the
// quarter-way pull the smoothed phase lags that by at most 1 / (1 - 3/4 * 32/31) of it, 5.54
// ticks. It leaves the walk at most 15 ticks (67.5 degrees) plus that lag off, decaying by 3/4 a bit.
double settling_bound(long bits_after) {
  double n = static_cast<double>(bits_after);
  return 1.0 + 5.54 * std::pow(31.0 / 32.0, n) + 21.0 * std::pow(0.75, n);
}

// Read the recorded reference jitter, one value per line after comment lines
std::vector<int> read_jitter(const std::string& file) {
  std::vector<int> values;
  FILE* in = std::fopen(file.c_str(), "r");
  if (in == nullptr) return values;
  char line[128];
  while (std::fgets(line, sizeof line, in) != nullptr)
    if (line[0] != '#') values.push_back(std::atoi(line));
  std::fclose(in);
  return values;
}

// Group delay of the front-end filter, from a sample's capture back to the antenna plane
double chain_delay(const qf::ChainConstants& chain) {
  return static_cast<double>(chain.lat_boundary - chain.lat_front_end - chain.lat_carrier);
}

// First sample at which the reference lies a quarter turn from where it stood at sample 0
template <typename Jitter>
long quarter_turn_sample(Jitter jitter, long samples) {
  for (long sample = 0; sample < samples; ++sample)
    if (std::abs(jitter(sample) - jitter(0)) >= kQuarterTurn) return sample;
  return -1;
}

// Run one jitter case from reset and score the locked stamps from the sync word on
// With settle set, a stamp whose estimate window held a sample with the reference beyond the
// residual limit is not scored, and the stamps after such a stamp are held to the settling bound.
template <typename Jitter>
void check_jitter(qf::Checker* checker, Bench* bench, const char* name, double offset_hz, uint64_t seed,
                  Jitter jitter, long skip_from = -1, long skip_to = -1, bool slaved = false, long bits = 400,
                  bool settle = false, long watch_sample = -1) {
  auto stimulus = bench->start(clean_stimulus(2.3, offset_hz, bits, seed));
  bench->set_carrier_lock(slaved);
  Stamp stamp;
  bench->set_reset(true);
  for (int i = 0; i < 20; ++i) bench->step(nullptr, jitter, &stamp);
  bench->set_reset(false);
  uint64_t end = bench->cycle() + static_cast<uint64_t>(bits * stimulus->bit_period());
  int checked = 0;
  int misplaced = 0;
  int skipped = 0;
  int skipped_off = 0;
  int steps = 0;
  bool was_slaved = false;
  long last_boundary = -1;
  double worst = 0.0;
  long walk_last = -1;
  int walk_stamps = 0;
  double walk_worst = 0.0;
  int settling = 0;
  int beyond_tick = 0;
  int over_bound = 0;
  long last_beyond_tick = -1;
  double least_margin = 1e9;
  double fir_delay = chain_delay(bench->chain());
  double half_bit = -1.0;
  long first_off = -1;
  long reversals = 0;
  long last_off = -1;
  int watch_within = 0;
  int watch_late = 0;
  int after_watch = 0;
  while (bench->cycle() < end) {
    bool emitted = bench->step(stimulus.get(), jitter, &stamp);

    // Place the sample at which the reference, and the slaved strobe with it, lies half a sample off
    if (watch_sample >= 0 && half_bit < 0.0 && bench->samples() > watch_sample)
      half_bit = (bench->last_capture() - fir_delay - stimulus->boundary_time(0)) / stimulus->bit_period();
    if (!emitted) continue;
    was_slaved = was_slaved || bench->slaved();

    // Count dropped or repeated bits by the level's true boundary, which a stamp a candidate off
    // still brackets within half a bit
    long boundary = stimulus->nearest_boundary(stamp.antenna);
    if (last_boundary >= kSyncFirstBit && boundary != last_boundary + 1 && ++steps <= 4)
      checker->progress("%s: stamps step from boundary %ld to %ld", name, last_boundary, boundary);
    last_boundary = boundary;
    if (trace)
      std::printf("%s: boundary %ld stamped %+.2f ticks off, lock %d, locked %d, slaved %d, sample %ld\n", name,
                  boundary, stamp.antenna - stimulus->boundary_time(boundary), stamp.lock ? 1 : 0,
                  stamp.locked ? 1 : 0, bench->slaved() ? 1 : 0, bench->samples());
    double error = stamp.antenna - stimulus->boundary_time(boundary);
    if (half_bit >= 0.0 && slaved && first_off < 0 && std::fabs(error) > kCandidateTicks) first_off = boundary;
    if (first_off >= 0 && boundary > first_off) reversals += stimulus->bit_value(boundary);
    if (!(slaved ? stamp.locked : stamp.lock)) continue;
    if (boundary < kSyncFirstBit) continue;

    // Excuse a locked stamp a candidate off within the watch bound, and count any later one
    if (half_bit >= 0.0 && slaved) {
      if (first_off < 0 && std::fabs(error) > kCandidateTicks) first_off = boundary;
      double reference = first_off >= 0 ? static_cast<double>(first_off) : half_bit;
      bool late = boundary - reference > kWatchBoundBits || reversals > kWatchBoundReversals;
      if (std::fabs(error) > kCandidateTicks) {
        last_off = boundary;
        if (!late) {
          ++watch_within;
        } else if (++watch_late <= 4) {
          checker->progress("%s: boundary %ld locked %+.2f ticks off, %ld bits and %ld reversals after the first "
                            "stamp off", name, boundary, error, boundary - first_off, reversals);
        }
        continue;
      }
      after_watch += late;
    }
    if (boundary >= skip_from && boundary < skip_to) {
      ++skipped;
      skipped_off += std::fabs(error) > 1.0;
      continue;
    }

    // Find the reference error in the estimate window, samples 4 to 11 before the anchor
    // The newest sample opens the next bit of 15 to 17 samples, so one more is taken either side.
    if (settle) {
      bool walked = false;
      for (long sample = bench->samples() - 29; sample <= bench->samples() - 20; ++sample)
        walked = walked || (sample >= 0 && beyond_residual(jitter(sample)));
      if (walked) {
        walk_last = boundary;
        ++walk_stamps;
        walk_worst = std::max(walk_worst, std::fabs(error));
        continue;
      }
      if (walk_last >= 0) {
        double bound = settling_bound(boundary - walk_last);
        ++settling;
        ++checked;
        if (std::fabs(error) > 1.0) {
          ++beyond_tick;
          last_beyond_tick = boundary;
        }
        if (std::fabs(error) > bound && ++over_bound <= 4)
          checker->progress("%s: boundary %ld stamped %+.2f ticks off, %ld bits after the walk, bound %.2f", name,
                            boundary, error, boundary - walk_last, bound);
        least_margin = std::min(least_margin, bound - std::fabs(error));
        continue;
      }
    }

    worst = std::max(worst, std::fabs(error));
    ++checked;
    if (std::fabs(error) > 1.0) ++misplaced;
  }
  checker->progress("%s at %+.0f Hz: %d locked bits, worst stamp error %.2f ticks%s", name, offset_hz, checked, worst,
                    settle ? " before the walk" : "");
  if (watch_sample >= 0) {
    checker->progress("%s at %+.0f Hz: strobe half a sample off at bit %.1f, first stamp a candidate off at boundary "
                      "%ld, last locked one at %ld, %d locked stamps a candidate off within the bound, %d later, %d "
                      "locked stamps on their candidate after the bound",
                      name, offset_hz, half_bit, first_off, last_off, watch_within, watch_late, after_watch);
    checker->check(half_bit >= 0.0, "%s at %+.0f Hz: the reference never lay a quarter turn off", name, offset_hz);
    checker->check(watch_late == 0, "%s at %+.0f Hz: %d locked stamps a candidate off later than %ld reversals or %.0f "
                   "bits after the first stamp off", name, offset_hz, watch_late, kWatchBoundReversals,
                   kWatchBoundBits);
    checker->check(after_watch > 100, "%s at %+.0f Hz: only %d locked stamps after the bound", name, offset_hz,
                   after_watch);
  }
  if (skip_from >= 0)
    checker->progress("%s at %+.0f Hz: %d of %d locked stamps from boundary %ld to %ld off by more than 1 tick", name,
                      offset_hz, skipped_off, skipped, skip_from, skip_to - 1);
  if (settle) {
    checker->progress("%s at %+.0f Hz: %d locked stamps with the reference beyond 22.5 degrees in their window, "
                      "last at boundary %ld, worst %.2f ticks",
                      name, offset_hz, walk_stamps, walk_last, walk_worst);
    checker->progress("%s at %+.0f Hz: %d locked stamps after the walk, %d beyond 1 tick (last at boundary %ld), "
                      "least margin to the settling bound %.2f ticks",
                      name, offset_hz, settling, beyond_tick, last_beyond_tick, least_margin);
    checker->check(walk_stamps > 0, "%s at %+.0f Hz: no stamp saw the walk", name, offset_hz);
    checker->check(settling > 100, "%s at %+.0f Hz: only %d locked stamps after the walk", name, offset_hz, settling);
    checker->check(over_bound == 0, "%s at %+.0f Hz: %d stamps beyond the settling bound", name, offset_hz,
                   over_bound);
  }
  checker->check(checked > 200, "%s at %+.0f Hz: only %d locked bits", name, offset_hz, checked);
  checker->check(misplaced == 0, "%s at %+.0f Hz: %d stamps off by more than 1 tick", name, offset_hz, misplaced);
  checker->check(steps == 0, "%s at %+.0f Hz: %d dropped or repeated bits", name, offset_hz, steps);
  checker->check(was_slaved == slaved, "%s at %+.0f Hz: strobe %s", name, offset_hz, was_slaved ? "slaved" : "never slaved");
  bench->set_carrier_lock(false);
}

// Drop carrier lock while the candidate is confirmed, then regain it
// The drop releases the strobe and withdraws the confirmation at that sample, so no bit whose
// first sample reaches the unit while carrier lock is low may be marked locked, and the mark
// returns only after the strobe is slaved and confirmed again. The plain case drops at eight
// points of a bit. The walked case first walks the reference by half a turn over 16 bits, which
// the departure does not see, and drops 11 to 14 bits after the walk starts, at every sample, so
// that the release meets a displaced strobe at each point of its gate and move windows.
void check_release(qf::Checker* checker, Bench* bench, double offset_hz, uint64_t seed, bool walked) {
  // A regained strobe opens a confirmation window of 2^confirm_window_log2 bits (32 at reset) and
  // is confirmed only in a move window after it, so the mark cannot return sooner
  const double confirm_window_bits = 32.0;
  const int drops = walked ? 48 : 8;
  const long hold_bits = 40;
  const long drop_bits = 50;
  const long bits = walked ? 12000 : 2400;
  const char* name = walked ? "carrier lock drop after a walk" : "carrier lock drop";
  auto stimulus = bench->start(clean_stimulus(4.1, offset_hz, bits, seed));
  Stamp stamp;
  bench->set_carrier_lock(true);
  bench->set_reset(true);
  for (int i = 0; i < 20; ++i) bench->step(nullptr, no_jitter, &stamp);
  bench->set_reset(false);
  uint64_t end = bench->cycle() + static_cast<uint64_t>(bits * stimulus->bit_period());
  double period = stimulus->bit_period();
  double latency = bench->chain().lat_boundary;
  int done = 0;
  double walk_time = -1.0;
  long walk_sample = -1;
  double drop_time = -1.0;
  double regain_time = -1.0;
  long run_start = -1;
  long last_boundary = -1;
  int steps = 0;
  int locked_in_drop = 0;
  int locked_total = 0;
  int locked_walked = 0;
  int misplaced = 0;
  int early_returns = 0;
  int released = 0;
  bool was_slaved = false;
  double walk_end = -1.0;

  // Hold the reference half a turn on for every finished walk
  auto jitter = [&](long sample) {
    int base = walked ? (done % 2) * 32768 : 0;
    if (walk_sample < 0 || sample < walk_sample) return base;
    return base + static_cast<int>(std::min<long>(sample - walk_sample, 256) * 128);
  };

  while (bench->cycle() < end && done < drops) {
    // Walk, then drop carrier lock at the set point of each confirmed run, and raise it again
    double now = bench->now();
    double armed = run_start >= 0 ? stimulus->boundary_time(run_start + hold_bits) + latency : -1.0;
    if (walked && armed >= 0.0 && walk_time < 0.0 && now >= armed) {
      walk_time = now;
      walk_sample = bench->samples();
      walk_end = walk_time + 16.0 * period;
    }
    double drop_at = walked ? walk_time + (11.0 + done / 16.0) * period : armed + period * done / drops;
    if (armed >= 0.0 && (!walked || walk_time >= 0.0) && drop_time < 0.0 && now >= drop_at) {
      bench->set_carrier_lock(false);
      drop_time = now;
      if (trace)
        std::printf("%s %d: carrier lock low at sample %ld, %.3f bits after the %s\n", name, done, bench->samples(),
                    (now - (walked ? walk_time : armed)) / period, walked ? "walk started" : "run was armed");
    }
    if (drop_time >= 0.0 && regain_time < 0.0 && now >= drop_time + drop_bits * period) {
      bench->set_carrier_lock(true);
      regain_time = now;
    }
    bool emitted = bench->step(stimulus.get(), jitter, &stamp);
    released += was_slaved && !bench->slaved() && drop_time >= 0.0;
    was_slaved = bench->slaved();
    if (!emitted) continue;

    long boundary = stimulus->nearest_boundary(stamp.antenna);
    if (last_boundary >= kSyncFirstBit && boundary != last_boundary + 1 && ++steps <= 4)
      checker->progress("%s: stamps step from boundary %ld to %ld", name, last_boundary, boundary);
    last_boundary = boundary;
    if (!stamp.locked) continue;
    ++locked_total;

    // Sort the locked bits by when their first sample reached the unit against the walk and drop
    double first_sample = stimulus->boundary_time(boundary) + latency;
    double error = stamp.antenna - stimulus->boundary_time(boundary);
    bool in_drop = drop_time >= 0.0 && first_sample >= drop_time && (regain_time < 0.0 || first_sample < regain_time);
    bool in_walk = walk_time >= 0.0 && first_sample >= walk_time && (drop_time < 0.0 || first_sample < drop_time);
    if (in_drop) {
      if (++locked_in_drop <= 4)
        checker->progress("%s %d: boundary %ld marked locked with carrier lock low", name, done, boundary);
    } else if (in_walk) {
      ++locked_walked;
    } else {
      // Hold the stamps after a walk to the settling bound of the stamp
      double bound = walk_end >= 0.0 ? settling_bound(std::lround((first_sample - walk_end) / period)) : 1.0;
      if (std::fabs(error) > bound && ++misplaced <= 4)
        checker->progress("%s: boundary %ld locked %+.2f ticks off, bound %.2f", name, boundary, error, bound);
    }
    if (regain_time >= 0.0 && first_sample >= regain_time) {
      double back = (first_sample - regain_time) / period;
      if (back < confirm_window_bits && ++early_returns <= 4)
        checker->progress("%s %d: mark back %.1f bits after the regain, before a confirmation can end", name, done,
                          back);
      if (done % 8 == 7)
        checker->progress("%s %d: mark back at boundary %ld, %.1f bits after the regain", name, done, boundary,
                          (first_sample - regain_time) / period);
      ++done;
      walk_time = -1.0;
      walk_sample = -1;
      drop_time = -1.0;
      regain_time = -1.0;
      run_start = boundary;
    } else if (run_start < 0) {
      run_start = boundary;
    }
  }
  checker->progress("%s at %+.0f Hz: %d of %d drops with the mark back, %d releases, %d locked bits, %d of them "
                    "during a walk and %d with carrier lock low",
                    name, offset_hz, done, drops, released, locked_total, locked_walked, locked_in_drop);
  checker->check(done == drops, "%s: mark back after only %d of %d drops", name, done, drops);
  checker->check(released >= done, "%s: strobe released %d times in %d drops", name, released, done);
  checker->check(locked_in_drop == 0, "%s: %d bits marked locked with carrier lock low", name, locked_in_drop);
  checker->check(early_returns == 0, "%s: mark back within %.0f bits of the regain after %d drops", name,
                 confirm_window_bits, early_returns);
  checker->check(misplaced == 0, "%s: %d locked stamps off their bound outside the walks", name, misplaced);
  checker->check(steps == 0, "%s: %d dropped or repeated bits", name, steps);
  bench->set_carrier_lock(false);
}

// Hold reset over some bits of traffic, then check the bits that follow it
// A bit can only start at a boundary that the unit saw, so its stamp must lie after the capture
// time of the first sample taken after reset, less one bit for the partial bit in progress.
void check_after_reset(qf::Checker* checker, Bench* bench, qf::TimingStimulus* stimulus, const char* name,
                       long reset_bits, long run_bits) {
  Stamp stamp;
  bench->set_reset(true);
  uint64_t release = bench->cycle() + static_cast<uint64_t>(reset_bits * stimulus->bit_period());
  int bits_in_reset = 0;
  while (bench->cycle() < release)
    if (bench->step(stimulus, no_jitter, &stamp)) ++bits_in_reset;
  bench->set_reset(false);
  double earliest = bench->next_capture() - stimulus->bit_period();
  checker->check(bits_in_reset == 0, "%s: %d bits during reset", name, bits_in_reset);

  uint64_t end = bench->cycle() + static_cast<uint64_t>(run_bits * stimulus->bit_period());
  int reported = 0;
  int early = 0;
  int late = 0;
  int misplaced = 0;
  double first = 0.0;
  while (bench->cycle() < end) {
    if (!bench->step(stimulus, no_jitter, &stamp)) continue;
    if (reported == 0) first = stamp.antenna;
    ++reported;
    if (stamp.antenna < earliest) ++early;
    if (stamp.antenna > bench->now()) ++late;
    if (stamp.lock) {
      long boundary = stimulus->nearest_boundary(stamp.antenna);
      double error = stamp.antenna - stimulus->boundary_time(boundary);
      if (std::fabs(error) > 1.0 && ++misplaced <= 4)
        checker->progress("%s: boundary %ld stamped %+.2f ticks off", name, boundary, error);
    }
  }
  checker->progress("%s: %d bits, first stamp %.1f ticks after the first sample", name, reported,
                    first - earliest - stimulus->bit_period());
  checker->check(reported > 50, "%s: only %d bits after reset", name, reported);
  checker->check(early == 0, "%s: %d stamps before the first sample after reset (first %.1f ticks early)", name,
                 early, earliest - first);
  checker->check(late == 0, "%s: %d stamps later than the current time", name, late);
  checker->check(misplaced == 0, "%s: %d locked stamps off their boundary by more than 1 tick", name, misplaced);
}

// Restart in the cycle after a quality window ends, while its mean is being divided. The window
// must be discarded, so quality reads 0xFFFF until a window after the restart ends, and lock can
// come no earlier than one whole window after the restart.
void check_restart_in_division(qf::Checker* checker, Bench* bench, uint64_t seed) {
  auto stimulus = bench->start(clean_stimulus(5.1, 2500.0, 300, seed));
  Stamp stamp;
  bench->set_reset(true);
  for (int i = 0; i < 20; ++i) bench->step(nullptr, no_jitter, &stamp);
  bench->set_reset(false);
  uint64_t end = bench->cycle() + static_cast<uint64_t>(300 * stimulus->bit_period());
  bool divided = false;
  bool restarted = false;
  uint64_t restart_cycle = 0;
  uint64_t lock_cycle = 0;
  int quality_changes = 0;
  unsigned first_quality = 0xFFFF;
  uint64_t first_quality_cycle = 0;
  while (bench->cycle() < end) {
    bench->set_restart(divided && !restarted);
    if (divided && !restarted) {
      restarted = true;
      restart_cycle = bench->cycle();
    }
    bench->step(stimulus.get(), no_jitter, &stamp);
    bench->set_restart(false);
    if (!divided && bench->window_divide()) divided = true;
    if (!restarted) continue;
    if (bench->quality() != 0xFFFF && quality_changes++ == 0) {
      first_quality = bench->quality();
      first_quality_cycle = bench->cycle();
    }
    if (bench->lock() && lock_cycle == 0) lock_cycle = bench->cycle();
  }
  double window_cycles = 16.0 * stimulus->bit_period();
  double quality_after = (static_cast<double>(first_quality_cycle) - static_cast<double>(restart_cycle)) / window_cycles;
  double lock_after = (static_cast<double>(lock_cycle) - static_cast<double>(restart_cycle)) / window_cycles;
  checker->progress("restart while a window is divided: first quality 0x%04X %.2f windows after the restart, lock "
                    "%.2f windows after it",
                    first_quality, quality_after, lock_after);
  checker->check(restarted, "restart in division: no quality window ended");
  checker->check(first_quality_cycle == 0 || quality_after >= 1.0,
                 "restart in division: quality 0x%04X taken %.2f windows after the restart", first_quality,
                 quality_after);
  checker->check(lock_cycle != 0 && lock_after >= 1.0, "restart in division: lock %.2f windows after the restart",
                 lock_after);
}

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  qf::Checker checker("timing_reset");
  uint64_t seed = qf::plusarg(argc, argv, "seed", 1);
  double offset_hz = static_cast<double>(qf::plusarg(argc, argv, "jitter_offset", 0));
  trace = qf::plusarg(argc, argv, "trace", 0) != 0;
  Bench bench(&context);
  const qf::ChainConstants& chain = bench.chain();
  checker.progress("FirTaps %d, LatFrontEnd %d, LatCarrier %d, LatBoundary %d", chain.fir_taps,
                   chain.lat_front_end, chain.lat_carrier, chain.lat_boundary);

  // Walk the reference by half a period against an unchanged carrier, as a cycle slip of the
  // carrier loop does. The stamps must come back to their boundaries as the walk leaves the
  // carrier-phase smoothing. This case runs as its own test, so that the other cases keep their
  // verdict apart from it.
  auto slip = [](long sample) {
    long from = 200 * 16;
    if (sample < from) return 0;
    return static_cast<int>(std::min<long>(sample - from, 64) * 512);
  };
  if (qf::plusarg(argc, argv, "release_only", 0) != 0) {
    check_release(&checker, &bench, offset_hz, seed + 50, false);
    check_release(&checker, &bench, offset_hz, seed + 51, true);
    return checker.finish();
  }
  if (qf::plusarg(argc, argv, "reference_slip_only", 0) != 0) {
    check_jitter(&checker, &bench, "reference slip of 180 degrees", offset_hz, seed + 30, slip, -1, -1, false, 400,
                 true);
    return checker.finish();
  }

  // Restart while the first quality window is divided
  check_restart_in_division(&checker, &bench, seed + 40);

  // Power-up with traffic already running
  {
    auto stimulus = bench.start(clean_stimulus(3.7, 2500.0, 400, seed));
    check_after_reset(&checker, &bench, stimulus.get(), "power-up", 20, 300);
  }

  // Long reset in mid-traffic, after lock
  {
    auto stimulus = bench.start(clean_stimulus(6.4, -5000.0, 700, seed + 1));
    Stamp stamp;
    uint64_t end = bench.cycle() + static_cast<uint64_t>(200 * stimulus->bit_period());
    while (bench.cycle() < end) bench.step(stimulus.get(), no_jitter, &stamp);
    checker.check(bench.lock(), "mid-traffic: no lock before reset");
    check_after_reset(&checker, &bench, stimulus.get(), "mid-traffic", 20, 300);
  }

  // Reference phase stepping up and down every two samples
  // The samples are rotated against the added offset, so the carrier is unchanged and the stamps
  // must stay on their boundaries. Samples in the window differ by up to 44 degrees.
  for (int amplitude : {1000, 2500, 4000}) {
    auto jitter = [amplitude](long sample) { return (sample / 2 % 2 == 0) ? amplitude : -amplitude; };
    std::string name = "jitter +-" + std::to_string(amplitude);
    check_jitter(&checker, &bench, name.c_str(), offset_hz, seed + 10 + amplitude, jitter);
  }

  // Replay the carrier loop's own jitter at 12 dB, as recorded and 1.8 times larger
  // The residual angle is clamped at 4095 units (22.5 degrees), so the larger case takes the
  // recorded worst of about 2200 units close to that limit.
  std::string file = qf::plusarg_string(argc, argv, "jitter_file", "dv/tests/cases/timing_reference_jitter.txt");
  std::vector<int> recorded = read_jitter(file);
  checker.check(recorded.size() >= 4096, "%s: %zu jitter samples", file.c_str(), recorded.size());
  if (!recorded.empty()) {
    int largest = 0;
    for (int value : recorded) largest = std::max(largest, std::abs(value));
    checker.progress("recorded jitter: %zu samples, worst %d units", recorded.size(), largest);
    for (double scale : {1.0, 1.8}) {
      auto jitter = [&recorded, scale](long sample) {
        return static_cast<int>(std::lround(scale * recorded[sample % recorded.size()]));
      };
      char name[64];
      std::snprintf(name, sizeof name, "recorded 12 dB jitter x%.1f", scale);
      check_jitter(&checker, &bench, name, offset_hz, seed + 21, jitter);
    }
  }

  // Walk the reference with the strobe slaved
  // The departure of the reference withdraws the confirmation before the strobe lies half a
  // sample off, so every locked stamp must lie on its boundary. A walk over 16 bits stays below
  // the departure limit, so the watch must clear the mark of the stamps a candidate off, and the
  // stamps on their candidate are held to the settling bound.
  {
    check_jitter(&checker, &bench, "reference slip of 180 degrees while slaved", offset_hz, seed + 31, slip, -1,
                 -1, true, 800, false, quarter_turn_sample(slip, 800 * 16));
    auto slow_slip = [](long sample) {
      long from = 200 * 16;
      if (sample < from) return 0;
      return static_cast<int>(std::min<long>(sample - from, 256) * 128);
    };
    check_jitter(&checker, &bench, "reference slip of 180 degrees over 16 bits while slaved", offset_hz, seed + 32,
                 slow_slip, -1, -1, true, 800, true, quarter_turn_sample(slow_slip, 800 * 16));
  }

  // Jitter with the strobe slaved
  {
    auto jitter = [](long sample) { return (sample / 2 % 2 == 0) ? 2500 : -2500; };
    check_jitter(&checker, &bench, "jitter +-2500 while slaved", offset_hz, seed + 12, jitter, -1, -1, true);
  }

  return checker.finish();
}
