// Repeat combining study

#include <algorithm>
#include <array>
#include <atomic>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <mutex>
#include <random>
#include <string>
#include <thread>
#include <vector>

#include "carrier_model.h"
#include "combine_model.h"
#include "frontend_model.h"
#include "stim/stim.h"
#include "tb_check.h"
#include "timing_model.h"

using namespace qf;
namespace cb = qf::combine;

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr int kChannels = 3;
constexpr int kCyclesPerAdcSample = 10;
constexpr double kCentreLagTicks = kCyclesPerAdcSample * (kFirTaps - 1) / 2.0;
constexpr unsigned kDcShift = 10;
constexpr double kIdleCycles = 2560.0;
constexpr double kEntryThresh = 0x100000;
constexpr double kExitThresh = 0x80000;
constexpr int kEntryHold = 4;
constexpr int kExitHold = 4;
constexpr int kEnvelopeSamples = 16;
constexpr int kLeadBits = 160;
constexpr int kPreamble = stim::kPreambleBits;

constexpr double kDesignEbn0 = 6.2;
constexpr double kTargetPb = 2.8e-4;
constexpr double kTargetEbn0 = 5.9;
constexpr double kReceptionShare = 0.95;
constexpr int kReceptionTelegrams = 6;
constexpr int kReceptionDepth = 4;
constexpr long kMinCombinedBits = 300000;
constexpr long kMinSweepBits = 150000;
constexpr double kFalseTripLimit = 1e-6;
constexpr int kThresholds[] = {9, 10, 11, 12, 13, 14, 15, 16};
constexpr int kCostRepeats = 5;

// Weight rules. As specified, the weight is zero while the channel's passage is closed. The
// variant also zeroes it after every single envelope sample below the exit threshold, which the
// design does not use. It is kept for the comparison.
constexpr int kRules = 2;
constexpr int kSpecified = 0;
constexpr int kSingleSamples = 1;
const char* const kRuleNames[kRules] = {"as specified", "single samples below the exit threshold (not used)"};
constexpr int kRuleWidth = 50;

struct BitRecord {
  cb::SoftBit soft;
  bool below_exit = false;  // at the last envelope sample before the bit
  int64_t tag = 0;          // bit on air
  double time = 0.0;        // boundary in ticks
};

// Close the passage for a bit after a sample below the exit threshold in the variant. That zeroes
// its weight and voids its repeat with cause Passage, as the rule on single samples did.
cb::SoftBit under_rule(const BitRecord& record, int rule) {
  cb::SoftBit soft = record.soft;
  if (rule == kSingleSamples && record.below_exit) soft.open = false;
  return soft;
}

double q_function(double x) { return 0.5 * std::erfc(x / std::sqrt(2.0)); }

double debpsk_pb(double ebn0_db) {
  double p = q_function(std::sqrt(2.0 * std::pow(10.0, ebn0_db / 10.0)));
  return 2.0 * p * (1.0 - p);
}

double debpsk_ebn0_db(double pb) {
  double low = 0.0;
  double high = 20.0;
  for (int i = 0; i < 200; ++i) {
    double mid = 0.5 * (low + high);
    if (debpsk_pb(mid) > pb) {
      low = mid;
    } else {
      high = mid;
    }
  }
  return 0.5 * (low + high);
}

// Settings

struct Options {
  int threads = 2;
  double scale = 1.0;
  uint64_t seed = 2024;
  int pb_passages = 5;        // per offset at the design point
  int pb_telegrams = 26;
  int sweep_passages = 2;     // per offset and sweep point
  std::vector<double> sweep = {5.0, 5.4, 5.8};
  int reception_passages = 100;
  int step_passages = 5;      // per Eb/N0
  int step_telegrams = 21;
  int content_passages = 1;
  int judge = kSpecified;     // weight rule on which the targets are judged
  unsigned gain = 0x100;      // front-end gain, Q8.8
  cb::Config config;
  std::string part = "all";
};

// Take key=value settings, and return the first argument that is not one
std::string parse(Options& options, int argc, char** argv) {
  static const char* const keys[] = {"threads", "scale", "seed", "pb_passages", "pb_telegrams", "sweep_passages",
                                     "reception_passages", "step_passages", "distance", "step_thresh", "part",
                                     "judge", "gain"};
  for (int i = 1; i < argc; ++i) {
    const char* eq = std::strchr(argv[i], '=');
    if (eq == nullptr) return argv[i];
    std::string key(argv[i], eq - argv[i]);
    if (std::find(std::begin(keys), std::end(keys), key) == std::end(keys)) return argv[i];
    std::string value(eq + 1);
    if (key == "threads") options.threads = std::max(1, std::atoi(value.c_str()));
    if (key == "scale") options.scale = std::atof(value.c_str());
    if (key == "seed") options.seed = std::strtoull(value.c_str(), nullptr, 0);
    if (key == "pb_passages") options.pb_passages = std::atoi(value.c_str());
    if (key == "pb_telegrams") options.pb_telegrams = std::atoi(value.c_str());
    if (key == "sweep_passages") options.sweep_passages = std::atoi(value.c_str());
    if (key == "reception_passages") options.reception_passages = std::atoi(value.c_str());
    if (key == "step_passages") options.step_passages = std::atoi(value.c_str());
    if (key == "distance") options.config.distance = std::atoi(value.c_str());
    if (key == "step_thresh") options.config.step_thresh = std::atoi(value.c_str());
    if (key == "part") options.part = value;
    if (key == "judge") options.judge = std::atoi(value.c_str()) != 0;
    if (key == "gain") options.gain = static_cast<unsigned>(std::strtoul(value.c_str(), nullptr, 0));
  }
  auto scaled = [&](int count) { return std::max(1, static_cast<int>(std::lround(count * options.scale))); };
  options.pb_passages = scaled(options.pb_passages);
  options.sweep_passages = scaled(options.sweep_passages);
  options.step_passages = scaled(options.step_passages);
  return "";
}

// One channel from ADC codes to soft bits with the flags the combiner takes

class Chain {
 public:
  Chain(const TimingModelConfig& config, double delay_ticks, unsigned gain)
      : carrier_(carrier_reset_settings()), timing_(config), delay_ticks_(delay_ticks), gain_(gain) {
    carrier_.reset();
  }

  double envelope_mean() const { return envelope_samples_ ? envelope_total_ / envelope_samples_ : 0.0; }
  int64_t envelope_samples() const { return envelope_samples_; }
  int64_t envelope_below() const { return envelope_below_; }

  bool adc(const stim::Generator& generator, int code, uint64_t tick, BitRecord* out) {
    FrontendSample sample;
    if (!frontend_.push(code, kDcShift, gain_, &sample)) return false;
    envelope(sample);
    CarrierOutput ref = carrier_.step(Complex(sample.i, sample.q));
    double centre = static_cast<double>(tick) - kCentreLagTicks;
    ModelBit bit;
    bool emitted = timing_.step(ref.derotated.real(), ref.derotated.imag(), 2.0 * kPi * ref.reference_cycles, centre,
                                &bit, ref.lock);
    if (!emitted) return false;
    double antenna_ns = (bit.boundary_time - delay_ticks_) * stim::kTickNs;
    out->tag = std::lround((antenna_ns - generator.boundary_ns(0)) / generator.bit_period_ns());
    out->time = bit.boundary_time;
    out->soft.level = bit.level;
    out->soft.carrier_lock = ref.lock;
    out->soft.timing_lock = timing_.lock();
    out->soft.open = open_;
    out->below_exit = below_exit_;
    return true;
  }

 private:
  // Envelope over groups of 16 samples, and the channel's open state on its two thresholds
  void envelope(const FrontendSample& sample) {
    envelope_sum_ += static_cast<double>(sample.i) * sample.i + static_cast<double>(sample.q) * sample.q;
    if (++envelope_count_ < kEnvelopeSamples) return;
    double level = std::floor(envelope_sum_ / kEnvelopeSamples);
    envelope_sum_ = 0.0;
    envelope_count_ = 0;
    below_exit_ = level < kExitThresh;
    if (open_) {
      envelope_total_ += level;
      ++envelope_samples_;
      envelope_below_ += below_exit_;
    }
    above_run_ = level > kEntryThresh ? above_run_ + 1 : 0;
    below_run_ = below_exit_ ? below_run_ + 1 : 0;
    if (!open_ && above_run_ >= kEntryHold) open_ = true;
    if (open_ && below_run_ >= kExitHold) open_ = false;
  }

  FrontendModel frontend_;
  CarrierModel carrier_;
  TimingModel timing_;
  double delay_ticks_;
  unsigned gain_;
  double envelope_total_ = 0.0;
  int64_t envelope_samples_ = 0;
  int64_t envelope_below_ = 0;
  double envelope_sum_ = 0.0;
  int envelope_count_ = 0;
  int above_run_ = 0;
  int below_run_ = 0;
  bool open_ = false;
  bool below_exit_ = false;
};

// Jobs

enum class Kind { Pb, Reception, Steps, Content };

struct StepPlan {
  int telegram = 0;
  int position = 0;
  double fraction = 0.0;
};

struct Job {
  Kind kind = Kind::Pb;
  double ebn0_db = kDesignEbn0;
  double offset_hz = 5000.0;
  int telegrams = 26;
  int depth = 2;
  bool field_off = false;
  bool two_telegrams = false;
  uint64_t seed = 1;
  std::array<std::vector<StepPlan>, kChannels> steps;
};

