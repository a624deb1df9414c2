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
  long carrier_every = 0;   // bits between carrier-only phase ramps, 0 for none
  double carrier_bits = 16.0;
  double carrier_degrees = 180.0;
  long spread = 0;          // random delay of each walk or carrier ramp, up to this many bits
  long bound = 0;           // bits after a stamp first lies off within which the mark must clear
  int watch_rule = 1;
  int watch_log2 = 5;
  int watch_margin = 0;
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
  long watch_withdrawals = 0;
  long watch_false = 0;  // watch withdrawals on the right candidate outside an event
  long quiet_locked = 0;  // locked bits outside an event
  long events = 0;
  long events_off = 0;  // events that put a stamp a candidate off
  long events_early = 0;  // of those, events whose mark cleared before the first stamp off
  long event_locked_off = 0;  // locked stamps off within events
  long late_off = 0;  // locked stamps off more than the bound after the first stamp off
  std::vector<double> clear_delay;  // bits from the first stamp off to the clear of the mark
  std::vector<double> span;  // bits from the first stamp off to the last locked stamp off
  std::vector<double> span_reversals;
};

// One disturbance of the strobe (a walk, a ramp or a displacement) and what the stamps did after it
struct Event {
  long start = 0;
  long off = -1;    // first stamp a candidate off
  long last_locked_off = -1;
  long reversals = 0;  // ones on air from the first stamp off to the last locked stamp off
  long reversals_seen = 0;
  long clear = -1;  // first bit not marked locked from the first stamp off on
  bool done = false;
};

// One channel from ADC codes through the front end, carrier loop and symbol timing models
class Channel {
 public:
  Channel(const TimingModelConfig& config, double delay_ticks, const Options& options, uint64_t seed)
      : carrier_(carrier_reset_settings()), timing_(config), delay_ticks_(delay_ticks) {
    carrier_.reset();

    // Place the walks and carrier ramps, each delayed at random so that they fall anywhere in a window
    long every = options.walk_every > 0 ? options.walk_every : options.carrier_every;
    std::mt19937_64 rng(seed);
    if (every > 0) {
      for (long start = options.walk_first; start + every / 2 < options.bits; start += every) {
        long delay = options.spread > 0 ? static_cast<long>(rng() % options.spread) : 0;
        starts_.push_back(static_cast<double>(start + delay));
      }
    }
  }

  // Close the open event, if any, and open one at the bit now
  void open_event(Tally* tally) {
    close_event(tally);
    event_ = Event();
    event_.start = bits_seen_;
    event_open_ = true;
    ++tally->events;
  }

  void close_event(Tally* tally) {
    if (!event_open_) return;
    event_open_ = false;
    if (event_.off < 0) return;
    ++tally->events_off;
    if (event_.clear == event_.off) ++tally->events_early;
    long clear = event_.clear >= 0 ? event_.clear : bits_seen_;
    tally->clear_delay.push_back(static_cast<double>(clear - event_.off));
    tally->span.push_back(event_.last_locked_off >= 0 ? static_cast<double>(event_.last_locked_off - event_.off) : -1.0);
    tally->span_reversals.push_back(event_.last_locked_off >= 0 ? static_cast<double>(event_.reversals) : -1.0);
    if (std::getenv("STROBE_TRACE"))
      std::printf("event at bit %ld: first stamp off at %+ld, mark cleared at %+ld\n", event_.start,
                  event_.off - event_.start, clear - event_.start);
  }

  // Summed walk of half a turn per event, in half turns
  double walked(double bit_now, double length) const {
    double sum = 0.0;
    for (double start : starts_) {
      if (bit_now <= start) break;
      sum += std::min((bit_now - start) / length, 1.0);
    }
    return sum;
  }

  // Summed carrier ramps, with alternating signs, in half turns
  double ramped(double bit_now, double length) const {
    double sum = 0.0;
    for (size_t k = 0; k < starts_.size() && bit_now > starts_[k]; ++k)
      sum += (k % 2 == 0 ? 1.0 : -1.0) * std::min((bit_now - starts_[k]) / length, 1.0);
    return sum;
  }

  void finish(Tally* tally) { close_event(tally); }

