// Slaved bit strobe study

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "carrier_model.h"
#include "frontend_model.h"
#include "stim/stim.h"
#include "tb_check.h"
#include "timing_model.h"

using namespace qf;

namespace {

constexpr int kChannels = 3;
constexpr int kCyclesPerAdcSample = 10;
constexpr double kCentreLagTicks = kCyclesPerAdcSample * (kFirTaps - 1) / 2.0;
constexpr unsigned kDcShift = 10;
constexpr unsigned kGain = 0x100;
constexpr double kCandidateTicks = 20.0;
constexpr double kWindingGroupNs = 102.0 * stim::kTickNs;
constexpr long kDisplaceTailBits = 1024;

struct Options {
  double ebn0_db = 6.2;
  double offset_hz = 5000.0;
  long bits = 8000;
  bool winding = false;
  bool slave = true;
  int move_window_log2 = 7;
  int move_margin = 8;
  double departure_limit = 4.0;
  double drift_limit = 0.0;
  double slow_limit = 0.0;
  int slow_shift = 10;
  long displace_every = 0;  // bits between forced one-sample displacements, 0 for none
  long walk_every = 0;      // bits between walks of the reference by half a turn, 0 for none
  double walk_bits = 4.0;   // length of each walk in bits
  long walk_first = 600;    // bits before the first walk
  long ramp_every = 0;      // bits between carrier phase ramps over one bit, 0 for none
  double ramp_degrees = 135.0;
  std::vector<double> step_bits;  // carrier 180 degree steps, in bits from the first boundary
  uint64_t seed = 1;
};

struct Tally {
  long locked_bits = 0;
  long decided = 0;
  long errors = 0;
  long slips = 0;
  long stamps = 0;
  long candidate_errors = 0;
  long displaced_errors = 0;  // locked stamps off after a forced displacement, which bypasses the reference
  long windows_right = 0;
  long false_moves = 0;
  std::vector<double> side_margin;  // larger gate sum per counted reversal, 1/64 amplitude, right candidate
  long confirmations = 0;
  long confirm_moves = 0;
  std::vector<double> confirm_mean;  // mean crossing error of each confirmation window, units
  long displacements = 0;
  long corrected = 0;
  long wrong_first_moves = 0;
  std::vector<double> correction_bits;
  long step_errors = 0;
  long step_slips = 0;
  long lock_losses = 0;
  long carrier_losses = 0;
  long gate_withdrawals = 0;
  long move_withdrawals = 0;
  long departure_withdrawals = 0;
  long withdrawals_right = 0;  // gate and departure withdrawals with the last locked stamp on its candidate
  std::vector<double> confirm_delay;  // bits from slaving to the first locked stamp
};

// One channel from ADC codes through the front end, carrier loop and symbol timing models
class Channel {
 public:
  Channel(const TimingModelConfig& config, double delay_ticks)
      : carrier_(carrier_reset_settings()), timing_(config), delay_ticks_(delay_ticks) {
    carrier_.reset();
  }

