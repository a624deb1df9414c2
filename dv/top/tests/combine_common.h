// Shared helpers of the repeat combining tests

#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "Vqf_top.h"
#include "tests/flow_common.h"
#include "tests/targets_common.h"

namespace qf::combine {

using flow::field;
using flow::mask_text;
using flow::Provenance;
using flow::Scene;
using flow::write_reg;

constexpr uint64_t kDrainCycles = 40000;
constexpr int kCauses = tlm::kCombCauses;
constexpr unsigned kFaultContent = 4;  // bit of a channel's byte in FAULT

inline unsigned long long ull(uint64_t value) { return static_cast<unsigned long long>(value); }

// Eb/N0 of the loss requirement, where a single copy is rarely CRC-valid
inline double weak_ebn0_db() { return targets::debpsk_ebn0_db(targets::kLossTargetPb) + targets::kLossMarginDb; }

// Combiner status of one channel

struct CombinerRead {
  unsigned depth = 0;
  bool flip = false;
  unsigned combined = 0;
  unsigned steps = 0;
  unsigned corrections = 0;
  std::array<unsigned, kCauses> restarts{};

  unsigned restart_total() const {
    unsigned total = 0;
    for (unsigned count : restarts) total += count;
    return total;
  }
};

inline CombinerRead read_comb(Harness& tb, int channel) {
  CombinerRead status;
  const uint32_t state = tb.apb_read(QF_COMB_STATUS_OFFSET(channel));
  const uint32_t counts = tb.apb_read(QF_COMB_COUNT_OFFSET(channel));
  const uint32_t correct = tb.apb_read(QF_COMB_CORRECT_OFFSET(channel));
  const uint32_t r01 = tb.apb_read(QF_COMB_RESTART01_OFFSET(channel));
  const uint32_t r23 = tb.apb_read(QF_COMB_RESTART23_OFFSET(channel));
  const uint32_t r45 = tb.apb_read(QF_COMB_RESTART45_OFFSET(channel));
  const uint32_t r67 = tb.apb_read(QF_COMB_RESTART67_OFFSET(channel));
  status.depth = field(state, QF_COMB_STATUS_DEPTH_MASK, QF_COMB_STATUS_DEPTH_LSB);
  status.flip = field(state, QF_COMB_STATUS_FLIP_MASK, QF_COMB_STATUS_FLIP_LSB);
  status.combined = field(counts, QF_COMB_COUNT_COMBINED_MASK, QF_COMB_COUNT_COMBINED_LSB);
  status.steps = field(counts, QF_COMB_COUNT_STEP_MASK, QF_COMB_COUNT_STEP_LSB);
  status.corrections = field(correct, QF_COMB_CORRECT_COUNT_MASK, QF_COMB_CORRECT_COUNT_LSB);
  status.restarts = {field(r01, QF_COMB_RESTART01_FRAME_MASK, QF_COMB_RESTART01_FRAME_LSB),
                     field(r01, QF_COMB_RESTART01_LOOP_MASK, QF_COMB_RESTART01_LOOP_LSB),
                     field(r23, QF_COMB_RESTART23_CONFIG_MASK, QF_COMB_RESTART23_CONFIG_LSB),
                     field(r23, QF_COMB_RESTART23_LOCK_MASK, QF_COMB_RESTART23_LOCK_LSB),
                     field(r45, QF_COMB_RESTART45_PASSAGE_MASK, QF_COMB_RESTART45_PASSAGE_LSB),
                     field(r45, QF_COMB_RESTART45_CONTENT_MASK, QF_COMB_RESTART45_CONTENT_LSB),
                     field(r67, QF_COMB_RESTART67_STEP_MASK, QF_COMB_RESTART67_STEP_LSB),
                     field(r67, QF_COMB_RESTART67_DEPTH_MASK, QF_COMB_RESTART67_DEPTH_LSB)};
  return status;
}

inline std::string restart_text(const CombinerRead& status) {
  std::string text;
  for (int k = 0; k < kCauses; ++k)
    if (status.restarts[k])
      text += std::string(text.empty() ? "" : ", ") + tlm::cause_name(k) + " " + std::to_string(status.restarts[k]);
  return text.empty() ? "none" : text;
}

inline std::array<CombinerRead, kChannels> report_comb(Harness& tb, const char* when) {
  std::array<CombinerRead, kChannels> all;
  for (int c = 0; c < kChannels; ++c) {
    all[c] = read_comb(tb, c);
    tb.checker().progress("%s: channel %d combiner depth %u flip %d, %u combined, %u steps, %u corrections, restarts %s",
                          when, c, all[c].depth, all[c].flip, all[c].combined, all[c].steps, all[c].corrections,
                          restart_text(all[c]).c_str());
  }
  return all;
}

// What the host reads of every channel between two repeats
struct GapRead {
  std::array<CombinerRead, kChannels> comb;
  std::array<unsigned, kChannels> crc_ok{};
  std::array<unsigned, kChannels> crc_fail{};
  unsigned healthy = 0;
};

inline GapRead read_gap(Harness& tb, const char* when) {
  GapRead read;
  read.comb = report_comb(tb, when);
  for (int c = 0; c < kChannels; ++c) {
    const uint32_t crc = tb.apb_read(QF_FR_CRC_OFFSET(c));
    read.crc_ok[c] = field(crc, QF_FR_CRC_OK_MASK, QF_FR_CRC_OK_LSB);
    read.crc_fail[c] = field(crc, QF_FR_CRC_FAIL_MASK, QF_FR_CRC_FAIL_LSB);
  }
  read.healthy = field(tb.apb_read(QF_MON_STATUS_OFFSET), QF_MON_STATUS_HEALTHY_MASK, QF_MON_STATUS_HEALTHY_LSB);
  return read;
}

// The copy a channel delivered in one repeat, from the reads around it
enum class Delivered { None, Invalid, Single, Combined };

inline Delivered delivered(const GapRead& before, const GapRead& after, int channel) {
  const unsigned valid = after.crc_ok[channel] - before.crc_ok[channel];
  const unsigned failed = after.crc_fail[channel] - before.crc_fail[channel];
  const unsigned combined = after.comb[channel].combined - before.comb[channel].combined;
  if (valid + failed == 0) return Delivered::None;
  if (!valid) return Delivered::Invalid;
  return combined ? Delivered::Combined : Delivered::Single;
}

inline const char* delivered_text(Delivered copy) {
  switch (copy) {
    case Delivered::None: return "none";
    case Delivered::Invalid: return "invalid";
    case Delivered::Single: return "valid single";
    case Delivered::Combined: return "valid combined";
  }
  return "";
}

// Framer and monitor state, for reading a failure

inline void report_channels(Harness& tb, const char* when) {
  for (int c = 0; c < kChannels; ++c) {
    const uint32_t status = tb.apb_read(QF_FR_STATUS_OFFSET(c));
    const uint32_t crc = tb.apb_read(QF_FR_CRC_OFFSET(c));
    const uint32_t cr = tb.apb_read(QF_CR_COUNT_OFFSET(c));
    tb.checker().progress("%s: channel %d framer state %u, syncs %u, CRC ok %u fail %u, carrier lock losses %u slips %u",
                          when, c, field(status, QF_FR_STATUS_STATE_MASK, QF_FR_STATUS_STATE_LSB),
                          field(status, QF_FR_STATUS_SYNC_MASK, QF_FR_STATUS_SYNC_LSB),
                          field(crc, QF_FR_CRC_OK_MASK, QF_FR_CRC_OK_LSB),
                          field(crc, QF_FR_CRC_FAIL_MASK, QF_FR_CRC_FAIL_LSB),
                          field(cr, QF_CR_COUNT_LOCK_LOSS_MASK, QF_CR_COUNT_LOCK_LOSS_LSB),
                          field(cr, QF_CR_COUNT_SLIP_MASK, QF_CR_COUNT_SLIP_LSB));
  }
}

// Channels whose content fault is latched
inline unsigned content_faults(uint32_t fault) {
  unsigned mask = 0;
  for (int c = 0; c < kChannels; ++c)
    if (fault >> (8 * c + kFaultContent) & 1u) mask |= 1u << c;
  return mask;
}

inline uint32_t read_fault(Harness& tb, const char* when) {
  const uint32_t fault = tb.apb_read(QF_FAULT_OFFSET);
  const uint32_t health = tb.apb_read(QF_MON_STATUS_OFFSET);
  tb.checker().progress("%s: FAULT 0x%08X, healthy %s", when, fault,
                        mask_text(field(health, QF_MON_STATUS_HEALTHY_MASK, QF_MON_STATUS_HEALTHY_LSB)).c_str());
  return fault;
}

// No channel may be blamed for content. Other faults are reported only, because a channel at
// 6.2 dB can reach its CRC limit and a noise-opened passage its watchdog.
inline void check_no_content_fault(Harness& tb, const char* when) {
  const unsigned blamed = content_faults(read_fault(tb, when));
  tb.checker().check(blamed == 0, "%s: content fault on channels %s", when, mask_text(blamed).c_str());
}

// Scenes

// Put noise on a channel. At 6.2 dB the carrier is held at 250 codes, as in the loss measurement,
// so that the noise does not clip.
inline void set_level(Scene& scene, int channel, double ebn0_db) {
  scene.setup.channel[channel].noise = true;
  scene.setup.channel[channel].ebn0_db = ebn0_db;
  scene.setup.channel[channel].amplitude = ebn0_db < 10.0 ? 250.0 : flow::kNoisyAmplitude;
}

// A transponder repeating the given telegrams in turn, with noise on every channel
inline Scene noisy_scene(std::mt19937_64& rng, double offset_hz, double ebn0_db, int telegrams = 1) {
  Scene scene = Scene::clean(rng, offset_hz, telegrams);
  for (int c = 0; c < kChannels; ++c) set_level(scene, c, ebn0_db);
  return scene;
}

inline double bit_ns(const Scene& scene, int64_t bit) {
  return scene.setup.start_ns + double(bit) * flow::bit_period_ns(scene.setup.carrier_offset_hz);
}

// First bit of a telegram's sync word, counted from the first preamble bit
inline int64_t sync_bit(int64_t telegram) { return stim::kPreambleBits + telegram * stim::kTelegramBits; }

// End the field a few bits after the CRC of the last of the given telegrams
inline void end_after(Scene& scene, int telegrams) {
  scene.setup.field_off_ns = bit_ns(scene, sync_bit(telegrams) + 4);
}

// A cycle between the completion of a repeat and the start of the next one: the middle of the next
// sync word, half a sync word clear of both
inline uint64_t gap_cycle(const Scene& scene, int64_t telegram) {
  return flow::ns_to_cycle(scene.generator->boundary_ns(sync_bit(telegram + 1) + 16));
}

// Records of a run, each with what it vouches for

struct Entry {
  Record record;
  Provenance from;
};

class Watch {
 public:
  Watch(Harness& tb, Scene& scene) : tb_(tb), scene_(scene), invariants_(tb) {}

