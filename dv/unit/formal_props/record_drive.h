// Record word driver for the record-path harnesses

#pragma once

#include <cstdint>

#include "verilated.h"

namespace qf {

// Pack valid, last and data the way qf_rec_word_t lays them out
inline void drive_record_word(VlWide<3>& port, bool valid, bool last, uint64_t data) {
  port[0] = static_cast<uint32_t>(data);
  port[1] = static_cast<uint32_t>(data >> 32);
  port[2] = (valid ? 2u : 0u) | (last ? 1u : 0u);
}

}  // namespace qf
