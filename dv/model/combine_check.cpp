// Combining model rules on constructed soft bits

#include <cmath>
#include <cstdio>
#include <map>
#include <random>
#include <set>
#include <vector>

#include "combine_model.h"
#include "tb_check.h"

using namespace qf;
using namespace qf::combine;

namespace {

constexpr int kPreamble = 56;
constexpr int kStepThresh = 12;

std::vector<uint8_t> make_telegram(const std::vector<uint8_t>& payload) {
  std::vector<uint8_t> bits;
  for (int i = kSyncBits - 1; i >= 0; --i) bits.push_back((kSyncWord >> i) & 1u);
  bits.insert(bits.end(), payload.begin(), payload.end());
  uint32_t crc = crc32_bits(payload.data(), kPayloadBits);
  for (int i = kCrcBits - 1; i >= 0; --i) bits.push_back((crc >> i) & 1u);
  return bits;
}

std::vector<uint8_t> random_payload(std::mt19937_64& rng) {
  std::vector<uint8_t> payload(kPayloadBits);
  for (auto& bit : payload) bit = rng() & 1u;
  return payload;
}

Bits repeat_bits(const std::vector<uint8_t>& telegram) {
  Bits bits{};
  for (int p = 0; p < kRepeatBits; ++p) bits[p] = telegram[kSyncBits + p];
  return bits;
}

std::set<int> differences(const Bits& a, const Bits& b) {
  std::set<int> positions;
  for (int p = 0; p < kRepeatBits; ++p)
    if (a[p] != b[p]) positions.insert(p);
  return positions;
}

std::string text(const std::set<int>& positions) {
  std::string out = "{";
  int shown = 0;
  for (int p : positions) {
    if (shown++ == 8) {
      out += " ...";
      break;
    }
    out += (shown > 1 ? " " : "") + std::to_string(p);
  }
  return out + "}";
}

// Bits on air with their amplitudes, slips of the reference and flags, turned into soft bits
class Scene {
 public:
  Scene() {
    for (int i = 0; i < kPreamble; ++i) add(1, 1000.0);
  }

  int repeat(const std::vector<uint8_t>& telegram, double amplitude) {
    int first = static_cast<int>(air_.size());
    for (uint8_t bit : telegram) add(bit, amplitude);
    return first;
  }
  static int at(int repeat, int position) { return kPreamble + kTelegramBits * repeat + kSyncBits + position; }
  static int sync_bit(int repeat, int index) { return kPreamble + kTelegramBits * repeat + index; }
  void slip(int index) { slips_.insert(index); }
  void scale(int index, double factor) { scale_[index] = factor; }
  SoftBit& flags(int index) { return flags_[index]; }

  std::vector<SoftBit> soft_bits() const {
    std::vector<SoftBit> bits;
    int coherent = 1;
    int polarity = 1;
    for (size_t i = 0; i < air_.size(); ++i) {
      if (air_[i]) coherent = -coherent;
      if (slips_.count(static_cast<int>(i))) polarity = -polarity;
      SoftBit soft;
      auto found = flags_.find(static_cast<int>(i));
      if (found != flags_.end()) soft = found->second;
      auto scaled = scale_.find(static_cast<int>(i));
      double factor = scaled != scale_.end() ? scaled->second : 1.0;
      soft.level = amplitude_[i] * coherent * polarity * factor;
      bits.push_back(soft);
    }
    return bits;
  }

  // Magnitude of each bit's term, with the weight formed from the running amplitude and none while
  // the passage is closed
  std::vector<double> terms() const {
    std::vector<double> magnitudes;
    double amplitude = 0.0;
    for (const SoftBit& soft : soft_bits()) {
      double weight = soft.open ? amplitude / 16.0 : 0.0;
      amplitude += std::fabs(soft.level) - amplitude / 16.0;
      magnitudes.push_back(std::fabs(soft.level) * weight / 1024.0);
    }
    return magnitudes;
  }

