// Record traffic for the record-path harnesses

#pragma once

#include <cstdint>
#include <random>

#include "tb_check.h"
#include "verilated.h"

namespace qf {

// Pack valid, last and data the way qf_rec_word_t lays them out
inline void drive_record_word(VlWide<3>& port, bool valid, bool last, uint64_t data) {
  port[0] = static_cast<uint32_t>(data);
  port[1] = static_cast<uint32_t>(data >> 32);
  port[2] = (valid ? 2u : 0u) | (last ? 1u : 0u);
}

struct RecordSource {
  bool active = false;
  unsigned length = 0;
  unsigned index = 0;
  bool valid = false;
  uint64_t data = 0;
};

// Offer random records from both sources to a sink that moves from free-running to stalled. The
// words object gives each word its data through reset(), start(), data(), next() and done().
template <typename Dut, typename Words>
void run_record_traffic(Dut& dut, Checker& checker, std::mt19937_64& rng, Words& words) {
  RecordSource sources[2];
  uint64_t beats = 0;
  uint64_t records = 0;
  const uint64_t cycles = 200000;

  dut.clk_i = 0;
  dut.rst_ni = 0;
  dut.tready_i = 0;
  drive_record_word(dut.vote_rec_i, false, false, 0);
  drive_record_word(dut.pass_rec_i, false, false, 0);
  dut.eval();

  for (uint64_t cycle = 0; cycle < cycles; ++cycle) {
    // Reset at the start and now and then in mid-traffic
    bool reset = cycle < 4 || (cycle % 50000) < 3;
    dut.rst_ni = !reset;
    if (reset) {
      for (auto& source : sources) source = RecordSource{};
      words.reset();
    }

    // Offer new records, long ones now and then
    for (auto& source : sources) {
      if (!reset && !source.active && rng() % 4 == 0) {
        source.active = true;
        source.length = (rng() % 8 == 0) ? 1 + rng() % 32 : 1 + rng() % 4;
        source.index = 0;
        source.valid = true;
        words.start(source);
      }
    }

    // Vary the sink from stalled to free-running in phases
    unsigned phase = (cycle / 3000) % 4;
    unsigned ready_percent = phase == 0 ? 100 : phase == 1 ? 60 : phase == 2 ? 10 : 0;
    dut.tready_i = (rng() % 100) < ready_percent;
    dut.eval();

    // Present words; a granted source may leave gaps between them
    bool ready[2] = {dut.vote_rec_ready_o != 0, dut.pass_rec_ready_o != 0};
    for (int s = 0; s < 2; ++s) {
      RecordSource& source = sources[s];
      if (source.active && ready[s] && source.index > 0) source.valid = rng() % 4 != 0;
      bool last = source.index + 1 == source.length;
      uint64_t data = words.data(source);
      drive_record_word(s == 0 ? dut.vote_rec_i : dut.pass_rec_i, source.active && source.valid, last, data);
    }
    dut.eval();

    // Follow what the builder takes
    for (int s = 0; s < 2; ++s) {
      RecordSource& source = sources[s];
      if (source.active && source.valid && ready[s] && !reset) {
        if (source.index + 1 == source.length) {
          source.active = false;
          words.done();
        } else {
          ++source.index;
          words.next(source);
        }
      }
    }
    if (dut.tvalid_o && dut.tready_i && !reset) {
      ++beats;
      if (dut.tlast_o) ++records;
    }

    dut.clk_i = 1;
    dut.eval();
    dut.clk_i = 0;
    dut.eval();
    if (cycle % 50000 == 0) checker.progress("cycle %llu, %llu records out", (unsigned long long)cycle,
                                             (unsigned long long)records);
  }

  // The harness assertions stop the run on a violation, so reaching here checks traffic volume
  checker.check(records > 1000, "only %llu records left the stream", (unsigned long long)records);
  checker.check(beats > records, "beats %llu records %llu", (unsigned long long)beats, (unsigned long long)records);
  dut.final();
}

}  // namespace qf