struct ChannelRun {
  std::vector<BitRecord> bits;
  std::array<std::vector<cb::Completion>, kRules> done;
  std::vector<cb::Completion> single_done;  // the same bits through a framer at depth 1
  std::array<cb::Counters, kRules> counters;
  std::vector<int64_t> drops;  // framer time-outs, 2i before bit i and 2i + 1 after it
  int64_t first_locked = -1;  // first bit with carrier and timing lock
  int64_t unlocked_after = 0;  // bits without lock after the first locked one
  int64_t below_exit = 0;
  int64_t closed = 0;
  double envelope_mean = 0.0;   // while open
  int64_t envelope_samples = 0;
  int64_t envelope_below = 0;
};

// Truth of a passage
struct Truth {
  std::vector<cb::Bits> repeats;
  std::vector<int8_t> coherent;  // coherent sign of each bit on air

  int64_t telegram(int64_t sync_tag) const {
    int64_t offset = sync_tag - kPreamble - (cb::kSyncBits - 1);
    if (offset < 0 || offset % cb::kTelegramBits != 0) return -1;
    return offset / cb::kTelegramBits;
  }
  const cb::Bits& bits(int64_t telegram) const { return repeats[static_cast<size_t>(telegram) % repeats.size()]; }
  int sign(int64_t tag) const {
    return tag >= 0 && tag < static_cast<int64_t>(coherent.size()) ? coherent[static_cast<size_t>(tag)] : 0;
  }
};

bool whole(const cb::Completion& c) { return c.last_tag - c.sync_tag == cb::kRepeatBits; }

int hamming(const cb::Bits& a, const cb::Bits& b) {
  int count = 0;
  for (int p = 0; p < cb::kRepeatBits; ++p) count += a[p] != b[p];
  return count;
}

// Tallies

struct Batch {
  double bits = 0.0;
  double errors = 0.0;
};

struct StepCount {
  int64_t compared = 0;
  int64_t disagreements = 0;
  int64_t declared = 0;
  int64_t explained = 0;  // at a slip of the reference seen in the truth
};

struct PbTally {
  int64_t single_copies = 0;
  int64_t single_valid = 0;
  int64_t single_bits = 0;
  int64_t single_errors = 0;
  int64_t expected = 0;
  int64_t formed = 0;
  int64_t combined_bits = 0;
  int64_t combined_errors = 0;
  int64_t combined_valid = 0;
  int64_t slipped = 0;
  int64_t uncaptured = 0;
  int64_t unpaired = 0;
  int64_t coasted = 0;
  std::array<int64_t, cb::kCauses> restarted{};
  std::array<int64_t, cb::kCauses> voided{};
  std::vector<Batch> single_batches;
  std::vector<Batch> combined_batches;
  std::vector<int> distances;
  std::map<int, StepCount> steps;

  void merge(const PbTally& other) {
    single_copies += other.single_copies;
    single_valid += other.single_valid;
    single_bits += other.single_bits;
    single_errors += other.single_errors;
    expected += other.expected;
    formed += other.formed;
    combined_bits += other.combined_bits;
    combined_errors += other.combined_errors;
    combined_valid += other.combined_valid;
    slipped += other.slipped;
    uncaptured += other.uncaptured;
    unpaired += other.unpaired;
    coasted += other.coasted;
    for (int k = 0; k < cb::kCauses; ++k) {
      restarted[k] += other.restarted[k];
      voided[k] += other.voided[k];
    }
    single_batches.insert(single_batches.end(), other.single_batches.begin(), other.single_batches.end());
    combined_batches.insert(combined_batches.end(), other.combined_batches.begin(), other.combined_batches.end());
    distances.insert(distances.end(), other.distances.begin(), other.distances.end());
    for (const auto& [threshold, count] : other.steps) {
      StepCount& mine = steps[threshold];
      mine.compared += count.compared;
      mine.disagreements += count.disagreements;
      mine.declared += count.declared;
      mine.explained += count.explained;
    }
  }
};

struct Detection {
  int64_t trials = 0;
  int64_t detected = 0;
  int64_t exact = 0;     // change point at the bit that holds more of the time after the step
  int64_t valid = 0;     // combined copy of the stepped repeat valid
  std::vector<double> delays;
  std::map<int, int64_t> change_offsets;
};

struct CostTally {
  int64_t trials = 0;
  std::array<int64_t, kCostRepeats> formed{};
  std::array<int64_t, kCostRepeats> valid{};
  std::array<int64_t, kCostRepeats> baseline_formed{};
  std::array<int64_t, kCostRepeats> baseline_valid{};
  std::map<int, int64_t> valid_again;  // first later repeat from which every copy is valid, kCostRepeats for never
  int64_t corrected = 0;
  int64_t corrected_exact = 0;
  int64_t content_restarts = 0;
  int64_t step_restarts = 0;
};

struct StepTally {
  std::map<int, Detection> detection;
  CostTally cost;

  void merge(const StepTally& other) {
    for (const auto& [threshold, d] : other.detection) {
      Detection& mine = detection[threshold];
      mine.trials += d.trials;
      mine.detected += d.detected;
      mine.exact += d.exact;
      mine.valid += d.valid;
      mine.delays.insert(mine.delays.end(), d.delays.begin(), d.delays.end());
      for (const auto& [offset, count] : d.change_offsets) mine.change_offsets[offset] += count;
    }
    const CostTally& c = other.cost;
    cost.trials += c.trials;
    for (int k = 0; k < kCostRepeats; ++k) {
      cost.formed[k] += c.formed[k];
      cost.valid[k] += c.valid[k];
      cost.baseline_formed[k] += c.baseline_formed[k];
      cost.baseline_valid[k] += c.baseline_valid[k];
    }
    for (const auto& [k, count] : c.valid_again) cost.valid_again[k] += count;
    cost.corrected += c.corrected;
    cost.corrected_exact += c.corrected_exact;
    cost.content_restarts += c.content_restarts;
    cost.step_restarts += c.step_restarts;
  }
};

struct ReceptionTally {
  int passages = 0;
  int accepted = 0;
  int single_accepted = 0;
  int wrong = 0;
  std::map<int, int> first_accepted;  // telegram index, -1 for none
  std::map<int, int> first_single;
  std::array<std::array<int64_t, kReceptionTelegrams>, 2> valid_copies{};  // combined run, then single run
  std::array<int64_t, kReceptionTelegrams> combined_delivered{};
  std::array<int64_t, cb::kCauses> restarts{};
  std::map<int, std::vector<int>> distances;  // by depth
  std::map<int, std::array<int64_t, 2>> depth_valid;  // formed, valid by depth
  int64_t steps = 0;
  int64_t steps_formed = 0;   // in copies at the true phase that were not voided
  int64_t steps_at_slips = 0;
  int64_t conflicts = 0;
  std::vector<double> first_locked;
  int64_t unlocked_after = 0;
  int64_t below_exit = 0;
  int64_t closed = 0;
  int64_t bits = 0;
  std::array<double, kChannels> envelope_total{};  // mean level while open, summed over passages
  std::array<int64_t, kChannels> envelope_samples{};
  std::array<int64_t, kChannels> envelope_below{};
  std::array<int64_t, kChannels> channel_bits{};
  std::array<int64_t, kChannels> channel_below{};

  void merge(const ReceptionTally& other) {
    for (int c = 0; c < kChannels; ++c) {
      envelope_total[c] += other.envelope_total[c];
      envelope_samples[c] += other.envelope_samples[c];
      envelope_below[c] += other.envelope_below[c];
      channel_bits[c] += other.channel_bits[c];
      channel_below[c] += other.channel_below[c];
    }
    passages += other.passages;
    accepted += other.accepted;
    single_accepted += other.single_accepted;
    wrong += other.wrong;
    for (const auto& [k, n] : other.first_accepted) first_accepted[k] += n;
    for (const auto& [k, n] : other.first_single) first_single[k] += n;
    for (int r = 0; r < 2; ++r)
      for (int m = 0; m < kReceptionTelegrams; ++m) valid_copies[r][m] += other.valid_copies[r][m];
    for (int m = 0; m < kReceptionTelegrams; ++m) combined_delivered[m] += other.combined_delivered[m];
    for (int k = 0; k < cb::kCauses; ++k) restarts[k] += other.restarts[k];
    for (const auto& [n, list] : other.distances) distances[n].insert(distances[n].end(), list.begin(), list.end());
    for (const auto& [n, counts] : other.depth_valid) {
      depth_valid[n][0] += counts[0];
      depth_valid[n][1] += counts[1];
    }
    steps += other.steps;
    steps_formed += other.steps_formed;
    steps_at_slips += other.steps_at_slips;
    conflicts += other.conflicts;
    first_locked.insert(first_locked.end(), other.first_locked.begin(), other.first_locked.end());
    unlocked_after += other.unlocked_after;
    below_exit += other.below_exit;
    closed += other.closed;
    bits += other.bits;
  }
};

struct ContentTally {
  int64_t added = 0;
  int64_t tripped = 0;
  int min_distance = cb::kDistanceLimit;

  void merge(const ContentTally& other) {
    added += other.added;
    tripped += other.tripped;
    min_distance = std::min(min_distance, other.min_distance);
  }
};