  void adc(const stim::Generator& generator, const Options& options, int code, uint64_t tick, Tally* tally) {
    FrontendSample sample;
    if (!frontend_.push(code, kDcShift, kGain, &sample)) return;
    CarrierOutput ref = carrier_.step(Complex(sample.i, sample.q));
    if (ref.lock_loss) ++tally->carrier_losses;

    // Walk the reference by half a turn against the carrier, as a cycle slip of the carrier loop
    // does, and turn the derotated sample with it
    if (options.walk_every > 0) {
      double bit_now = samples_ / 16.0 - options.walk_first;
      if (bit_now > 0.0) {
        long walks = static_cast<long>(bit_now / options.walk_every);
        double part = std::min((bit_now - walks * options.walk_every) / options.walk_bits, 1.0);
        double walk = 3.14159265358979323846 * (walks + part);
        ref.derotated *= std::polar(1.0, -walk);
        ref.reference_cycles += walk / (2.0 * 3.14159265358979323846);
      }
    }
    ++samples_;
    double centre = static_cast<double>(tick) - kCentreLagTicks;
    ModelBit bit;
    bool was_locked = timing_.lock();
    int gate_before = timing_.gate_withdrawals();
    int departure_before = timing_.departure_withdrawals();
    int move_before = timing_.move_withdrawals();
    int slavings_before = timing_.slavings();
    bool emitted = timing_.step(ref.derotated.real(), ref.derotated.imag(),
                                2.0 * 3.14159265358979323846 * ref.reference_cycles, centre, &bit, ref.lock);
    if (was_locked && !timing_.lock()) ++tally->lock_losses;

    // Count the withdrawals, and those made while the last locked stamp lay on its candidate
    int gate = timing_.gate_withdrawals() - gate_before;
    int departure = timing_.departure_withdrawals() - departure_before;
    tally->gate_withdrawals += gate;
    tally->departure_withdrawals += departure;
    tally->move_withdrawals += timing_.move_withdrawals() - move_before;
    if (right_ && !displaced_) tally->withdrawals_right += gate + departure;
    if (timing_.slavings() != slavings_before) {
      slaved_bit_ = bits_seen_;
      awaiting_lock_ = true;
    }

    // Judge the move windows closed on the right candidate
    for (const MoveWindow& window : timing_.take_move_windows()) {
      if (window.confirm) {
        ++tally->confirmations;
        tally->confirm_moves += window.direction != 0;
        tally->confirm_mean.push_back(window.crossing_mean);
        continue;
      }
      if (!timing_.lock() || !right_ || displaced_) {
        if (displaced_ && window.direction != 0) {
          if (window.direction == displaced_) {
            ++tally->corrected;
            tally->correction_bits.push_back(static_cast<double>(bits_seen_ - displaced_bit_));
          } else {
            ++tally->wrong_first_moves;
          }
          displaced_ = 0;
        }
        continue;
      }
      ++tally->windows_right;
      double larger = std::max(window.late_score, window.early_score);
      tally->side_margin.push_back(window.amplitude_sum > 0.0 ? 64.0 * larger / window.amplitude_sum : 0.0);
      tally->false_moves += window.direction != 0;
    }
    if (!emitted) return;
    ++bits_seen_;

    // Place the bit on air and check its stamp
    double antenna_ticks = bit.boundary_time - delay_ticks_;
    double boundary_ns = generator.boundary_ns(0);
    double period_ns = generator.bit_period_ns();
    long index = std::lround((antenna_ticks * stim::kTickNs - boundary_ns) / period_ns);
    double stamp_error = antenna_ticks - generator.boundary_ns(index) / stim::kTickNs;
    bool locked = bit.lock;
    if (locked && awaiting_lock_) {
      tally->confirm_delay.push_back(static_cast<double>(bits_seen_ - slaved_bit_));
      awaiting_lock_ = false;
    }
    if (locked) {
      ++tally->stamps;
      right_ = std::fabs(stamp_error) <= kCandidateTicks;
      // The bit emitted now was stamped at the strobe before, so a displacement ended by a move
      // since then still counts as displaced
      if (displaced_ || displaced_at_last_bit_) {
        tally->displaced_errors += !right_;
      } else {
        tally->candidate_errors += !right_;
      }
      if (!right_ && std::getenv("STROBE_TRACE"))
        std::printf("candidate error bit %ld stamp error %.1f ticks slaved %d moves %d slavings %d\n", index,
                    stamp_error, timing_.slaved(), timing_.moves(), timing_.slavings());
    }

    // Decode differentially against the bits on air
    bool near_step = false;
    for (double step : options.step_bits) near_step = near_step || (index >= step - 1 && index <= step + 2);
    if (locked && have_last_) {
      ++tally->locked_bits;
      if (index != last_index_ + 1) {
        ++tally->slips;
        tally->step_slips += near_step;
      } else if (index > stim::kPreambleBits) {
        bool decision = (bit.level < 0.0) != (last_level_ < 0.0);
        bool wrong = decision != (generator.bit_value(index) != 0);
        ++tally->decided;
        tally->errors += wrong;
        tally->step_errors += wrong && near_step;
      }
    }
    last_index_ = index;
    last_level_ = bit.level;
    have_last_ = true;

    // Displace the strobe by one sample from time to time, on the right candidate only, and not so
    // late in the run that the gate has no time to move it back
    if (options.displace_every > 0 && locked && right_ && !displaced_ && bits_seen_ >= next_displace_ &&
        bits_seen_ + kDisplaceTailBits < options.bits) {
      int direction = (displacements_++ % 2 == 0) ? 1 : -1;
      // A strobe moved 16 units ahead must move later to recover
      timing_.displace(16.0 * direction);
      displaced_ = direction;
      displaced_bit_ = bits_seen_;
      ++tally->displacements;
      next_displace_ = bits_seen_ + options.displace_every;
    }
    if (displaced_ && bits_seen_ - displaced_bit_ > 2048) {
      if (std::getenv("STROBE_TRACE"))
        std::printf("displacement at bit %ld by %d not moved back, slaved %d, moves %d\n", displaced_bit_, displaced_,
                    timing_.slaved(), timing_.moves());
      displaced_ = 0;
    }
    displaced_at_last_bit_ = displaced_ != 0;
  }

