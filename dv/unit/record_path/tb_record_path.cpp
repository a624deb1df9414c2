// Record builder, buffer and egress testbench

#include <algorithm>
#include <cstdint>
#include <deque>
#include <random>
#include <vector>

#include "Vtb_record_path_top.h"
#include "host_record_model.h"
#include "qf_regs.h"
#include "tb_check.h"
#include "verilated.h"

namespace {

constexpr int kSlotWords = 32;

// One record source holding its record until granted
struct SourceDriver {
  int id = 0;
  std::deque<std::vector<uint64_t>> queue;
  size_t index = 0;
  bool bubble = false;
  uint32_t serial = 0;

  bool valid() const { return !queue.empty() && !bubble; }
  bool last() const { return valid() && index + 1 == queue.front().size(); }
  uint64_t data() const { return valid() ? queue.front()[index] : 0; }

  void add(std::mt19937_64& rng, int length) {
    std::vector<uint64_t> words;
    for (int i = 0; i < length; ++i) {
      uint64_t word = (rng() & ~(0xFFFFull << 38));
      word = (word & ~0xFFFFFull) | (static_cast<uint64_t>(id) << 16) | ((serial & 0xFF) << 8) | i;
      words.push_back(word);
    }
    ++serial;
    queue.push_back(words);
  }

  void advance() {
    if (++index == queue.front().size()) {
      queue.pop_front();
      index = 0;
    }
  }

  void clear() {
    queue.clear();
    index = 0;
    bubble = false;
  }
};

class Bench {
 public:
  Bench(int argc, char** argv) : rng_(qf::plusarg(argc, argv, "seed", 1)), check_("record_path") {
    context_.commandArgs(argc, argv);
    dut_ = new Vtb_record_path_top(&context_);
    vote_.id = 1;
    pass_.id = 2;
    dut_->clk_i = 0;
    dut_->rst_ni = 1;
    apb_idle();
    drive();
    dut_->eval();
  }
  ~Bench() {
    dut_->final();
    delete dut_;
  }

  qf::Checker& check() { return check_; }
  std::mt19937_64& rng() { return rng_; }
  SourceDriver& vote() { return vote_; }
  SourceDriver& pass() { return pass_; }
  qf::HostRecordModel& model() { return model_; }
  Vtb_record_path_top* dut() { return dut_; }
  uint64_t records_seen() const { return records_seen_; }
  uint64_t words_seen() const { return words_seen_; }
  uint64_t gaps_seen() const { return gaps_seen_; }
  uint64_t wraps_seen() const { return wraps_seen_; }

  void apb_idle() {
    dut_->psel_i = 0;
    dut_->penable_i = 0;
    dut_->pwrite_i = 0;
    dut_->paddr_i = 0;
    dut_->pwdata_i = 0;
    dut_->pstrb_i = 0;
  }

  void drive() {
    dut_->vote_valid_i = vote_.valid();
    dut_->vote_last_i = vote_.last();
    dut_->vote_data_i = vote_.data();
    dut_->pass_valid_i = pass_.valid();
    dut_->pass_last_i = pass_.last();
    dut_->pass_data_i = pass_.data();
    dut_->tready_i = tready_;
  }

  void set_tready(bool ready) { tready_ = ready; }