struct JobResult {
  std::array<PbTally, kRules> pb;
  std::array<StepTally, kRules> steps;
  std::array<ReceptionTally, kRules> reception;
  std::array<ContentTally, kRules> content;
  std::string summary;
};

// Replay of recorded bits into a fresh combiner

struct ReplayCopy {
  int depth = 0;
  bool voided = false;
  int void_cause = -1;
  int restart_cause = -1;
  cb::Bits combined{};
  cb::Decision decision;
  std::vector<cb::Step> steps;
  int compared = 0;
  int disagreements = 0;
};

// Feed the bits from a lead-in before the first repeat's sync word, with a start after each sync
// position and the framer's decision at each repeat's end
std::vector<ReplayCopy> replay(const ChannelRun& run, const std::vector<const cb::Completion*>& repeats,
                               const cb::Config& config, int rule) {
  cb::Combiner combiner(config);
  std::vector<ReplayCopy> copies;
  int64_t from = std::max<int64_t>(0, repeats.front()->sync_index - (cb::kSyncBits - 1) - kLeadBits);
  int64_t to = repeats.back()->sync_index + cb::kRepeatBits;
  size_t next = 0;
  int position = -1;
  ReplayCopy copy;
  auto drop = std::lower_bound(run.drops.begin(), run.drops.end(), 2 * from);
  for (int64_t i = from; i <= to && i < static_cast<int64_t>(run.bits.size()); ++i) {
    int bit = 0;
    if (drop != run.drops.end() && *drop == 2 * i) {
      combiner.drop();
      ++drop;
    }
    bool inside = combiner.bit(under_rule(run.bits[static_cast<size_t>(i)], rule), &bit);
    if (drop != run.drops.end() && *drop == 2 * i + 1) {
      combiner.drop();
      ++drop;
    }
    if (inside && position >= 0) {
      copy.combined[position] = static_cast<uint8_t>(bit);
      if (++position == cb::kRepeatBits) {
        const cb::Completion& repeat = *repeats[next - 1];
        copy.voided = combiner.voided();
        copy.void_cause = copy.voided ? combiner.pending_cause() : -1;
        copy.steps = combiner.steps();
        copy.compared = combiner.compared();
        copy.disagreements = combiner.disagreements();
        copy.decision = cb::decide(repeat.single, copy.combined, copy.depth, copy.voided, repeat.coasted, config);
        combiner.finish(copy.decision.deliver_combined, copy.decision.content);
        copies.push_back(copy);
        position = -1;
      }
    }
    if (next < repeats.size() && i == repeats[next]->sync_index) {
      combiner.start(repeats[next]->coasted, true);
      copy = ReplayCopy();
      copy.depth = combiner.depth();
      copy.restart_cause = combiner.restart_cause();
      position = 0;
      ++next;
    }
  }
  return copies;
}

// Completions at the true phase, by telegram on air
std::map<int64_t, const cb::Completion*> by_telegram(const std::vector<cb::Completion>& done, const Truth& truth) {
  std::map<int64_t, const cb::Completion*> map;
  for (const cb::Completion& c : done) {
    int64_t m = truth.telegram(c.sync_tag);
    if (m >= 0) map[m] = &c;
  }
  return map;
}

// Majority of the soft bits' polarity against the truth over a span of a repeat's positions
int polarity_over(const ChannelRun& run, const Truth& truth, const cb::Completion& repeat, int first, int last) {
  int sum = 0;
  for (int p = std::max(first, 0); p <= std::min(last, cb::kRepeatBits - 1); ++p) {
    const BitRecord& record = run.bits[static_cast<size_t>(repeat.sync_index + 1 + p)];
    sum += (record.soft.level < 0.0 ? -1 : 1) * truth.sign(record.tag);
  }
  return sum > 0 ? 1 : (sum < 0 ? -1 : 0);
}

bool slip_near(const ChannelRun& run, const Truth& truth, const cb::Completion& repeat, int change) {
  return polarity_over(run, truth, repeat, change - 24, change - 1) != polarity_over(run, truth, repeat, change, change + 23);
}

// Analyses

PbTally analyze_pb(const std::array<ChannelRun, kChannels>& runs, const Truth& truth, const Job& job,
                   const cb::Config& base, int rule) {
  PbTally tally;
  for (const ChannelRun& run : runs) {
    auto repeats = by_telegram(run.done[rule], truth);
    Batch single_batch;
    Batch combined_batch;

    // Second repeats of consecutive pairs
    for (int m = 1; m < job.telegrams; ++m) {
      ++tally.expected;
      auto second = repeats.find(m);
      auto first = repeats.find(m - 1);
      if (second == repeats.end()) {
        ++tally.uncaptured;
        continue;
      }
      if (first == repeats.end()) {
        ++tally.unpaired;
        continue;
      }
      if (second->second->coasted) {
        ++tally.coasted;
        continue;
      }
      // Combine the pair at the configured threshold, then count the steps at every threshold
      cb::Config config = base;
      config.depth = 2;
      std::vector<const cb::Completion*> pair = {first->second, second->second};
      std::vector<ReplayCopy> copies = replay(run, pair, config, rule);
      if (copies.size() != 2) continue;
      const ReplayCopy& copy = copies[1];
      if (copy.depth != 2) {
        ++tally.restarted[std::max(copy.restart_cause, 0)];
        continue;
      }
      if (copy.voided) {
        ++tally.voided[std::max(copy.void_cause, 0)];
        continue;
      }
      // Single copy of the same repeat beside it
      int single_errors = hamming(second->second->single, truth.bits(m));
      ++tally.single_copies;
      tally.single_valid += copy.decision.single_ok;
      tally.single_bits += cb::kRepeatBits;
      tally.single_errors += single_errors;
      single_batch.bits += cb::kRepeatBits;
      single_batch.errors += single_errors;

      int errors = hamming(copy.combined, truth.bits(m));
      ++tally.formed;
      tally.combined_bits += cb::kRepeatBits;
      tally.combined_errors += errors;
      tally.combined_valid += copy.decision.combined_ok;
      tally.slipped += !whole(*second->second) || !whole(*first->second);
      tally.distances.push_back(copy.decision.distance);
      combined_batch.bits += cb::kRepeatBits;
      combined_batch.errors += errors;
      for (int threshold : kThresholds) {
        cb::Config other = config;
        other.step_thresh = threshold;
        std::vector<ReplayCopy> again = threshold == config.effective_step() ? copies : replay(run, pair, other, rule);
        if (again.size() != 2 || again[1].depth != 2 || again[1].voided) continue;
        StepCount& count = tally.steps[threshold];
        count.compared += again[1].compared;
        count.disagreements += again[1].disagreements;
        for (const cb::Step& step : again[1].steps) {
          ++count.declared;
          count.explained += slip_near(run, truth, *second->second, step.change) ||
                             slip_near(run, truth, *first->second, step.change);
        }
      }
    }
    tally.single_batches.push_back(single_batch);
    tally.combined_batches.push_back(combined_batch);
  }
  return tally;
}

StepTally analyze_steps(const std::array<ChannelRun, kChannels>& runs, const Truth& truth, const Job& job,
                        const cb::Config& base, int rule) {
  StepTally tally;
  for (int c = 0; c < kChannels; ++c) {
    const ChannelRun& run = runs[c];
    auto repeats = by_telegram(run.done[rule], truth);
    auto have = [&](int first, int count) {
      for (int m = first; m < first + count; ++m)
        if (!repeats.count(m) || repeats.at(m)->coasted) return false;
      return true;
    };
    for (const StepPlan& plan : job.steps[c]) {
      int m = plan.telegram;

      // The step in an added repeat, against an accumulation of one repeat
      if (have(m - 1, 2)) {
        for (int threshold : kThresholds) {
          cb::Config config = base;
          config.depth = 2;
          config.step_thresh = threshold;
          std::vector<ReplayCopy> copies = replay(run, {repeats.at(m - 1), repeats.at(m)}, config, rule);
          if (copies.size() != 2 || copies[1].depth != 2 || copies[1].voided) continue;
          Detection& d = tally.detection[threshold];
          ++d.trials;
          d.valid += copies[1].decision.combined_ok;
          for (const cb::Step& step : copies[1].steps) {
            if (step.position < plan.position) continue;
            ++d.detected;
            d.delays.push_back(step.position - plan.position);
            int offset = step.change - plan.position;
            ++d.change_offsets[offset];
            d.exact += offset == (plan.fraction < 0.5 ? 0 : 1);
            break;
          }
        }
      }

      // The step in the written repeat, and the same number of clean repeats before it
      if (!have(m, kCostRepeats)) continue;
      cb::Config config = base;
      config.depth = cb::kMaxDepth;
      std::vector<const cb::Completion*> after;
      for (int k = 0; k < kCostRepeats; ++k) after.push_back(repeats.at(m + k));
      std::vector<ReplayCopy> copies = replay(run, after, config, rule);
      if (copies.size() != static_cast<size_t>(kCostRepeats) || copies[0].depth != 1) continue;
      CostTally& cost = tally.cost;
      ++cost.trials;
      int valid_again = kCostRepeats;
      bool corrected = false;
      for (int k = 1; k < kCostRepeats; ++k) {
        const ReplayCopy& copy = copies[k];
        bool formed = copy.depth >= 2 && !copy.voided;
        bool valid = formed && copy.decision.combined_ok && copy.decision.distance <= config.distance;
        cost.formed[k] += formed;
        cost.valid[k] += valid;
        if (copy.restart_cause == cb::kCauseContent) ++cost.content_restarts;
        if (copy.restart_cause == cb::kCauseStep) ++cost.step_restarts;
        for (const cb::Step& step : copy.steps) {
          if (step.action != cb::kStepCorrect || corrected) continue;
          corrected = true;
          ++cost.corrected;
          cost.corrected_exact += step.change - plan.position == (plan.fraction < 0.5 ? 0 : 1);
        }
        if (!valid) valid_again = kCostRepeats;
        if (valid && valid_again == kCostRepeats) valid_again = k;
      }
      ++cost.valid_again[valid_again];

      // Clean repeats of the same channel before the step, with no step of the plan in them
      if (m < kCostRepeats || !have(m - kCostRepeats + 1, kCostRepeats - 1)) continue;
      std::vector<const cb::Completion*> before;
      for (int k = m - kCostRepeats + 1; k < m; ++k) before.push_back(repeats.at(k));
      bool clean = true;
      for (const StepPlan& other : job.steps[c]) clean = clean && (other.telegram < m - kCostRepeats + 1 || other.telegram >= m);
      if (!clean) continue;
      std::vector<ReplayCopy> reference = replay(run, before, config, rule);
      if (reference.size() != before.size() || reference[0].depth != 1) continue;
      for (size_t k = 1; k < reference.size(); ++k) {
        const ReplayCopy& copy = reference[k];
        bool formed = copy.depth >= 2 && !copy.voided;
        cost.baseline_formed[k] += formed;
        cost.baseline_valid[k] += formed && copy.decision.combined_ok && copy.decision.distance <= config.distance;
      }
    }
  }
  return tally;
}