 private:
  FrontendModel frontend_;
  CarrierModel carrier_;
  TimingModel timing_;
  double delay_ticks_;
  bool right_ = false;
  bool have_last_ = false;
  long last_index_ = 0;
  double last_level_ = 0.0;
  long bits_seen_ = 0;
  long next_displace_ = 400;
  int displaced_ = 0;
  long displaced_bit_ = 0;
  int displacements_ = 0;
  long slaved_bit_ = 0;
  long samples_ = 0;
  bool awaiting_lock_ = false;
  bool displaced_at_last_bit_ = false;
};

stim::AnalogPath winding_path() {
  double quality = 3.14159265358979323846 * stim::kCarrierHz * kWindingGroupNs * 1e-9;
  return stim::AnalogPath::butterworth_with_winding(0, 11.0e6, quality);
}

Tally run(const Options& options) {
  std::mt19937_64 rng(options.seed);
  stim::Setup setup;
  setup.telegrams.push_back(stim::random_payload(rng));
  setup.telegrams.push_back(stim::random_payload(rng));
  setup.carrier_offset_hz = options.offset_hz;
  setup.linewidth_hz = 10.0;
  setup.start_ns = 20000.0 + std::uniform_real_distribution<double>(0.0, 2000.0)(rng);
  double sigma_per_amplitude = std::sqrt(16.0 / std::pow(10.0, options.ebn0_db / 10.0));
  double amplitude = (stim::kAdcMax + 1) / (1.0 + 4.5 * sigma_per_amplitude);
  for (int c = 0; c < kChannels; ++c) {
    setup.channel[c].amplitude = amplitude * (1.0 - 0.1 * c);
    setup.channel[c].delay_ns = 5.0 + 3.0 * c;
    setup.channel[c].dc_offset = 3.0 - 2.0 * c;
    setup.channel[c].noise = true;
    setup.channel[c].ebn0_db = options.ebn0_db;
    if (options.winding) setup.path[c] = winding_path();
  }
  setup.seed = rng();
  stim::Generator probe(setup);
  for (int c = 0; c < kChannels; ++c)
    for (double step : options.step_bits)
      setup.channel[c].phase_steps_ns.push_back(probe.boundary_ns(0) + step * probe.bit_period_ns() +
                                                (0.2 + 0.15 * c) * probe.bit_period_ns());

  // Ramp the carrier phase over one bit from time to time, with alternating signs
  if (options.ramp_every > 0) {
    double period = probe.bit_period_ns();
    for (long bit = options.walk_first, count = 0; bit + 64 < options.bits; bit += options.ramp_every, ++count)
      setup.phase_ramps.push_back(
          {probe.boundary_ns(0) + bit * period, period, (count % 2 == 0 ? 1.0 : -1.0) * options.ramp_degrees});
  }

  stim::Generator generator(setup);
  std::vector<Channel> channels;
  for (int c = 0; c < kChannels; ++c) {
    const stim::AnalogPath& path = setup.path[c];
    double group_ns = setup.channel[c].delay_ns + path.group_delay_ns(stim::kCarrierHz);
    double phase_ns = setup.channel[c].delay_ns + path.phase_delay_ns(stim::kCarrierHz);
    TimingModelConfig config;
    config.fir_taps = kFirTaps;
    config.slave = options.slave;
    config.far_exit = true;
    config.move_window_log2 = options.move_window_log2;
    config.move_margin = options.move_margin;
    config.departure_limit = options.departure_limit;
    config.drift_limit = options.drift_limit;
    config.slow_limit = options.slow_limit;
    config.slow_shift = options.slow_shift;
    config.analog_delay = std::round(group_ns / stim::kTickNs);
    config.phase_delay = std::round(phase_ns / stim::kTickNs);
    if (options.winding) {
      config.step_shift = 2;
      config.crossing_offset =
          std::round((path.group_delay_ns(stim::kCarrierHz) - path.crossing_delay_ns(stim::kCarrierHz)) / stim::kTickNs);
    }
    channels.emplace_back(config, config.analog_delay);
  }
  Tally tally;
  uint64_t end = static_cast<uint64_t>((generator.field_on_ns() + options.bits * generator.bit_period_ns()) /
                                       stim::kTickNs);
  for (uint64_t tick = 3; tick < end; tick += kCyclesPerAdcSample) {
    std::array<int, kChannels> codes = generator.sample(tick);
    for (int c = 0; c < kChannels; ++c) channels[c].adc(generator, options, codes[c], tick, &tally);
  }
  return tally;
}

double mean_of(const std::vector<double>& values) {
  double sum = 0.0;
  for (double value : values) sum += value;
  return values.empty() ? 0.0 : sum / values.size();
}

double sigma_of(const std::vector<double>& values) {
  double mean = mean_of(values);
  double sum = 0.0;
  for (double value : values) sum += (value - mean) * (value - mean);
  return values.size() < 2 ? 0.0 : std::sqrt(sum / (values.size() - 1));
}

std::vector<double> squares(const std::vector<double>& values) {
  std::vector<double> result;
  for (double value : values) result.push_back(value * value);
  return result;
}

double max_abs_of(const std::vector<double>& values) {
  double worst = 0.0;
  for (double value : values) worst = std::max(worst, std::fabs(value));
  return worst;
}

double percentile(std::vector<double> values, double share) {
  if (values.empty()) return -1.0;
  std::sort(values.begin(), values.end());
  size_t index = static_cast<size_t>(std::ceil(share * values.size()));
  return values[std::min(index == 0 ? 0 : index - 1, values.size() - 1)];
}

}  // namespace

