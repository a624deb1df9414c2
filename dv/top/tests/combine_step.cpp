// Repeat combining across a 180 degree step of one channel's carrier

#include <cstdio>
#include <string>
#include <vector>

#include "tests/combine_common.h"

namespace qf::combine {
namespace {

constexpr unsigned kDepth = 8;
constexpr int kTelegrams = 7;
// Field onset inside telegram 0, so that the first repeat captured is telegram 1 and is written
constexpr int kOnsetBit = 500;
// Two samples into the bit, so that the stepped bit itself reads clearly inverted
constexpr double kStepInBit = 0.125;

struct Step {
  int channel;
  int64_t telegram;
  int bit;  // air bit in the telegram
};

// Channel 0 steps in the first repeat after its restart, channel 1 in a later one, channel 2 never
constexpr Step kSteps[] = {{0, 1, 400}, {1, 3, 600}};

// The combiner of one channel, read between repeats, against the polarity rules
struct Tracker {
  int64_t slip = -1;  // repeat that holds the step
  CombinerRead last;
  unsigned completions = 0;
  int64_t first_repeat = -1;  // first repeat of the accumulation at the last read
  std::vector<CombinerRead> at_gap;  // read after each telegram, 0 before the first
};

unsigned completions(Harness& tb, int channel) {
  const uint32_t crc = tb.apb_read(QF_FR_CRC_OFFSET(channel));
  return field(crc, QF_FR_CRC_OK_MASK, QF_FR_CRC_OK_LSB) + field(crc, QF_FR_CRC_FAIL_MASK, QF_FR_CRC_FAIL_LSB);
}

// Steps and corrections that repeat k adds. A slip in an added repeat is one step. A slip in the
// written repeat is stepped against by the next repeat, and the one after it steps at the same
// change point, which stores the correction. Written repeats compare nothing.
void expect_repeat(int64_t k, unsigned depth, int64_t slip, int64_t first, unsigned& steps, unsigned& corrections,
                   bool& flip) {
  steps = 0;
  corrections = 0;
  flip = false;
  if (depth < 2 || slip < 0) return;
  if (slip == k || (first == slip && k == slip + 1)) steps = 1;
  if (first == slip && k == slip + 2) {
    steps = 1;
    corrections = 1;
  }
  flip = first == slip && k >= slip + 2;
}

void check_gap(Harness& tb, int64_t k, std::array<Tracker, kChannels>& trackers) {
  char when[48];
  std::snprintf(when, sizeof when, "after telegram %lld", static_cast<long long>(k));
  const auto status = report_comb(tb, when);
  for (int c = 0; c < kChannels; ++c) {
    Tracker& tracker = trackers[c];
    const CombinerRead& now = status[c];
    const unsigned done = completions(tb, c);
    tb.checker().check(done == tracker.completions + 1, "channel %d: %u completions for telegram %lld, expected one",
                       c, done - tracker.completions, static_cast<long long>(k));
    tracker.completions = done;
    const int64_t first = now.depth ? k - int64_t(now.depth) + 1 : -1;
    tracker.first_repeat = first;

    unsigned steps = 0;
    unsigned corrections = 0;
    bool flip = false;
    expect_repeat(k, now.depth, tracker.slip, first, steps, corrections, flip);
    const unsigned new_steps = now.steps - tracker.last.steps;
    const unsigned new_corrections = now.corrections - tracker.last.corrections;
    tb.checker().check(new_steps == steps && new_corrections == corrections && now.flip == flip,
                       "channel %d, telegram %lld at depth %u: %u steps, %u corrections, flip %d, expected %u %u %d "
                       "with the step in telegram %lld",
                       c, static_cast<long long>(k), now.depth, new_steps, new_corrections, now.flip, steps,
                       corrections, flip,
                       static_cast<long long>(tracker.slip));
    tracker.last = now;
    tracker.at_gap.push_back(now);
  }
}

// Causes other than content and depth, counted at the next start. Seen inside a repeat they void
// its combined copy, so a rise between two reads leaves the copy of the repeat between them open.
bool voiding_restart(const CombinerRead& before, const CombinerRead& after, std::string& causes) {
  causes.clear();
  for (int k = 0; k < kCauses; ++k) {
    if (k == tlm::kCauseContent || k == tlm::kCauseDepth || after.restarts[k] == before.restarts[k]) continue;
    causes += std::string(causes.empty() ? "" : ", ") + tlm::cause_name(k);
  }
  return !causes.empty();
}

// Require the channel's copy of telegram k valid in its record. At 6.2 dB only a combined copy of
// three or more repeats is valid with certainty, and only when no cause voided it, so other cases
// are reported and left unjudged. At 12 dB the single copy carries the record.
void check_whole(Harness& tb, const Watch& watch, const Tracker& tracker, int channel, int64_t k, bool strong,
                 const char* why) {
  const CombinerRead& at = tracker.at_gap.at(static_cast<size_t>(k));
  std::string causes;
  const bool voided = voiding_restart(at, tracker.at_gap.at(static_cast<size_t>(k + 1)), causes);
  if (!strong && (at.depth < 3 || voided)) {
    tb.checker().progress("telegram %lld, channel %d: copy %s not judged, depth %u%s%s", static_cast<long long>(k),
                          channel, why, at.depth, voided ? ", restart causes seen: " : "", causes.c_str());
    return;
  }
  const Entry* entry = watch.at_repeat(k);
  if (!tb.checker().check(entry != nullptr, "no record of telegram %lld to show channel %d's copy %s",
                          static_cast<long long>(k), channel, why))
    return;
  const Record& record = entry->record;
  const unsigned bit = 1u << channel;
  tb.checker().progress("telegram %lld, channel %d: member %d crc_ok %d agree %d depth %u, accumulation %u",
                        static_cast<long long>(k), channel, bool(record.member() & bit), bool(record.crc_ok() & bit),
                        bool(record.agree() & bit), record.depth(channel), at.depth);
  tb.checker().check((record.crc_ok() & bit) && (record.agree() & bit),
                     "telegram %lld: channel %d copy not valid %s (member %s crc_ok %s agree %s, depth %u, "
                     "accumulation %u)",
                     static_cast<long long>(k), channel, why, mask_text(record.member()).c_str(),
                     mask_text(record.crc_ok()).c_str(), mask_text(record.agree()).c_str(), record.depth(channel),
                     at.depth);
}

// A step in the first repeat after a restart costs the combined copies of the next two repeats, and
// from the fourth repeat on no combined bit is wrong. A step in a later repeat costs at most its own
// copy. At 6.2 dB the copies shown are combined ones; at 12 dB the single copies carry the records.
QF_TEST(combine_step) {
  const bool strong = tb.args().value("strong", 0) != 0;
  const double offset = static_cast<double>(tb.args().value("offset_hz", -5000));
  const double ebn0 = strong ? 12.0 : weak_ebn0_db();
  Scene scene = noisy_scene(tb.rng(), offset, ebn0);
  const double period = flow::bit_period_ns(offset);
  scene.setup.field_on_ns = bit_ns(scene, sync_bit(0) + kOnsetBit) + 0.37 * period;
  end_after(scene, kTelegrams);
  std::array<Tracker, kChannels> trackers{};
  for (const Step& step : kSteps) {
    scene.setup.channel[step.channel].phase_steps_ns.assign(
        1, bit_ns(scene, sync_bit(step.telegram) + step.bit) + kStepInBit * period);
    trackers[step.channel].slip = step.telegram;
    tb.checker().progress("channel %d: 180 degree step at bit %d of telegram %lld", step.channel, step.bit,
                          static_cast<long long>(step.telegram));
  }
  tb.checker().progress("%.2f dB on every channel, offset %+.0f Hz, depth %u, onset at bit %d of telegram 0", ebn0,
                        offset, kDepth, kOnsetBit);
  start(tb, scene, kDepth, true);

  // Read every combiner between repeats
  Watch watch(tb, scene);
  watch.run_to(gap_cycle(scene, 0), "before the first repeat");
  const auto idle = report_comb(tb, "before the first repeat");
  for (int c = 0; c < kChannels; ++c) {
    trackers[c].last = idle[c];
    trackers[c].at_gap.push_back(idle[c]);
    trackers[c].completions = completions(tb, c);
    tb.checker().check(idle[c].depth == 0, "channel %d: depth %u before telegram 1", c, idle[c].depth);
  }
  for (int64_t k = 1; k < kTelegrams; ++k) {
    watch.run_to(gap_cycle(scene, k), "field");
    check_gap(tb, k, trackers);
    for (const Step& step : kSteps) {
      if (step.telegram != k) continue;
      const Tracker& tracker = trackers[step.channel];
      const bool written = tracker.first_repeat == k;
      const bool wanted_written = step.telegram == 1;
      tb.checker().check(written == wanted_written,
                         "channel %d: the stepped telegram %lld was %s, the scene needs it %s", step.channel,
                         static_cast<long long>(k), written ? "written" : "added", wanted_written ? "written" : "added");
    }
  }
  watch.finish();
  report_channels(tb, "after the field");
  report_comb(tb, "after the field");

  // Valid copies again at the stated repeats
  const Step& first = kSteps[0];
  const Step& later = kSteps[1];
  check_whole(tb, watch, trackers[first.channel], first.channel, first.telegram + 3, strong,
              "in the fourth repeat from its step");
  check_whole(tb, watch, trackers[later.channel], later.channel, later.telegram + 1, strong,
              "in the repeat after its step");
  watch.check_depth_limit(kDepth);
  check_no_content_fault(tb, "after the field");
}

}  // namespace
}  // namespace qf::combine