struct Member {
  bool valid = false;
  bool combined = false;
  const cb::Bits* bits = nullptr;
};

// Vote one telegram as the voter does, with the rule that a valid single copy outranks combined ones
int vote(const std::vector<Member>& members, const cb::Bits& truth, bool* conflict) {
  *conflict = false;
  for (const Member& a : members)
    for (const Member& b : members)
      if (a.valid && b.valid && !a.combined && b.combined && *a.bits != *b.bits) *conflict = true;
  for (size_t i = 0; i < members.size(); ++i) {
    for (size_t j = i + 1; j < members.size(); ++j) {
      const Member& a = members[i];
      const Member& b = members[j];
      if (!a.valid || !b.valid || (*conflict && (a.combined || b.combined))) continue;
      if (*a.bits == *b.bits) return *a.bits == truth ? 1 : -1;
    }
  }
  return 0;
}

ReceptionTally analyze_reception(const std::array<ChannelRun, kChannels>& runs, const Truth& truth, int rule) {
  ReceptionTally tally;
  tally.passages = 1;
  int first[2] = {-1, -1};
  for (int pass = 0; pass < 2; ++pass) {
    std::array<std::map<int64_t, const cb::Completion*>, kChannels> repeats;
    for (int c = 0; c < kChannels; ++c) repeats[c] = by_telegram(pass == 0 ? runs[c].done[rule] : runs[c].single_done, truth);
    for (int m = 0; m < kReceptionTelegrams; ++m) {
      std::vector<Member> members;
      for (int c = 0; c < kChannels; ++c) {
        auto found = repeats[c].find(m);
        if (found == repeats[c].end()) continue;
        const cb::Completion& done = *found->second;
        Member member;
        member.valid = done.crc_ok;
        member.combined = done.delivered_depth >= 2;
        member.bits = member.combined ? &done.combined : &done.single;
        members.push_back(member);
        tally.valid_copies[pass][m] += done.crc_ok;
        if (pass == 0) tally.combined_delivered[m] += member.combined;
      }
      bool conflict = false;
      int result = vote(members, truth.bits(m), &conflict);
      if (pass == 0) tally.conflicts += conflict;
      if (result < 0) ++tally.wrong;
      if (result > 0 && first[pass] < 0) first[pass] = m;
    }
  }
  tally.accepted = first[0] >= 0;
  tally.single_accepted = first[1] >= 0;
  ++tally.first_accepted[first[0]];
  ++tally.first_single[first[1]];

  for (int c = 0; c < kChannels; ++c) {
    const ChannelRun& run = runs[c];
    tally.envelope_total[c] += run.envelope_mean * run.envelope_samples;
    tally.envelope_samples[c] += run.envelope_samples;
    tally.envelope_below[c] += run.envelope_below;
    tally.channel_bits[c] += static_cast<int64_t>(run.bits.size());
    tally.channel_below[c] += run.below_exit;
  }
  for (const ChannelRun& run : runs) {
    for (int k = 0; k < cb::kCauses; ++k) tally.restarts[k] += run.counters[rule].restarts[k];
    tally.steps += run.counters[rule].steps;
    const std::vector<cb::Completion>& list = run.done[rule];
    for (size_t i = 0; i < list.size(); ++i) {
      const cb::Completion& done = list[i];
      int64_t m = truth.telegram(done.sync_tag);

      // Look for a slip in this repeat or any earlier one back to the written repeat of its accumulation
      for (const cb::Step& step : done.steps) {
        if (m < 0 || !whole(done) || done.voided) continue;
        ++tally.steps_formed;
        bool at_slip = false;
        for (size_t k = i + 1; k-- > 0;) {
          if (whole(list[k])) at_slip = at_slip || slip_near(run, truth, list[k], step.change);
          if (list[k].written) break;
        }
        tally.steps_at_slips += at_slip;
      }
      if (m < 0 || m >= kReceptionTelegrams || done.depth < 2 || done.voided || done.coasted) continue;
      tally.distances[done.depth].push_back(done.decision.distance);
      ++tally.depth_valid[done.depth][0];
      tally.depth_valid[done.depth][1] += done.decision.combined_ok;
    }
    tally.first_locked.push_back(static_cast<double>(run.first_locked));
    tally.unlocked_after += run.unlocked_after;
    tally.below_exit += run.below_exit;
    tally.closed += run.closed;
    tally.bits += static_cast<int64_t>(run.bits.size());
  }
  return tally;
}

ContentTally analyze_content(const std::array<ChannelRun, kChannels>& runs, const Truth& truth, int rule) {
  ContentTally tally;
  for (const ChannelRun& run : runs) {
    for (const cb::Completion& done : run.done[rule]) {
      if (truth.telegram(done.sync_tag) < 0 || done.depth < 2) continue;
      ++tally.added;
      tally.tripped += done.decision.content;
      tally.min_distance = std::min(tally.min_distance, done.decision.distance);
    }
  }
  return tally;
}

// One passage

stim::Setup make_setup(const Job& job, std::mt19937_64& rng) {
  stim::Setup setup;
  setup.telegrams.push_back(stim::random_payload(rng));
  if (job.two_telegrams) setup.telegrams.push_back(stim::random_payload(rng));
  setup.carrier_offset_hz = job.offset_hz;
  setup.linewidth_hz = 10.0;
  setup.start_ns = 20000.0 + std::uniform_real_distribution<double>(0.0, 2000.0)(rng);
  setup.seed = rng();

  // Scale the carrier as the top-level targets do, so that the noise peaks stay inside the ADC range
  double sigma_per_amplitude = std::sqrt(16.0 / std::pow(10.0, job.ebn0_db / 10.0));
  double amplitude = (stim::kAdcMax + 1) / (1.0 + 4.5 * sigma_per_amplitude);
  for (int c = 0; c < kChannels; ++c) {
    setup.channel[c].amplitude = amplitude * (1.0 - 0.1 * c);
    setup.channel[c].ebn0_db = job.ebn0_db;
    setup.channel[c].delay_ns = 5.0 + 3.0 * c;
    setup.channel[c].dc_offset = 3.0 - 2.0 * c;
  }

  // Place the field end and the carrier steps on the passage's own boundaries
  stim::Generator probe(setup);
  double period = probe.bit_period_ns();
  if (job.field_off) setup.field_off_ns = probe.boundary_ns(kPreamble + int64_t{cb::kTelegramBits} * job.telegrams);
  for (int c = 0; c < kChannels; ++c) {
    for (const StepPlan& plan : job.steps[c]) {
      int64_t bit = kPreamble + int64_t{cb::kTelegramBits} * plan.telegram + cb::kSyncBits + plan.position;
      setup.channel[c].phase_steps_ns.push_back(probe.boundary_ns(bit) + plan.fraction * period);
    }
  }
  return setup;
}