  // One cycle: compare outputs with the model, then clock both
  void step() {
    drive();
    dut_->eval();
    check_.check(dut_->vote_ready_o == model_.vote_ready(), "cycle %llu vote ready %d expected %d",
                 ull(cycle_), dut_->vote_ready_o, model_.vote_ready());
    check_.check(dut_->pass_ready_o == model_.pass_ready(), "cycle %llu pass ready %d expected %d",
                 ull(cycle_), dut_->pass_ready_o, model_.pass_ready());

    // Stalled beats hold still
    if (stalled_) {
      check_.check(dut_->tvalid_o && dut_->tdata_o == stalled_data_ && dut_->tlast_o == stalled_last_,
                   "cycle %llu beat changed while stalled", ull(cycle_));
    }
    stalled_ = dut_->tvalid_o && !dut_->tready_i;
    stalled_data_ = dut_->tdata_o;
    stalled_last_ = dut_->tlast_o;

    bool release = false;
    if (dut_->tvalid_o && dut_->tready_i) {
      release = take_beat(dut_->tdata_o, dut_->tlast_o);
    }
    if (dut_->tvalid_o) {
      idle_valid_ = 0;
    }

    qf::HostRecordModel::Word vote{vote_.valid(), vote_.last(), vote_.data()};
    qf::HostRecordModel::Word pass{pass_.valid(), pass_.last(), pass_.data()};
    bool vote_moves = vote.valid && dut_->vote_ready_o;
    bool pass_moves = pass.valid && dut_->pass_ready_o;
    model_.clock(vote, pass, release);

    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    dut_->eval();
    ++cycle_;

    if (vote_moves) vote_.advance();
    if (pass_moves) pass_.advance();
    // Bubbles only inside a granted record, since a waiting source holds its word
    vote_.bubble = bubble_rate_ && vote_.index > 0 && (rng_() % bubble_rate_) == 0;
    pass_.bubble = bubble_rate_ && pass_.index > 0 && (rng_() % bubble_rate_) == 0;
  }

  void set_bubble_rate(int rate) { bubble_rate_ = rate; }

  // Compare one beat with the model's next expected word
  bool take_beat(uint64_t data, bool last) {
    auto& expected = model_.expected();
    if (!check_.check(!expected.empty(), "cycle %llu beat with no record expected", ull(cycle_))) {
      return last;
    }
    const auto& record = expected.front();
    bool want_last = beat_ + 1 == record.size();
    check_.check(data == record[beat_], "cycle %llu record seq %u word %zu data %016llx expected %016llx",
                 ull(cycle_), sequence_of(record[0]), beat_, ull(data), ull(record[beat_]));
    check_.check(last == want_last, "cycle %llu word %zu tlast %d expected %d", ull(cycle_), beat_, last,
                 want_last);
    ++words_seen_;
    if (beat_ == 0) {
      uint16_t seq = sequence_of(data);
      if (have_seq_ && seq != static_cast<uint16_t>(last_seq_ + 1)) ++gaps_seen_;
      if (have_seq_ && last_seq_ == 0xFFFF && seq == 0) ++wraps_seen_;
      have_seq_ = true;
      last_seq_ = seq;
    }
    if (++beat_ == record.size()) {
      expected.pop_front();
      beat_ = 0;
      ++records_seen_;
    }
    return last;
  }

  size_t beat() const { return beat_; }

  // Reset the whole unit with its sources, as the top level does
  void reset(int cycles) {
    dut_->rst_ni = 0;
    dut_->eval();
    for (int i = 0; i < cycles; ++i) {
      check_.check(!dut_->tvalid_o, "tvalid low in reset");
      check_.check(!dut_->vote_ready_o && !dut_->pass_ready_o, "no ready in reset");
      check_.check(!dut_->pready_o, "pready low in reset");
      dut_->clk_i = 1;
      dut_->eval();
      dut_->clk_i = 0;
      dut_->eval();
      ++cycle_;
    }
    vote_.clear();
    pass_.clear();
    model_.reset();
    beat_ = 0;
    have_seq_ = false;
    stalled_ = false;
    dut_->rst_ni = 1;
    drive();
    dut_->eval();
  }

  // APB read through the unit's own register block
  uint32_t apb_read(uint32_t addr) {
    dut_->psel_i = 1;
    dut_->paddr_i = addr;
    step();
    dut_->penable_i = 1;
    dut_->eval();
    check_.check(dut_->pready_o, "APB read 0x%03x without wait states", addr);
    uint32_t value = dut_->prdata_o;
    check_.check(!dut_->pslverr_o, "APB read 0x%03x error", addr);
    step();
    apb_idle();
    return value;
  }

  void apb_write(uint32_t addr, uint32_t data) {
    dut_->psel_i = 1;
    dut_->pwrite_i = 1;
    dut_->paddr_i = addr;
    dut_->pwdata_i = data;
    dut_->pstrb_i = 0xF;
    step();
    dut_->penable_i = 1;
    step();
    apb_idle();
  }

  static uint16_t sequence_of(uint64_t word) { return static_cast<uint16_t>(word >> 38); }
  static unsigned long long ull(uint64_t v) { return static_cast<unsigned long long>(v); }