  flow::Invariants& invariants() { return invariants_; }
  std::vector<Entry>& entries() { return entries_; }

  // Take every record that arrived, with the invariants and the integrity check on each
  void take() {
    for (Record& record : flow::collect(tb_, invariants_)) {
      Entry entry;
      entry.from = flow::check_integrity(tb_, scene_, record);
      entry.record = std::move(record);
      entries_.push_back(std::move(entry));
    }
  }

  void run_to(uint64_t cycle, const char* what) {
    flow::run_until(tb_, cycle, what);
    take();
  }

  // Run past the field end and let the last records out
  void finish(uint64_t extra_cycles = kDrainCycles) {
    run_to(flow::ns_to_cycle(scene_.generator->field_off_ns()) + extra_cycles, "after the field");
    flow::drain(tb_, 400000);
    take();
  }

  std::vector<const Entry*> telegrams() const {
    std::vector<const Entry*> out;
    for (const Entry& entry : entries_)
      if (entry.record.type() == tlm::kRecTelegram) out.push_back(&entry);
    return out;
  }

  // First telegram record of the given stimulus entry, or null
  const Entry* first_of(int content) const {
    for (const Entry& entry : entries_)
      if (entry.from.judged && entry.from.content == content) return &entry;
    return nullptr;
  }