JobResult run_job(const Job& job, const cb::Config& base, unsigned gain) {
  std::mt19937_64 rng(job.seed);
  stim::Setup setup = make_setup(job, rng);
  stim::Generator generator(setup);

  // Truth on air
  Truth truth;
  for (const stim::Payload& payload : setup.telegrams) {
    std::vector<uint8_t> bits = stim::telegram_bits(payload);
    cb::Bits repeat{};
    for (int p = 0; p < cb::kRepeatBits; ++p) repeat[p] = bits[cb::kSyncBits + p];
    truth.repeats.push_back(repeat);
  }
  int64_t total_bits = kPreamble + int64_t{cb::kTelegramBits} * job.telegrams + 8;
  int sign = 1;
  for (int64_t i = 0; i < total_bits + 64; ++i) {
    if (generator.bit_value(i)) sign = -sign;
    truth.coherent.push_back(static_cast<int8_t>(sign));
  }

  // Chains with the symbol timing's reset values, as the top-level targets configure the channels
  std::array<ChannelRun, kChannels> runs;
  std::vector<Chain> chains;
  for (int c = 0; c < kChannels; ++c) {
    const stim::AnalogPath& path = setup.path[c];
    double group_ns = setup.channel[c].delay_ns + path.group_delay_ns(stim::kCarrierHz);
    double phase_ns = setup.channel[c].delay_ns + path.phase_delay_ns(stim::kCarrierHz);
    TimingModelConfig config;
    config.fir_taps = kFirTaps;
    config.slave = true;
    config.far_exit = true;
    config.analog_delay = std::round(group_ns / stim::kTickNs);
    config.phase_delay = std::round(phase_ns / stim::kTickNs);
    chains.emplace_back(config, config.analog_delay, gain);
  }
  cb::Config config = base;
  config.depth = job.depth;
  cb::Config single = base;
  single.depth = 1;
  std::array<std::vector<cb::Receiver>, kRules> receivers;
  for (auto& list : receivers) list.assign(kChannels, cb::Receiver(config));
  std::vector<cb::Receiver> singles(kChannels, cb::Receiver(single));
  std::array<double, kChannels> last_time{};
  last_time.fill(-1.0);

  uint64_t end = static_cast<uint64_t>((generator.field_on_ns() + total_bits * generator.bit_period_ns()) / stim::kTickNs);
  for (uint64_t tick = 3; tick < end; tick += kCyclesPerAdcSample) {
    std::array<int, kChannels> codes = generator.sample(tick);
    for (int c = 0; c < kChannels; ++c) {
      BitRecord record;
      if (!chains[c].adc(generator, codes[c], tick, &record)) continue;
      ChannelRun& run = runs[c];
      int64_t index = static_cast<int64_t>(run.bits.size());
      if (last_time[c] >= 0.0 && record.time - last_time[c] > kIdleCycles) {
        for (auto& list : receivers) list[c].timeout();
        singles[c].timeout();
        run.drops.push_back(2 * index);
      }
      last_time[c] = record.time;
      bool locked = record.soft.carrier_lock && record.soft.timing_lock;
      if (locked && run.first_locked < 0) run.first_locked = record.tag;
      if (!locked && run.first_locked >= 0) ++run.unlocked_after;
      run.below_exit += record.below_exit;
      run.closed += !record.soft.open;
      run.bits.push_back(record);
      cb::Completion done;
      uint64_t fades = receivers[kSpecified][c].fades();
      for (int rule = 0; rule < kRules; ++rule)
        if (receivers[rule][c].bit(under_rule(record, rule), record.tag, &done)) run.done[rule].push_back(done);
      if (receivers[kSpecified][c].fades() != fades) run.drops.push_back(2 * index + 1);
      if (job.kind == Kind::Reception && singles[c].bit(record.soft, record.tag, &done)) run.single_done.push_back(done);
    }
  }
  for (int c = 0; c < kChannels; ++c) {
    for (int rule = 0; rule < kRules; ++rule) runs[c].counters[rule] = receivers[rule][c].combiner().counters();
    runs[c].envelope_mean = chains[c].envelope_mean();
    runs[c].envelope_samples = chains[c].envelope_samples();
    runs[c].envelope_below = chains[c].envelope_below();
  }

  JobResult result;
  char text[256];
  for (int rule = 0; rule < kRules; ++rule) {
    if (job.kind == Kind::Pb) result.pb[rule] = analyze_pb(runs, truth, job, base, rule);
    if (job.kind == Kind::Steps) result.steps[rule] = analyze_steps(runs, truth, job, base, rule);
    if (job.kind == Kind::Reception) result.reception[rule] = analyze_reception(runs, truth, rule);
    if (job.kind == Kind::Content) result.content[rule] = analyze_content(runs, truth, rule);
  }
  switch (job.kind) {
    case Kind::Pb: {
      const PbTally& a = result.pb[kSpecified];
      const PbTally& b = result.pb[kSingleSamples];
      std::snprintf(text, sizeof text, "%.1f dB %+.0f Hz: single Pb %.2e; combined copies %lld (%lld errors), "
                    "on single samples %lld (%lld errors)", job.ebn0_db, job.offset_hz,
                    a.single_bits ? static_cast<double>(a.single_errors) / a.single_bits : 0.0,
                    static_cast<long long>(a.formed), static_cast<long long>(a.combined_errors),
                    static_cast<long long>(b.formed), static_cast<long long>(b.combined_errors));
      break;
    }
    case Kind::Steps: {
      const Detection& d = result.steps[kSpecified].detection[base.effective_step()];
      std::snprintf(text, sizeof text, "%.1f dB %+.0f Hz: %lld steps in added repeats, %lld declared; %lld in written "
                    "repeats", job.ebn0_db, job.offset_hz, static_cast<long long>(d.trials),
                    static_cast<long long>(d.detected), static_cast<long long>(result.steps[kSpecified].cost.trials));
      break;
    }
    case Kind::Reception: {
      std::snprintf(text, sizeof text, "%.1f dB %+.0f Hz: first accepted telegram %d, on single samples %d, single "
                    "copies alone %d (-1 none)", job.ebn0_db, job.offset_hz,
                    result.reception[kSpecified].first_accepted.begin()->first,
                    result.reception[kSingleSamples].first_accepted.begin()->first,
                    result.reception[kSpecified].first_single.begin()->first);
      break;
    }
    case Kind::Content: {
      std::snprintf(text, sizeof text, "%.1f dB %+.0f Hz, content changing every repeat: %lld added repeats, %lld "
                    "tripped", job.ebn0_db, job.offset_hz, static_cast<long long>(result.content[kSpecified].added),
                    static_cast<long long>(result.content[kSpecified].tripped));
      break;
    }
  }
  result.summary = text;
  return result;
}

// Statistics

struct Rate {
  double value = 0.0;
  double sigma = 0.0;  // standard error from the spread between batches
};

Rate batch_rate(const std::vector<Batch>& batches) {
  Rate rate;
  double bits = 0.0;
  double errors = 0.0;
  int used = 0;
  for (const Batch& b : batches) {
    bits += b.bits;
    errors += b.errors;
    used += b.bits > 0.0;
  }
  if (bits <= 0.0) return rate;
  rate.value = errors / bits;
  if (used < 2) return rate;
  double mean_bits = bits / used;
  double sum = 0.0;
  for (const Batch& b : batches) {
    if (b.bits <= 0.0) continue;
    double residual = (b.errors - rate.value * b.bits) / mean_bits;
    sum += residual * residual;
  }
  rate.sigma = std::sqrt(sum / (static_cast<double>(used) * (used - 1)));
  return rate;
}

double percentile(std::vector<double> values, double share) {
  if (values.empty()) return NAN;
  std::sort(values.begin(), values.end());
  size_t index = static_cast<size_t>(std::ceil(share * values.size()));
  return values[std::min(index == 0 ? 0 : index - 1, values.size() - 1)];
}

// Upper tail of a Poisson variable, P(X >= k)
double poisson_tail(double mean, int k) {
  if (k <= 0) return 1.0;
  double term = std::exp(-mean);
  double below = 0.0;
  for (int i = 0; i < k; ++i) {
    below += term;
    term *= mean / (i + 1);
  }
  if (below < 0.999) return 1.0 - below;
  double tail = 0.0;
  term = std::exp(-mean + k * std::log(mean) - std::lgamma(k + 1.0));
  for (int i = k; i < k + 400 && term > tail * 1e-18; ++i) {
    tail += term;
    term *= mean / (i + 1);
  }
  return tail;
}

// P(Binomial(n, q) >= k)
double binomial_tail(int n, double q, int k) {
  double tail = 0.0;
  for (int i = k; i <= n; ++i)
    tail += std::exp(std::lgamma(n + 1.0) - std::lgamma(i + 1.0) - std::lgamma(n - i + 1.0) + i * std::log(q) +
                     (n - i) * std::log1p(-q));
  return tail;
}

// Probability that a repeat's distance exceeds the limit, from the mean and variance of the
// distances. Errors of a differential decode come in pairs, so the count is taken as a Poisson
// variable in units of the measured dispersion.
double trip_probability(const std::vector<int>& distances, int limit, double* mean_out, double* dispersion_out) {
  double mean = 0.0;
  for (int d : distances) mean += d;
  mean /= std::max<size_t>(distances.size(), 1);
  double variance = 0.0;
  for (int d : distances) variance += (d - mean) * (d - mean);
  variance /= std::max<size_t>(distances.size(), 2) - 1;
  double dispersion = std::max(1.0, mean > 0.0 ? variance / mean : 1.0);
  *mean_out = mean;
  *dispersion_out = dispersion;
  int units = static_cast<int>(std::floor(limit / dispersion)) + 1;
  return poisson_tail(mean / dispersion, units);
}

std::string sci(double value) {
  char text[32];
  if (value == 0.0) return "0";
  std::snprintf(text, sizeof text, "%.2e", value);
  return text;
}

}  // namespace

