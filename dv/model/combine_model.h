// Repeat combining model, double precision

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

namespace qf::combine {

constexpr int kRepeatBits = 992;
constexpr int kPayloadBits = 960;
constexpr int kCrcBits = 32;
constexpr int kTelegramBits = 1024;
constexpr int kSyncBits = 32;
constexpr uint32_t kSyncWord = 0xCF74284Fu;
constexpr uint32_t kSyncPattern = 0x75A7CF8Au;
constexpr int kSyncMaxErrors = 2;
constexpr int kStepWindow = 16;
constexpr int kMaxDepth = 8;
constexpr int kDistanceLimit = 1023;
constexpr int kFadeShift = 4;

enum Cause {
  kCauseFrame,
  kCauseLoop,
  kCauseConfig,
  kCauseLock,
  kCausePassage,
  kCauseContent,
  kCauseStep,
  kCauseDepth,
  kCauses
};

const char* cause_name(int cause);

struct Config {
  int depth = 1;
  int distance = 32;
  int step_thresh = 12;

  int effective_depth() const { return depth < 1 ? 1 : (depth > kMaxDepth ? kMaxDepth : depth); }
  int effective_step() const { return step_thresh < 9 ? 9 : (step_thresh > 16 ? 16 : step_thresh); }
};

// One soft bit of the symbol timing with the channel flags sampled with it
struct SoftBit {
  double level = 0.0;
  bool carrier_lock = true;
  bool timing_lock = true;
  bool open = true;
};

enum StepAction { kStepInvert, kStepCorrect, kStepRestart };

struct Step {
  int position = 0;  // bit of the repeat at which the step was declared
  int change = 0;    // change point j
  StepAction action = kStepInvert;
};

struct Counters {
  uint64_t combined = 0;
  uint64_t steps = 0;
  uint64_t corrections = 0;
  std::array<uint64_t, kCauses> restarts{};
};

// Sync pattern from the sync word: bit i set where the bit i places before the last sync bit has
// the opposite coherent sign
uint32_t sync_pattern(uint32_t sync_word);

// CRC-32 of the framer over bits in the order sent
uint32_t crc32_bits(const uint8_t* bits, int count);

class Combiner {
 public:
  explicit Combiner(const Config& config = Config());

  void reset();
  void start(bool coasted, bool same_phase);
  // Take one soft bit. Inside a repeat it returns true with b(p) in combined.
  bool bit(const SoftBit& soft, int* combined);
  void finish(bool combined, bool content);
  void drop() { see(kCauseFrame); }
  void loop_restart() { see(kCauseLoop); }
  void apply(const Config& config);

  const Config& config() const { return config_; }
  int depth() const { return depth_; }
  bool voided() const { return voided_; }
  bool in_repeat() const { return in_repeat_; }
  bool written() const { return written_; }
  bool coasted() const { return coasted_; }
  bool flip() const { return correction_ >= 0; }
  int correction() const { return correction_; }
  int polarity() const { return polarity_; }
  int sync_mismatches() const { return sync_mismatches_; }
  // Cause of the restart at the last start (-1 for none), and the first cause seen since then
  int restart_cause() const { return restart_cause_; }
  int pending_cause() const { return cause_; }
  double weight() const { return amplitude_ / 16.0; }
  double effective(int p) const;
  const std::vector<Step>& steps() const { return steps_; }
  int compared() const { return compared_; }
  int disagreements() const { return disagreements_; }
  const Counters& counters() const { return counters_; }

 private:
  struct Pending {
    int position;
    bool disagree;
    double term;
  };

  void see(int cause);
  void store(int p, double term);
  void declare(int p);
  void flush();

  Config config_;
  std::array<double, kRepeatBits> stored_{};
  std::deque<Pending> window_;
  std::array<bool, kSyncBits> signs_{};  // l < 0 of the latest bits, newest first
  double amplitude_ = 0.0;
  int depth_ = 0;
  bool in_repeat_ = false;
  bool written_ = false;
  bool coasted_ = false;
  bool voided_ = false;
  int position_ = 0;
  int polarity_ = 1;
  int sync_mismatches_ = 0;
  int correction_ = -1;
  int last_step_ = -1;      // change point of this repeat's last step
  int previous_step_ = -1;  // and of the previous repeat of the accumulation
  int cause_ = -1;          // first cause seen since the previous start
  int restart_cause_ = -1;
  bool decision_before_ = false;
  std::vector<Step> steps_;
  int compared_ = 0;
  int disagreements_ = 0;
  Counters counters_;
};

using Bits = std::array<uint8_t, kRepeatBits>;

// Copies decided at the end of a repeat
struct Decision {
  bool single_ok = false;
  bool combined_ok = false;
  int distance = 0;
  bool content = false;
  bool deliver_combined = false;
};

Decision decide(const Bits& single, const Bits& combined, int depth, bool voided, bool coasted, const Config& config);

enum FrameState { kFrameHunt, kFrameUnconfirmed, kFrameConfirmed };

struct Completion {
  int64_t sync_index = 0;  // receiver's bit count at the sync position s
  int64_t sync_tag = 0;    // caller's tags of bits s and s + 992
  int64_t last_tag = 0;
  bool coasted = false;
  int sync_errors = 0;
  Bits single{};
  Bits combined{};
  Decision decision;
  int depth = 0;  // n of the accumulation
  bool voided = false;
  bool written = false;
  int restart_cause = -1;
  bool crc_ok = false;        // of the delivered copy
  int delivered_depth = 1;    // 1 for the single copy
  int polarity = 1;
  std::vector<Step> steps;
  int compared = 0;
  int disagreements = 0;
};

// One channel's framer driving its combiner
class Receiver {
 public:
  explicit Receiver(const Config& config = Config());

  // Take one soft bit with a tag of the caller's choice. Returns true with a completion.
  bool bit(const SoftBit& soft, int64_t tag, Completion* done);
  // No bit for longer than the framer's idle time
  void timeout();

  FrameState state() const { return state_; }
  bool capturing() const { return capturing_; }
  int64_t bits() const { return count_; }
  const Combiner& combiner() const { return combiner_; }
  uint64_t timeouts() const { return timeouts_; }
  uint64_t fades() const { return fades_; }

 private:
  void drop_phase();
  void begin(int errors, bool coasted);
  void close(Completion* done);

  Config config_;
  Combiner combiner_;
  FrameState state_ = kFrameHunt;
  int64_t count_ = 0;          // bits since reset, never restarted
  int64_t detected_ = 0;       // bits since reset or the last time-out
  double previous_level_ = 0.0;
  std::deque<uint8_t> hard_;
  std::deque<double> magnitude_;
  double fade_floor_ = 0.0;
  bool capturing_ = false;
  int position_ = 0;
  int64_t last_start_ = -1;
  int64_t ignored_ = -1;
  bool rival_ = false;
  int misses_ = 0;
  bool failed_once_ = false;
  int held_failures_ = 0;
  Completion capture_;
  uint64_t timeouts_ = 0;
  uint64_t fades_ = 0;
};

}  // namespace qf::combine
