// Carrier slips against the bit strobe

#include <cstdio>
#include <map>

#include "targets_common.h"

using namespace qf;
using namespace qf::targets;

namespace {

struct Step {
  int channel = 0;
  int64_t bit = 0;
  double fraction = 0.0;
  bool seen = false;
  bool one_error = false;
  bool recovered = false;
};

// A stamp this far from the truth has left its candidate, which lies 40 ticks from the next
constexpr double kCandidateHalfTicks = 20.0;

}  // namespace

// 180 degree steps at 12 dB, ±5 kHz and carrier phase noise, 42 telegrams per part. Every second
// telegram from the third holds a step on one channel in turn, at a random place in a payload bit,
// and the telegram after it must come back clean.
QF_TEST(targets_slip) {
  const int telegrams = 42;
  std::mt19937_64 rng(tb.args().seed * 1000 + 1300 + tb.args().part);
  const double offset = tb.args().part % 2 ? -5000.0 : 5000.0;
  stim::Setup setup = base_setup(rng, 12.0, offset);
  tb.checker().progress("part %d: low-pass, 12 dB, offset %+.0f Hz, phase noise %.0f Hz, %d telegrams", tb.args().part,
                        offset, setup.linewidth_hz, telegrams);

  // Place the steps on the boundaries of the transponder's own carrier
  std::map<int64_t, Step> steps;
  {
    stim::Generator probe(setup);
    std::uniform_int_distribution<int> payload_bit(40, 980);
    std::uniform_real_distribution<double> fraction(0.0, 1.0);
    for (int64_t t = 2; t + 1 < telegrams; t += 2) {
      Step step;
      step.channel = static_cast<int>(steps.size() % kChannels);
      step.bit = stim::kPreambleBits + t * stim::kTelegramBits + payload_bit(rng);
      step.fraction = fraction(rng);
      const double start = probe.boundary_ns(step.bit);
      const double time = start + step.fraction * (probe.boundary_ns(step.bit + 1) - start);
      setup.channel[step.channel].phase_steps_ns.push_back(time);
      steps[t] = step;
    }
  }

  tb.reset();
  configure_delays(tb, setup);
  const int64_t time_lag = time_offset(tb);
  stim::Generator generator(setup);
  attach(tb, generator);

  // Score every record as it arrives
  std::array<int64_t, kChannels> first_step{};
  first_step.fill(telegrams);
  for (const auto& [t, step] : steps) first_step[step.channel] = std::min(first_step[step.channel], t);
  std::vector<double> stamp_errors;
  double widest_apart = 0.0;
  int jumps = 0;
  int records = 0;
  const uint64_t end =
      static_cast<uint64_t>((generator.sync_ns(telegrams) + 40 * generator.bit_period_ns()) / kTickNs);
  tb.set_cycle_limit(tb.total_cycles() + end + 100000);
  while (tb.cycle() < end) {
    Record record;
    if (!tb.wait_record(record, end - tb.cycle())) break;
    if (!record.is_telegram()) continue;
    ++records;
    int64_t t = 0;
    stamp_error_ns(generator, record.fused_stamp(), time_lag, &t);
    tb.checker().check(record.payload() == generator.payload_of(t), "telegram %lld: payload differs from the one sent",
                       static_cast<long long>(t));

    // Expect one differential error on the stepped channel in the telegram that holds the step
    auto stepped = steps.find(t);
    if (stepped != steps.end()) {
      Step& step = stepped->second;
      const unsigned bit = 1u << step.channel;
      step.seen = true;
      step.one_error = (record.member() & bit) && !(record.crc_ok() & bit) && !(record.agree() & bit) &&
                       record.disagree(step.channel) == 1;
      tb.checker().check(step.one_error,
                         "telegram %lld, step on channel %d at %.3f of bit %lld: member %u crc_ok %u agree %u, %u "
                         "disagreeing bits, expected a member with one differential error",
                         static_cast<long long>(t), step.channel, step.fraction, static_cast<long long>(step.bit),
                         record.member(), record.crc_ok(), record.agree(), record.disagree(step.channel));
    }

    // Expect that channel's next copy valid, at a found sync
    auto before = steps.find(t - 1);
    if (before != steps.end()) {
      Step& step = before->second;
      const unsigned bit = 1u << step.channel;
      step.recovered = (record.member() & bit) && (record.crc_ok() & bit) && (record.agree() & bit) &&
                       record.disagree(step.channel) == 0 && record.sync_errors(step.channel) == 0;
      tb.checker().check(step.recovered,
                         "telegram %lld after the step on channel %d at %.3f of bit %lld: member %u crc_ok %u agree %u, "
                         "%u disagreeing bits, sync errors %u, expected a valid agreeing member at a found sync",
                         static_cast<long long>(t), step.channel, step.fraction, static_cast<long long>(step.bit),
                         record.member(), record.crc_ok(), record.agree(), record.disagree(step.channel),
                         record.sync_errors(step.channel));
    }

    // Keep every channel's stamp on the true candidate after its first step
    for (int c = 0; c < kChannels; ++c) {
      if (t <= first_step[c] || !(record.member() >> c & 1u)) continue;
      const double error = stamp_error_ns(generator, record.channel_stamp(c), time_lag, nullptr);
      stamp_errors.push_back(error);
      double others = 0.0;
      int count = 0;
      for (int o = 0; o < kChannels; ++o) {
        if (o == c || !(record.member() >> o & 1u)) continue;
        others += double(record.channel_stamp(o));
        ++count;
      }
      if (count) widest_apart = std::max(widest_apart, std::abs(double(record.channel_stamp(c)) - others / count));
      if (std::abs(error) >= kCandidateHalfTicks * kTickNs) {
        ++jumps;
        tb.checker().progress("telegram %lld: channel %d stamp %+.1f ns from the truth", static_cast<long long>(t), c,
                              error);
      }
    }
    if (records % 10 == 0) tb.checker().progress("%d telegram records", records);
  }

  // Report and judge
  int seen = 0;
  int one_error = 0;
  int recovered = 0;
  for (const auto& [t, step] : steps) {
    tb.checker().check(step.seen, "telegram %lld with the step on channel %d has no record", static_cast<long long>(t),
                       step.channel);
    seen += step.seen;
    one_error += step.one_error;
    recovered += step.recovered;
  }
  double squares = 0.0;
  for (double error : stamp_errors) squares += error * error;
  const double stamp_rms = rms(stamp_errors);
  tb.checker().progress("%zu steps: %d with one differential error, %d followed by a valid copy, %d of %d records seen",
                        steps.size(), one_error, recovered, seen, records);
  tb.checker().progress("stamps after a step: %.2f ns RMS over %zu, %d off their candidate, widest %.1f ticks from "
                        "the other channels", stamp_rms, stamp_errors.size(), jumps, widest_apart);
  for (int c = 0; c < kChannels; ++c) {
    ChannelStatus status = read_status(tb, c);
    tb.checker().progress("channel %d: carrier lock losses %u, slip flags %u, timing lock losses %u", c,
                          status.carrier_losses, status.slips, status.timing_losses);
    tb.checker().check(status.carrier_losses == 0 && status.timing_losses == 0,
                       "channel %d: %u carrier and %u timing lock losses", c, status.carrier_losses,
                       status.timing_losses);
  }
  tb.checker().progress("slip-sum part=%d steps=%zu one_error=%d recovered=%d stamps=%zu jumps=%d squares=%.6f",
                        tb.args().part, steps.size(), one_error, recovered, stamp_errors.size(), jumps, squares);
  tb.checker().check(jumps == 0, "%d stamps off their candidate after a step", jumps);
  tb.checker().check(!stamp_errors.empty() && stamp_rms <= kStampRmsNs, "stamp error after a step %.2f ns RMS, target "
                     "%.0f ns", stamp_rms, kStampRmsNs);
}