int main(int argc, char** argv) {
  Checker checker("timing_strobe_study");
  Options options;
  options.ebn0_db = plusarg(argc, argv, "ebn0_centi_db", 620) / 100.0;
  options.bits = plusarg(argc, argv, "bits", 8000);
  options.winding = plusarg(argc, argv, "winding", 0) != 0;
  options.slave = plusarg(argc, argv, "slave", 1) != 0;
  options.move_window_log2 = static_cast<int>(plusarg(argc, argv, "move_window_log2", 7));
  options.move_margin = static_cast<int>(plusarg(argc, argv, "move_margin", 8));
  options.departure_limit = plusarg(argc, argv, "departure_centiunits", 400) / 100.0;
  options.drift_limit = plusarg(argc, argv, "drift_centiunits", 0) / 100.0;
  options.slow_limit = plusarg(argc, argv, "slow_centiunits", 0) / 100.0;
  options.slow_shift = static_cast<int>(plusarg(argc, argv, "slow_shift", 10));
  options.displace_every = plusarg(argc, argv, "displace_every", 0);
  options.walk_every = plusarg(argc, argv, "walk_every", 0);
  options.ramp_every = plusarg(argc, argv, "ramp_every", 0);
  options.ramp_degrees = plusarg(argc, argv, "ramp_degrees", 135);
  options.walk_bits = plusarg(argc, argv, "walk_centibits", 400) / 100.0;
  long steps = plusarg(argc, argv, "steps", 0);
  for (long step = 0; step < steps; ++step) options.step_bits.push_back(500.0 + step * 997.0);
  int runs = static_cast<int>(plusarg(argc, argv, "runs", 1));
  double bound = plusarg(argc, argv, "pb_bound_micro", 10000) / 1e6;
  bool check_moves = plusarg(argc, argv, "check_moves", 1) != 0;
  uint64_t seed = static_cast<uint64_t>(plusarg(argc, argv, "seed", 7));

  for (double offset : {5000.0, -5000.0}) {
    Tally total;
    for (int run_index = 0; run_index < runs; ++run_index) {
      options.offset_hz = offset;
      options.seed = seed + 1000 * run_index + (offset > 0 ? 0 : 500);
      Tally tally = run(options);
      checker.progress("%.1f dB %+.0f Hz run %d: %ld locked bits, Pb %.3e, %ld slips, %ld candidate errors in %ld "
                       "stamps, %ld false moves in %ld windows, %ld timing and %ld carrier lock losses",
                       options.ebn0_db, offset, run_index, tally.locked_bits,
                       tally.decided ? static_cast<double>(tally.errors) / tally.decided : 0.0, tally.slips,
                       tally.candidate_errors, tally.stamps, tally.false_moves, tally.windows_right, tally.lock_losses,
                       tally.carrier_losses);
      total.locked_bits += tally.locked_bits;
      total.decided += tally.decided;
      total.errors += tally.errors;
      total.slips += tally.slips;
      total.stamps += tally.stamps;
      total.candidate_errors += tally.candidate_errors;
      total.displaced_errors += tally.displaced_errors;
      total.windows_right += tally.windows_right;
      total.false_moves += tally.false_moves;
      total.side_margin.insert(total.side_margin.end(), tally.side_margin.begin(), tally.side_margin.end());
      total.displacements += tally.displacements;
      total.corrected += tally.corrected;
      total.wrong_first_moves += tally.wrong_first_moves;
      total.correction_bits.insert(total.correction_bits.end(), tally.correction_bits.begin(),
                                   tally.correction_bits.end());
      total.confirmations += tally.confirmations;
      total.confirm_moves += tally.confirm_moves;
      total.confirm_mean.insert(total.confirm_mean.end(), tally.confirm_mean.begin(), tally.confirm_mean.end());
      total.step_errors += tally.step_errors;
      total.step_slips += tally.step_slips;
      total.lock_losses += tally.lock_losses;
      total.carrier_losses += tally.carrier_losses;
      total.gate_withdrawals += tally.gate_withdrawals;
      total.move_withdrawals += tally.move_withdrawals;
      total.departure_withdrawals += tally.departure_withdrawals;
      total.withdrawals_right += tally.withdrawals_right;
      total.confirm_delay.insert(total.confirm_delay.end(), tally.confirm_delay.begin(), tally.confirm_delay.end());
    }

    // Report the move statistics and the bit errors
    double mean = mean_of(total.side_margin);
    double sigma = sigma_of(total.side_margin);
    double worst = total.side_margin.empty() ? 0.0 : *std::max_element(total.side_margin.begin(), total.side_margin.end());
    double pb = total.decided ? static_cast<double>(total.errors) / total.decided : 1.0;
    checker.progress("%.1f dB %+.0f Hz: Pb %.3e (%ld of %ld), %ld slips, %ld candidate errors in %ld locked stamps",
                     options.ebn0_db, offset, pb, total.errors, total.decided, total.slips, total.candidate_errors,
                     total.stamps);
    checker.progress("%.1f dB %+.0f Hz: %ld confirmation windows, %ld of them moved, mean crossing error rms %.2f, "
                     "worst %.2f units", options.ebn0_db, offset, total.confirmations, total.confirm_moves,
                     std::sqrt(mean_of(squares(total.confirm_mean))), max_abs_of(total.confirm_mean));
    checker.progress("%.1f dB %+.0f Hz: withdrawals by the gate %ld, by the reference departure %ld, by a move %ld; "
                     "%ld of the first two on the right candidate; first locked stamp %.0f bits after slaving "
                     "(median of %zu, worst %.0f)",
                     options.ebn0_db, offset, total.gate_withdrawals, total.departure_withdrawals,
                     total.move_withdrawals, total.withdrawals_right, percentile(total.confirm_delay, 0.5),
                     total.confirm_delay.size(), percentile(total.confirm_delay, 1.0));
    checker.progress("%.1f dB %+.0f Hz: %zu move windows on the right candidate, larger gate sum per reversal mean "
                     "%.2f, sigma %.2f, worst %.1f (1/64 amplitude), margin %d is %.1f sigma away, %ld false moves",
                     options.ebn0_db, offset, total.side_margin.size(), mean, sigma, worst, options.move_margin,
                     sigma > 0.0 ? (options.move_margin - mean) / sigma : 0.0, total.false_moves);
    if (options.displace_every > 0) {
      checker.progress("%.1f dB %+.0f Hz: %ld displacements by one sample, %ld corrected by the first move, %ld "
                       "first moves the wrong way, delay median %.0f, 95%% %.0f, worst %.0f bits, %ld locked stamps "
                       "a candidate off before the gate withdrew",
                       options.ebn0_db, offset, total.displacements, total.corrected, total.wrong_first_moves,
                       percentile(total.correction_bits, 0.5), percentile(total.correction_bits, 0.95),
                       percentile(total.correction_bits, 1.0), total.displaced_errors);
      checker.check(total.corrected == total.displacements && total.wrong_first_moves == 0,
                    "%ld of %ld displacements not corrected by the first move", total.displacements - total.corrected,
                    total.displacements);
    }
    if (!options.step_bits.empty())
      checker.progress("%.1f dB %+.0f Hz: %zu carrier steps per channel, %ld errors and %ld slips within two bits of a "
                       "step", options.ebn0_db, offset, options.step_bits.size(), total.step_errors, total.step_slips);
    checker.check(total.locked_bits > 0, "no locked bit");
    checker.check(total.slips == 0, "%ld bit slips", total.slips);
    checker.check(pb <= bound, "Pb %.3e above %.1e", pb, bound);
    if (check_moves) checker.check(total.false_moves == 0, "%ld false moves", total.false_moves);
    checker.check(total.candidate_errors == 0, "%ld locked stamps a candidate or more off", total.candidate_errors);
  }
  return checker.finish();
}