  std::vector<Completion> run(Receiver& receiver, std::vector<FrameState>* states = nullptr) const {
    std::vector<Completion> done;
    std::vector<SoftBit> bits = soft_bits();
    for (size_t i = 0; i < bits.size(); ++i) {
      Completion completion;
      if (!receiver.bit(bits[i], static_cast<int64_t>(i), &completion)) continue;
      done.push_back(completion);
      if (states) states->push_back(receiver.state());
    }
    return done;
  }

 private:
  void add(uint8_t bit, double amplitude) {
    air_.push_back(bit);
    amplitude_.push_back(amplitude);
  }

  std::vector<uint8_t> air_;
  std::vector<double> amplitude_;
  std::set<int> slips_;
  std::map<int, double> scale_;
  std::map<int, SoftBit> flags_;
};

Config depth_config(int depth) {
  Config config;
  config.depth = depth;
  config.distance = 32;
  config.step_thresh = kStepThresh;
  return config;
}

bool enough(Checker& checker, const std::vector<Completion>& done, size_t count, const char* scene) {
  return checker.check(done.size() == count, "%s: %zu completions, expected %zu", scene, done.size(), count);
}

void check_pattern(Checker& checker) {
  uint32_t pattern = sync_pattern(kSyncWord);
  checker.progress("sync pattern from the sync word 0x%08X", pattern);
  checker.check(pattern == kSyncPattern, "sync pattern 0x%08X, expected 0x%08X", pattern, kSyncPattern);
}

// Written and added repeats, a depth restart and the stored values
void check_accumulation(Checker& checker, const std::vector<uint8_t>& telegram) {
  Scene scene;
  for (int r = 0; r < 5; ++r) scene.repeat(telegram, 1000.0);
  Receiver receiver(depth_config(4));
  std::vector<Completion> done = scene.run(receiver);
  if (!enough(checker, done, 5, "accumulation")) return;
  Bits truth = repeat_bits(telegram);
  for (int r = 0; r < 5; ++r) {
    const Completion& c = done[r];
    int depth = r % 4 + 1;
    checker.check(c.sync_tag == Scene::sync_bit(r, kSyncBits - 1), "repeat %d: sync at %lld", r,
                  static_cast<long long>(c.sync_tag));
    checker.check(c.depth == depth && c.written == (depth == 1), "repeat %d: depth %d written %d, expected %d", r,
                  c.depth, c.written, depth);
    checker.check(c.combined == truth && c.single == truth, "repeat %d: copies differ from the telegram", r);
    checker.check(c.decision.single_ok && c.decision.combined_ok && c.decision.distance == 0 && !c.decision.content,
                  "repeat %d: decision single %d combined %d distance %d content %d", r, c.decision.single_ok,
                  c.decision.combined_ok, c.decision.distance, c.decision.content);
    checker.check(c.crc_ok && c.delivered_depth == 1, "repeat %d: delivered depth %d crc %d", r, c.delivered_depth,
                  c.crc_ok);
    checker.check(c.steps.empty() && c.polarity == done[0].polarity, "repeat %d: %zu steps, polarity %d", r,
                  c.steps.size(), c.polarity);
  }
  checker.check(done[4].restart_cause == kCauseDepth, "fifth repeat restart cause %s, expected depth",
                cause_name(done[4].restart_cause));
  checker.check(receiver.combiner().counters().restarts[kCauseDepth] == 1, "depth restarts %llu, expected 1",
                static_cast<unsigned long long>(receiver.combiner().counters().restarts[kCauseDepth]));

  // After four repeats the stored value is the sum of their terms with the sign of the decision
  Scene four;
  for (int r = 0; r < 4; ++r) four.repeat(telegram, 1000.0 + 100.0 * r);
  Receiver second(depth_config(4));
  four.run(second);
  std::vector<double> terms = four.terms();
  int wrong = 0;
  int decision = 0;
  for (int p = 0; p < kRepeatBits; ++p) {
    decision ^= truth[p];
    double sum = 0.0;
    for (int r = 0; r < 4; ++r) sum += terms[Scene::at(r, p)];
    double expected = decision ? -sum : sum;
    if (std::fabs(second.combiner().effective(p) - expected) > 1e-9 * sum) ++wrong;
  }
  checker.check(wrong == 0, "%d stored values differ from four terms of the telegram's decisions", wrong);
  checker.progress("accumulation: written, three added, depth restart at the fifth, stored values exact");
}

// A repeat inverted as a whole takes its polarity from the sync word, and a combined copy is
// delivered only when the single copy fails
void check_polarity_and_delivery(Checker& checker, const std::vector<uint8_t>& telegram) {
  Scene scene;
  for (int r = 0; r < 5; ++r) scene.repeat(telegram, 1000.0);
  scene.slip(Scene::sync_bit(2, 0));
  scene.slip(Scene::sync_bit(3, 0));
  scene.scale(Scene::at(2, 400), -0.3);
  scene.scale(Scene::at(3, 600), -0.3);
  for (int i = 0; i < 3; ++i) scene.scale(Scene::sync_bit(4, 3 + 5 * i), -0.5);
  scene.scale(Scene::at(4, 800), -0.3);
  Receiver receiver(depth_config(8));
  std::vector<Completion> done = scene.run(receiver);
  if (!enough(checker, done, 5, "polarity")) return;
  Bits truth = repeat_bits(telegram);

  // The polarity turns the last sync bit positive, so it follows the reference and the data
  const Completion& inverted = done[2];
  checker.check(inverted.polarity == -done[1].polarity && inverted.steps.empty(), "inverted repeat: polarity %d, %zu steps",
                inverted.polarity, inverted.steps.size());
  checker.check(inverted.sync_errors == 1, "inverted repeat: %d sync errors, expected 1", inverted.sync_errors);
  checker.check(inverted.combined == truth, "inverted repeat: combined copy differs at %s",
                text(differences(inverted.combined, truth)).c_str());
  checker.check(!inverted.decision.single_ok && inverted.decision.deliver_combined && inverted.crc_ok &&
                    inverted.delivered_depth == 3 && inverted.decision.distance == 2,
                "inverted repeat: single %d delivered combined %d depth %d distance %d", inverted.decision.single_ok,
                inverted.decision.deliver_combined, inverted.delivered_depth, inverted.decision.distance);

  const Completion& plain = done[3];
  checker.check(plain.polarity == done[1].polarity && plain.decision.deliver_combined && plain.delivered_depth == 4,
                "repeat after the inverted one: polarity %d delivered combined %d depth %d", plain.polarity,
                plain.decision.deliver_combined, plain.delivered_depth);

  const Completion& coasted = done[4];
  checker.check(coasted.coasted && coasted.sync_errors == 3, "corrupted sync word: coasted %d, sync errors %d",
                coasted.coasted, coasted.sync_errors);
  checker.check(coasted.decision.combined_ok && !coasted.decision.deliver_combined && !coasted.crc_ok,
                "coasted repeat: combined valid %d delivered %d crc %d", coasted.decision.combined_ok,
                coasted.decision.deliver_combined, coasted.crc_ok);
  checker.check(receiver.combiner().counters().combined == 2, "combined copies counted %llu, expected 2",
                static_cast<unsigned long long>(receiver.combiner().counters().combined));
  checker.progress("polarity: an inverted repeat is turned at its sync word, combined copies delivered at depths 3 "
                   "and 4, none from a coasted repeat");
}

// A slip in an added repeat, with the accumulation stronger than the repeat
void check_added_step(Checker& checker, const std::vector<uint8_t>& telegram) {
  const int slip = 300;
  Scene scene;
  scene.repeat(telegram, 1000.0);
  scene.repeat(telegram, 800.0);
  scene.repeat(telegram, 1000.0);
  scene.slip(Scene::at(1, slip));
  Receiver receiver(depth_config(4));
  std::vector<Completion> done = scene.run(receiver);
  if (!enough(checker, done, 3, "added step")) return;
  Bits truth = repeat_bits(telegram);
  const Completion& stepped = done[1];
  bool one = stepped.steps.size() == 1;
  checker.check(one, "added step: %zu steps declared, expected 1", stepped.steps.size());
  if (one) {
    const Step& step = stepped.steps[0];
    checker.check(step.change == slip && step.position == slip + kStepThresh - 1 && step.action == kStepInvert,
                  "added step: declared at %d with change point %d, action %d; expected %d, %d, invert", step.position,
                  step.change, step.action, slip + kStepThresh - 1, slip);
  }
  checker.check(stepped.combined == truth, "added step: combined copy differs at %s",
                text(differences(stepped.combined, truth)).c_str());
  checker.check(!stepped.decision.single_ok && stepped.decision.distance == 1 && !stepped.decision.content &&
                    stepped.decision.deliver_combined,
                "added step: single copy %d, distance %d, content %d, combined delivered %d", stepped.decision.single_ok,
                stepped.decision.distance, stepped.decision.content, stepped.decision.deliver_combined);

  // The window's terms of the stepped repeat are discarded, the others stored
  Scene again;
  again.repeat(telegram, 1000.0);
  again.repeat(telegram, 800.0);
  again.slip(Scene::at(1, slip));
  Receiver second(depth_config(4));
  again.run(second);
  std::vector<double> terms = again.terms();
  int wrong = 0;
  int decision = 0;
  for (int p = 0; p < kRepeatBits; ++p) {
    decision ^= truth[p];
    bool discarded = p >= slip + kStepThresh - kStepWindow && p <= slip + kStepThresh - 1;
    double sum = terms[Scene::at(0, p)] + (discarded ? 0.0 : terms[Scene::at(1, p)]);
    double expected = decision ? -sum : sum;
    if (std::fabs(second.combiner().effective(p) - expected) > 1e-9 * sum) ++wrong;
  }
  checker.check(wrong == 0, "added step: %d stored values differ from the terms kept", wrong);
  checker.check(done[2].steps.empty() && done[2].combined == truth && done[2].depth == 3,
                "repeat after the added step: %zu steps, depth %d", done[2].steps.size(), done[2].depth);
  checker.progress("added step: declared %d bits after the slip at its exact change point, the repeat inverted, "
                   "the window's 16 terms discarded",
                   kStepThresh - 1);
}

// A slip in the written repeat is corrected in the accumulation by the third repeat
void check_first_step(Checker& checker, const std::vector<uint8_t>& telegram) {
  const int slip = 520;
  const int noise = 100;
  Scene scene;
  // The second and third repeats are weaker than the first, so that their decisions follow the
  // accumulation until a step is declared
  scene.repeat(telegram, 1000.0);
  scene.repeat(telegram, 900.0);
  scene.repeat(telegram, 950.0);
  scene.repeat(telegram, 1000.0);
  scene.slip(Scene::at(0, slip));
  // Keep the single copies of the second and third repeats invalid, so that the content rule does
  // not restart the accumulation
  scene.scale(Scene::at(1, noise), -0.3);
  scene.scale(Scene::at(2, noise), -0.3);
  Receiver receiver(depth_config(4));
  std::vector<Completion> done = scene.run(receiver);
  if (!enough(checker, done, 4, "first step")) return;
  Bits truth = repeat_bits(telegram);
  const std::vector<std::set<int>> expected = {{slip}, {slip}, {slip, slip + kStepThresh}, {}};
  const StepAction actions[] = {kStepInvert, kStepInvert, kStepCorrect};
  for (int r = 0; r < 4; ++r) {
    const Completion& c = done[r];
    std::set<int> wrong = differences(c.combined, truth);
    checker.check(wrong == expected[r], "first step, repeat %d: combined copy differs at %s, expected %s", r,
                  text(wrong).c_str(), text(expected[r]).c_str());
    checker.check(c.depth == r + 1 && !c.voided && !c.decision.content, "first step, repeat %d: depth %d voided %d "
                  "content %d", r, c.depth, c.voided, c.decision.content);
    size_t steps = (r == 1 || r == 2) ? 1 : 0;
    if (!checker.check(c.steps.size() == steps, "first step, repeat %d: %zu steps, expected %zu", r, c.steps.size(),
                       steps) ||
        steps == 0)
      continue;
    checker.check(c.steps[0].change == slip && c.steps[0].action == actions[r] &&
                      c.steps[0].position == slip + kStepThresh - 1,
                  "first step, repeat %d: change point %d at %d action %d", r, c.steps[0].change,
                  c.steps[0].position, c.steps[0].action);
  }
  checker.check(done[3].decision.combined_ok && done[3].decision.single_ok, "first step: fourth repeat not valid");
  const Combiner& combiner = receiver.combiner();
  checker.check(combiner.flip() && combiner.correction() == slip && combiner.counters().corrections == 1 &&
                    combiner.counters().steps == 2,
                "first step: correction %d (flip %d), %llu corrections, %llu steps", combiner.correction(),
                combiner.flip(), static_cast<unsigned long long>(combiner.counters().corrections),
                static_cast<unsigned long long>(combiner.counters().steps));
  checker.progress("first step: the second repeat inverted, the third corrected the accumulation at bit %d, the "
                   "fourth whole",
                   slip);

  // A valid single copy of the second repeat trips the content rule instead
  Scene valid;
  valid.repeat(telegram, 1000.0);
  valid.repeat(telegram, 900.0);
  valid.repeat(telegram, 1000.0);
  valid.slip(Scene::at(0, slip));
  Receiver other(depth_config(4));
  std::vector<Completion> tripped = valid.run(other);
  if (!enough(checker, tripped, 3, "first step, valid single")) return;
  checker.check(tripped[1].decision.single_ok && tripped[1].decision.content && tripped[1].decision.distance == 1,
                "first step, valid single: single %d content %d distance %d", tripped[1].decision.single_ok,
                tripped[1].decision.content, tripped[1].decision.distance);
  checker.check(tripped[2].written && tripped[2].restart_cause == kCauseContent,
                "first step, valid single: third repeat written %d cause %s", tripped[2].written,
                cause_name(tripped[2].restart_cause));
}

// A disagreement just before a slip ties two splits, and the earliest wins
void check_tie(Checker& checker, const std::vector<uint8_t>& telegram) {
  const int slip = 300;
  Scene scene;
  scene.repeat(telegram, 1000.0);
  scene.repeat(telegram, 800.0);
  scene.slip(Scene::at(1, slip));
  scene.scale(Scene::at(1, slip - 2), -0.3);
  Receiver receiver(depth_config(4));
  std::vector<Completion> done = scene.run(receiver);
  if (!enough(checker, done, 2, "tie") || !checker.check(done[1].steps.size() == 1, "tie: %zu steps",
                                                           done[1].steps.size()))
    return;
  const Step& step = done[1].steps[0];
  checker.check(step.change == slip - 2 && step.position == slip + kStepThresh - 2,
                "tie: change point %d declared at %d, expected %d at %d", step.change, step.position, slip - 2,
                slip + kStepThresh - 2);
}

// Content change and a valid single copy that the combined bits do not match
void check_content(Checker& checker, const std::vector<uint8_t>& telegram, std::mt19937_64& rng) {
  std::vector<uint8_t> other = make_telegram(random_payload(rng));
  Scene scene;
  scene.repeat(telegram, 1000.0);
  scene.repeat(telegram, 1000.0);
  scene.repeat(other, 1000.0);
  scene.repeat(other, 1000.0);
  Receiver receiver(depth_config(4));
  std::vector<Completion> done = scene.run(receiver);
  if (!enough(checker, done, 4, "content")) return;
  const Completion& changed = done[2];
  checker.progress("content: a new telegram differs from the combined bits in %d positions", changed.decision.distance);
  checker.check(changed.decision.content && changed.decision.distance > 32 && changed.crc_ok &&
                    changed.delivered_depth == 1,
                "content: new telegram distance %d content %d delivered depth %d", changed.decision.distance,
                changed.decision.content, changed.delivered_depth);
  checker.check(done[3].written && done[3].restart_cause == kCauseContent && done[3].depth == 1,
                "content: repeat after the change written %d cause %s", done[3].written,
                cause_name(done[3].restart_cause));

  // Two payload bits changed, sent weaker than the accumulation
  std::vector<uint8_t> payload(telegram.begin() + kSyncBits, telegram.begin() + kSyncBits + kPayloadBits);
  payload[200] ^= 1;
  payload[201] ^= 1;
  std::vector<uint8_t> near = make_telegram(payload);
  Scene small;
  for (int r = 0; r < 3; ++r) small.repeat(telegram, 1000.0);
  small.repeat(near, 500.0);
  small.repeat(near, 1000.0);
  Receiver second(depth_config(8));
  done = small.run(second);
  if (!enough(checker, done, 5, "content, small change")) return;
  const Completion& close = done[3];
  checker.progress("content: a valid telegram two payload bits away differs from the combined bits in %d positions",
                   close.decision.distance);
  checker.check(close.decision.single_ok && close.decision.combined_ok && close.decision.content &&
                    close.decision.distance > 0 && close.decision.distance <= 32,
                "content, small change: single %d combined %d content %d distance %d", close.decision.single_ok,
                close.decision.combined_ok, close.decision.content, close.decision.distance);
  checker.check(done[4].restart_cause == kCauseContent && second.combiner().counters().restarts[kCauseContent] == 1,
                "content, small change: next restart cause %s", cause_name(done[4].restart_cause));
}

// Lock lost inside a repeat voids its copy, and inside a sync word restarts before the repeat
void check_lock(Checker& checker, const std::vector<uint8_t>& telegram) {
  Scene scene;
  for (int r = 0; r < 4; ++r) scene.repeat(telegram, 1000.0);
  scene.flags(Scene::at(1, 500)).timing_lock = false;
  scene.scale(Scene::at(1, 700), -0.3);
  scene.flags(Scene::sync_bit(3, 10)).carrier_lock = false;
  Receiver receiver(depth_config(8));
  std::vector<Completion> done = scene.run(receiver);
  if (!enough(checker, done, 4, "lock")) return;
  checker.check(done[1].voided && done[1].decision.combined_ok && !done[1].crc_ok,
                "lock: repeat with a lock loss voided %d combined valid %d delivered valid %d", done[1].voided,
                done[1].decision.combined_ok, done[1].crc_ok);
  checker.check(done[2].written && done[2].restart_cause == kCauseLock, "lock: next repeat written %d cause %s",
                done[2].written, cause_name(done[2].restart_cause));
  checker.check(done[3].written && done[3].restart_cause == kCauseLock && !done[3].voided,
                "lock: repeat after a lock loss in its sync word written %d cause %s voided %d", done[3].written,
                cause_name(done[3].restart_cause), done[3].voided);

}

// A closed passage voids its repeat and gives its bits no weight, while the amplitude sum runs on
void check_passage(Checker& checker, const std::vector<uint8_t>& telegram) {
  Scene closed;
  for (int r = 0; r < 3; ++r) closed.repeat(telegram, 1000.0);
  closed.flags(Scene::at(1, 50)).open = false;
  Receiver receiver(depth_config(8));
  std::vector<Completion> done = closed.run(receiver);
  if (!enough(checker, done, 3, "passage")) return;
  checker.check(done[1].voided && done[2].written && done[2].restart_cause == kCausePassage,
                "passage: voided %d, next written %d cause %s", done[1].voided, done[2].written,
                cause_name(done[2].restart_cause));

  // Terms of a written repeat are zero while closed, so its decisions there are 0 and its bits too
  const int from = 200;
  const int to = 260;
  Scene stretch;
  stretch.repeat(telegram, 1000.0);
  stretch.repeat(telegram, 1000.0);
  for (int p = from; p < to; ++p) stretch.flags(Scene::at(0, p)).open = false;
  Receiver second(depth_config(8));
  done = stretch.run(second);
  if (!enough(checker, done, 2, "closed stretch")) return;
  Bits truth = repeat_bits(telegram);
  int ones = 0;
  for (int p = from + 1; p < to; ++p) ones += done[0].combined[p];
  std::set<int> outside;
  for (int p : differences(done[0].combined, truth))
    if (p < from || p > to) outside.insert(p);
  checker.check(ones == 0 && outside.empty() && done[0].voided,
                "closed stretch: %d ones inside, combined copy differs outside at %s, voided %d", ones,
                text(outside).c_str(), done[0].voided);
  std::vector<double> terms = stretch.terms();
  int weighted = 0;
  for (int p = from; p < to; ++p) weighted += terms[Scene::at(0, p)] != 0.0;
  checker.check(weighted == 0 && terms[Scene::at(0, to)] > 0.0, "closed stretch: %d terms not zero", weighted);

  // The next repeat is written with the weight of a sum that never stopped
  Scene open;
  open.repeat(telegram, 1000.0);
  open.repeat(telegram, 1000.0);
  Receiver reference(depth_config(8));
  open.run(reference);
  checker.check(done[1].written && done[1].restart_cause == kCausePassage &&
                    std::fabs(second.combiner().weight() - reference.combiner().weight()) < 1e-9,
                "closed stretch: next repeat written %d cause %s, weight %.3f against %.3f", done[1].written,
                cause_name(done[1].restart_cause), second.combiner().weight(), reference.combiner().weight());
  checker.progress("passage: a closed bit voids its repeat, a closed stretch adds terms of zero and the amplitude "
                   "sum runs on");
}

// A phase whose repeats are never valid is held for D repeats, and for one at depth 1
void check_held_phase(Checker& checker, const std::vector<uint8_t>& telegram) {
  for (int depth : {1, 4}) {
    Scene scene;
    for (int r = 0; r < 5; ++r) {
      scene.repeat(telegram, 1000.0);
      scene.scale(Scene::at(r, 500), -1.0);
    }
    Receiver receiver(depth_config(depth));
    std::vector<FrameState> states;
    std::vector<Completion> done = scene.run(receiver, &states);
    if (!enough(checker, done, 5, "held phase")) continue;
    for (int r = 0; r < 5; ++r) {
      FrameState expected = (r + 1) % depth == 0 ? kFrameHunt : kFrameUnconfirmed;
      checker.check(!done[r].crc_ok && states[r] == expected, "held phase, depth %d: repeat %d valid %d, state %d "
                    "after it, expected %d", depth, r, done[r].crc_ok, states[r], expected);
    }
  }
  checker.progress("held phase: a phase with no valid repeat returns to hunt after D repeats");
}

// Depth 1 writes every repeat and counts nothing
void check_depth_one(Checker& checker, const std::vector<uint8_t>& telegram) {
  Scene scene;
  for (int r = 0; r < 4; ++r) scene.repeat(telegram, 1000.0);
  scene.slip(Scene::at(1, 300));
  scene.scale(Scene::at(2, 100), -0.3);
  Receiver receiver(depth_config(1));
  std::vector<Completion> done = scene.run(receiver);
  if (!enough(checker, done, 4, "depth 1")) return;
  bool written = true;
  for (const Completion& c : done) written = written && c.written && c.depth == 1 && c.steps.empty();
  const Counters& counters = receiver.combiner().counters();
  uint64_t restarts = 0;
  for (uint64_t count : counters.restarts) restarts += count;
  checker.check(written && restarts == 0 && counters.steps == 0 && counters.combined == 0,
                "depth 1: every repeat written %d, %llu restarts, %llu steps", written,
                static_cast<unsigned long long>(restarts), static_cast<unsigned long long>(counters.steps));
  checker.check(!done[2].crc_ok && !done[2].decision.deliver_combined, "depth 1: a failed single copy was replaced");
}

}  // namespace

int main(int argc, char** argv) {
  Checker checker("combine_model_check");
  std::mt19937_64 rng(static_cast<uint64_t>(plusarg(argc, argv, "seed", 11)));
  std::vector<uint8_t> telegram = make_telegram(random_payload(rng));
  check_pattern(checker);
  check_accumulation(checker, telegram);
  check_polarity_and_delivery(checker, telegram);
  check_added_step(checker, telegram);
  check_first_step(checker, telegram);
  check_tie(checker, telegram);
  check_content(checker, telegram, rng);
  check_lock(checker, telegram);
  check_passage(checker, telegram);
  check_depth_one(checker, telegram);
  check_held_phase(checker, telegram);
  return checker.finish();
}
