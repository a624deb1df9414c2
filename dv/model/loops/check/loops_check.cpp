// Loop model lock times

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <vector>

#include "loops/loops.h"
#include "stim/stim.h"
#include "tb_check.h"

using namespace qf;

namespace {

struct LockTimes {
  std::vector<double> carrier;
  std::vector<double> timing;
};

double percentile(std::vector<double> values, double share) {
  std::sort(values.begin(), values.end());
  size_t index = static_cast<size_t>(std::ceil(share * values.size())) - 1;
  return values[std::min(index, values.size() - 1)];
}

// Run the model from onset for a number of bits and return each channel's lock times in bits
LockTimes run(double ebn0_db, int passages, uint64_t seed, int bits) {
  LockTimes times;
  std::mt19937_64 rng(seed);
  for (int passage = 0; passage < passages; ++passage) {
    stim::Setup setup;
    setup.telegrams.push_back(stim::random_payload(rng));
    setup.carrier_offset_hz = std::uniform_real_distribution<double>(-5000.0, 5000.0)(rng);
    setup.linewidth_hz = 10.0;
    setup.start_ns = 20000.0 + std::uniform_real_distribution<double>(0.0, 2000.0)(rng);
    setup.seed = rng();
    for (auto& ch : setup.channel) ch.ebn0_db = ebn0_db;
    stim::Generator generator(setup);
    std::array<loops::ChannelLoops, 3> model;
    std::array<double, 3> carrier_at;
    std::array<double, 3> timing_at;
    carrier_at.fill(1e9);
    timing_at.fill(1e9);
    double onset = generator.field_on_ns() / stim::kTickNs;
    double bit = generator.bit_period_ns() / stim::kTickNs;
    uint64_t end = static_cast<uint64_t>(onset + bits * bit);
    for (uint64_t tick = 0; tick < end; tick += 10) {
      auto codes = generator.sample(tick);
      double when = (static_cast<double>(tick) - onset) / bit;
      for (int c = 0; c < 3; ++c) {
        model[c].adc(codes[c]);
        if (model[c].carrier_locked() && carrier_at[c] > 1e8) carrier_at[c] = when;
        if (model[c].timing_locked() && timing_at[c] > 1e8) timing_at[c] = when;
      }
    }
    for (int c = 0; c < 3; ++c) {
      times.carrier.push_back(carrier_at[c]);
      times.timing.push_back(timing_at[c]);
    }
  }
  return times;
}

}  // namespace

int main(int argc, char** argv) {
  Checker checker("loops_check");
  int passages = static_cast<int>(plusarg(argc, argv, "passages", 100));
  for (double ebn0 : {6.2, 10.0, 12.0}) {
    LockTimes times = run(ebn0, passages, 17, 400);
    double carrier = percentile(times.carrier, 0.95);
    double timing = percentile(times.timing, 0.95);
    auto shown = [](double bits) { return bits > 1e8 ? -1.0 : bits; };
    checker.progress("%.1f dB: 95th percentile lock time carrier %.1f bits, timing %.1f bits over %zu channel passages "
                     "(-1 is no lock in 400 bits)",
                     ebn0, shown(carrier), shown(timing), times.carrier.size());
    int unlocked = 0;
    for (double t : times.timing) unlocked += t > 400;
    checker.progress("%.1f dB: median carrier %.1f bits, timing %.1f bits, %d without timing lock", ebn0,
                     shown(percentile(times.carrier, 0.5)), shown(percentile(times.timing, 0.5)), unlocked);
    // The acquisition target applies at 10 dB and above; 6.2 dB is reported only
    if (ebn0 >= 10.0) checker.check(carrier < 400 && timing < 400, "%.1f dB: the model does not lock in 400 bits", ebn0);
  }
  return checker.finish();
}