 private:
  VerilatedContext context_;
  Vtb_record_path_top* dut_;
  std::mt19937_64 rng_;
  qf::Checker check_;
  qf::HostRecordModel model_;
  SourceDriver vote_;
  SourceDriver pass_;
  bool tready_ = false;
  bool stalled_ = false;
  uint64_t stalled_data_ = 0;
  bool stalled_last_ = false;
  size_t beat_ = 0;
  bool have_seq_ = false;
  uint16_t last_seq_ = 0;
  uint64_t cycle_ = 0;
  uint64_t records_seen_ = 0;
  uint64_t words_seen_ = 0;
  uint64_t gaps_seen_ = 0;
  uint64_t wraps_seen_ = 0;
  uint64_t idle_valid_ = 0;
  int bubble_rate_ = 0;
};

int random_length(std::mt19937_64& rng) {
  switch (rng() % 4) {
    case 0: return 25;
    case 1: return 8;
    case 2: return kSlotWords;
    default: return 1 + static_cast<int>(rng() % kSlotWords);
  }
}

void check_buffer_registers(Bench& bench, const char* when) {
  auto& model = bench.model();
  uint32_t buf = bench.apb_read(QF_BUF_STATUS_OFFSET);
  uint32_t lost = (buf & QF_BUF_STATUS_LOST_MASK) >> QF_BUF_STATUS_LOST_LSB;
  bench.check().check(lost == model.lost(), "%s: LOST %u expected %u", when, lost, model.lost());
  bench.check().check(((buf & QF_BUF_STATUS_OVERFLOW_MASK) != 0) == model.overflow(), "%s: OVERFLOW", when);
  uint32_t seq = bench.apb_read(QF_REC_SEQ_OFFSET);
  bench.check().check(seq == model.next_sequence(), "%s: REC_SEQ %u expected %u", when, seq,
                      model.next_sequence());
}

// Telegram headers keep their prelock mask through the builder, passage headers keep bits 16:0 zero
void check_prelock_headers(Bench& bench) {
  qf::Checker& check = bench.check();
  check.progress("prelock mask in telegram headers");
  bench.set_tready(true);
  std::vector<uint64_t> sent;
  for (unsigned mask = 0; mask < 8; ++mask) {
    uint64_t header = (1ull << 60) | (25ull << 54) | (7ull << 29) | (7ull << 26) | (7ull << 23) |
                      (static_cast<uint64_t>(mask) << 14);
    std::vector<uint64_t> telegram{header};
    for (int i = 1; i < 25; ++i) telegram.push_back(bench.rng()());
    bench.vote().queue.push_back(telegram);
    sent.push_back(header);
    uint64_t passage_header = (3ull << 60) | (8ull << 54) | (static_cast<uint64_t>(mask) << 29);
    std::vector<uint64_t> passage{passage_header};
    for (int i = 1; i < 8; ++i) passage.push_back(bench.rng()());
    bench.pass().queue.push_back(passage);
  }

  std::vector<uint64_t> telegram_headers;
  int passage_headers = 0;
  for (int i = 0; i < 800; ++i) {
    bench.drive();
    bench.dut()->eval();
    if (bench.dut()->tvalid_o && bench.dut()->tready_i && bench.beat() == 0) {
      uint64_t header = bench.dut()->tdata_o;
      if ((header >> 60) == 1) {
        telegram_headers.push_back(header);
      } else {
        ++passage_headers;
        check.check((header & 0x1FFFF) == 0, "passage header bits 16:0 0x%05llx",
                    Bench::ull(header & 0x1FFFF));
      }
    }
    bench.step();
  }
  check.check(telegram_headers.size() == sent.size() && passage_headers == 8, "%zu telegram and %d passage headers",
              telegram_headers.size(), passage_headers);
  for (size_t r = 0; r < std::min(sent.size(), telegram_headers.size()); ++r) {
    uint64_t without_sequence = telegram_headers[r] & ~(0xFFFFull << 38);
    check.check(without_sequence == sent[r] && ((telegram_headers[r] >> 14) & 7) == r,
                "telegram header %zu 0x%016llx, sent 0x%016llx", r, Bench::ull(telegram_headers[r]),
                Bench::ull(sent[r]));
  }
  check.check(bench.model().expected().empty(), "prelock records delivered");
}

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  qf::Checker& check = bench.check();
  auto& rng = bench.rng();