int main(int argc, char** argv) {
  Checker checker("combine_study");
  Options options;
  std::string unknown = parse(options, argc, argv);
  if (!unknown.empty()) {
    checker.check(false, "unknown setting %s", unknown.c_str());
    return checker.finish();
  }
  const cb::Config& base = options.config;
  bool all = options.part == "all";
  auto wanted = [&](const char* part) { return all || options.part == part; };

  // Lay out the jobs, the longest first
  std::vector<Job> jobs;
  uint64_t seed = options.seed;
  auto add = [&](Job job) {
    job.seed = seed++ * 7919 + 13;
    jobs.push_back(job);
  };
  if (wanted("pb")) {
    for (int n = 0; n < options.pb_passages; ++n)
      for (double offset : {5000.0, -5000.0}) {
        Job job;
        job.kind = Kind::Pb;
        job.offset_hz = offset;
        job.telegrams = options.pb_telegrams;
        add(job);
      }
  }
  if (wanted("sweep")) {
    for (double ebn0 : options.sweep)
      for (int n = 0; n < options.sweep_passages; ++n)
        for (double offset : {5000.0, -5000.0}) {
          Job job;
          job.kind = Kind::Pb;
          job.ebn0_db = ebn0;
          job.offset_hz = offset;
          job.telegrams = options.pb_telegrams;
          add(job);
        }
  }
  if (wanted("steps")) {
    std::mt19937_64 rng(options.seed + 77);
    for (double ebn0 : {kDesignEbn0, 12.0})
      for (int n = 0; n < options.step_passages; ++n) {
        Job job;
        job.kind = Kind::Steps;
        job.ebn0_db = ebn0;
        job.offset_hz = n % 2 ? -5000.0 : 5000.0;
        job.telegrams = options.step_telegrams;
        job.depth = 2;
        for (int c = 0; c < kChannels; ++c)
          for (int m = kCostRepeats + 1; m + kCostRepeats - 1 < job.telegrams; m += kCostRepeats) {
            StepPlan plan;
            plan.telegram = m;
            plan.position = 40 + static_cast<int>(rng() % 900);
            plan.fraction = std::uniform_real_distribution<double>(0.0, 1.0)(rng);
            job.steps[c].push_back(plan);
          }
        add(job);
      }
  }
  if (wanted("content")) {
    for (int n = 0; n < options.content_passages; ++n) {
      Job job;
      job.kind = Kind::Content;
      job.telegrams = 12;
      job.depth = kReceptionDepth;
      job.two_telegrams = true;
      add(job);
    }
  }
  if (wanted("reception")) {
    for (int n = 0; n < options.reception_passages; ++n) {
      Job job;
      job.kind = Kind::Reception;
      job.offset_hz = n % 2 ? -5000.0 : 5000.0;
      job.telegrams = kReceptionTelegrams;
      job.depth = kReceptionDepth;
      job.field_off = true;
      add(job);
    }
  }
  checker.progress("%zu passages on %d threads, front-end gain 0x%03X: distance %d, step_thresh %d; %d passages of %d telegrams per offset "
                   "at %.1f dB, %d per offset at each of %zu sweep points, %d step passages at each of 6.2 and 12 dB, "
                   "%d reception passages of %d telegrams at depth %d",
                   jobs.size(), options.threads, options.gain, base.distance, base.step_thresh, options.pb_passages,
                   options.pb_telegrams, kDesignEbn0, options.sweep_passages, options.sweep.size(),
                   options.step_passages, options.reception_passages, kReceptionTelegrams, kReceptionDepth);
  if (jobs.empty()) {
    checker.check(false, "no part named %s", options.part.c_str());
    return checker.finish();
  }

  // Run the passages on the worker threads
  std::vector<JobResult> results(jobs.size());
  std::atomic<size_t> next{0};
  std::atomic<size_t> finished{0};
  std::mutex print;
  auto worker = [&]() {
    for (size_t index = next++; index < jobs.size(); index = next++) {
      results[index] = run_job(jobs[index], base, options.gain);
      size_t count = ++finished;
      std::lock_guard<std::mutex> lock(print);
      checker.progress("passage %zu of %zu done: %s", count, jobs.size(), results[index].summary.c_str());
    }
  };
  std::vector<std::thread> threads;
  for (int t = 0; t < options.threads; ++t) threads.emplace_back(worker);
  for (std::thread& thread : threads) thread.join();

  // Merge by kind and point
  std::array<std::map<std::pair<int, int>, PbTally>, kRules> pb;  // centi-dB and offset in Hz
  std::array<std::map<int, PbTally>, kRules> sweep;
  std::array<std::map<int, StepTally>, kRules> steps;
  std::array<ReceptionTally, kRules> reception;
  std::array<ContentTally, kRules> content;
  for (size_t i = 0; i < jobs.size(); ++i) {
    const Job& job = jobs[i];
    int centi = static_cast<int>(std::lround(job.ebn0_db * 100.0));
    for (int rule = 0; rule < kRules; ++rule) {
      if (job.kind == Kind::Pb) {
        pb[rule][{centi, static_cast<int>(job.offset_hz)}].merge(results[i].pb[rule]);
        sweep[rule][centi].merge(results[i].pb[rule]);
      }
      if (job.kind == Kind::Steps) steps[rule][centi].merge(results[i].steps[rule]);
      if (job.kind == Kind::Reception) reception[rule].merge(results[i].reception[rule]);
      if (job.kind == Kind::Content) content[rule].merge(results[i].content[rule]);
    }
  }
  const int design = static_cast<int>(std::lround(kDesignEbn0 * 100.0));
  const int judged = options.judge;
  checker.progress("targets judged on the weight rule %s", kRuleNames[judged]);

  // Bit error rates at the design point
  if (wanted("pb")) {
    std::printf("\nBit error rate at %.1f dB per repeat, positions 0 to 991 of the second repeat of each pair, the "
                "single copy of the same repeat beside it, pooled over 3 channels (± one standard error between "
                "channel runs)\n", kDesignEbn0);
    std::printf("%-*s %-9s %-22s %-22s %-8s %-8s %-8s %s\n", kRuleWidth, "weight rule", "offset", "single Pb",
                "two-repeat Pb", "copies", "single", "combined", "lost");
    std::printf("%-*s %-9s %-22s %-22s %-8s %-8s %-8s\n", kRuleWidth, "", "", "", "", "", "valid %", "valid %");
    for (int rule = 0; rule < kRules; ++rule) {
      for (int offset : {5000, -5000}) {
        const PbTally& t = pb[rule][{design, offset}];
        Rate single = batch_rate(t.single_batches);
        Rate combined = batch_rate(t.combined_batches);
        std::printf("%-*s %+6d Hz %.3e ± %-10.1e %.3e ± %-10.1e %-8lld %-8.1f %-8.1f %lld\n", kRuleWidth,
                    kRuleNames[rule], offset, single.value, single.sigma, combined.value, combined.sigma,
                    static_cast<long long>(t.formed), 100.0 * t.single_valid / std::max<int64_t>(t.single_copies, 1),
                    100.0 * t.combined_valid / std::max<int64_t>(t.formed, 1),
                    static_cast<long long>(t.expected - t.formed));
        std::string causes;
        for (int k = 0; k < cb::kCauses; ++k) {
          if (t.restarted[k]) causes += std::string(", restarted by ") + cb::cause_name(k) + " " + std::to_string(t.restarted[k]);
          if (t.voided[k]) causes += std::string(", voided by ") + cb::cause_name(k) + " " + std::to_string(t.voided[k]);
        }
        checker.progress("%s, %+d Hz: %lld of %lld second repeats combined (%lld bits, %lld errors); lost: %lld not "
                         "captured, %lld without the repeat before, %lld coasted%s; %lld copies with a bit slip",
                         kRuleNames[rule], offset, static_cast<long long>(t.formed),
                         static_cast<long long>(t.expected), static_cast<long long>(t.combined_bits),
                         static_cast<long long>(t.combined_errors), static_cast<long long>(t.uncaptured),
                         static_cast<long long>(t.unpaired), static_cast<long long>(t.coasted), causes.c_str(),
                         static_cast<long long>(t.slipped));
        if (rule != judged) continue;
        checker.check(t.combined_bits >= kMinCombinedBits, "%+d Hz: %lld combined bits, fewer than %ld", offset,
                      static_cast<long long>(t.combined_bits), kMinCombinedBits);
        checker.check(t.combined_bits > 0 && combined.value <= kTargetPb, "%+d Hz: two-repeat Pb %.3e above %.1e",
                      offset, combined.value, kTargetPb);
      }
    }
    std::printf("DE-BPSK theory: %.3e at %.1f dB (one repeat), %.3e at %.1f dB (ideal two-repeat combining), target "
                "%.1e (theory at %.2f dB)\n",
                debpsk_pb(kDesignEbn0), kDesignEbn0, debpsk_pb(kDesignEbn0 + 10.0 * std::log10(2.0)),
                kDesignEbn0 + 10.0 * std::log10(2.0), kTargetPb, debpsk_ebn0_db(kTargetPb));
    for (int rule = 0; rule < kRules; ++rule) {
      PbTally both = pb[rule][{design, 5000}];
      both.merge(pb[rule][{design, -5000}]);
      Rate single = batch_rate(both.single_batches);
      Rate combined = batch_rate(both.combined_batches);
      if (combined.value <= 0.0) continue;
      std::printf("%s, both offsets: single %.3e (theory at %.2f dB), two-repeat %.3e (theory at %.2f dB, %.2f dB "
                  "from ideal combining)\n", kRuleNames[rule], single.value, debpsk_ebn0_db(single.value),
                  combined.value, debpsk_ebn0_db(combined.value),
                  kDesignEbn0 + 10.0 * std::log10(2.0) - debpsk_ebn0_db(combined.value));
    }
  }

  // Sweep of the combined rate and the Eb/N0 at the target
  if (wanted("sweep")) {
    for (int rule = 0; rule < kRules; ++rule) {
      std::printf("\nTwo-repeat Pb against Eb/N0 per repeat, %s (both offsets pooled)\n", kRuleNames[rule]);
      std::printf("%-8s %-10s %-10s %-10s %-10s %-12s %s\n", "Eb/N0", "bits", "errors", "Pb", "rel. err",
                  "theory x2", "single Pb");
      std::vector<std::pair<double, Rate>> points;
      int64_t fewest = -1;
      for (const auto& [centi, t] : sweep[rule]) {
        if (fewest < 0 || t.combined_bits < fewest) fewest = t.combined_bits;
        Rate combined = batch_rate(t.combined_batches);
        Rate single = batch_rate(t.single_batches);
        double ebn0 = centi / 100.0;
        points.push_back({ebn0, combined});
        std::printf("%-8.1f %-10lld %-10lld %-10.3e %-10s %-12.3e %.3e\n", ebn0,
                    static_cast<long long>(t.combined_bits), static_cast<long long>(t.combined_errors),
                    combined.value,
                    combined.value > 0.0 ? (std::to_string(std::lround(100.0 * combined.sigma / combined.value)) + "%").c_str()
                                         : "-",
                    debpsk_pb(ebn0 + 10.0 * std::log10(2.0)), single.value);
      }
      // Interpolate log Pb linearly between the two points that bracket the target
      auto crossing = [&](double shift) -> double {
        for (size_t i = 0; i + 1 < points.size(); ++i) {
          double a = points[i].second.value + shift * points[i].second.sigma;
          double b = points[i + 1].second.value + shift * points[i + 1].second.sigma;
          if (a >= kTargetPb && b <= kTargetPb && a > 0.0 && b > 0.0) {
            double f = (std::log(a) - std::log(kTargetPb)) / (std::log(a) - std::log(b));
            return points[i].first + f * (points[i + 1].first - points[i].first);
          }
        }
        return NAN;
      };
      double at = crossing(0.0);
      std::printf("Eb/N0 per repeat at two-repeat Pb %.1e: %.2f dB (%.2f to %.2f dB within one standard error), "
                  "limit %.1f dB\n", kTargetPb, at, crossing(-1.0), crossing(1.0), kTargetEbn0);
      if (rule != judged) continue;
      checker.check(fewest >= kMinSweepBits, "a sweep point has %lld combined bits, fewer than %ld",
                    static_cast<long long>(fewest), kMinSweepBits);
      checker.check(!std::isnan(at), "the two-repeat Pb does not cross %.1e within the sweep", kTargetPb);
      checker.check(!std::isnan(at) && at <= kTargetEbn0, "two-repeat Pb reaches %.1e at %.2f dB, above %.1f dB",
                    kTargetPb, at, kTargetEbn0);
    }
  }

  // Content distance
  if (wanted("pb") || wanted("reception")) {
    std::printf("\nContent distance of an unchanged telegram at %.1f dB, %s, against distance = %d\n", kDesignEbn0,
                kRuleNames[judged], base.distance);
    std::printf("%-28s %-8s %-8s %-10s %-6s %-6s %-12s %s\n", "copies", "count", "mean", "dispersion", "99%", "max",
                "P(trip)", "trips");
    auto row = [&](const std::string& label, const std::vector<int>& list, bool judge) {
      if (list.empty()) return;
      double mean = 0.0;
      double dispersion = 1.0;
      double p = trip_probability(list, base.distance, &mean, &dispersion);
      std::vector<double> values(list.begin(), list.end());
      int trips = 0;
      for (int d : list) trips += d > base.distance;
      std::printf("%-28s %-8zu %-8.2f %-10.2f %-6.0f %-6.0f %-12s %d\n", label.c_str(), list.size(), mean, dispersion,
                  percentile(values, 0.99), percentile(values, 1.0), sci(p).c_str(), trips);
      if (judge) checker.check(p < kFalseTripLimit, "%s: false content trip probability %.2e per repeat", label.c_str(), p);
    };
    if (wanted("pb")) {
      std::vector<int> list = pb[judged][{design, 5000}].distances;
      const std::vector<int>& other = pb[judged][{design, -5000}].distances;
      list.insert(list.end(), other.begin(), other.end());
      row("two repeats, Pb runs", list, true);
    }
    for (const auto& [n, list] : reception[judged].distances) row("depth " + std::to_string(n) + ", reception runs", list, false);
    // Trip probability against candidate limits, measured at each point and extrapolated below it
    const int limits[] = {24, 32, 48, 64, 96, 128};
    std::printf("False content trips per repeat against the limit, two repeats (Poisson in units of the measured "
                "dispersion)\n%-8s %-8s %-8s %-10s", "Eb/N0", "copies", "mean", "dispersion");
    for (int limit : limits) std::printf(" %-10d", limit);
    std::printf("\n");
    for (const auto& [centi, t] : sweep[judged]) {
      if (t.distances.empty()) continue;
      double mean = 0.0;
      double dispersion = 1.0;
      trip_probability(t.distances, base.distance, &mean, &dispersion);
      std::printf("%-8.1f %-8zu %-8.2f %-10.2f", centi / 100.0, t.distances.size(), mean, dispersion);
      for (int limit : limits) std::printf(" %-10s", sci(trip_probability(t.distances, limit, &mean, &dispersion)).c_str());
      std::printf("\n");
    }
    PbTally both = sweep[judged][design];
    if (both.single_bits > 0) {
      double single_pb = static_cast<double>(both.single_errors) / both.single_bits;
      double loss = kDesignEbn0 - debpsk_ebn0_db(single_pb);
      std::printf("Extrapolated with the single copy's loss of %.2f dB at %.1f dB (mean distance 992 Pb, dispersion "
                  "2), Eb/N0 per repeat below which a false trip exceeds:\n%-12s", loss, kDesignEbn0, "limit");
      for (int limit : limits) std::printf(" %-8d", limit);
      for (double level : {1e-6, 1e-2}) {
        std::printf("\n%-12s", sci(level).c_str());
        for (int limit : limits) {
          double x = 12.0;
          while (x > -6.0 && poisson_tail(cb::kRepeatBits * debpsk_pb(x - loss) / 2.0, limit / 2 + 1) < level) x -= 0.05;
          std::printf(" %-8.2f", x);
        }
      }
      std::printf("\nA telegram of new random content differs in 496 positions on average; fewer than 128 has "
                  "probability %s\n", sci(binomial_tail(cb::kRepeatBits, 0.5, cb::kRepeatBits - 127)).c_str());
    }
  }
  if (wanted("content")) {
    for (int rule = 0; rule < kRules; ++rule) {
      const ContentTally& t = content[rule];
      std::printf("Content changing at every repeat (two random telegrams in turn), %s: %lld added repeats, %lld "
                  "tripped, smallest distance %d\n", kRuleNames[rule], static_cast<long long>(t.added),
                  static_cast<long long>(t.tripped), t.min_distance);
      checker.check(t.tripped == t.added, "content change, %s: %lld of %lld added repeats tripped", kRuleNames[rule],
                    static_cast<long long>(t.tripped), static_cast<long long>(t.added));
    }
    checker.check(content[judged].added > 0, "content change: no added repeat");
  }

  // Step threshold: false steps with no step on air, then steps on air
  if (wanted("pb")) {
    PbTally both = pb[judged][{design, 5000}];
    both.merge(pb[judged][{design, -5000}]);
    std::printf("\nPolarity steps against an accumulation of one repeat at %.1f dB with no step on air, %s\n",
                kDesignEbn0, kRuleNames[judged]);
    std::printf("%-12s %-12s %-14s %-10s %-10s %-14s %s\n", "step_thresh", "added bits", "disagreement", "declared",
                "at a slip", "false per bit", "binomial per bit");
    for (int threshold : kThresholds) {
      const StepCount& count = both.steps[threshold];
      double q = count.compared ? static_cast<double>(count.disagreements) / count.compared : 0.0;
      double bound = q > 0.0 ? binomial_tail(cb::kStepWindow, q, threshold) : 0.0;
      int64_t unexplained = count.declared - count.explained;
      std::printf("%-12d %-12lld %-14.3e %-10lld %-10lld %-14s %s\n", threshold,
                  static_cast<long long>(count.compared), q, static_cast<long long>(count.declared),
                  static_cast<long long>(count.explained),
                  sci(count.compared ? static_cast<double>(unexplained) / count.compared : 0.0).c_str(),
                  sci(bound).c_str());
      if (threshold != base.effective_step()) continue;
      checker.check(count.compared > 0, "no added bit compared");
      checker.check(unexplained == 0, "step_thresh %d: %lld steps declared with no slip on air", threshold,
                    static_cast<long long>(unexplained));
      checker.check(bound * cb::kRepeatBits < kFalseTripLimit, "step_thresh %d: false step rate %.2e per repeat",
                    threshold, bound * cb::kRepeatBits);
    }

    // Disagreement of two repeats at lower Eb/N0, measured, and modelled as 2p(1 - p) with the
    // coherent error p of DE-BPSK less the single copy's loss
    double loss = both.single_bits > 0
                      ? kDesignEbn0 - debpsk_ebn0_db(static_cast<double>(both.single_errors) / both.single_bits)
                      : 0.0;
    auto disagreement = [&](double ebn0) {
      double p = q_function(std::sqrt(2.0 * std::pow(10.0, (ebn0 - loss) / 10.0)));
      return 2.0 * p * (1.0 - p);
    };
    std::printf("Disagreement per added bit, measured and modelled (loss %.2f dB):", loss);
    for (const auto& [centi, t] : sweep[judged]) {
      auto found = t.steps.find(base.effective_step());
      if (found == t.steps.end() || found->second.compared == 0) continue;
      std::printf(" %.1f dB %.2e and %.2e;", centi / 100.0,
                  static_cast<double>(found->second.disagreements) / found->second.compared, disagreement(centi / 100.0));
    }
    std::printf("\nFalse steps per repeat (992 times the binomial tail of the window) at lower Eb/N0 per repeat\n%-8s",
                "Eb/N0");
    for (int threshold : kThresholds) std::printf(" %-9d", threshold);
    for (double ebn0 : {-2.0, 0.0, 2.0, 4.0, 6.2}) {
      std::printf("\n%-8.1f", ebn0);
      for (int threshold : kThresholds)
        std::printf(" %-9s", sci(cb::kRepeatBits * binomial_tail(cb::kStepWindow, disagreement(ebn0), threshold)).c_str());
    }
    std::printf("\n");
  }
  if (wanted("steps")) {
    for (const auto& [centi, t] : steps[judged]) {
      std::printf("\n180-degree carrier steps at %.1f dB in the second repeat (added, depth 2), %s\n", centi / 100.0,
                  kRuleNames[judged]);
      std::printf("%-12s %-8s %-10s %-9s %-10s %-10s %-11s %s\n", "step_thresh", "steps", "declared", "exact j",
                  "delay med", "delay max", "copy valid", "change point less step bit: count");
      for (const auto& [threshold, d] : t.detection) {
        std::string offsets;
        for (const auto& [offset, count] : d.change_offsets)
          offsets += (offsets.empty() ? "" : ", ") + std::to_string(offset) + ": " + std::to_string(count);
        std::printf("%-12d %-8lld %-10lld %-9lld %-10.0f %-10.0f %-11lld %s\n", threshold,
                    static_cast<long long>(d.trials), static_cast<long long>(d.detected),
                    static_cast<long long>(d.exact), percentile(d.delays, 0.5), percentile(d.delays, 1.0),
                    static_cast<long long>(d.valid), offsets.c_str());
        if (threshold == base.effective_step())
          checker.check(d.trials > 0 && d.detected == d.trials, "%.1f dB: %lld of %lld steps declared", centi / 100.0,
                        static_cast<long long>(d.detected), static_cast<long long>(d.trials));
      }
      const CostTally& c = t.cost;
      std::printf("Step in the first repeat after a restart, then four more repeats (depth 8, %lld trials), against "
                  "clean accumulations of the same channels:\n", static_cast<long long>(c.trials));
      for (int k = 1; k < kCostRepeats; ++k)
        std::printf("  repeat %d: %lld of %lld combined copies valid (%lld of %lld formed); clean: %lld of %lld\n",
                    k + 1, static_cast<long long>(c.valid[k]), static_cast<long long>(c.trials),
                    static_cast<long long>(c.valid[k]), static_cast<long long>(c.formed[k]),
                    static_cast<long long>(c.baseline_valid[k]), static_cast<long long>(c.baseline_formed[k]));
      std::string again;
      for (const auto& [k, count] : c.valid_again)
        again += (again.empty() ? "" : ", ") +
                 (k < kCostRepeats ? "from repeat " + std::to_string(k + 1) : std::string("not by repeat 5")) + ": " +
                 std::to_string(count);
      std::printf("  every copy valid from: %s\n", again.c_str());
      std::printf("  corrections %lld (%lld at the step's bit), restarts by content %lld, by step %lld\n",
                  static_cast<long long>(c.corrected), static_cast<long long>(c.corrected_exact),
                  static_cast<long long>(c.content_restarts), static_cast<long long>(c.step_restarts));
      checker.check(c.trials > 0, "%.1f dB: no trial of a step in a written repeat", centi / 100.0);
    }
  }

  // Reception
  if (wanted("reception")) {
    std::printf("\nReception at %.1f dB, ±5 kHz, %d telegrams of constant field after onset, depth %d, %d passages\n",
                kDesignEbn0, kReceptionTelegrams, kReceptionDepth, reception[kSpecified].passages);
    for (int rule = 0; rule < kRules; ++rule) {
      const ReceptionTally& t = reception[rule];
      double share = static_cast<double>(t.accepted) / std::max(t.passages, 1);
      double single_share = static_cast<double>(t.single_accepted) / std::max(t.passages, 1);
      std::string first;
      for (const auto& [m, n] : t.first_accepted) first += " " + std::to_string(m) + ": " + std::to_string(n) + ",";
      std::string first_single;
      for (const auto& [m, n] : t.first_single) first_single += " " + std::to_string(m) + ": " + std::to_string(n) + ",";
      std::printf("%s: accepted in %d (%.0f%%), with single copies alone (depth 1) %d (%.0f%%), wrong telegrams "
                  "accepted %d, groups in conflict %lld\n", kRuleNames[rule], t.accepted, 100.0 * share,
                  t.single_accepted, 100.0 * single_share, t.wrong, static_cast<long long>(t.conflicts));
      std::printf("  first accepted telegram (index: passages, -1 none):%s single copies alone:%s\n", first.c_str(),
                  first_single.c_str());
      std::printf("  %-10s %-22s %-22s %s\n", "telegram", "valid copies, depth 4", "valid copies, depth 1",
                  "combined delivered");
      for (int m = 0; m < kReceptionTelegrams; ++m)
        std::printf("  %-10d %-22lld %-22lld %lld\n", m, static_cast<long long>(t.valid_copies[0][m]),
                    static_cast<long long>(t.valid_copies[1][m]), static_cast<long long>(t.combined_delivered[m]));
      std::string causes;
      for (int k = 0; k < cb::kCauses; ++k)
        if (t.restarts[k]) causes += std::string(" ") + cb::cause_name(k) + " " + std::to_string(t.restarts[k]);
      std::string depth_valid;
      for (const auto& [n, counts] : t.depth_valid)
        depth_valid += " n = " + std::to_string(n) + ": " + std::to_string(counts[1]) + " of " + std::to_string(counts[0]) + ",";
      std::printf("  combined copies valid by depth:%s restarts:%s; steps %lld, of which %lld in copies not voided and "
                  "%lld of those at a slip of the reference against the carrier in the repeat or an earlier one of its "
                  "accumulation\n", depth_valid.c_str(), causes.empty() ? " none" : causes.c_str(),
                  static_cast<long long>(t.steps), static_cast<long long>(t.steps_formed),
                  static_cast<long long>(t.steps_at_slips));
      checker.check(t.steps_formed == t.steps_at_slips, "%s: %lld steps declared with no slip on air", kRuleNames[rule],
                    static_cast<long long>(t.steps_formed - t.steps_at_slips));
      if (rule != judged) continue;
      checker.check(share >= kReceptionShare, "reception %.1f%% below %.0f%%", 100.0 * share, 100.0 * kReceptionShare);
      checker.check(t.wrong == 0, "%d wrong telegrams accepted", t.wrong);
    }
    const ReceptionTally& t = reception[kSpecified];
    std::printf("First bit with carrier and timing lock: median %.0f, 95%% %.0f, worst %.0f (bits on air from onset), "
                "and %lld bits without lock after it; bits after an envelope sample below the exit threshold %lld "
                "(%.2f%%), with the channel closed %lld, of %lld\n", percentile(t.first_locked, 0.5),
                percentile(t.first_locked, 0.95), percentile(t.first_locked, 1.0),
                static_cast<long long>(t.unlocked_after), static_cast<long long>(t.below_exit),
                100.0 * t.below_exit / std::max<int64_t>(t.bits, 1), static_cast<long long>(t.closed),
                static_cast<long long>(t.bits));
    for (int c = 0; c < kChannels; ++c)
      std::printf("Channel %d (carrier %.1f of the first's amplitude): envelope while open %.2f times the exit "
                  "threshold, %.2f%% of its samples below it, %.2f%% of bits after such a sample (weight zeroed on single "
                  "samples)\n", c,
                  1.0 - 0.1 * c, t.envelope_total[c] / std::max<int64_t>(t.envelope_samples[c], 1) / kExitThresh,
                  100.0 * t.envelope_below[c] / std::max<int64_t>(t.envelope_samples[c], 1),
                  100.0 * t.channel_below[c] / std::max<int64_t>(t.channel_bits[c], 1));
  }
  return checker.finish();
}
