// Symbol timing testbench

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdint>
#include <memory>
#include <string>
#include <vector>

#include "Vtb_timing_top.h"
#include "tb_check.h"
#include "timing_model.h"
#include "verilated.h"

namespace {

constexpr int kCyclesPerAdcSample = 10;
constexpr int kCyclesPerIqSample = 40;
constexpr double kTicksPerNs = 1.0 / 3.125;
constexpr double kTargetRmsTicks = 25.0 * kTicksPerNs;
constexpr double kPi = 3.14159265358979323846;
constexpr double kCandidateTicks = 20.0;

// Watch bound of the specification, in reversals on air after the first stamp a candidate off
constexpr long kWatchBoundReversals = 128;

qf::Checker* g_checker = nullptr;

// Offset runs check stamps from the first sync boundary, after the carrier loop has settled
constexpr long kSyncFirstBit = 56;

struct RunOptions {
  int analog_delay = 0;
  int phase_delay = 0;
  int crossing_offset = 0;
  double expected_shift = 0.0;  // stamp shift in ticks that the crossing offset is meant to give
  double onset_bits = 4.0;
  long reset_at_bit = -1;
  int reset_cycles = 50;
  long restart_at_bit = -1;
  int restart_cycles = 1;
  long settle_bits = 0;
  long carrier_lock_bit = 24;     // the carrier loop's lock, from this boundary on (-1 never)
  long carrier_unlock_bit = -1;   // and until this one
  long carrier_relock_bit = -1;   // and again from this one
  long change_at_bit = -1;        // change the crossing offset at this boundary
  int change_crossing_offset = 0;
  double change_shift = 0.0;      // stamp shift in ticks after the change
  long walk_at_bit = -1;          // walk the reference by half a turn against the carrier from here
  double walk_bits = 32.0;        // over this many bits
};

struct BitRecord {
  long boundary = 0;
  double error = 0.0;
  double level = 0.0;
  bool lock = false;
};

struct RunResult {
  std::vector<BitRecord> bits;
  std::vector<double> model_errors;
  std::vector<double> coarse_errors;
  long lock_bit = -1;
  long model_lock_bit = -1;
  long slaved_bit = -1;
  int slavings = 0;
  long relock_bit = -1;
  int loss_events = 0;
  int lock_rises = 0;
  int bits_in_reset = 0;
  bool lock_after_reset = false;
  bool lock_before_restart = false;
  bool lock_after_restart = false;
  uint16_t loss_count = 0;
  uint16_t quality = 0;
  uint16_t watch_count = 0;
  int model_watch = 0;            // model withdrawals by the watch, since its last restart
  std::vector<long> watch_bits;   // boundaries at which the unit's watch count rose
  std::vector<long> model_watch_bits;
  double model_watch_level = 0.0;  // the model's larger watch sum at a restart or a delay change
  std::vector<uint16_t> locked_quality;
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

class Bench {
 public:
  Bench(VerilatedContext* context, qf::Checker* checker)
      : dut_(new Vtb_timing_top(context)), checker_(checker) {
    set_config(qf::TimingModelConfig());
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

  void set_config(const qf::TimingModelConfig& config) {
    config_ = config;
    dut_->kp_acq_shift_i = config.kp_acq_shift;
    dut_->kp_trk_shift_i = config.kp_trk_shift;

    // Drive the unused integral gains at their reset values
    dut_->ki_acq_shift_i = 11;
    dut_->ki_trk_shift_i = 13;
    dut_->step_shift_i = config.step_shift;
    dut_->window_half_i = config.window_half;
    dut_->hist_crossings_i = config.hist_crossings;
    dut_->quality_window_log2_i = config.quality_window_log2;
    dut_->lock_thresh_i = config.lock_thresh;
    dut_->lock_hold_i = config.lock_hold;
    dut_->gear_hold_i = config.gear_hold;
    dut_->watch_log2_i = config.watch_log2;
    dut_->watch_margin_i = config.watch_margin;
  }

  void reset(int cycles) {
    dut_->rst_ni = 0;
    for (int i = 0; i < cycles; ++i) tick();
    dut_->rst_ni = 1;
  }

  // Drive one passage and collect what the unit and the model report
  RunResult run(qf::TimingStimulusConfig stimulus_config, const RunOptions& options) {
    RunResult result;
    uint64_t start = cycle_ + 7;
    stimulus_config.first_boundary += static_cast<double>(start) + time_offset_;
    qf::TimingStimulus stimulus(stimulus_config, chain_);
    qf::TimingModelConfig model_config = config_;
    model_config.slave = true;
    model_config.analog_delay = options.analog_delay;
    model_config.phase_delay = options.phase_delay;
    model_config.crossing_offset = options.crossing_offset;
    model_config.fir_taps = chain_.fir_taps;
    auto model = std::make_unique<qf::TimingModel>(model_config);

    dut_->analog_delay_i = options.analog_delay;
    dut_->phase_delay_i = options.phase_delay;
    dut_->crossing_offset_i = static_cast<uint16_t>(options.crossing_offset);
    reset(5);

    uint64_t first_valid = start + 3 * kCyclesPerAdcSample + chain_.lat_front_end + chain_.lat_carrier;
    long total = stimulus_config.total_bits;
    uint64_t end = start + static_cast<uint64_t>((total + options.onset_bits) * stimulus.bit_period());
    bool was_locked = false;
    bool reset_done = options.reset_at_bit < 0;
    bool check_relock = false;
    bool restart_done = options.restart_at_bit < 0;
    bool change_done = options.change_at_bit < 0;

    // Find the cycle of each event's boundary
    auto cycle_at = [&](long bit) {
      return bit < 0 ? uint64_t{0} : static_cast<uint64_t>(stimulus.boundary_time(bit) - time_offset_);
    };
    uint64_t restart_cycle = cycle_at(options.restart_at_bit);
    uint64_t reset_cycle = cycle_at(options.reset_at_bit);
    uint64_t change_cycle = cycle_at(options.change_at_bit);

    bool was_slaved = false;
    uint16_t watch_count = 0;
    int model_watch_seen = 0;
    long sample = 0;
    walk_at_bit_ = options.walk_at_bit;
    walk_bits_ = options.walk_bits;

    while (cycle_ < end) {
      long bit_now = stimulus.nearest_boundary(static_cast<double>(cycle_) + time_offset_);
      carrier_lock_ = options.carrier_lock_bit >= 0 && bit_now >= options.carrier_lock_bit &&
                      (options.carrier_unlock_bit < 0 || bit_now < options.carrier_unlock_bit ||
                       (options.carrier_relock_bit >= 0 && bit_now >= options.carrier_relock_bit));

      // Change the crossing offset while the strobe is slaved
      if (!change_done && cycle_ >= change_cycle) {
        result.model_watch_level = model->watch_level();
        dut_->crossing_offset_i = static_cast<uint16_t>(options.change_crossing_offset);
        model->set_delays(options.analog_delay, options.phase_delay, options.change_crossing_offset);
        change_done = true;
      }

      // Reset the unit alone in mid-traffic
      if (!reset_done && cycle_ >= reset_cycle) {
        dut_->rst_ni = 0;
        for (int i = 0; i < options.reset_cycles; ++i) {
          drive_sample(&stimulus, model.get(), first_valid, &sample, nullptr);
          tick();
          if (dut_->bit_valid_o) ++result.bits_in_reset;
        }
        dut_->rst_ni = 1;
        model = std::make_unique<qf::TimingModel>(model_config);
        result.lock_after_reset = dut_->lock_o;
        reset_done = true;
        check_relock = true;
        was_locked = false;
      }

      // Restart acquisition in mid-traffic, as at the end of a self-test
      if (!restart_done && cycle_ >= restart_cycle) {
        result.lock_before_restart = dut_->lock_o;
        result.model_watch_level = model->watch_level();
        model_watch_seen = 0;
        dut_->restart_i = 1;
        for (int i = 0; i < options.restart_cycles; ++i) {
          drive_sample(&stimulus, model.get(), first_valid, &sample, nullptr);
          tick();
          if (dut_->ev_lock_loss_o) ++result.loss_events;
        }
        dut_->restart_i = 0;
        model = std::make_unique<qf::TimingModel>(model_config);
        result.lock_after_restart = dut_->lock_o;
        restart_done = true;
        check_relock = true;
        was_locked = false;
      }

      qf::ModelBit model_bit;
      bool model_emitted = drive_sample(&stimulus, model.get(), first_valid, &sample, &model_bit);
      tick();
      if (model->watch_withdrawals() != model_watch_seen) result.model_watch_bits.push_back(bit_now);
      model_watch_seen = model->watch_withdrawals();

      if (model_emitted && model_bit.lock) {
        double antenna = model_bit.boundary_time - options.analog_delay - shift_at(options, stimulus, model_bit.boundary_time);
        long boundary = stimulus.nearest_boundary(antenna);
        if (boundary >= options.settle_bits) result.model_errors.push_back(antenna - stimulus.boundary_time(boundary));
      }
      if (model->lock() && result.model_lock_bit < 0) result.model_lock_bit = bit_now;

      // Compare each stamp with the true boundary at the antenna
      if (dut_->bit_valid_o) {
        double raw = static_cast<double>(dut_->bit_stamp_o) - chain_.lat_boundary;
        double antenna = raw - options.analog_delay - shift_at(options, stimulus, raw);
        BitRecord record;
        record.boundary = stimulus.nearest_boundary(antenna);
        record.error = antenna - stimulus.boundary_time(record.boundary);
        record.level = static_cast<int16_t>(dut_->bit_level_o);
        record.lock = dut_->bit_locked_o;
        result.bits.push_back(record);
      }
      if (dut_->coarse_valid_o && dut_->lock_o) {
        int delta = static_cast<int>(dut_->coarse_error_o & 0x7FFF);
        if (delta >= 0x4000) delta -= 0x8000;
        result.coarse_errors.push_back(delta * 40.0 / 32768.0);
      }
      if (dut_->lock_o && !was_locked) {
        ++result.lock_rises;
        if (result.lock_bit < 0) result.lock_bit = bit_now;
        if (check_relock && result.relock_bit < 0) result.relock_bit = bit_now;
      }
      if (dut_->lock_o && bit_now % 64 == 0) result.locked_quality.push_back(dut_->quality_o);
      if (dut_->slaved_o && !was_slaved) {
        ++result.slavings;
        if (result.slaved_bit < 0) result.slaved_bit = bit_now;
      }
      was_slaved = dut_->slaved_o;
      was_locked = dut_->lock_o;
      if (dut_->ev_lock_loss_o) ++result.loss_events;
      if (dut_->watch_count_o != watch_count) result.watch_bits.push_back(bit_now);
      watch_count = dut_->watch_count_o;
    }
    result.watch_count = dut_->watch_count_o;
    result.model_watch = model->watch_withdrawals();
    result.loss_count = dut_->lock_loss_count_o;
    result.quality = dut_->quality_o;
    return result;
  }

  // Check stamps, differential bits and levels of the locked bits
  void check_bits(const char* name, const RunResult& result, long from_bit, double amplitude,
                  const qf::TimingStimulus* stimulus, double tolerance) {
    int checked = 0;
    int stamp_faults = 0;
    int bit_faults = 0;
    int level_faults = 0;
    double worst = 0.0;
    const BitRecord* previous = nullptr;
    for (const BitRecord& record : result.bits) {
      if (record.lock && record.boundary >= from_bit) {
        ++checked;
        worst = std::max(worst, std::fabs(record.error));
        if (std::fabs(record.error) > tolerance && ++stamp_faults <= 4)
          checker_->progress("%s: boundary %ld stamped %+.2f ticks off", name, record.boundary, record.error);
        if (std::fabs(record.level) < 0.5 * amplitude) ++level_faults;
        if (previous != nullptr && previous->boundary + 1 == record.boundary) {
          bool reversal = (record.level < 0) != (previous->level < 0);
          if (reversal != (stimulus->bit_value(record.boundary) == 1)) ++bit_faults;
        }
      }
      previous = &record;
    }
    checker_->progress("%s: %d locked bits, worst stamp error %.2f ticks", name, checked, worst);
    checker_->check(checked > 50, "%s: only %d locked bits", name, checked);
    checker_->check(stamp_faults == 0, "%s: %d stamps off by more than %.1f ticks", name, stamp_faults, tolerance);
    checker_->check(bit_faults == 0, "%s: %d differential bit errors", name, bit_faults);
    checker_->check(level_faults == 0, "%s: %d soft bits below half amplitude", name, level_faults);
  }

 private:
  // Stamp shift that the crossing offset in force gives a boundary near the given time. A change
  // of the offset reaches the bits that open after it.
  static double shift_at(const RunOptions& options, const qf::TimingStimulus& stimulus, double time) {
    if (options.change_at_bit < 0) return options.expected_shift;
    return time < stimulus.boundary_time(options.change_at_bit) ? options.expected_shift : options.change_shift;
  }

  bool drive_sample(qf::TimingStimulus* stimulus, qf::TimingModel* model, uint64_t first_valid, long* sample,
                    qf::ModelBit* model_bit) {
    bool emitted = false;
    dut_->ref_valid_i = 0;
    if (cycle_ >= first_valid && (cycle_ - first_valid) % kCyclesPerIqSample == 0) {
      double capture = static_cast<double>(cycle_ - chain_.lat_front_end - chain_.lat_carrier) + time_offset_;
      qf::RefSample ref = stimulus->next(capture);

      // Walk the reference against the carrier, as a cycle slip of the carrier loop does, and turn
      // the derotated sample with it
      if (walk_at_bit_ >= 0) {
        double bits = (capture - stimulus->boundary_time(walk_at_bit_)) / stimulus->bit_period();
        double walk = kPi * std::clamp(bits / walk_bits_, 0.0, 1.0);
        std::complex<double> turned = std::complex<double>(ref.i, ref.q) * std::polar(1.0, -walk);
        ref.i = static_cast<int16_t>(std::clamp(std::lround(turned.real()), -32768L, 32767L));
        ref.q = static_cast<int16_t>(std::clamp(std::lround(turned.imag()), -32768L, 32767L));
        ref.phase = static_cast<uint16_t>(ref.phase + std::lround(walk * 32768.0 / kPi));
        ref.phase_rad = ref.phase * kPi / 32768.0;
      }
      dut_->ref_valid_i = 1;
      dut_->ref_i_i = ref.i;
      dut_->ref_q_i = ref.q;
      dut_->ref_phase_i = ref.phase;
      dut_->carrier_lock_i = carrier_lock_;
      qf::ModelBit scratch;
      emitted = model->step(ref.i, ref.q, ref.phase_rad, ref.centre_time, model_bit ? model_bit : &scratch,
                            carrier_lock_) &&
                model_bit != nullptr;
      ++*sample;
    }
    return emitted;
  }

  void tick() {
    dut_->time_i = cycle_ + time_offset_;
    dut_->eval();
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
    ++cycle_;
  }

  std::unique_ptr<Vtb_timing_top> dut_;
  qf::Checker* checker_;
  qf::ChainConstants chain_;
  qf::TimingModelConfig config_;
  uint64_t cycle_ = 0;
  uint64_t time_offset_ = 0x1234'5678'9ABCull;
  bool carrier_lock_ = false;
  long walk_at_bit_ = -1;
  double walk_bits_ = 32.0;
};

qf::TimingStimulusConfig clean_stimulus(double position, double offset_hz, long bits, uint64_t seed) {
  qf::TimingStimulusConfig config;
  config.first_boundary = 4.0 * 640.0 + position;
  config.offset_hz = offset_hz;
  config.total_bits = bits;
  config.seed = seed;
  return config;
}

// Put the stimulus behind an analog path and give the unit the same delays
void set_path(qf::TimingStimulusConfig* config, RunOptions* options, int group, int phase, int envelope = -1,
              int crossing_offset = 0) {
  config->group_delay = group;
  config->phase_delay = phase;
  config->envelope_delay = envelope;
  options->analog_delay = group;
  options->phase_delay = phase;
  options->crossing_offset = crossing_offset;
}

// Receive winding at Q = 4 with its crossing offset of 31 ticks, which is set to 0 at the given
// bit. The stamps after the change move by -40 ticks.
RunOptions winding_offset_change(qf::TimingStimulusConfig* config, long change_at_bit) {
  RunOptions options;
  set_path(config, &options, 102, 0, 71, 31);
  options.settle_bits = kSyncFirstBit;
  options.change_at_bit = change_at_bit;
  options.change_crossing_offset = 0;
  options.change_shift = -40.0;
  return options;
}

// Check that the model's locked stamps exist and lie within a tick
void check_model_stamps(const char* name, const RunResult& result) {
  g_checker->check(!result.model_errors.empty() && max_abs(result.model_errors) <= 1.0,
                   "%s: model stamp error %.2f ticks", name, max_abs(result.model_errors));
}

// Check the watch after a walk against the model and the bound: the unit and the model withdraw
// the same number of times at about the same bits, and no locked stamp lies a candidate off more
// than the bound in reversals on air after the first one, counted from the given bit at the latest
void check_watch(const char* name, const RunResult& result, const qf::TimingStimulus& stimulus, long from_bit,
                 bool expect_watch) {
  qf::Checker& checker = *g_checker;
  long first_off = -1;
  long last_off = -1;
  long locked_off = 0;
  for (const BitRecord& record : result.bits) {
    if (!record.lock || record.boundary < from_bit || std::fabs(record.error) <= kCandidateTicks) continue;
    if (first_off < 0) first_off = record.boundary;
    last_off = record.boundary;
    ++locked_off;
  }
  long reversals = 0;
  for (long bit = std::max(first_off, from_bit); first_off >= 0 && bit <= last_off; ++bit)
    reversals += stimulus.bit_value(bit);
  std::string unit_bits;
  std::string model_bits;
  for (long bit : result.watch_bits) unit_bits += " " + std::to_string(bit);
  for (long bit : result.model_watch_bits) model_bits += " " + std::to_string(bit);
  checker.progress("%s: %ld locked stamps a candidate off, from bit %ld to %ld (%ld reversals on air); watch count "
                   "%u at bits%s, model %d at bits%s", name, locked_off, first_off, last_off, reversals,
                   result.watch_count, unit_bits.c_str(), result.model_watch, model_bits.c_str());
  checker.check(reversals <= kWatchBoundReversals, "%s: locked stamps off over %ld reversals, bound %ld", name,
                reversals, kWatchBoundReversals);
  checker.check(result.watch_count == result.model_watch, "%s: watch count %u, model %d", name, result.watch_count,
                result.model_watch);
  if (expect_watch) checker.check(result.watch_count >= 1, "%s: no withdrawal by the watch", name);
  bool near = result.watch_bits.size() == result.model_watch_bits.size();
  for (size_t index = 0; near && index < result.watch_bits.size(); ++index)
    near = std::labs(result.watch_bits[index] - result.model_watch_bits[index]) <= 2;
  checker.check(near, "%s: the unit's withdrawals by the watch are not within two bits of the model's", name);
}

}  // namespace

int main(int argc, char** argv) {
  VerilatedContext context;
  context.commandArgs(argc, argv);
  qf::Checker checker("timing");
  g_checker = &checker;
  uint64_t seed = qf::plusarg(argc, argv, "seed", 1);
  std::mt19937_64 rng(seed);
  Bench bench(&context, &checker);
  const qf::ChainConstants& chain = bench.chain();
  checker.progress("FirTaps %d, LatFrontEnd %d, LatCarrier %d, LatBoundary %d", chain.fir_taps,
                   chain.lat_front_end, chain.lat_carrier, chain.lat_boundary);
  RunOptions plain;

  // Noise-free boundaries at sub-sample positions over one ADC sample
  {
    std::vector<double> all_errors;
    for (int step = 0; step < 10; ++step) {
      double position = step * 1.03 + 0.11;
      auto config = clean_stimulus(position, 0.0, 200, seed + step);
      qf::TimingStimulus reference(config, chain);
      RunResult result = bench.run(config, plain);
      char name[64];
      snprintf(name, sizeof name, "position %.2f ticks", position);
      bench.check_bits(name, result, 0, config.amplitude, &reference, 1.0);
      for (const BitRecord& record : result.bits)
        if (record.lock) all_errors.push_back(record.error);
      checker.check(result.lock_bit >= 0 && result.lock_bit <= 96, "%s: timing lock at bit %ld", name,
                    result.lock_bit);
      checker.check(max_abs(result.model_errors) <= 1.0, "%s: model stamp error %.2f ticks", name,
                    max_abs(result.model_errors));
    }
    checker.progress("sub-sample sweep: stamp error mean %.3f, rms %.3f, worst %.3f ticks", mean(all_errors),
                     rms(all_errors), max_abs(all_errors));
  }

  // Bit-rate offsets must leave no steady-state error
  {
    double zero_mean = 0.0;
    for (double offset : {0.0, 5000.0, -5000.0}) {
      auto config = clean_stimulus(3.3, offset, 700, seed + 20);
      qf::TimingStimulus reference(config, chain);
      RunResult result = bench.run(config, plain);
      char name[64];
      snprintf(name, sizeof name, "offset %+.0f Hz", offset);
      bench.check_bits(name, result, kSyncFirstBit, config.amplitude, &reference, 1.0);
      std::vector<double> late(result.coarse_errors.begin() + result.coarse_errors.size() / 2,
                               result.coarse_errors.end());
      double late_mean = mean(late);
      if (offset == 0.0) zero_mean = late_mean;
      checker.progress("%s: crossing estimate minus stamp, last half: mean %.3f, rms %.3f ticks, losses %d", name,
                       late_mean, rms(late), result.loss_events);
      checker.check(late.size() > 100, "%s: %zu steady-state bits", name, late.size());
      checker.check(std::fabs(late_mean - zero_mean) < 1.0, "%s: steady-state shift %.3f ticks", name,
                    late_mean - zero_mean);
      checker.check(result.loss_events == 0, "%s: %d lock losses", name, result.loss_events);
    }
  }

  // Group delay differs from carrier phase delay
  {
    struct DelayCase {
      int group;
      int phase;
    };
    for (DelayCase delay : {DelayCase{102, 0}, DelayCase{57, 57}, DelayCase{102, 40}, DelayCase{330, 13}}) {
      auto config = clean_stimulus(6.1, 2500.0, 250, seed + 30);
      RunOptions options;
      set_path(&config, &options, delay.group, delay.phase);
      qf::TimingStimulus reference(config, chain);
      RunResult result = bench.run(config, options);
      char name[64];
      snprintf(name, sizeof name, "group %d phase %d ticks", delay.group, delay.phase);
      bench.check_bits(name, result, kSyncFirstBit, config.amplitude, &reference, 1.0);
    }
  }

  // Envelope crossings away from the group delay, with and without the crossing offset
  {
    struct CrossingCase {
      int group;
      int phase;
      int envelope;
      int offset;
      double shift;
    };
    for (CrossingCase crossing : {CrossingCase{102, 0, 71, 31, 0.0}, CrossingCase{102, 0, 71, 0, -40.0},
                                  CrossingCase{330, 13, 185, 145, 0.0}, CrossingCase{40, 0, 113, -73, 0.0},
                                  CrossingCase{57, 57, 57, 32767, 32760.0}, CrossingCase{57, 57, 57, -32768, -32760.0}}) {
      auto config = clean_stimulus(5.4, -2500.0, 250, seed + 35);
      RunOptions options;
      set_path(&config, &options, crossing.group, crossing.phase, crossing.envelope, crossing.offset);
      qf::TimingStimulus reference(config, chain);
      options.expected_shift = crossing.shift;
      options.settle_bits = kSyncFirstBit;
      RunResult result = bench.run(config, options);
      char name[96];
      snprintf(name, sizeof name, "envelope %d group %d crossing offset %d, stamps moved %+.0f ticks", crossing.envelope,
               crossing.group, crossing.offset, crossing.shift);
      bench.check_bits(name, result, kSyncFirstBit, config.amplitude, &reference, 1.0);
      check_model_stamps(name, result);
    }
  }

  // Crossing offset changed while the strobe is slaved. The strobe moves to the nearest candidate
  // of the new grid and confirms it again, so the later stamps move by the shift the new offset
  // gives, and no locked stamp lies between the two grids.
  {
    auto config = clean_stimulus(5.4, 2500.0, 500, seed + 38);
    RunOptions options = winding_offset_change(&config, 200);
    qf::TimingStimulus reference(config, chain);
    RunResult result = bench.run(config, options);
    long before = 0;
    long after = 0;
    for (const BitRecord& record : result.bits) {
      if (!record.lock) continue;
      before += record.boundary < options.change_at_bit;
      after += record.boundary >= options.change_at_bit;
    }
    checker.progress("crossing offset 31 to 0 at bit 200 while slaved (slaved at bit %ld): %ld locked stamps before, "
                     "%ld after the change",
                     result.slaved_bit, before, after);
    bench.check_bits("crossing offset changed while slaved", result, kSyncFirstBit, config.amplitude, &reference, 1.0);
    checker.check(result.slaved_bit >= 0 && result.slaved_bit < options.change_at_bit,
                  "crossing offset change: slaved at bit %ld", result.slaved_bit);
    checker.check(before > 50 && after > 100, "crossing offset change: %ld locked stamps before and %ld after", before,
                  after);
    check_model_stamps("crossing offset change", result);
  }

  // Carrier lock dropped for 50 bits while slaved. The crossing loop takes the strobe from where it
  // stands, and the strobe is slaved and confirmed again when the carrier loop locks again.
  {
    auto config = clean_stimulus(7.7, -5000.0, 500, seed + 45);
    qf::TimingStimulus reference(config, chain);
    RunOptions options;
    options.carrier_unlock_bit = 200;
    options.carrier_relock_bit = 250;
    RunResult result = bench.run(config, options);
    long steps = 0;
    long after = 0;
    for (size_t index = 1; index < result.bits.size(); ++index) {
      steps += result.bits[index].boundary != result.bits[index - 1].boundary + 1;
      after += result.bits[index].lock && result.bits[index].boundary >= 250;
    }
    checker.progress("carrier lock dropped from bit 200 to 250: slaved %d times, %ld locked stamps after bit 250, %ld "
                     "dropped or repeated bits, %d lock losses",
                     result.slavings, after, steps, result.loss_events);
    bench.check_bits("carrier lock dropped and regained", result, kSyncFirstBit, config.amplitude, &reference, 1.0);
    checker.check(result.slavings == 2, "carrier lock dropped: slaved %d times", result.slavings);
    checker.check(after > 150, "carrier lock dropped: %ld locked stamps after bit 250", after);
    checker.check(steps == 0, "carrier lock dropped: %ld dropped or repeated bits", steps);
    checker.check(result.loss_events == 0, "carrier lock dropped: %d timing lock losses", result.loss_events);
  }

  // All-zero data after the preamble sends no reversal, so no move window may move the slaved
  // strobe. Eight moves would take it half a bit off and drop or repeat a bit.
  {
    auto config = clean_stimulus(3.6, -5000.0, 2400, seed + 47);
    config.zero_data = true;
    RunResult result = bench.run(config, plain);
    long steps = 0;
    long after_preamble = 0;
    for (size_t index = 1; index < result.bits.size(); ++index) {
      if (result.bits[index].boundary <= kSyncFirstBit) continue;
      ++after_preamble;
      steps += result.bits[index].boundary != result.bits[index - 1].boundary + 1;
    }
    checker.progress("all-zero data: slaved %d times, %ld bits after the preamble, %ld dropped or repeated bits",
                     result.slavings, after_preamble, steps);
    checker.check(result.slavings == 1, "all-zero data: slaved %d times", result.slavings);
    checker.check(after_preamble > 2000, "all-zero data: only %ld bits after the preamble", after_preamble);
    checker.check(steps == 0, "all-zero data: %ld dropped or repeated bits", steps);
  }

  // A walk of the reference by half a turn over 32 bits, too slow for the departure, moves the
  // slaved strobe a sample off the boundaries. The watch must clear the mark within its bound in
  // reversals, as the model does, and the strobe must come back and be confirmed again.
  {
    auto config = clean_stimulus(4.9, -5000.0, 900, seed + 80);
    qf::TimingStimulus reference(config, chain);
    RunOptions options;
    options.walk_at_bit = 300;
    RunResult result = bench.run(config, options);
    check_watch("walk over 32 bits", result, reference, 300, true);
    bench.check_bits("walk over 32 bits, after the return", result, 700, config.amplitude, &reference, 1.0);
  }

  // The same walk inside a run of zeros. No reversal reaches the watch until the data returns, and
  // the mark is then cleared within the bound counted from there. The move window's gate reaches
  // the same limit at about the same reversal and acts first, as the model shows.
  {
    auto config = clean_stimulus(2.3, 5000.0, 1300, seed + 81);
    config.zero_first = 250;
    config.zero_last = 650;
    qf::TimingStimulus reference(config, chain);
    RunOptions options;
    options.walk_at_bit = 350;
    RunResult result = bench.run(config, options);
    long early = 0;
    long stale = 0;
    for (long bit : result.watch_bits) early += bit <= config.zero_last;
    for (const BitRecord& record : result.bits)
      stale += record.lock && record.boundary <= config.zero_last && std::fabs(record.error) > kCandidateTicks;
    checker.progress("walk in zeros: %ld locked stamps a candidate off before the data returns", stale);
    checker.check(early == 0, "walk in zeros: %ld withdrawals by the watch before the data returns", early);
    check_watch("walk in zeros", result, reference, config.zero_last + 1, false);
    bench.check_bits("walk in zeros, after the return", result, 1100, config.amplitude, &reference, 1.0);
  }

  // A restart while the watch sums rise clears them, and no withdrawal by the watch is counted
  {
    auto config = clean_stimulus(6.1, 5000.0, 700, seed + 82);
    qf::TimingStimulus reference(config, chain);
    RunOptions options;
    options.walk_at_bit = 300;
    options.restart_at_bit = 322;
    RunResult result = bench.run(config, options);
    checker.progress("restart during a walk: model watch sum %.0f at the restart, unit watch count %u", 
                     result.model_watch_level, result.watch_count);
    checker.check(result.model_watch_level > 0.0, "restart during a walk: the model's watch sums are zero");
    checker.check(result.watch_count == 0 && result.model_watch == 0,
                  "restart during a walk: watch count %u, model %d", result.watch_count, result.model_watch);
    bench.check_bits("restart during a walk", result, 450, config.amplitude, &reference, 1.0);
  }

  // A change of the crossing offset while the watch sums rise withdraws the confirmation and clears
  // them, and the strobe is confirmed again on the new grid
  {
    auto config = clean_stimulus(5.4, 2500.0, 900, seed + 83);
    RunOptions options = winding_offset_change(&config, 322);
    options.walk_at_bit = 300;
    qf::TimingStimulus reference(config, chain);
    RunResult result = bench.run(config, options);
    checker.progress("delay change during a walk: model watch sum %.0f at the change", result.model_watch_level);
    checker.check(result.model_watch_level > 0.0, "delay change during a walk: the model's watch sums are zero");
    check_watch("delay change during a walk", result, reference, 300, false);
    bench.check_bits("delay change during a walk, after the return", result, 700, config.amplitude, &reference, 1.0);
  }

  // Quality of a clean lock and of noise alone
  {
    auto config = clean_stimulus(1.7, 0.0, 300, seed + 40);
    RunResult result = bench.run(config, plain);
    uint16_t worst = 0;
    for (uint16_t quality : result.locked_quality) worst = std::max(worst, quality);
    checker.progress("clean quality while locked: worst %u (1/256 sample)", worst);
    checker.check(!result.locked_quality.empty() && worst <= 32, "clean quality %u", worst);

    auto noise = clean_stimulus(0.0, 0.0, 300, seed + 41);
    noise.amplitude = 3000.0;
    noise.noise = true;
    noise.eb_n0_db = 12.0;
    noise.fade_bit = 0;
    RunOptions silent;
    silent.carrier_lock_bit = -1;
    RunResult quiet = bench.run(noise, silent);
    checker.progress("noise alone: lock rises %d, last quality %u", quiet.lock_rises, quiet.quality);
    checker.check(quiet.lock_rises == 0, "noise alone locked %d times", quiet.lock_rises);
  }

  // Reset in mid-traffic
  {
    auto config = clean_stimulus(8.2, -5000.0, 400, seed + 50);
    qf::TimingStimulus reference(config, chain);
    RunOptions options;
    options.reset_at_bit = 180;
    options.reset_cycles = 53;
    RunResult result = bench.run(config, options);
    checker.progress("reset at bit 180: relock at bit %ld, %d bits during reset", result.relock_bit,
                     result.bits_in_reset);
    checker.check(result.bits_in_reset == 0, "bits during reset %d", result.bits_in_reset);
    checker.check(!result.lock_after_reset, "lock held through reset");
    checker.check(result.relock_bit > 180 && result.relock_bit <= 180 + 96, "relock at bit %ld",
                  result.relock_bit);
    checker.check(result.loss_count == 0, "loss count %u after reset", result.loss_count);
    bench.check_bits("after reset", result, 181, config.amplitude, &reference, 1.0);
  }

  // Restart in mid-traffic, held for one cycle and for several samples
  for (int cycles : {1, 130}) {
    auto config = clean_stimulus(6.1, 5000.0, 400, seed + 55 + cycles);
    qf::TimingStimulus reference(config, chain);
    RunOptions options;
    options.restart_at_bit = 180;
    options.restart_cycles = cycles;
    RunResult result = bench.run(config, options);
    checker.progress("restart at bit 180 for %d cycles: relock at bit %ld, loss events %d, loss count %u", cycles,
                     result.relock_bit, result.loss_events, result.loss_count);
    checker.check(result.lock_before_restart, "restart for %d cycles: not locked before the restart", cycles);
    checker.check(!result.lock_after_restart, "restart for %d cycles: lock held through the restart", cycles);
    checker.check(result.relock_bit > 180 && result.relock_bit <= 180 + 96, "restart for %d cycles: relock at bit %ld",
                  cycles, result.relock_bit);
    checker.check(result.loss_events == 0 && result.loss_count == 0,
                  "restart for %d cycles: loss events %d, loss count %u", cycles, result.loss_events,
                  result.loss_count);
    bench.check_bits("after restart", result, 181, config.amplitude, &reference, 1.0);
  }

  // Lock loss when the field goes, which takes up to two exit windows of 256 bits
  {
    auto config = clean_stimulus(4.4, 5000.0, 1000, seed + 60);
    config.noise = true;
    config.eb_n0_db = 20.0;
    config.fade_bit = 200;
    RunOptions options;
    options.carrier_unlock_bit = 200 + 64;
    RunResult result = bench.run(config, options);
    checker.progress("fade after bit 200: lock rises %d, loss events %d, loss count %u", result.lock_rises,
                     result.loss_events, result.loss_count);
    checker.check(result.lock_rises == 1 && result.loss_events == 1 && result.loss_count == 1,
                  "fade: rises %d, events %d, count %u", result.lock_rises, result.loss_events, result.loss_count);
  }

  // Stamp jitter at 12 dB with the largest carrier offsets
  {
    for (double offset : {5000.0, -5000.0}) {
      auto config = clean_stimulus(2.9, offset, 1600, seed + 70 + (offset > 0));
      config.noise = true;
      config.eb_n0_db = 12.0;
      RunOptions options;
      options.settle_bits = 100;
      RunResult result = bench.run(config, options);
      std::vector<double> errors;
      for (const BitRecord& record : result.bits)
        if (record.lock && record.boundary >= options.settle_bits) errors.push_back(record.error);
      double unit_rms = rms(errors) / kTicksPerNs;
      double model_rms = rms(result.model_errors) / kTicksPerNs;
      double quality = 0.0;
      for (uint16_t value : result.locked_quality) quality += value;
      if (!result.locked_quality.empty()) quality /= result.locked_quality.size();
      checker.progress("12 dB %+.0f Hz: %zu stamps, rms %.2f ns (model %.2f ns), worst %.1f ns, losses %d, "
                       "mean quality %.0f", offset, errors.size(), unit_rms, model_rms,
                       max_abs(errors) / kTicksPerNs, result.loss_events, quality);
      checker.check(errors.size() > 1000, "12 dB: only %zu locked stamps", errors.size());
      checker.check(rms(errors) <= kTargetRmsTicks, "12 dB %+.0f Hz: stamp rms %.2f ns over 25 ns", offset, unit_rms);
      checker.check(result.loss_events == 0, "12 dB %+.0f Hz: %d lock losses", offset, result.loss_events);
    }
  }

  // Acquisition at 10 dB from field onset
  {
    int passages = 20;
    int in_time = 0;
    int model_in_time = 0;
    std::vector<double> lock_bits;
    for (int passage = 0; passage < passages; ++passage) {
      std::uniform_real_distribution<double> position(0.0, 40.0);
      std::uniform_real_distribution<double> offset(-5000.0, 5000.0);
      auto config = clean_stimulus(position(rng), offset(rng), 110, seed + 100 + passage);
      config.noise = true;
      config.eb_n0_db = 10.0;
      RunOptions options;
      options.onset_bits = 12.0;
      config.first_boundary += 8.0 * 640.0;
      RunResult result = bench.run(config, options);
      if (result.lock_bit >= 0 && result.lock_bit <= 96) ++in_time;
      if (result.model_lock_bit >= 0 && result.model_lock_bit <= 96) ++model_in_time;
      lock_bits.push_back(result.lock_bit);
    }
    std::sort(lock_bits.begin(), lock_bits.end());
    checker.progress("10 dB acquisition: %d of %d passages locked within 96 bits (model %d), median bit %.0f, "
                     "slowest %.0f",
                     in_time, passages, model_in_time, lock_bits[passages / 2], lock_bits.back());
    checker.check(in_time * 100 >= 95 * passages, "10 dB acquisition: %d of %d in time", in_time, passages);
  }

  return checker.finish();
}
