// Repeat combining model, double precision

#include "combine_model.h"

#include <algorithm>
#include <cmath>

namespace qf::combine {

const char* cause_name(int cause) {
  static const char* names[kCauses] = {"frame", "loop", "config", "lock", "passage", "content", "step", "depth"};
  return cause >= 0 && cause < kCauses ? names[cause] : "none";
}

uint32_t sync_pattern(uint32_t sync_word) {
  uint32_t pattern = 0;
  for (int i = 0; i + 1 < kSyncBits; ++i) {
    uint32_t bit = ((pattern >> i) ^ (sync_word >> i)) & 1u;
    pattern |= bit << (i + 1);
  }
  return pattern;
}

uint32_t crc32_bits(const uint8_t* bits, int count) {
  uint32_t crc = 0xFFFFFFFFu;
  for (int i = 0; i < count; ++i) {
    bool feedback = ((crc >> 31) & 1u) ^ (bits[i] & 1u);
    crc = (crc << 1) ^ (feedback ? 0x04C11DB7u : 0u);
  }
  return ~crc;
}

// Combiner

Combiner::Combiner(const Config& config) : config_(config) { reset(); }

void Combiner::reset() {
  window_.clear();
  signs_.fill(false);
  amplitude_ = 0.0;
  depth_ = 0;
  in_repeat_ = false;
  written_ = false;
  coasted_ = false;
  voided_ = false;
  position_ = 0;
  polarity_ = 1;
  sync_mismatches_ = 0;
  correction_ = -1;
  last_step_ = -1;
  previous_step_ = -1;
  cause_ = -1;
  restart_cause_ = -1;
  decision_before_ = false;
  steps_.clear();
  compared_ = 0;
  disagreements_ = 0;
  counters_ = Counters();
}

void Combiner::apply(const Config& config) {
  config_ = config;
  see(kCauseConfig);
}

void Combiner::see(int cause) {
  if (cause_ < 0) cause_ = cause;
  if (in_repeat_) voided_ = true;
}

double Combiner::effective(int p) const { return correction_ >= 0 && p >= correction_ ? -stored_[p] : stored_[p]; }

void Combiner::store(int p, double term) { stored_[p] += correction_ >= 0 && p >= correction_ ? -term : term; }

void Combiner::flush() {
  for (const Pending& pending : window_) store(pending.position, pending.term);
  window_.clear();
}

void Combiner::start(bool coasted, bool same_phase) {
  if (!same_phase) see(kCauseFrame);

  // Restart or add the repeat
  int depth_limit = config_.effective_depth();
  bool restart = cause_ >= 0 || depth_ >= depth_limit;
  restart_cause_ = -1;
  if (restart || depth_ == 0) {
    if (restart) {
      restart_cause_ = cause_ >= 0 ? cause_ : kCauseDepth;
      if (depth_limit >= 2 && depth_ >= 1) ++counters_.restarts[restart_cause_];
    }
    depth_ = 1;
    written_ = true;
    correction_ = -1;
    last_step_ = -1;
    previous_step_ = -1;
  } else {
    ++depth_;
    written_ = false;
    previous_step_ = last_step_;
    last_step_ = -1;
  }
  cause_ = -1;
  voided_ = false;
  in_repeat_ = true;
  coasted_ = coasted;
  position_ = 0;
  window_.clear();
  steps_.clear();
  compared_ = 0;
  disagreements_ = 0;
  decision_before_ = false;

  // Take the polarity from the signs of the sync word
  sync_mismatches_ = 0;
  for (int i = 0; i < kSyncBits; ++i) sync_mismatches_ += signs_[i] != (((kSyncPattern >> i) & 1u) != 0);
  polarity_ = sync_mismatches_ <= 16 ? 1 : -1;
}

bool Combiner::bit(const SoftBit& soft, int* combined) {
  // Take the weight from the running amplitude before this bit, none while the passage is closed
  double weight = soft.open ? amplitude_ / 16.0 : 0.0;
  amplitude_ += std::fabs(soft.level) - amplitude_ / 16.0;
  for (int i = kSyncBits - 1; i > 0; --i) signs_[i] = signs_[i - 1];
  signs_[0] = soft.level < 0.0;

  if (!soft.carrier_lock || !soft.timing_lock) see(kCauseLock);
  if (!soft.open || weight <= 0.0) see(kCausePassage);
  if (!in_repeat_) return false;

  // Form the term and the combined decision
  int p = position_;
  double u = polarity_ * soft.level;
  double term = u * weight / 1024.0;
  bool decision = false;
  if (written_) {
    decision = term < 0.0;
    stored_[p] = term;
  } else {
    double before = effective(p);
    decision = before + term < 0.0;
    bool disagree = (u < 0.0) != (before < 0.0);
    ++compared_;
    disagreements_ += disagree;
    window_.push_back({p, disagree, term});
    if (static_cast<int>(window_.size()) > kStepWindow) {
      store(window_.front().position, window_.front().term);
      window_.pop_front();
    }
    int count = 0;
    for (const Pending& pending : window_) count += pending.disagree;
    if (count >= config_.effective_step()) declare(p);
  }
  *combined = decision != decision_before_;
  decision_before_ = decision;

  if (++position_ == kRepeatBits) {
    flush();
    in_repeat_ = false;
  }
  return true;
}

void Combiner::declare(int p) {
  // Find the change point, oldest bit first, earliest split on a tie
  int length = static_cast<int>(window_.size());
  int disagree_total = 0;
  for (const Pending& pending : window_) disagree_total += pending.disagree;
  int agree_before = 0;
  int disagree_before = 0;
  int best_split = 0;
  int best_score = -1;
  for (int k = 0; k <= length; ++k) {
    int score = agree_before + (disagree_total - disagree_before);
    if (score > best_score) {
      best_score = score;
      best_split = k;
    }
    if (k < length) {
      if (window_[k].disagree) {
        ++disagree_before;
      } else {
        ++agree_before;
      }
    }
  }
  int change = best_split < length ? window_[best_split].position : p + 1;

  // Discard the window's terms and settle the step on the repeat or the accumulation
  window_.clear();
  Step step;
  step.position = p;
  step.change = change;
  if (previous_step_ >= 0 && previous_step_ == change) {
    if (correction_ < 0) {
      correction_ = change;
      step.action = kStepCorrect;
      ++counters_.corrections;
    } else {
      step.action = kStepRestart;
      see(kCauseStep);
    }
  } else {
    polarity_ = -polarity_;
    step.action = kStepInvert;
  }
  last_step_ = change;
  steps_.push_back(step);
  ++counters_.steps;
}

void Combiner::finish(bool combined, bool content) {
  if (combined) ++counters_.combined;
  if (content) see(kCauseContent);
}

// Framer decision

Decision decide(const Bits& single, const Bits& combined, int depth, bool voided, bool coasted, const Config& config) {
  auto valid = [](const Bits& bits) {
    uint32_t received = 0;
    for (int i = 0; i < kCrcBits; ++i) received = (received << 1) | bits[kPayloadBits + i];
    return crc32_bits(bits.data(), kPayloadBits) == received;
  };
  Decision decision;
  decision.single_ok = valid(single);
  decision.combined_ok = valid(combined);
  int distance = 0;
  for (int p = 0; p < kRepeatBits; ++p) distance += single[p] != combined[p];
  decision.distance = std::min(distance, kDistanceLimit);
  decision.deliver_combined = !decision.single_ok && decision.combined_ok && depth >= 2 && !voided && !coasted &&
                              decision.distance <= config.distance;
  decision.content =
      depth >= 2 && (decision.distance > config.distance || (decision.single_ok && decision.distance != 0));
  return decision;
}

// Framer

Receiver::Receiver(const Config& config) : config_(config), combiner_(config) {}

void Receiver::drop_phase() {
  capturing_ = false;
  state_ = kFrameHunt;
  ignored_ = -1;
  misses_ = 0;
  failed_once_ = false;
  held_failures_ = 0;
  detected_ = 0;
  previous_level_ = 0.0;
  hard_.clear();
  magnitude_.clear();
}

void Receiver::timeout() {
  combiner_.drop();
  if (capturing_) ++timeouts_;
  drop_phase();
}

bool Receiver::bit(const SoftBit& soft, int64_t tag, Completion* done) {
  int64_t index = count_++;
  int combined = 0;
  bool inside = combiner_.bit(soft, &combined);

  // Form the hard bit and its magnitude
  bool hard = soft.level * previous_level_ < 0.0;
  double magnitude = std::fabs(soft.level) * std::fabs(previous_level_);
  previous_level_ = soft.level;
  hard_.push_back(hard);
  magnitude_.push_back(magnitude);
  if (static_cast<int>(hard_.size()) > kSyncBits) {
    hard_.pop_front();
    magnitude_.pop_front();
  }
  int64_t k = detected_++;

  // Leave a faded signal before the bit is used
  double sum = 0.0;
  for (double m : magnitude_) sum += m;
  if ((capturing_ || state_ == kFrameConfirmed) && sum < fade_floor_) {
    ++fades_;
    timeout();
    return false;
  }

  uint32_t window = 0;
  for (uint8_t h : hard_) window = (window << 1) | h;
  int errors = __builtin_popcount(window ^ kSyncWord);
  bool found = k >= kSyncBits && errors <= kSyncMaxErrors;

  // Capture the bit
  if (capturing_) {
    if (found) rival_ = true;
    capture_.single[position_] = hard;
    capture_.combined[position_] = inside ? static_cast<uint8_t>(combined) : 0;
    if (++position_ < kRepeatBits) return false;
    capture_.last_tag = tag;
    close(done);
    return true;
  }

  // Look for a sync where the state allows
  bool expected = last_start_ >= 0 && index - last_start_ == kTelegramBits;
  bool start = false;
  bool coast = false;
  if (state_ == kFrameHunt) {
    start = found && index != ignored_;
    if (index >= ignored_) ignored_ = -1;
  } else if (expected && state_ == kFrameUnconfirmed) {
    if (found) {
      start = true;
    } else {
      state_ = kFrameHunt;
      held_failures_ = 0;
    }
  } else if (expected && state_ == kFrameConfirmed) {
    if (found) {
      start = true;
    } else if (misses_ < 2) {
      start = true;
      coast = true;
    } else {
      state_ = kFrameHunt;
      misses_ = 0;
      failed_once_ = false;
    }
  }
  if (!start) return false;

  // Start a capture and its repeat
  if (state_ == kFrameHunt) {
    state_ = kFrameUnconfirmed;
    held_failures_ = 0;
  }
  if (coast) {
    ++misses_;
  } else {
    misses_ = 0;
    fade_floor_ = sum / (1 << kFadeShift);
  }
  bool same_phase = last_start_ >= 0 && (index - last_start_) % kTelegramBits == 0;
  last_start_ = index;
  combiner_.start(coast, same_phase);
  capturing_ = true;
  position_ = 0;
  rival_ = false;
  ignored_ = -1;
  capture_ = Completion();
  capture_.sync_index = index;
  capture_.sync_tag = tag;
  capture_.coasted = coast;
  capture_.sync_errors = coast ? 3 : errors;
  capture_.written = combiner_.written();
  capture_.restart_cause = combiner_.restart_cause();
  capture_.polarity = combiner_.polarity();
  return false;
}

void Receiver::close(Completion* done) {
  capturing_ = false;
  capture_.depth = combiner_.depth();
  capture_.voided = combiner_.voided();
  capture_.steps = combiner_.steps();
  capture_.compared = combiner_.compared();
  capture_.disagreements = combiner_.disagreements();
  capture_.decision = decide(capture_.single, capture_.combined, capture_.depth, capture_.voided, capture_.coasted,
                             config_);
  const Decision& decision = capture_.decision;
  combiner_.finish(decision.deliver_combined, decision.content);
  capture_.crc_ok = decision.single_ok || decision.deliver_combined;
  capture_.delivered_depth = decision.deliver_combined ? capture_.depth : 1;

  // Apply the phase rules, a valid repeat standing for a CRC-valid telegram
  if (capture_.crc_ok) {
    state_ = kFrameConfirmed;
    failed_once_ = false;
    held_failures_ = 0;
  } else if (state_ == kFrameUnconfirmed) {
    if (++held_failures_ >= config_.effective_depth()) {
      state_ = kFrameHunt;
      ignored_ = rival_ ? capture_.sync_index + kTelegramBits : -1;
      misses_ = 0;
      held_failures_ = 0;
    }
  } else if (failed_once_) {
    state_ = kFrameHunt;
    failed_once_ = false;
    misses_ = 0;
  } else {
    failed_once_ = true;
  }
  *done = capture_;
}

}  // namespace qf::combine