  void adc(const stim::Generator& generator, const Options& options, int code, uint64_t tick, Tally* tally) {
    FrontendSample sample;
    if (!frontend_.push(code, kDcShift, kGain, &sample)) return;
    double bit_now = samples_ / 16.0;
    while (next_start_ < starts_.size() && bit_now > starts_[next_start_]) {
      ++next_start_;
      open_event(tally);
    }

    // Ramp the carrier alone against the bit boundaries, which the carrier loop tracks
    Complex input(sample.i, sample.q);
    if (options.carrier_every > 0)
      input *= std::polar(1.0, 3.14159265358979323846 * options.carrier_degrees / 180.0 *
                                   ramped(bit_now, options.carrier_bits));
    CarrierOutput ref = carrier_.step(input);
    if (ref.lock_loss) ++tally->carrier_losses;

    // Walk the reference by half a turn against the carrier, as a cycle slip of the carrier loop
    // does, and turn the derotated sample with it
    if (options.walk_every > 0) {
      double walk = 3.14159265358979323846 * walked(bit_now, options.walk_bits);
      ref.derotated *= std::polar(1.0, -walk);
      ref.reference_cycles += walk / (2.0 * 3.14159265358979323846);
    }
    ++samples_;
    double centre = static_cast<double>(tick) - kCentreLagTicks;
    ModelBit bit;
    bool was_locked = timing_.lock();
    int gate_before = timing_.gate_withdrawals();
    int departure_before = timing_.departure_withdrawals();
    int move_before = timing_.move_withdrawals();
    int watch_before = timing_.watch_withdrawals();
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
    int watch = timing_.watch_withdrawals() - watch_before;
    tally->watch_withdrawals += watch;
    if (right_ && !displaced_ && !event_open_) tally->watch_false += watch;
    if (timing_.slavings() != slavings_before) {
      slaved_bit_ = bits_seen_;
      awaiting_lock_ = true;
    }

    // Judge the move windows closed on the right candidate
    for (const MoveWindow& window : timing_.take_move_windows()) {
      // Take the first move after a displacement, from either kind of window, as its correction
      if (displaced_ && window.direction != 0) {
        if (window.direction == displaced_) {
          ++tally->corrected;
          tally->correction_bits.push_back(static_cast<double>(bits_seen_ - displaced_bit_));
        } else {
          ++tally->wrong_first_moves;
        }
        displaced_ = 0;
        if (!window.confirm) continue;
      }
      if (window.confirm) {
        ++tally->confirmations;
        tally->confirm_moves += window.direction != 0;
        tally->confirm_mean.push_back(window.crossing_mean);
        continue;
      }
      if (!timing_.lock() || !right_ || displaced_) continue;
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
    bool off = std::fabs(stamp_error) > kCandidateTicks;

    // Open an event at each ramp of the stimulus, and follow the stamps and the mark through it
    while (next_ramp_ < ramp_bits_.size() && index >= ramp_bits_[next_ramp_]) {
      ++next_ramp_;
      open_event(tally);
    }
    if (event_open_) {
      if (off && event_.off < 0) event_.off = bits_seen_;
      if (event_.off >= 0 && event_.off < bits_seen_) event_.reversals_seen += generator.bit_value(index) != 0;
      if (!locked && event_.off >= 0 && event_.clear < 0) event_.clear = bits_seen_;
      if (locked && off) {
        ++tally->event_locked_off;
        event_.last_locked_off = bits_seen_;
        event_.reversals = event_.reversals_seen;
        if (event_.off >= 0 && bits_seen_ > event_.off + options.bound) ++tally->late_off;
      }
      bool settled = event_.off >= 0 ? locked && !off && event_.clear >= 0 : bits_seen_ - event_.start > 400;
      if (settled || bits_seen_ - event_.start > 2000) close_event(tally);
    } else if (locked) {
      ++tally->quiet_locked;
    }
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
      } else if (!event_open_) {
        tally->candidate_errors += !right_;
      }
      if (!right_ && std::getenv("STROBE_TRACE"))
        std::printf("candidate error bit %ld (%ld seen, event %s) stamp error %.1f ticks slaved %d moves %d "
                    "slavings %d\n", index, bits_seen_, event_open_ ? "open" : "closed", stamp_error,
                    timing_.slaved(), timing_.moves(), timing_.slavings());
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
      open_event(tally);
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
  std::vector<double> starts_;  // walks or carrier ramps, in bits from the first sample
  size_t next_start_ = 0;
  Event event_;
  bool event_open_ = false;

 public:
  std::vector<long> ramp_bits_;  // ramps of the stimulus, as bits on air
  size_t next_ramp_ = 0;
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
  std::vector<long> ramp_bits;
  if (options.ramp_every > 0) {
    double period = probe.bit_period_ns();
    for (long bit = options.walk_first, count = 0; bit + 64 < options.bits; bit += options.ramp_every, ++count) {
      if (options.spread > 0) bit += static_cast<long>(rng() % options.spread);
      setup.phase_ramps.push_back(
          {probe.boundary_ns(0) + bit * period, period, (count % 2 == 0 ? 1.0 : -1.0) * options.ramp_degrees});
      ramp_bits.push_back(bit);
    }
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
    config.watch_rule = options.watch_rule;
    config.watch_log2 = options.watch_log2;
    config.watch_margin = options.watch_margin;
    config.analog_delay = std::round(group_ns / stim::kTickNs);
    config.phase_delay = std::round(phase_ns / stim::kTickNs);
    if (options.winding) {
      config.step_shift = 2;
      config.crossing_offset =
          std::round((path.group_delay_ns(stim::kCarrierHz) - path.crossing_delay_ns(stim::kCarrierHz)) / stim::kTickNs);
    }
    channels.emplace_back(config, config.analog_delay, options, options.seed * 131 + c);
    channels.back().ramp_bits_ = ramp_bits;
  }
  Tally tally;
  uint64_t end = static_cast<uint64_t>((generator.field_on_ns() + options.bits * generator.bit_period_ns()) /
                                       stim::kTickNs);
  for (uint64_t tick = 3; tick < end; tick += kCyclesPerAdcSample) {
    std::array<int, kChannels> codes = generator.sample(tick);
    for (int c = 0; c < kChannels; ++c) channels[c].adc(generator, options, codes[c], tick, &tally);
  }
  for (Channel& channel : channels) channel.finish(&tally);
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
  options.carrier_every = plusarg(argc, argv, "carrier_every", 0);
  options.carrier_bits = plusarg(argc, argv, "carrier_centibits", 1600) / 100.0;
  options.carrier_degrees = plusarg(argc, argv, "carrier_degrees", 180);
  options.spread = plusarg(argc, argv, "spread", 0);
  options.bound = plusarg(argc, argv, "bound", 96);
  options.watch_rule = static_cast<int>(plusarg(argc, argv, "watch_rule", 1));
  options.watch_log2 = static_cast<int>(plusarg(argc, argv, "watch_log2", 5));
  options.watch_margin = static_cast<int>(plusarg(argc, argv, "watch_margin", 0));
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
      total.watch_withdrawals += tally.watch_withdrawals;
      total.watch_false += tally.watch_false;
      total.quiet_locked += tally.quiet_locked;
      total.events += tally.events;
      total.events_off += tally.events_off;
      total.events_early += tally.events_early;
      total.event_locked_off += tally.event_locked_off;
      total.late_off += tally.late_off;
      total.clear_delay.insert(total.clear_delay.end(), tally.clear_delay.begin(), tally.clear_delay.end());
      total.span.insert(total.span.end(), tally.span.begin(), tally.span.end());
      total.span_reversals.insert(total.span_reversals.end(), tally.span_reversals.begin(), tally.span_reversals.end());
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
                       "a candidate off after them",
                       options.ebn0_db, offset, total.displacements, total.corrected, total.wrong_first_moves,
                       percentile(total.correction_bits, 0.5), percentile(total.correction_bits, 0.95),
                       percentile(total.correction_bits, 1.0), total.displaced_errors);
      checker.check(total.corrected == total.displacements && total.wrong_first_moves == 0,
                    "%ld of %ld displacements not corrected by the first move", total.displacements - total.corrected,
                    total.displacements);
    }
    checker.progress("%.1f dB %+.0f Hz: watch withdrew %ld confirmations, %ld of them on the right candidate outside "
                     "an event, %.2f per 100,000 locked bits (%ld locked bits outside events)",
                     options.ebn0_db, offset, total.watch_withdrawals, total.watch_false,
                     total.quiet_locked ? 1e5 * total.watch_false / total.quiet_locked : 0.0, total.quiet_locked);
    if (total.events > 0) {
      checker.progress("%.1f dB %+.0f Hz: %ld events, %ld put a stamp a candidate off, %ld of those had the mark "
                       "clear there; mark cleared after the first stamp off by median %.0f, 95%% %.0f, 99%% %.0f, worst "
                       "%.0f bits", options.ebn0_db, offset, total.events, total.events_off, total.events_early,
                       percentile(total.clear_delay, 0.5), percentile(total.clear_delay, 0.95),
                       percentile(total.clear_delay, 0.99), percentile(total.clear_delay, 1.0));
      checker.progress("%.1f dB %+.0f Hz: last locked stamp off after the first stamp off, median %.0f, 95%% %.0f, "
                       "worst %.0f bits, or %.0f, %.0f and %.0f reversals on air (-1 for none); %ld locked stamps off "
                       "in events, %ld more than %ld bits after the first", options.ebn0_db, offset,
                       percentile(total.span, 0.5), percentile(total.span, 0.95), percentile(total.span, 1.0),
                       percentile(total.span_reversals, 0.5), percentile(total.span_reversals, 0.95),
                       percentile(total.span_reversals, 1.0), total.event_locked_off, total.late_off, options.bound);
      checker.check(total.late_off == 0, "%ld locked stamps a candidate off more than %ld bits after the first",
                    total.late_off, options.bound);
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