  bench.reset(4);

  // Both sources request at the same record boundary: the voter goes first
  check.progress("both sources at once");
  bench.set_tready(true);
  for (int round = 0; round < 20; ++round) {
    bench.vote().add(rng, random_length(rng));
    bench.pass().add(rng, random_length(rng));
    for (int i = 0; i < 80; ++i) bench.step();
  }
  for (int i = 0; i < 100; ++i) bench.step();
  check.check(bench.model().expected().empty(), "all records delivered");
  check.check(bench.records_seen() == 40, "records delivered %llu", Bench::ull(bench.records_seen()));

  check_prelock_headers(bench);

  // Latency from a source's last word to the first beat on an idle stream
  check.progress("record latency on an idle stream");
  for (int length = 1; length <= 3; ++length) {
    bench.vote().add(rng, length);
    int last_cycle = -1;
    int cycle = 0;
    while (!bench.dut()->tvalid_o && cycle < 100) {
      bench.drive();
      bench.dut()->eval();
      if (bench.vote().last() && bench.dut()->vote_ready_o) last_cycle = cycle;
      bench.step();
      ++cycle;
    }
    check.check(last_cycle >= 0 && cycle - last_cycle == 4, "first beat %d cycles after the last word, expected 4",
                cycle - last_cycle);
    for (int i = 0; i < 40; ++i) bench.step();
  }

  // Full throughput: fill the buffer with TREADY low, then drain at one word per cycle
  check.progress("drain at one word per cycle");
  {
    bench.set_tready(false);
    int words = 0;
    for (int i = 0; i < 8; ++i) {
      int length = random_length(rng);
      words += length;
      (i % 2 ? bench.pass() : bench.vote()).add(rng, length);
    }
    for (int i = 0; i < 600; ++i) bench.step();
    check.check(bench.model().used() == 8, "eight slots held, model %d", bench.model().used());
    uint64_t before = bench.words_seen();
    bench.set_tready(true);
    for (int i = 0; i < words; ++i) bench.step();
    check.check(bench.words_seen() - before == static_cast<uint64_t>(words), "drained %llu of %d words in %d cycles",
                Bench::ull(bench.words_seen() - before), words, words);
    check.check(!bench.dut()->tvalid_o, "tvalid low once drained");
  }

  // Overflow: stall the stream so that records find all slots full
  check.progress("overflow and sequence gaps");
  {
    bench.set_tready(false);
    for (int i = 0; i < 14; ++i) {
      (rng() % 2 ? bench.pass() : bench.vote()).add(rng, random_length(rng));
    }
    for (int i = 0; i < 900; ++i) bench.step();
    check.check(bench.model().lost() >= 6, "records dropped %u", bench.model().lost());
    check.check(bench.dut()->irq_o == 0, "irq stays low with every cause masked");
    check_buffer_registers(bench, "after overflow");
    bench.set_tready(true);
    for (int i = 0; i < 400; ++i) bench.step();
    bench.vote().add(rng, 4);
    for (int i = 0; i < 40; ++i) bench.step();
    check.check(bench.gaps_seen() >= 1, "sequence gap seen on the stream");
    check.check(bench.model().expected().empty(), "kept records delivered after overflow");
    bench.apb_write(QF_BUF_STATUS_OFFSET, QF_BUF_STATUS_OVERFLOW_MASK);
    bench.model().clear_overflow();
    check_buffer_registers(bench, "after clear");
  }

