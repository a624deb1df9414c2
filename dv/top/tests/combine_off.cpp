// Repeat combining off at the reset configuration

#include "tests/combine_common.h"

namespace qf::combine {
namespace {

// Reset values of the configuration fields
constexpr unsigned kResetDepth = 1;
constexpr unsigned kResetDistance = 32;
constexpr unsigned kResetStepThresh = 12;

void check_idle(Harness& tb, const std::array<CombinerRead, kChannels>& status, unsigned max_depth, const char* when) {
  for (int c = 0; c < kChannels; ++c) {
    const CombinerRead& s = status[c];
    tb.checker().check(s.combined == 0 && s.steps == 0 && s.corrections == 0 && s.restart_total() == 0,
                       "%s: channel %d counts %u combined, %u steps, %u corrections, restarts %s, expected none", when,
                       c, s.combined, s.steps, s.corrections, restart_text(s).c_str());
    tb.checker().check(s.depth <= max_depth && !s.flip,
                       "%s: channel %d depth %u flip %d, expected at most %u and no flip", when, c, s.depth, s.flip,
                       max_depth);
  }
}

// A clean flow at depth 1 gives the release records, single copies only, and moves no combining count
QF_TEST(combine_off) {
  const double offset = static_cast<double>(tb.args().value("offset_hz", -3000));
  Scene scene = Scene::clean(tb.rng(), offset);
  end_after(scene, 3);
  scene.start(tb);
  tb.reset();
  scene.time_offset = flow::measure_time_offset(tb);

  // Check the reset configuration and an empty accumulation
  const uint32_t cfg = tb.apb_read(QF_COMB_CFG_OFFSET);
  const unsigned depth = field(cfg, QF_COMB_CFG_DEPTH_MASK, QF_COMB_CFG_DEPTH_LSB);
  const unsigned distance = field(cfg, QF_COMB_CFG_DISTANCE_MASK, QF_COMB_CFG_DISTANCE_LSB);
  const unsigned step_thresh = field(cfg, QF_COMB_CFG_STEP_THRESH_MASK, QF_COMB_CFG_STEP_THRESH_LSB);
  tb.checker().check(depth == kResetDepth && distance == kResetDistance && step_thresh == kResetStepThresh,
                     "COMB_CFG 0x%08X after reset: depth %u distance %u step threshold %u, expected %u %u %u", cfg,
                     depth, distance, step_thresh, kResetDepth, kResetDistance, kResetStepThresh);
  check_idle(tb, report_comb(tb, "after reset"), 0, "after reset");

  // Run the field and judge every record
  Watch watch(tb, scene);
  scene.decide_all(scene.generator->field_off_ns());
  watch.finish();
  std::vector<Record> records;
  for (const Entry& entry : watch.entries()) records.push_back(entry.record);

  // Compare with the release model, whose copies are all single
  const tlm::Prediction prediction = scene.predict();
  const auto accepted = prediction.accepted();
  tb.checker().check(accepted.size() == 3, "model accepts %zu telegrams, expected 3", accepted.size());
  flow::Compare compare;
  flow::compare_telegrams(tb, scene, records, accepted, {}, compare);
  flow::check_all_delivered(tb, accepted, compare);
  for (const Entry* entry : watch.telegrams()) {
    const Record& record = entry->record;
    const unsigned joined = record.member() | record.outlier();
    for (int c = 0; c < kChannels; ++c)
      tb.checker().check(record.depth(c) == (joined >> c & 1u), "record %u: channel %d depth %u at depth 1",
                         record.sequence(), c, record.depth(c));
    tb.checker().check(record.combined() == 0, "record %u: combined %s at depth 1", record.sequence(),
                       mask_text(record.combined()).c_str());
  }

  // Every count is still zero and every repeat was written
  check_idle(tb, report_comb(tb, "after the field"), 1, "after the field");
  tb.checker().check(read_fault(tb, "after the field") == 0, "fault latched on a clean flow");
}

}  // namespace
}  // namespace qf::combine
