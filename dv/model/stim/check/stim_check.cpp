// Stimulus generator self-checks

#include <cmath>
#include <complex>
#include <cstring>
#include <random>

#include "stim/stim.h"
#include "tb_check.h"

using namespace qf::stim;

namespace {

constexpr double kPi = 3.14159265358979323846;

void check_crc(qf::Checker& checker) {
  const char* text = "123456789";
  uint32_t value = crc32_msb_first(reinterpret_cast<const uint8_t*>(text), std::strlen(text));
  checker.check(value == 0xFC891918u, "CRC check value 0x%08X, expected 0xFC891918", value);

  // Compare the byte-wise CRC with a bit-serial one over the telegram bits
  std::mt19937_64 rng(11);
  for (int trial = 0; trial < 20; ++trial) {
    Payload payload = random_payload(rng);
    auto bits = telegram_bits(payload);
    uint32_t crc = 0xFFFFFFFFu;
    for (int i = 32; i < 32 + kPayloadBits; ++i) {
      uint32_t feedback = ((crc >> 31) & 1u) ^ bits[i];
      crc <<= 1;
      if (feedback) crc ^= 0x04C11DB7u;
    }
    crc ^= 0xFFFFFFFFu;
    uint32_t sent = 0;
    for (int i = 32 + kPayloadBits; i < kTelegramBits; ++i) sent = (sent << 1) | bits[i];
    checker.check(crc == sent, "trial %d: bit-serial CRC 0x%08X, sent 0x%08X", trial, crc, sent);
    checker.check((payload_header(payload) >> 12) != 0xF, "trial %d: header in the self-test range", trial);
  }
}

void check_sync_word(qf::Checker& checker) {
  // Distance to every window across the junction from the ones of the preamble
  int junction = 32;
  for (int shift = 1; shift < 32; ++shift) {
    uint32_t window = (0xFFFFFFFFu << (32 - shift)) | (kSyncWord >> shift);
    junction = std::min(junction, hamming_distance(window, kSyncWord));
  }

  // Distance to itself over the overlap at shifts 1 to 16
  int self = 32;
  for (int shift = 1; shift <= 16; ++shift) {
    uint32_t mask = 0xFFFFFFFFu >> shift;
    self = std::min(self, hamming_distance((kSyncWord >> shift) & mask, kSyncWord & mask));
  }
  checker.progress("sync word distances: junction %d, self %d", junction, self);
  checker.check(junction == 13, "junction distance %d, the specification states 13", junction);
  checker.check(self == 11, "self distance %d, the specification states 11", self);
}

void check_boundaries(qf::Checker& checker) {
  // Boundaries sit on positive-going zero crossings of the transponder's carrier
  for (double offset : {-5000.0, 0.0, 5000.0}) {
    Setup setup;
    std::mt19937_64 rng(3);
    setup.telegrams = {random_payload(rng)};
    setup.carrier_offset_hz = offset;
    setup.start_ns = 777.7;
    for (auto& path : setup.path) path = AnalogPath::identity();
    for (auto& ch : setup.channel) {
      ch.noise = false;
      ch.amplitude = 1.0;
    }
    Generator generator(setup);
    double near = std::sin(2 * kPi * (4e6 + offset) * 0.5e-9);
    int failures = 0;
    int polarity = 1;
    for (int64_t n = 1; n < 3000; ++n) {
      int previous = polarity;
      if (generator.bit_value(n)) polarity = -polarity;
      if (n % 7) continue;
      double tau = generator.boundary_ns(n);
      double before = generator.analog(0, tau - 0.5) * previous;
      double after = generator.analog(0, tau + 0.5) * polarity;
      if (std::abs(before + near) > 1e-6 || std::abs(after - near) > 1e-6) ++failures;
    }
    checker.check(failures == 0, "offset %.0f Hz: %d boundaries off a positive-going zero crossing", offset, failures);
    checker.check(std::abs(generator.bit_period_ns() - 8e9 / (4e6 + offset)) < 1e-9, "bit period at %.0f Hz", offset);
  }
}

void check_noisy_boundaries(qf::Checker& checker) {
  // Boundaries follow the phase-noisy carrier, so they must leave the nominal grid and still
  // sit on its positive-going zero crossings
  for (double linewidth : {10.0, 300.0}) {
    for (double offset : {-5000.0, 5000.0}) {
      Setup setup;
      std::mt19937_64 rng(17);
      setup.telegrams = {random_payload(rng)};
      setup.carrier_offset_hz = offset;
      setup.linewidth_hz = linewidth;
      setup.start_ns = 1234.5;
      setup.seed = 23;
      for (auto& path : setup.path) path = AnalogPath::identity();
      for (auto& ch : setup.channel) {
        ch.noise = false;
        ch.amplitude = 1.0;
      }
      Generator generator(setup);

      // Walk the boundaries in order, as the testbench does
      const int64_t bits = 3000;
      double near = std::sin(2 * kPi * (4e6 + offset) * 0.5e-9);
      int off_crossing = 0;
      int wrong_index = 0;
      double wander = 0.0;
      double worst_spacing = 0.0;
      int polarity = 1;
      for (int64_t n = 1; n < bits; ++n) {
        int previous = polarity;
        if (generator.bit_value(n)) polarity = -polarity;
        double tau = generator.boundary_ns(n);
        double before = generator.analog(0, tau - 0.5) * previous;
        double at = generator.analog(0, tau);
        double after = generator.analog(0, tau + 0.5) * polarity;
        if (std::abs(at) > 1e-6 || std::abs(before / near + 1.0) > 0.05 || std::abs(after / near - 1.0) > 0.05)
          ++off_crossing;
        if (generator.bit_at(tau + 0.01) != n || generator.bit_at(tau - 0.01) != n - 1) ++wrong_index;
        wander = std::max(wander, std::abs(tau - setup.start_ns - n * generator.bit_period_ns()));
        double spacing = tau - generator.boundary_ns(n - 1);
        worst_spacing = std::max(worst_spacing, std::abs(spacing / generator.bit_period_ns() - 1.0));
      }
      checker.progress("linewidth %.0f Hz, offset %+.0f Hz: boundaries wander up to %.2f ns from the grid, "
                       "spacing within %.2e of the period", linewidth, offset, wander, worst_spacing);
      checker.check(off_crossing == 0, "linewidth %.0f Hz offset %.0f Hz: %d of %lld boundaries off a positive-going "
                    "zero crossing", linewidth, offset, off_crossing, static_cast<long long>(bits - 1));
      checker.check(wrong_index == 0, "linewidth %.0f Hz offset %.0f Hz: bit index wrong at %d boundaries", linewidth,
                    offset, wrong_index);
      checker.check(wander > 1.0, "linewidth %.0f Hz: boundaries stay within %.3f ns of the nominal grid", linewidth,
                    wander);
      checker.check(worst_spacing < 0.01, "linewidth %.0f Hz: a bit period is %.2e off nominal", linewidth,
                    worst_spacing);

      // A truth query far ahead of the samples must not change the stimulus
      Generator early(setup);
      Generator late(setup);
      double far = early.sync_ns(2);
      double same = 0.0;
      for (int64_t n = 1; n < bits; n += 97) {
        double tau = generator.boundary_ns(n);
        same = std::max(same, std::abs(early.analog(0, tau + 3.0) - late.analog(0, tau + 3.0)));
      }
      checker.check(std::abs(far - late.sync_ns(2)) < 1e-9 && same < 1e-12,
                    "linewidth %.0f Hz: stimulus depends on the order of queries (%.3e)", linewidth, same);
    }
  }
}

void check_phase_ramps(qf::Checker& checker) {
  // A ramp moves the boundaries with the carrier, so they stay on its positive-going zero
  // crossings and end up shifted by the ramp's share of a carrier period
  for (double degrees : {135.0, -135.0}) {
    Setup setup;
    std::mt19937_64 rng(29);
    setup.telegrams = {random_payload(rng)};
    setup.carrier_offset_hz = 5000.0;
    setup.start_ns = 987.6;
    setup.seed = 31;
    const double ramp_start = setup.start_ns + 500.3 * 2000.0;
    setup.phase_ramps.push_back({ramp_start, 2000.0, degrees});
    for (auto& path : setup.path) path = AnalogPath::identity();
    for (auto& ch : setup.channel) {
      ch.noise = false;
      ch.amplitude = 1.0;
    }
    Generator generator(setup);

    // Walk the boundaries across the ramp
    const int64_t bits = 1200;
    const double period = generator.bit_period_ns();
    double near = std::sin(2 * kPi * 4.005e6 * 0.5e-9);
    int off_crossing = 0;
    int wrong_index = 0;
    int polarity = 1;
    for (int64_t n = 1; n < bits; ++n) {
      int previous = polarity;
      if (generator.bit_value(n)) polarity = -polarity;
      double tau = generator.boundary_ns(n);
      double before = generator.analog(0, tau - 0.5) * previous;
      double at = generator.analog(0, tau);
      double after = generator.analog(0, tau + 0.5) * polarity;
      if (std::abs(at) > 1e-6 || std::abs(before / near + 1.0) > 0.05 || std::abs(after / near - 1.0) > 0.05)
        ++off_crossing;
      if (generator.bit_at(tau + 0.01) != n || generator.bit_at(tau - 0.01) != n - 1) ++wrong_index;
    }

    // Compare the shift after the ramp with a share of the carrier period
    double carrier_ns = period / kCarrierCyclesPerBit;
    double expected = -degrees / 360.0 * carrier_ns;
    double shift_before = generator.boundary_ns(400) - setup.start_ns - 400 * period;
    double shift_after = generator.boundary_ns(1100) - setup.start_ns - 1100 * period;
    checker.progress("ramp of %+.0f degrees: boundaries moved by %+.3f ns (expected %+.3f ns)", degrees, shift_after,
                     expected);
    checker.check(std::abs(shift_before) < 1e-6, "ramp of %+.0f degrees moved boundaries before it by %.3e ns", degrees,
                  shift_before);
    checker.check(std::abs(shift_after - expected) < 1e-6, "ramp of %+.0f degrees: boundaries moved by %+.6f ns, "
                  "expected %+.6f ns", degrees, shift_after, expected);
    checker.check(off_crossing == 0, "ramp of %+.0f degrees: %d boundaries off a positive-going zero crossing", degrees,
                  off_crossing);
    checker.check(wrong_index == 0, "ramp of %+.0f degrees: bit index wrong at %d boundaries", degrees, wrong_index);
  }
}

void check_carrier_ramps(qf::Checker& checker) {
  // A ramp of one channel's carrier turns that channel alone and leaves every boundary in place
  Setup setup;
  std::mt19937_64 rng(37);
  setup.telegrams = {random_payload(rng)};
  setup.carrier_offset_hz = -5000.0;
  setup.start_ns = 1234.5;
  setup.seed = 41;
  for (auto& path : setup.path) path = AnalogPath::identity();
  for (auto& ch : setup.channel) {
    ch.noise = false;
    ch.amplitude = 1.0;
  }
  Generator plain(setup);
  const double period = plain.bit_period_ns();
  const double ramp_start = setup.start_ns + 300.4 * period;
  const double ramp_length = 24.0 * period;
  setup.channel[1].carrier_ramps.push_back({ramp_start, ramp_length, 180.0});
  Generator ramped(setup);

  // Compare boundaries and samples before, during and after the ramp
  int moved = 0;
  for (int64_t n = 1; n < 600; ++n) moved += ramped.boundary_ns(n) != plain.boundary_ns(n);
  double before = 0.0;
  double after = 0.0;
  double others = 0.0;
  for (int i = 0; i < 4000; ++i) {
    const double early = setup.start_ns + 10.0 * period + i * 0.731;
    const double late = ramp_start + ramp_length + 5.0 * period + i * 0.731;
    const double mid = ramp_start + 0.5 * ramp_length + i * 0.0731;
    before = std::max(before, std::abs(ramped.analog(1, early) - plain.analog(1, early)));
    after = std::max(after, std::abs(ramped.analog(1, late) + plain.analog(1, late)));
    others = std::max(others, std::abs(ramped.analog(0, late) - plain.analog(0, late)) +
                                  std::abs(ramped.analog(2, mid) - plain.analog(2, mid)));
  }
  checker.progress("carrier ramp of 180 degrees on channel 1: %d boundaries moved, worst differences %.2e before, "
                   "%.2e after (inverted), %.2e on the other channels",
                   moved, before, after, others);
  checker.check(moved == 0, "carrier ramp moved %d boundaries", moved);
  checker.check(before < 1e-9 && after < 1e-9 && others < 1e-9,
                "carrier ramp: differences %.2e before, %.2e after, %.2e on other channels", before, after, others);

  // Half way through, the channel lies a quarter turn from the plain carrier
  const double mid = ramp_start + 0.5 * ramp_length;
  const double turned = std::hypot(ramped.analog(1, mid), plain.analog(1, mid));
  checker.check(std::abs(turned - 1.0) < 1e-9, "carrier ramp half way: magnitude %.9f of the pair, expected 1", turned);
}

void check_noise(qf::Checker& checker) {
  // Measure the noise variance before onset
  Setup setup;
  std::mt19937_64 rng(5);
  setup.telegrams = {random_payload(rng)};
  setup.start_ns = 1e12;
  for (auto& ch : setup.channel) {
    ch.amplitude = 300.0;
    ch.ebn0_db = 10.0;
  }
  Generator generator(setup);
  double sum = 0.0;
  double squares = 0.0;
  const int count = 200000;
  for (int k = 0; k < count; ++k) {
    double value = generator.sample(static_cast<uint64_t>(k) * 10)[1];
    sum += value;
    squares += value * value;
  }
  double mean = sum / count;
  double variance = squares / count - mean * mean;
  double expected = noise_variance(300.0, 10.0) + 1.0 / 12.0;
  checker.progress("noise variance %.1f, expected %.1f", variance, expected);
  checker.check(std::abs(variance / expected - 1.0) < 0.02, "noise variance %.2f, expected %.2f", variance, expected);
  checker.check(std::abs(noise_variance(1.0, 10.0 * std::log10(16.0)) - 1.0) < 1e-12, "noise variance formula");
}

void check_paths(qf::Checker& checker) {
  // Winding alone: zero phase at 4 MHz and a group delay of 2Q/w0
  AnalogPath low = AnalogPath::butterworth(4, 11e6);
  AnalogPath both = AnalogPath::butterworth_with_winding(4, 11e6, 4.0);
  double winding_group = both.group_delay_ns(4e6) - low.group_delay_ns(4e6);
  double winding_phase = both.phase_delay_ns(4e6) - low.phase_delay_ns(4e6);
  checker.progress("low-pass group %.2f ns phase %.2f ns, winding group %.2f ns phase %.3f ns",
                   low.group_delay_ns(4e6), low.phase_delay_ns(4e6), winding_group, winding_phase);
  checker.check(std::abs(winding_group - 8.0 / (2 * kPi * 4e6) * 1e9) < 0.5, "winding group delay %.2f ns", winding_group);
  checker.check(std::abs(winding_phase) < 0.01, "winding phase delay %.3f ns", winding_phase);
  checker.check(std::abs(std::abs(both.response(4e6)) - 1.0) < 1e-9, "unit gain at the carrier");

  // Reversal envelope crossings: ln 2 of the group delay for a winding alone, near the group delay for the low-pass
  AnalogPath winding = AnalogPath::butterworth_with_winding(0, 11e6, 4.0);
  double winding_crossing = winding.crossing_delay_ns(4e6);
  double winding_delay = winding.group_delay_ns(4e6);
  double low_crossing = low.crossing_delay_ns(4e6);
  checker.progress("reversal crossing: winding %.2f ns against ln 2 of %.2f ns, low-pass %.2f ns, both %.2f ns",
                   winding_crossing, winding_delay, low_crossing, both.crossing_delay_ns(4e6));
  checker.check(std::abs(winding_crossing - std::log(2.0) * winding_delay) < 0.02 * winding_delay,
                "winding crossing %.2f ns, expected %.2f ns", winding_crossing, std::log(2.0) * winding_delay);
  checker.check(std::abs(low_crossing - low.group_delay_ns(4e6)) < 6.25, "low-pass crossing %.2f ns, group delay %.2f ns",
                low_crossing, low.group_delay_ns(4e6));
}

// Integrate each pole's state numerically from `from` and return the worst error after `compare`
double integration_error(Generator& generator, Generator& input, const AnalogPath& path, double from, double compare,
                         double to) {
  const auto& poles = path.poles();
  const auto& residues = path.residues();
  std::vector<std::complex<double>> state(poles.size(), 0.0);
  const double dt = 0.005;
  double worst = 0.0;
  int64_t steps = static_cast<int64_t>((to - from) / dt);
  for (int64_t i = 0; i < steps; ++i) {
    // Take one Heun step
    double t = from + i * dt;
    double u0 = input.analog(0, t);
    double u1 = input.analog(0, t + dt);
    for (size_t k = 0; k < state.size(); ++k) {
      std::complex<double> k1 = poles[k] * state[k] + u0;
      std::complex<double> k2 = poles[k] * (state[k] + dt * k1) + u1;
      state[k] += dt * 0.5 * (k1 + k2);
    }
    if (t + dt >= compare && i % 1461 == 0) {
      std::complex<double> y = 0.0;
      for (size_t k = 0; k < state.size(); ++k) y += residues[k] * state[k];
      worst = std::max(worst, std::abs(y.real() - generator.analog(0, t + dt)));
    }
  }
  return worst;
}

void check_transients(qf::Checker& checker) {
  for (int winding = 0; winding < 2; ++winding) {
    Setup setup;
    std::mt19937_64 rng(9);
    setup.telegrams = {random_payload(rng)};
    setup.carrier_offset_hz = 3100.0;
    setup.start_ns = 100.0;
    setup.channel[0].noise = false;
    setup.channel[0].amplitude = 1.0;
    setup.channel[0].phase_steps_ns.push_back(123456.7);
    setup.path[0] = winding ? AnalogPath::butterworth_with_winding(4, 11e6, 4.0) : AnalogPath::butterworth(4, 11e6);
    Setup direct_setup = setup;
    direct_setup.path[0] = AnalogPath::identity();
    Generator generator(setup);
    Generator input(direct_setup);

    // Compare over the onset, and around the phase step after a warm-up
    double onset = integration_error(generator, input, setup.path[0], 0.0, 100.0, 6000.0);
    double step = integration_error(generator, input, setup.path[0], 90000.0, 118000.0, 128000.0);
    checker.progress("path %s: worst error against integration %.2e at onset, %.2e at the step",
                     winding ? "with winding" : "low-pass", onset, step);
    checker.check(onset < 1e-3 && step < 1e-3, "exact transient differs from integration by %.2e and %.2e", onset,
                  step);
  }
}

void check_profile(qf::Checker& checker) {
  Setup setup;
  std::mt19937_64 rng(13);
  setup.telegrams = {random_payload(rng)};
  setup.speed_kmh = 400.0;
  setup.start_ns = 5000.0;
  Generator generator(setup);
  double on = generator.field_on_ns();
  double contact = generator.contact_ns();
  checker.check(std::abs(contact - 9e6) < 1.0, "contact at 400 km/h %.0f ns", contact);
  checker.check(std::abs(generator.profile(on) - 0.25) < 1e-9, "onset level %.3f", generator.profile(on));
  checker.check(std::abs(generator.profile(on + contact * 0.25) - 1.0) < 1e-9, "plateau start");
  checker.check(std::abs(generator.profile(on + contact * 0.625) - 1.0) < 1e-9, "plateau");
  checker.check(std::abs(generator.profile(on + contact * 0.875) - 0.625) < 1e-9, "falling ramp");
  checker.check(std::abs(generator.centre_ns() - (on + contact / 2)) < 1e-9, "centre");
  checker.check(generator.analog(0, on - 1.0) == 0.0, "no field before onset");
  checker.check(std::abs(generator.analog(0, on + contact + 2000.0)) < 1e-6, "no field after the passage");
}

void check_added_carrier_ramps(qf::Checker& checker) {
  // A ramp added while running gives the samples of the same ramp set up from the start
  Setup setup;
  std::mt19937_64 rng(43);
  setup.telegrams = {random_payload(rng)};
  setup.carrier_offset_hz = 5000.0;
  setup.start_ns = 876.5;
  setup.seed = 47;
  for (auto& path : setup.path) path = AnalogPath::identity();
  Generator running(setup);
  const double period = running.bit_period_ns();
  const PhaseRamp ramp = {setup.start_ns + 200.7 * period, 20.0 * period, -180.0};
  setup.channel[0].carrier_ramps.push_back(ramp);
  Generator planned(setup);

  // Add the ramp between samples, before it starts
  int differ = 0;
  for (uint64_t tick = 0; tick < 200000; tick += 10) {
    if (tick == 100000) running.add_carrier_ramp(0, ramp);
    differ += running.sample(tick) != planned.sample(tick);
  }
  checker.progress("carrier ramp added while running: %d of 20000 samples differ from the ramp set up", differ);
  checker.check(differ == 0, "carrier ramp added while running: %d samples differ", differ);
}

}  // namespace

int main() {
  qf::Checker checker("stim_check");
  checker.progress("CRC and telegram layout");
  check_crc(checker);
  checker.progress("sync word");
  check_sync_word(checker);
  checker.progress("bit boundaries");
  check_boundaries(checker);
  checker.progress("bit boundaries with carrier phase noise");
  check_noisy_boundaries(checker);
  checker.progress("bit boundaries with a carrier phase ramp");
  check_phase_ramps(checker);
  checker.progress("carrier phase ramp of one channel");
  check_carrier_ramps(checker);
  checker.progress("noise");
  check_noise(checker);
  checker.progress("analog paths");
  check_paths(checker);
  checker.progress("transients");
  check_transients(checker);
  checker.progress("passage profile");
  check_profile(checker);
  checker.progress("carrier phase ramp added while running");
  check_added_carrier_ramps(checker);
  return checker.finish();
}