  // Random traffic: random TREADY, random gaps and bubbles, both sources
  check.progress("random traffic");
  bench.set_bubble_rate(16);
  for (int phase = 0; phase < 12; ++phase) {
    int ready_percent = (phase % 3 == 0) ? 20 : (phase % 3 == 1) ? 70 : 97;
    for (int i = 0; i < 6000; ++i) {
      if (bench.vote().queue.size() < 2 && (rng() % 60) == 0) bench.vote().add(rng, random_length(rng));
      if (bench.pass().queue.size() < 2 && (rng() % 90) == 0) bench.pass().add(rng, random_length(rng));
      bench.set_tready(static_cast<int>(rng() % 100) < ready_percent);
      bench.step();
    }
    check.progress("phase %d: %llu records, %llu words, %u lost", phase, Bench::ull(bench.records_seen()),
                   Bench::ull(bench.words_seen()), bench.model().lost());
  }
  bench.set_tready(true);
  for (int i = 0; i < 2000; ++i) bench.step();
  check.check(bench.model().expected().empty(), "random traffic fully delivered");
  check_buffer_registers(bench, "after random traffic");

  // Reset in mid-record on the stream, then traffic again from sequence 0
  check.progress("reset in mid-record");
  bench.set_bubble_rate(0);
  for (int round = 0; round < 10; ++round) {
    bench.set_tready(true);
    bench.vote().add(rng, 25);
    bench.pass().add(rng, 8);
    int guard = 0;
    while (!(bench.dut()->tvalid_o && bench.beat() >= 1 + static_cast<size_t>(round % 5)) && guard < 200) {
      bench.set_tready(rng() % 4 != 0);
      bench.step();
      ++guard;
    }
    check.check(guard < 200, "stream reached mid-record");
    bench.reset(1 + round % 3);
    check.check(!bench.dut()->tvalid_o, "tvalid low after reset");
    check.check(bench.apb_read(QF_BUF_STATUS_OFFSET) == 0, "buffer empty after reset");
    bench.vote().add(rng, 3);
    for (int i = 0; i < 20; ++i) bench.step();
    check.check(bench.model().expected().empty(), "record after reset delivered");
    check_buffer_registers(bench, "after reset");
  }

  // Sequence wrap: 65,544 short records back to back with TREADY high, so that the counter passes
  // 0xFFFF once and returns to where it started
  check.progress("sequence wrap from %u", bench.model().next_sequence());
  {
    constexpr uint64_t kWrapRecords = 65536 + 8;
    bench.set_tready(true);
    const uint64_t start = bench.records_seen();
    const uint64_t gaps = bench.gaps_seen();
    const uint64_t wraps = bench.wraps_seen();
    const uint16_t first = bench.model().next_sequence();
    uint64_t added = 0;
    uint64_t report = 16384;
    uint64_t cycles = 0;
    while (bench.records_seen() - start < kWrapRecords && cycles < 8 * kWrapRecords) {
      if (added < kWrapRecords && bench.vote().queue.empty() && rng() % 2) {
        bench.vote().add(rng, 1 + static_cast<int>(rng() % 3));
        ++added;
      }
      if (added < kWrapRecords && bench.pass().queue.empty()) {
        bench.pass().add(rng, 1 + static_cast<int>(rng() % 3));
        ++added;
      }
      bench.step();
      ++cycles;
      if (bench.records_seen() - start >= report) {
        check.progress("%llu records in %llu cycles, next sequence %u", Bench::ull(report), Bench::ull(cycles),
                       bench.model().next_sequence());
        report += 16384;
      }
    }
    for (int i = 0; i < 100; ++i) bench.step();
    check.check(bench.records_seen() - start == kWrapRecords, "%llu of %llu records delivered in %llu cycles",
                Bench::ull(bench.records_seen() - start), Bench::ull(kWrapRecords), Bench::ull(cycles));
    check.check(bench.model().expected().empty(), "wrap traffic fully delivered");
    check.check(bench.wraps_seen() - wraps == 1, "sequence 0xFFFF followed by 0x0000 %llu times, expected once",
                Bench::ull(bench.wraps_seen() - wraps));
    check.check(bench.gaps_seen() == gaps, "%llu sequence gaps across the wrap", Bench::ull(bench.gaps_seen() - gaps));
    check.check(bench.model().next_sequence() == static_cast<uint16_t>(first + kWrapRecords),
                "model sequence %u after the wrap", bench.model().next_sequence());
    check_buffer_registers(bench, "after the wrap");
  }

  check.progress("%llu records, %llu words, %llu sequence gaps", Bench::ull(bench.records_seen()),
                 Bench::ull(bench.words_seen()), Bench::ull(bench.gaps_seen()));
  return check.finish();
}