  const Entry* at_repeat(int64_t repeat) const {
    for (const Entry& entry : entries_)
      if (entry.from.judged && entry.from.repeat == repeat) return &entry;
    return nullptr;
  }

  // Every copy in a record has at most the configured depth
  void check_depth_limit(unsigned depth) const {
    for (const Entry& entry : entries_) {
      if (!entry.record.is_telegram()) continue;
      for (int c = 0; c < kChannels; ++c)
        tb_.checker().check(entry.record.depth(c) <= depth, "record %u: channel %d depth %u above the configured %u",
                            entry.record.sequence(), c, entry.record.depth(c), depth);
    }
  }

  // Each delivered combined copy counts once, so the records cannot show more of a channel's than
  // its combined count
  void check_combined_counts(const std::array<CombinerRead, kChannels>& status) const {
    for (int c = 0; c < kChannels; ++c) {
      unsigned seen = 0;
      for (const Entry& entry : entries_)
        if (entry.record.is_telegram() && entry.record.depth(c) >= 2) ++seen;
      tb_.checker().check(status[c].combined >= seen, "channel %d: combined count %u, %u combined copies in records", c,
                          status[c].combined, seen);
    }
  }

 private:
  Harness& tb_;
  Scene& scene_;
  flow::Invariants invariants_;
  std::vector<Entry> entries_;
};

// Reset with the scene's stimulus on the pins, then configure combining before the field comes.
// The noise reaches the pins from reset, and a channel can open on it, so the apply comes first.
// With keep_in_vote the monitor's CRC-failure and missing-copy limits are 0, as in the loss
// measurement, so that a channel failing most of its repeats stays in the vote. The content fault
// has no limit and stays armed.
inline void start(Harness& tb, Scene& scene, unsigned depth, bool keep_in_vote = false) {
  scene.start(tb);
  tb.set_ready_probability(tb.args().value("ready_percent", 100) / 100.0);
  tb.reset();
  if (keep_in_vote)
    write_reg(tb, QF_MON_LIMIT_OFFSET,
              (QF_MON_LIMIT_ADC_RESET << QF_MON_LIMIT_ADC_LSB) | (QF_MON_LIMIT_LOCK_RESET << QF_MON_LIMIT_LOCK_LSB));
  if (keep_in_vote || depth != QF_COMB_CFG_DEPTH_RESET) flow::set_combining(tb, depth);
  scene.time_offset = flow::measure_time_offset(tb);
  tb.checker().check(tb.cycle() < 2000, "configured at cycle %llu, after a passage could open", ull(tb.cycle()));
}

}  // namespace qf::combine
