// Register block testbench

#include <algorithm>
#include <cstdint>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "Vtb_apb_regs_top.h"
#include "qf_regs.h"
#include "tb_check.h"
#include "verilated.h"

namespace {

constexpr int kCfgBits = 1060;
constexpr int kCfgWords = (kCfgBits + 31) / 32;
constexpr int kStatusBits = 1889;
constexpr int kStatusWords = (kStatusBits + 31) / 32;
constexpr uint32_t kStatusTopMask = (1u << (kStatusBits - 32 * (kStatusWords - 1))) - 1u;
constexpr int kChannels = 3;

// One register field as the header describes it
struct Field {
  const char* name;
  uint32_t offset;
  uint32_t lsb;
  uint32_t width;
  uint32_t access;
  bool has_reset;
  uint32_t reset;
  int struct_width;  // width of the struct field, typed from the package
  int struct_lsb;    // filled in from the package order
};

#define QF_FIELD(reg, field, offset, pkg_width)                                            \
  Field {                                                                                  \
    #reg "." #field, offset, QF_##reg##_##field##_LSB, QF_##reg##_##field##_WIDTH,         \
        QF_##reg##_##field##_ACCESS, true, QF_##reg##_##field##_RESET, pkg_width, 0        \
  }
#define QF_LIVE(reg, field, offset, pkg_width)                                             \
  Field {                                                                                  \
    #reg "." #field, offset, QF_##reg##_##field##_LSB, QF_##reg##_##field##_WIDTH,         \
        QF_##reg##_##field##_ACCESS, false, 0, pkg_width, 0                                \
  }

// Configuration fields in the package's declaration order, most significant first
std::vector<Field> cfg_fields() {
  std::vector<Field> list;
  list.push_back(QF_FIELD(CHAN_ENABLE, MASK, QF_CHAN_ENABLE_OFFSET, 3));
  for (int c = kChannels - 1; c >= 0; --c) {
    list.push_back(QF_FIELD(CHAN_GAIN, GAIN, QF_CHAN_GAIN_OFFSET(c), 16));
    list.push_back(QF_FIELD(CHAN_DELAY, ANALOG, QF_CHAN_DELAY_OFFSET(c), 16));
    list.push_back(QF_FIELD(CHAN_DELAY, PHASE, QF_CHAN_DELAY_OFFSET(c), 16));
    list.push_back(QF_FIELD(CHAN_CROSSING, OFFSET, QF_CHAN_CROSSING_OFFSET(c), 16));
  }
  list.push_back(QF_FIELD(FE_CFG, DC_SHIFT, QF_FE_CFG_OFFSET, 4));
  list.push_back(QF_FIELD(FE_CFG, CLIP_LIMIT, QF_FE_CFG_OFFSET, 12));
  list.push_back(QF_FIELD(CR_GAIN, KP_ACQ_SHIFT, QF_CR_GAIN_OFFSET, 5));
  list.push_back(QF_FIELD(CR_GAIN, KI_ACQ_SHIFT, QF_CR_GAIN_OFFSET, 5));
  list.push_back(QF_FIELD(CR_GAIN, KP_TRK_SHIFT, QF_CR_GAIN_OFFSET, 5));
  list.push_back(QF_FIELD(CR_GAIN, KI_TRK_SHIFT, QF_CR_GAIN_OFFSET, 5));
  list.push_back(QF_FIELD(CR_WINDOW, LOCK_WINDOW_LOG2, QF_CR_WINDOW_OFFSET, 4));
  list.push_back(QF_FIELD(CR_LOCK_THRESH, ENTER, QF_CR_LOCK_THRESH_OFFSET, 16));
  list.push_back(QF_FIELD(CR_LOCK_THRESH, EXIT, QF_CR_LOCK_THRESH_OFFSET, 16));
  list.push_back(QF_FIELD(CR_HOLD, LOCK_ENTER_HOLD, QF_CR_HOLD_OFFSET, 8));
  list.push_back(QF_FIELD(CR_HOLD, LOCK_EXIT_HOLD, QF_CR_HOLD_OFFSET, 8));
  list.push_back(QF_FIELD(CR_HOLD, GEAR_HOLD, QF_CR_HOLD_OFFSET, 8));
  list.push_back(QF_FIELD(CR_WINDOW, SLIP_WINDOW_LOG2, QF_CR_WINDOW_OFFSET, 4));
  list.push_back(QF_FIELD(CR_FREQ_CLAMP, VALUE, QF_CR_FREQ_CLAMP_OFFSET, 32));
  list.push_back(QF_FIELD(CR_WINDOW, SLIP_THRESH, QF_CR_WINDOW_OFFSET, 8));
  list.push_back(QF_FIELD(CR_WINDOW, SLIP_SNR_FLOOR, QF_CR_WINDOW_OFFSET, 8));
  list.push_back(QF_FIELD(ST_GAIN, KP_ACQ_SHIFT, QF_ST_GAIN_OFFSET, 5));
  list.push_back(QF_FIELD(ST_GAIN, KI_ACQ_SHIFT, QF_ST_GAIN_OFFSET, 5));
  list.push_back(QF_FIELD(ST_GAIN, KP_TRK_SHIFT, QF_ST_GAIN_OFFSET, 5));
  list.push_back(QF_FIELD(ST_GAIN, KI_TRK_SHIFT, QF_ST_GAIN_OFFSET, 5));
  list.push_back(QF_FIELD(ST_WINDOW, STEP_SHIFT, QF_ST_WINDOW_OFFSET, 4));
  list.push_back(QF_FIELD(ST_WINDOW, WINDOW_HALF, QF_ST_WINDOW_OFFSET, 8));
  list.push_back(QF_FIELD(ST_WINDOW, HIST_CROSSINGS, QF_ST_WINDOW_OFFSET, 6));
  list.push_back(QF_FIELD(ST_WINDOW, QUALITY_WINDOW_LOG2, QF_ST_WINDOW_OFFSET, 4));
  list.push_back(QF_FIELD(ST_LOCK, LOCK_THRESH, QF_ST_LOCK_OFFSET, 16));
  list.push_back(QF_FIELD(ST_LOCK, LOCK_HOLD, QF_ST_LOCK_OFFSET, 8));
  list.push_back(QF_FIELD(ST_LOCK, GEAR_HOLD, QF_ST_LOCK_OFFSET, 8));
  list.push_back(QF_FIELD(ST_ACQUIRE, ACQUIRE_SHIFT, QF_ST_ACQUIRE_OFFSET, 4));
  list.push_back(QF_FIELD(ST_ACQUIRE, ACQUIRE_THRESH, QF_ST_ACQUIRE_OFFSET, 8));
  list.push_back(QF_FIELD(ST_EXIT, EXIT_WINDOW_LOG2, QF_ST_EXIT_OFFSET, 4));
  list.push_back(QF_FIELD(ST_EXIT, EXIT_FAR, QF_ST_EXIT_OFFSET, 8));
  list.push_back(QF_FIELD(ST_EXIT_THRESH, EXIT_THRESH, QF_ST_EXIT_THRESH_OFFSET, 16));
  list.push_back(QF_FIELD(ST_EXIT, EXIT_HOLD, QF_ST_EXIT_OFFSET, 8));
  list.push_back(QF_FIELD(ST_EXIT_THRESH, REACQUIRE_THRESH, QF_ST_EXIT_THRESH_OFFSET, 16));
  list.push_back(QF_FIELD(ST_MOVE, CONFIRM_WINDOW_LOG2, QF_ST_MOVE_OFFSET, 4));
  list.push_back(QF_FIELD(ST_MOVE, MOVE_WINDOW_LOG2, QF_ST_MOVE_OFFSET, 4));
  list.push_back(QF_FIELD(ST_MOVE, MOVE_MARGIN, QF_ST_MOVE_OFFSET, 8));
  list.push_back(QF_FIELD(ST_MOVE, WATCH_LOG2, QF_ST_MOVE_OFFSET, 4));
  list.push_back(QF_FIELD(ST_MOVE, WATCH_MARGIN, QF_ST_MOVE_OFFSET, 8));
  list.push_back(QF_FIELD(VOTE_CFG, WINDOW_CYCLES, QF_VOTE_CFG_OFFSET, 16));
  list.push_back(QF_FIELD(VOTE_CFG, JOIN_TOLERANCE, QF_VOTE_CFG_OFFSET, 16));
  list.push_back(QF_FIELD(VOTE_STAMP, TOLERANCE, QF_VOTE_STAMP_OFFSET, 8));
  list.push_back(QF_FIELD(PASS_ENTRY_THRESH, VALUE, QF_PASS_ENTRY_THRESH_OFFSET, 32));
  list.push_back(QF_FIELD(PASS_EXIT_THRESH, VALUE, QF_PASS_EXIT_THRESH_OFFSET, 32));
  list.push_back(QF_FIELD(PASS_HOLD, ENTRY_HOLD, QF_PASS_HOLD_OFFSET, 8));
  list.push_back(QF_FIELD(PASS_HOLD, EXIT_HOLD, QF_PASS_HOLD_OFFSET, 8));
  list.push_back(QF_FIELD(PASS_STOPPED_LIMIT, VALUE, QF_PASS_STOPPED_LIMIT_OFFSET, 24));
  list.push_back(QF_FIELD(TB_CTRL, PPS_ENABLE, QF_TB_CTRL_OFFSET, 1));
  list.push_back(QF_FIELD(TB_NOMINAL_SECOND, VALUE, QF_TB_NOMINAL_SECOND_OFFSET, 32));
  list.push_back(QF_FIELD(TB_CTRL, KP_SHIFT, QF_TB_CTRL_OFFSET, 5));
  list.push_back(QF_FIELD(TB_CTRL, KI_SHIFT, QF_TB_CTRL_OFFSET, 5));
  list.push_back(QF_FIELD(INJ_INTERVAL, VALUE, QF_INJ_INTERVAL_OFFSET, 32));
  list.push_back(QF_FIELD(INJ_CTRL, QUIET_TIME, QF_INJ_CTRL_OFFSET, 16));
  list.push_back(QF_FIELD(INJ_CTRL, REPEAT_COUNT, QF_INJ_CTRL_OFFSET, 4));
  list.push_back(QF_FIELD(INJ_CTRL, HEADER_LOW, QF_INJ_CTRL_OFFSET, 12));
  list.push_back(QF_FIELD(INJ_AMPLITUDE, VALUE, QF_INJ_AMPLITUDE_OFFSET, 16));
  list.push_back(QF_FIELD(INJ_FREQ, VALUE, QF_INJ_FREQ_OFFSET, 32));
  list.push_back(QF_FIELD(INJ_SEED, VALUE, QF_INJ_SEED_OFFSET, 31));
  list.push_back(QF_FIELD(INJ_RAMP, RAMP_STEP, QF_INJ_RAMP_OFFSET, 12));
  list.push_back(QF_FIELD(INJ_RAMP, ABORT_HOLD, QF_INJ_RAMP_OFFSET, 8));
  list.push_back(QF_FIELD(MON_LIMIT, ADC, QF_MON_LIMIT_OFFSET, 8));
  list.push_back(QF_FIELD(MON_LIMIT, LOCK, QF_MON_LIMIT_OFFSET, 8));
  list.push_back(QF_FIELD(MON_LIMIT, CRC, QF_MON_LIMIT_OFFSET, 8));
  list.push_back(QF_FIELD(MON_LIMIT, MISSING, QF_MON_LIMIT_OFFSET, 8));
  list.push_back(QF_FIELD(MON_LEAK, PERIOD, QF_MON_LEAK_OFFSET, 16));
  list.push_back(QF_FIELD(MON_WATCHDOG, TIME, QF_MON_WATCHDOG_OFFSET, 24));
  list.push_back(QF_FIELD(MON_SPREAD, LIMIT, QF_MON_SPREAD_OFFSET, 32));
  list.push_back(QF_FIELD(MON_OVERDUE, TIME, QF_MON_OVERDUE_OFFSET, 32));
  list.push_back(QF_FIELD(MON_SAFE_MASK, MASK, QF_MON_SAFE_MASK_OFFSET, 32));
  list.push_back(QF_FIELD(MON_LEAK, TELEGRAMS, QF_MON_LEAK_OFFSET, 8));
  list.push_back(QF_FIELD(MON_STAMP, LIMIT, QF_MON_STAMP_OFFSET, 8));
  list.push_back(QF_FIELD(COMB_CFG, DEPTH, QF_COMB_CFG_OFFSET, 4));
  list.push_back(QF_FIELD(COMB_CFG, DISTANCE, QF_COMB_CFG_OFFSET, 8));
  list.push_back(QF_FIELD(COMB_CFG, STEP_THRESH, QF_COMB_CFG_OFFSET, 5));
  return list;
}

// Status fields in the package's declaration order, most significant first
std::vector<Field> status_fields() {
  std::vector<Field> list;
  for (int c = kChannels - 1; c >= 0; --c) {
    list.push_back(QF_LIVE(FE_STROBE_EARLY, COUNT, QF_FE_STROBE_EARLY_OFFSET(c), 16));
    list.push_back(QF_LIVE(FE_STATUS, STUCK_MASK, QF_FE_STATUS_OFFSET(c), 12));
    list.push_back(QF_LIVE(FE_STATUS, FROZEN, QF_FE_STATUS_OFFSET(c), 1));
    list.push_back(QF_LIVE(FE_STATUS, CLIP_FAULT, QF_FE_STATUS_OFFSET(c), 1));
    list.push_back(QF_LIVE(FE_COUNT, CLIP, QF_FE_COUNT_OFFSET(c), 16));
    list.push_back(QF_LIVE(FE_COUNT, SAT, QF_FE_COUNT_OFFSET(c), 16));
    list.push_back(QF_LIVE(FE_STATUS, EV_FAULT, QF_FE_STATUS_OFFSET(c), 1));
  }
  for (int c = kChannels - 1; c >= 0; --c) {
    list.push_back(QF_LIVE(CR_STATUS, LOCK, QF_CR_STATUS_OFFSET(c), 1));
    list.push_back(QF_LIVE(CR_STATUS, TRACKING, QF_CR_STATUS_OFFSET(c), 1));
    list.push_back(QF_LIVE(CR_STATUS, LOCK_METRIC, QF_CR_STATUS_OFFSET(c), 16));
    list.push_back(QF_LIVE(CR_FREQ, ESTIMATE, QF_CR_FREQ_OFFSET(c), 32));
    list.push_back(QF_LIVE(CR_COUNT, LOCK_LOSS, QF_CR_COUNT_OFFSET(c), 16));
    list.push_back(QF_LIVE(CR_COUNT, SLIP, QF_CR_COUNT_OFFSET(c), 16));
    list.push_back(QF_LIVE(CR_STATUS, EV_LOCK_LOSS, QF_CR_STATUS_OFFSET(c), 1));
    list.push_back(QF_LIVE(CR_STATUS, EV_SLIP, QF_CR_STATUS_OFFSET(c), 1));
  }
  for (int c = kChannels - 1; c >= 0; --c) {
    list.push_back(QF_LIVE(ST_STATUS, LOCK, QF_ST_STATUS_OFFSET(c), 1));
    list.push_back(QF_LIVE(ST_STATUS, TRACKING, QF_ST_STATUS_OFFSET(c), 1));
    list.push_back(QF_LIVE(ST_STATUS, QUALITY, QF_ST_STATUS_OFFSET(c), 16));
    list.push_back(QF_LIVE(ST_COUNT, LOCK_LOSS, QF_ST_COUNT_OFFSET(c), 16));
    list.push_back(QF_LIVE(ST_COUNT, WATCH, QF_ST_COUNT_OFFSET(c), 16));
    list.push_back(QF_LIVE(ST_STATUS, EV_LOCK_LOSS, QF_ST_STATUS_OFFSET(c), 1));
  }
  for (int c = kChannels - 1; c >= 0; --c) {
    list.push_back(QF_LIVE(FR_STATUS, STATE, QF_FR_STATUS_OFFSET(c), 2));
    list.push_back(QF_LIVE(FR_STATUS, SYNC, QF_FR_STATUS_OFFSET(c), 16));
    list.push_back(QF_LIVE(FR_CRC, OK, QF_FR_CRC_OFFSET(c), 16));
    list.push_back(QF_LIVE(FR_CRC, FAIL, QF_FR_CRC_OFFSET(c), 16));
    list.push_back(QF_LIVE(FR_REPEAT, COUNT, QF_FR_REPEAT_OFFSET(c), 16));
    list.push_back(QF_LIVE(FR_STATUS, EV_CRC_FAIL, QF_FR_STATUS_OFFSET(c), 1));
    list.push_back(QF_LIVE(FR_REPEAT, TIMEOUT, QF_FR_REPEAT_OFFSET(c), 16));
  }
  list.push_back(QF_LIVE(VOTE_COUNT, ACCEPTED, QF_VOTE_COUNT_OFFSET, 16));
  list.push_back(QF_LIVE(VOTE_COUNT, REJECTED, QF_VOTE_COUNT_OFFSET, 16));
  list.push_back(QF_LIVE(VOTE_CLASS, SELFTEST, QF_VOTE_CLASS_OFFSET, 16));
  list.push_back(QF_LIVE(VOTE_CLASS, OUTLIER, QF_VOTE_CLASS_OFFSET, 16));
  for (int c = kChannels - 1; c >= 0; --c) {
    list.push_back(QF_LIVE(VOTE_DISAGREE, COUNT, QF_VOTE_DISAGREE_OFFSET(c), 16));
  }
  list.push_back(QF_LIVE(VOTE_LOST, COUNT, QF_VOTE_LOST_OFFSET, 16));
  list.push_back(QF_LIVE(VOTE_STAMP_COUNT, APART, QF_VOTE_STAMP_COUNT_OFFSET, 16));
  list.push_back(QF_LIVE(VOTE_STAMP_COUNT, UNTRUSTED, QF_VOTE_STAMP_COUNT_OFFSET, 16));
  list.push_back(QF_LIVE(VOTE_EVENTS, EV_REJECT, QF_VOTE_EVENTS_OFFSET, 1));
  list.push_back(QF_LIVE(VOTE_EVENTS, EV_SELFTEST_OUTSIDE, QF_VOTE_EVENTS_OFFSET, 1));
  list.push_back(QF_LIVE(PASS_STATUS, ACTIVE, QF_PASS_STATUS_OFFSET, 1));
  list.push_back(QF_LIVE(PASS_STATUS, CHAN_OPEN, QF_PASS_STATUS_OFFSET, 3));
  list.push_back(QF_LIVE(PASS_STATUS, STOPPED, QF_PASS_STATUS_OFFSET, 1));
  list.push_back(QF_LIVE(PASS_STATUS, COUNT, QF_PASS_STATUS_OFFSET, 16));
  list.push_back(QF_LIVE(PASS_DROP, COUNT, QF_PASS_DROP_OFFSET, 16));
  list.push_back(QF_LIVE(PASS_STATUS, EV_PASSAGE, QF_PASS_STATUS_OFFSET, 1));
  list.push_back(QF_LIVE(TB_STATUS, HOLDOVER, QF_TB_STATUS_OFFSET, 1));
  list.push_back(QF_LIVE(TB_STATUS, PPS_VALID, QF_TB_STATUS_OFFSET, 1));
  list.push_back(QF_LIVE(TB_INCREMENT, VALUE, QF_TB_INCREMENT_OFFSET, 32));
  list.push_back(QF_LIVE(TB_PPS_COUNT, OUTLIER, QF_TB_PPS_COUNT_OFFSET, 16));
  list.push_back(QF_LIVE(TB_PPS_COUNT, MISSING, QF_TB_PPS_COUNT_OFFSET, 16));
  list.push_back(QF_LIVE(TB_RESEED, COUNT, QF_TB_RESEED_OFFSET, 16));
  list.push_back(QF_LIVE(TB_STATUS, EV_PPS_FAULT, QF_TB_STATUS_OFFSET, 1));
  list.push_back(QF_LIVE(INJ_STATUS, STATE, QF_INJ_STATUS_OFFSET, 3));
  list.push_back(QF_LIVE(INJ_STATUS, ACTIVE, QF_INJ_STATUS_OFFSET, 1));
  list.push_back(QF_LIVE(INJ_STATUS, PENDING, QF_INJ_STATUS_OFFSET, 1));
  list.push_back(QF_LIVE(INJ_STATUS, LAST_PASS, QF_INJ_STATUS_OFFSET, 3));
  list.push_back(QF_LIVE(INJ_STATUS, LAST_FAIL, QF_INJ_STATUS_OFFSET, 3));
  list.push_back(QF_LIVE(INJ_STATUS, LAST_ABORTED, QF_INJ_STATUS_OFFSET, 1));
  list.push_back(QF_LIVE(INJ_COUNT, PASS, QF_INJ_COUNT_OFFSET, 16));
  list.push_back(QF_LIVE(INJ_COUNT, FAIL, QF_INJ_COUNT_OFFSET, 16));
  list.push_back(QF_LIVE(INJ_ABORT, COUNT, QF_INJ_ABORT_OFFSET, 16));
  list.push_back(QF_LIVE(INJ_STATUS, EV_DONE, QF_INJ_STATUS_OFFSET, 1));
  list.push_back(QF_LIVE(INJ_STATUS, EV_ABORT, QF_INJ_STATUS_OFFSET, 1));
  list.push_back(QF_LIVE(INJ_STATUS, EV_ABORT_TELEGRAM, QF_INJ_STATUS_OFFSET, 1));
  list.push_back(QF_LIVE(FAULT, BLOCK, QF_FAULT_OFFSET, 8));
  list.push_back(QF_LIVE(FAULT, CHAN2, QF_FAULT_OFFSET, 8));
  list.push_back(QF_LIVE(FAULT, CHAN1, QF_FAULT_OFFSET, 8));
  list.push_back(QF_LIVE(FAULT, CHAN0, QF_FAULT_OFFSET, 8));
  list.push_back(QF_LIVE(MON_STATUS, HEALTHY, QF_MON_STATUS_OFFSET, 3));
  list.push_back(QF_LIVE(MON_STATUS, SAFE_STATE, QF_MON_STATUS_OFFSET, 1));
  for (int c = kChannels - 1; c >= 0; --c) {
    list.push_back(QF_LIVE(MON_LEVEL, ADC, QF_MON_LEVEL_OFFSET(c), 8));
    list.push_back(QF_LIVE(MON_LEVEL, LOCK, QF_MON_LEVEL_OFFSET(c), 8));
    list.push_back(QF_LIVE(MON_LEVEL, CRC, QF_MON_LEVEL_OFFSET(c), 8));
    list.push_back(QF_LIVE(MON_LEVEL, MISSING, QF_MON_LEVEL_OFFSET(c), 8));
    if (c == 2) list.push_back(QF_LIVE(MON_STAMP_LEVEL, CHAN2, QF_MON_STAMP_LEVEL_OFFSET, 8));
    if (c == 1) list.push_back(QF_LIVE(MON_STAMP_LEVEL, CHAN1, QF_MON_STAMP_LEVEL_OFFSET, 8));
    if (c == 0) list.push_back(QF_LIVE(MON_STAMP_LEVEL, CHAN0, QF_MON_STAMP_LEVEL_OFFSET, 8));
  }
  list.push_back(QF_LIVE(MON_STATUS, EV_FAULT, QF_MON_STATUS_OFFSET, 1));
  for (int c = kChannels - 1; c >= 0; --c) {
    list.push_back(QF_LIVE(COMB_STATUS, DEPTH, QF_COMB_STATUS_OFFSET(c), 4));
    list.push_back(QF_LIVE(COMB_STATUS, FLIP, QF_COMB_STATUS_OFFSET(c), 1));
    list.push_back(QF_LIVE(COMB_COUNT, COMBINED, QF_COMB_COUNT_OFFSET(c), 16));
    list.push_back(QF_LIVE(COMB_COUNT, STEP, QF_COMB_COUNT_OFFSET(c), 16));
    list.push_back(QF_LIVE(COMB_CORRECT, COUNT, QF_COMB_CORRECT_OFFSET(c), 16));
    list.push_back(QF_LIVE(COMB_RESTART67, DEPTH, QF_COMB_RESTART67_OFFSET(c), 16));
    list.push_back(QF_LIVE(COMB_RESTART67, STEP, QF_COMB_RESTART67_OFFSET(c), 16));
    list.push_back(QF_LIVE(COMB_RESTART45, CONTENT, QF_COMB_RESTART45_OFFSET(c), 16));
    list.push_back(QF_LIVE(COMB_RESTART45, PASSAGE, QF_COMB_RESTART45_OFFSET(c), 16));
    list.push_back(QF_LIVE(COMB_RESTART23, LOCK, QF_COMB_RESTART23_OFFSET(c), 16));
    list.push_back(QF_LIVE(COMB_RESTART23, CONFIG, QF_COMB_RESTART23_OFFSET(c), 16));
    list.push_back(QF_LIVE(COMB_RESTART01, LOOP, QF_COMB_RESTART01_OFFSET(c), 16));
    list.push_back(QF_LIVE(COMB_RESTART01, FRAME, QF_COMB_RESTART01_OFFSET(c), 16));
  }
  return list;
}

// Host fields that the register block owns
std::vector<Field> host_fields() {
  return {
      QF_FIELD(ID, VALUE, QF_ID_OFFSET, 32),
      QF_FIELD(VERSION, MINOR, QF_VERSION_OFFSET, 16),
      QF_FIELD(VERSION, MAJOR, QF_VERSION_OFFSET, 16),
      QF_FIELD(CTRL, APPLY, QF_CTRL_OFFSET, 1),
      QF_FIELD(CTRL, SELFTEST, QF_CTRL_OFFSET, 1),
      QF_FIELD(CFG_STATUS, APPLY_PENDING, QF_CFG_STATUS_OFFSET, 1),
      QF_FIELD(CFG_STATUS, MATCH, QF_CFG_STATUS_OFFSET, 1),
      QF_FIELD(IRQ_STATUS, RECORD, QF_IRQ_STATUS_OFFSET, 1),
      QF_FIELD(IRQ_STATUS, OVERFLOW, QF_IRQ_STATUS_OFFSET, 1),
      QF_FIELD(IRQ_STATUS, REJECT, QF_IRQ_STATUS_OFFSET, 1),
      QF_FIELD(IRQ_STATUS, ADC_FAULT, QF_IRQ_STATUS_OFFSET, 1),
      QF_FIELD(IRQ_STATUS, LOCK_LOSS, QF_IRQ_STATUS_OFFSET, 1),
      QF_FIELD(IRQ_STATUS, PPS, QF_IRQ_STATUS_OFFSET, 1),
      QF_FIELD(IRQ_STATUS, SELFTEST_OUTSIDE, QF_IRQ_STATUS_OFFSET, 1),
      QF_FIELD(IRQ_STATUS, PASSAGE, QF_IRQ_STATUS_OFFSET, 1),
      QF_FIELD(IRQ_STATUS, FAULT, QF_IRQ_STATUS_OFFSET, 1),
      QF_FIELD(IRQ_STATUS, SELFTEST, QF_IRQ_STATUS_OFFSET, 1),
      QF_FIELD(IRQ_ENABLE, ENABLE, QF_IRQ_ENABLE_OFFSET, 10),
      QF_FIELD(BUF_STATUS, SLOTS, QF_BUF_STATUS_OFFSET, 4),
      QF_FIELD(BUF_STATUS, OVERFLOW, QF_BUF_STATUS_OFFSET, 1),
      QF_FIELD(BUF_STATUS, LOST, QF_BUF_STATUS_OFFSET, 16),
      QF_FIELD(REC_SEQ, NEXT, QF_REC_SEQ_OFFSET, 16),
      QF_FIELD(TIME_HI, VALUE, QF_TIME_HI_OFFSET, 32),
  };
}

void place(std::vector<Field>& list, int total) {
  int cursor = total;
  for (auto& f : list) {
    cursor -= f.struct_width;
    f.struct_lsb = cursor;
  }
}

uint32_t field_mask(const Field& f) {
  return (f.width >= 32 ? 0xFFFFFFFFu : ((1u << f.width) - 1u)) << f.lsb;
}

uint32_t get_bits(const uint32_t* words, int lsb, int width) {
  uint32_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    value |= ((words[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

void set_bits(uint32_t* words, int lsb, int width, uint32_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    uint32_t one = 1u << (bit % 32);
    if ((value >> i) & 1u) {
      words[bit / 32] |= one;
    } else {
      words[bit / 32] &= ~one;
    }
  }
}

// The n-th field of a name in a list, counted from the most significant, or null
const Field* find_field(const std::vector<Field>& list, const char* name, int nth = 0) {
  for (const auto& f : list) {
    if (std::string(f.name) == name && nth-- == 0) return &f;
  }
  return nullptr;
}

uint32_t strobe_mask(uint32_t strb) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; ++b) {
    if ((strb >> b) & 1u) mask |= 0xFFu << (8 * b);
  }
  return mask;
}

class Bench {
 public:
  Bench(int argc, char** argv) : rng_(qf::plusarg(argc, argv, "seed", 1)), check_("apb_regs") {
    context_.commandArgs(argc, argv);
    dut_ = new Vtb_apb_regs_top(&context_);
    cfg_ = cfg_fields();
    status_ = status_fields();
    host_ = host_fields();
    place(cfg_, kCfgBits);
    place(status_, kStatusBits);
    for (const auto& f : cfg_) {
      cfg_regs_.insert(f.offset);
      cfg_mask_[f.offset] |= field_mask(f);
    }
    for (const auto& f : status_) status_regs_.insert(f.offset);
    idle();
  }
  ~Bench() {
    dut_->final();
    delete dut_;
  }

  qf::Checker& check() { return check_; }
  std::mt19937_64& rng() { return rng_; }
  Vtb_apb_regs_top* dut() { return dut_; }
  const std::vector<Field>& cfg() const { return cfg_; }
  const std::vector<Field>& status() const { return status_; }
  const std::vector<Field>& host() const { return host_; }
  const std::set<uint32_t>& cfg_regs() const { return cfg_regs_; }
  const std::set<uint32_t>& status_regs() const { return status_regs_; }
  uint32_t cfg_mask(uint32_t offset) { return cfg_mask_[offset]; }

  void idle() {
    dut_->psel_i = 0;
    dut_->penable_i = 0;
    dut_->pwrite_i = 0;
    dut_->paddr_i = 0;
    dut_->pwdata_i = 0;
    dut_->pstrb_i = 0;
    dut_->pprot_i = 0;
  }

  // Advance one clock, moving the time base on every cycle
  // The configuration load pulse must be high in every cycle in which cfg_o shows new values.
  void step() {
    uint32_t before[kCfgWords];
    std::copy(dut_->cfg_o.data(), dut_->cfg_o.data() + kCfgWords, before);
    dut_->clk_i = 1;
    dut_->eval();
    dut_->clk_i = 0;
    time_ += 1;
    dut_->time_i = time_;
    dut_->eval();
    ++cycle_;
    const bool changed = !std::equal(before, before + kCfgWords, dut_->cfg_o.data());
    if (changed) check_.check(dut_->cfg_load_o == 1, "cycle %llu: cfg_o changed without the load pulse",
                              static_cast<unsigned long long>(cycle_));
    if (dut_->cfg_load_o) ++loads_;
  }

  // Cycles with the load pulse high so far
  uint64_t loads() const { return loads_; }

  void set_time(uint64_t value) {
    time_ = value;
    dut_->time_i = time_;
    dut_->eval();
  }
  uint64_t time() const { return time_; }

  void reset(int cycles) {
    idle();
    dut_->rst_ni = 0;
    dut_->eval();
    for (int i = 0; i < cycles; ++i) {
      check_.check(dut_->pready_o == 0, "pready low in reset");
      check_.check(dut_->cfg_load_o == 0, "load pulse low in reset");
      step();
    }
    dut_->rst_ni = 1;
    dut_->eval();
  }

  // Run one APB transfer, returning read data and error
  bool transfer(bool write, uint32_t addr, uint32_t data, uint32_t strb, uint32_t* rdata,
                uint32_t prot = 0) {
    dut_->psel_i = 1;
    dut_->penable_i = 0;
    dut_->pwrite_i = write;
    dut_->paddr_i = addr;
    dut_->pwdata_i = data;
    dut_->pstrb_i = write ? strb : 0;
    dut_->pprot_i = prot;
    dut_->eval();
    step();
    dut_->penable_i = 1;
    dut_->eval();
    int waits = 0;
    while (!dut_->pready_o && waits < 4) {
      step();
      ++waits;
    }
    check_.check(waits == 0, "addr 0x%03x served with %d wait states", addr, waits);
    if (rdata) *rdata = dut_->prdata_o;
    bool error = dut_->pslverr_o;
    step();
    idle();
    dut_->eval();
    return error;
  }

  uint32_t read(uint32_t addr, bool expect_error = false) {
    uint32_t value = 0;
    bool error = transfer(false, addr, 0, 0, &value);
    check_.check(error == expect_error, "read 0x%03x pslverr %d expected %d", addr, error,
                 expect_error);
    return value;
  }

  void write(uint32_t addr, uint32_t data, uint32_t strb = 0xF, bool expect_error = false) {
    bool error = transfer(true, addr, data, strb, nullptr);
    check_.check(error == expect_error, "write 0x%03x pslverr %d expected %d", addr, error,
                 expect_error);
  }

  uint32_t cfg_field(const Field& f) const {
    return get_bits(dut_->cfg_o.data(), f.struct_lsb, f.struct_width);
  }

  void drive_status(const std::vector<uint32_t>& words) {
    for (size_t i = 0; i < words.size(); ++i) dut_->status_i[i] = words[i];
    dut_->eval();
  }

 private:
  VerilatedContext context_;
  Vtb_apb_regs_top* dut_;
  std::mt19937_64 rng_;
  qf::Checker check_;
  std::vector<Field> cfg_;
  std::vector<Field> status_;
  std::vector<Field> host_;
  std::set<uint32_t> cfg_regs_;
  std::set<uint32_t> status_regs_;
  std::map<uint32_t, uint32_t> cfg_mask_;
  uint64_t time_ = 0;
  uint64_t cycle_ = 0;
  uint64_t loads_ = 0;
};

// Expected register images of shadow and active configuration
struct CfgModel {
  std::map<uint32_t, uint32_t> shadow;
  std::map<uint32_t, uint32_t> active;
};

void expect_cfg_o(Bench& bench, const CfgModel& model, const char* when) {
  int bad = 0;
  for (const auto& f : bench.cfg()) {
    uint32_t expected = (model.active.at(f.offset) & field_mask(f)) >> f.lsb;
    if (bench.cfg_field(f) != expected) ++bad;
  }
  bench.check().check(bad == 0, "%s: %d cfg_o fields differ from the applied registers", when, bad);
}

void expect_shadow(Bench& bench, const CfgModel& model, const char* when) {
  for (uint32_t offset : bench.cfg_regs()) {
    uint32_t value = bench.read(offset);
    bench.check().check(value == model.shadow.at(offset), "%s: reg 0x%03x read 0x%08x expected 0x%08x",
                        when, offset, value, model.shadow.at(offset));
  }
}

// Register images that an apply loads: the shadow with the abort hold no higher than the entry hold
std::map<uint32_t, uint32_t> applied(const std::map<uint32_t, uint32_t>& shadow) {
  std::map<uint32_t, uint32_t> out = shadow;
  const uint32_t entry = (shadow.at(QF_PASS_HOLD_OFFSET) & QF_PASS_HOLD_ENTRY_HOLD_MASK) >> QF_PASS_HOLD_ENTRY_HOLD_LSB;
  const uint32_t abort = (shadow.at(QF_INJ_RAMP_OFFSET) & QF_INJ_RAMP_ABORT_HOLD_MASK) >> QF_INJ_RAMP_ABORT_HOLD_LSB;
  const uint32_t loaded = std::min(abort, entry);
  out[QF_INJ_RAMP_OFFSET] =
      (shadow.at(QF_INJ_RAMP_OFFSET) & ~QF_INJ_RAMP_ABORT_HOLD_MASK) | (loaded << QF_INJ_RAMP_ABORT_HOLD_LSB);
  return out;
}

// CFG_STATUS.MATCH compares the active configuration with what an apply would load
bool cfg_equal(const CfgModel& model) { return applied(model.shadow) == model.active; }

uint32_t cfg_status(Bench& bench) { return bench.read(QF_CFG_STATUS_OFFSET); }

}  // namespace

int main(int argc, char** argv) {
  Bench bench(argc, argv);
  qf::Checker& check = bench.check();
  auto* dut = bench.dut();
  auto& rng = bench.rng();

  // Check that the header covers the package structs exactly
  {
    int cfg_total = 0;
    for (const auto& f : bench.cfg()) {
      cfg_total += f.struct_width;
      check.check(static_cast<int>(f.width) == f.struct_width, "%s width %u, package %d", f.name,
                  f.width, f.struct_width);
      check.check(f.access == QF_ACCESS_RW, "%s is a configuration field but not RW", f.name);
    }
    check.check(cfg_total == kCfgBits, "configuration fields cover %d of %d bits", cfg_total, kCfgBits);
    int status_total = 0;
    for (const auto& f : bench.status()) {
      status_total += f.struct_width;
      check.check(static_cast<int>(f.width) == f.struct_width, "%s width %u, package %d", f.name,
                  f.width, f.struct_width);
    }
    check.check(status_total == kStatusBits, "status fields cover %d of %d bits", status_total,
                kStatusBits);
  }

  // Drive an access while in reset; nothing may be accepted
  dut->clk_i = 0;
  dut->rst_ni = 1;
  dut->eval();
  dut->rst_ni = 0;
  dut->passage_active_i = 0;
  dut->selftest_active_i = 0;
  dut->slots_used_i = 0;
  dut->seq_next_i = 0;
  dut->ev_record_i = 0;
  dut->ev_drop_i = 0;
  bench.set_time(0x00000000FFFFFF00ull);
  bench.drive_status(std::vector<uint32_t>(kStatusWords, 0));
  dut->eval();
  check.progress("access during reset");
  dut->psel_i = 1;
  dut->pwrite_i = 1;
  dut->paddr_i = QF_CR_FREQ_CLAMP_OFFSET;
  dut->pwdata_i = 0x12345678;
  dut->pstrb_i = 0xF;
  for (int i = 0; i < 6; ++i) {
    dut->penable_i = (i % 2);
    dut->eval();
    check.check(dut->pready_o == 0, "pready low in reset, cycle %d", i);
    check.check(dut->pslverr_o == 0, "pslverr low in reset, cycle %d", i);
    bench.step();
  }
  // A read already in its access phase as reset ends gets one wait state
  dut->pwrite_i = 0;
  dut->paddr_i = QF_VERSION_OFFSET;
  dut->pstrb_i = 0;
  dut->penable_i = 0;
  dut->eval();
  bench.step();
  dut->penable_i = 1;
  dut->rst_ni = 1;
  dut->eval();
  check.check(dut->pready_o == 0, "wait state in the first cycle after reset");
  bench.step();
  check.check(dut->pready_o == 1 && dut->pslverr_o == 0, "access completes in the second cycle");
  check.check(dut->prdata_o == ((QF_VERSION_MAJOR_RESET << QF_VERSION_MAJOR_LSB) | QF_VERSION_MINOR_RESET),
              "read spanning reset release returns 0x%08x", dut->prdata_o);
  bench.step();
  bench.idle();
  dut->rst_ni = 0;
  dut->eval();
  bench.step();
  dut->rst_ni = 1;
  dut->eval();

  // Access in the first cycle after reset: setup now, access next cycle
  check.progress("access in the first cycle after reset");
  uint32_t first = bench.read(QF_ID_OFFSET);
  check.check(first == QF_ID_VALUE_RESET, "first read after reset 0x%08x", first);

  // Reset values of every configuration field, through APB and at cfg_o
  check.progress("reset values");
  CfgModel model;
  for (uint32_t offset : bench.cfg_regs()) {
    model.shadow[offset] = 0;
  }
  for (const auto& f : bench.cfg()) {
    model.shadow[f.offset] |= (f.reset << f.lsb) & field_mask(f);
    check.check(bench.cfg_field(f) == f.reset, "%s at 0x%03x: cfg_o 0x%x, header reset 0x%x", f.name,
                f.offset, bench.cfg_field(f), f.reset);
  }
  model.active = model.shadow;
  expect_shadow(bench, model, "reset");

  // Addresses and reset values of the stamp and watch fields as the specification gives them
  check.progress("stamp and watch registers");
  check.check(QF_ST_MOVE_OFFSET == 0x178 && QF_VOTE_STAMP_OFFSET == 0x198 && QF_MON_STAMP_OFFSET == 0x1D8 &&
                  QF_VOTE_STAMP_COUNT_OFFSET == 0x51C && QF_MON_STAMP_LEVEL_OFFSET == 0x59C &&
                  QF_ST_COUNT_OFFSET(0) == 0x41C && QF_ST_COUNT_OFFSET(2) == 0x49C,
              "stamp and watch register offsets differ from the register map");
  {
    uint32_t value = bench.read(QF_ST_MOVE_OFFSET);
    check.check(value == 0x00080755, "ST_MOVE reset 0x%08x, expected 0x00080755 (watch log2 5, margin 0)", value);
    value = bench.read(QF_VOTE_STAMP_OFFSET);
    check.check(value == 16, "VOTE_STAMP reset 0x%08x, expected a tolerance of 16", value);
    value = bench.read(QF_MON_STAMP_OFFSET);
    check.check(value == 4, "MON_STAMP reset 0x%08x, expected a limit of 4", value);
    const char* names[] = {"ST_MOVE.WATCH_LOG2", "ST_MOVE.WATCH_MARGIN", "VOTE_STAMP.TOLERANCE", "MON_STAMP.LIMIT"};
    const uint32_t resets[] = {5, 0, 16, 4};
    for (int i = 0; i < 4; ++i) {
      const Field* f = find_field(bench.cfg(), names[i]);
      check.check(f && bench.cfg_field(*f) == resets[i], "%s at cfg_o 0x%x after reset, expected 0x%x", names[i],
                  f ? bench.cfg_field(*f) : 0u, resets[i]);
    }
  }

  // Write every bit of the new configuration registers, only the fields stick, and apply them
  {
    const uint32_t registers[] = {QF_ST_MOVE_OFFSET, QF_VOTE_STAMP_OFFSET, QF_MON_STAMP_OFFSET};
    const uint32_t kept[] = {0xFFFF0FFF, 0x000000FF, 0x000000FF};
    for (int i = 0; i < 3; ++i) {
      bench.write(registers[i], 0xFFFFFFFFu);
      uint32_t value = bench.read(registers[i]);
      check.check(value == kept[i], "reg 0x%03x reads 0x%08x after writing ones, expected 0x%08x", registers[i],
                  value, kept[i]);
      bench.write(registers[i], 0x5AC3A5E1u, 0x1);
      value = bench.read(registers[i]);
      const uint32_t want = (kept[i] & 0xFFFFFF00u) | (0x5AC3A5E1u & kept[i] & 0xFFu);
      check.check(value == want, "reg 0x%03x reads 0x%08x after a write of byte 0, expected 0x%08x", registers[i],
                  value, want);
    }
    bench.write(QF_CTRL_OFFSET, QF_CTRL_APPLY_MASK);
    bench.step();
    const char* names[] = {"ST_MOVE.WATCH_LOG2", "ST_MOVE.WATCH_MARGIN", "VOTE_STAMP.TOLERANCE", "MON_STAMP.LIMIT"};
    const uint32_t applied_values[] = {0xE, 0xFF, 0xE1, 0xE1};
    for (int i = 0; i < 4; ++i) {
      const Field* f = find_field(bench.cfg(), names[i]);
      check.check(f && bench.cfg_field(*f) == applied_values[i], "%s at cfg_o 0x%x after the apply, expected 0x%x",
                  names[i], f ? bench.cfg_field(*f) : 0u, applied_values[i]);
    }

    // Put the reset values back for the checks that follow
    bench.write(QF_ST_MOVE_OFFSET, 0x00080755);
    bench.write(QF_VOTE_STAMP_OFFSET, 16);
    bench.write(QF_MON_STAMP_OFFSET, 4);
    bench.write(QF_CTRL_OFFSET, QF_CTRL_APPLY_MASK);
    bench.step();
    expect_cfg_o(bench, model, "stamp registers back at reset values");
  }

  // The new status fields land where the register map puts them, and nowhere else
  {
    std::vector<uint32_t> words(kStatusWords, 0);
    auto put = [&](const char* name, int nth, uint32_t value) {
      const Field* f = find_field(bench.status(), name, nth);
      check.check(f != nullptr, "status field %s not found", name);
      if (f) set_bits(words.data(), f->struct_lsb, f->struct_width, value);
    };
    for (int c = 0; c < kChannels; ++c) put("ST_COUNT.WATCH", kChannels - 1 - c, 0x1100u * (c + 1) + 0x0C);
    put("VOTE_STAMP_COUNT.APART", 0, 0xA5F0);
    put("VOTE_STAMP_COUNT.UNTRUSTED", 0, 0x0F5A);
    put("MON_STAMP_LEVEL.CHAN0", 0, 0x11);
    put("MON_STAMP_LEVEL.CHAN1", 0, 0x22);
    put("MON_STAMP_LEVEL.CHAN2", 0, 0x33);
    bench.drive_status(words);
    for (int c = 0; c < kChannels; ++c) {
      const uint32_t value = bench.read(QF_ST_COUNT_OFFSET(c));
      const uint32_t want = (0x1100u * (c + 1) + 0x0C) << 16;
      check.check(value == want, "ST_COUNT of channel %d reads 0x%08x, expected 0x%08x", c, value, want);
      check.check(bench.read(QF_MON_LEVEL_OFFSET(c)) == 0, "MON_LEVEL of channel %d shows a stamp level", c);
    }
    uint32_t value = bench.read(QF_VOTE_STAMP_COUNT_OFFSET);
    check.check(value == 0x0F5AA5F0, "VOTE_STAMP_COUNT reads 0x%08x, expected 0x0F5AA5F0", value);
    value = bench.read(QF_MON_STAMP_LEVEL_OFFSET);
    check.check(value == 0x00332211, "MON_STAMP_LEVEL reads 0x%08x, expected 0x00332211", value);
    check.check(bench.read(QF_VOTE_LOST_OFFSET) == 0 && bench.read(QF_MON_STATUS_OFFSET) == 0,
                "VOTE_LOST or MON_STATUS shows a stamp field");

    // Read-only: a write fails and changes nothing
    const uint32_t read_only[] = {QF_ST_COUNT_OFFSET(0), QF_ST_COUNT_OFFSET(1), QF_ST_COUNT_OFFSET(2),
                                  QF_VOTE_STAMP_COUNT_OFFSET, QF_MON_STAMP_LEVEL_OFFSET};
    for (uint32_t offset : read_only) {
      const uint32_t before = bench.read(offset);
      bench.write(offset, 0, 0xF, true);
      check.check(bench.read(offset) == before, "write to read-only 0x%03x changed it", offset);
    }

    // FaultStamp is bit 7 of each channel byte of FAULT
    std::fill(words.begin(), words.end(), 0);
    put("FAULT.CHAN0", 0, 0x80);
    put("FAULT.CHAN1", 0, 0x80);
    put("FAULT.CHAN2", 0, 0x80);
    bench.drive_status(words);
    value = bench.read(QF_FAULT_OFFSET);
    check.check(value == 0x00808080, "FAULT reads 0x%08x with FaultStamp of every channel, expected 0x00808080",
                value);
    check.check(bench.read(QF_MON_STATUS_OFFSET) == 0, "MON_STATUS shows a fault bit");
    bench.drive_status(std::vector<uint32_t>(kStatusWords, 0));
  }

  // Combiner configuration: offset, reset values of cfg.comb, writes in the shadow, and the load pulse
  check.progress("combiner configuration and load pulse");
  {
    check.check(QF_COMB_CFG_OFFSET == 0x1E0 && QF_COMB_STATUS_OFFSET(0) == 0x600 && QF_COMB_STATUS_OFFSET(2) == 0x640 &&
                    QF_COMB_RESTART01_OFFSET(0) == 0x60C && QF_COMB_RESTART67_OFFSET(1) == 0x638,
                "combiner register offsets differ from the register map");
    const Field* depth = find_field(bench.cfg(), "COMB_CFG.DEPTH");
    const Field* distance = find_field(bench.cfg(), "COMB_CFG.DISTANCE");
    const Field* step_thresh = find_field(bench.cfg(), "COMB_CFG.STEP_THRESH");
    check.check(depth && distance && step_thresh, "combiner fields not found in the header");
    auto active = [&](const Field* f) { return f ? bench.cfg_field(*f) : 0xDEADu; };

    // Depth 1, distance 32, step threshold 12
    uint32_t value = bench.read(QF_COMB_CFG_OFFSET);
    check.check(value == 0x000C2001, "COMB_CFG reset 0x%08x, expected 0x000C2001", value);
    check.check(active(depth) == 1 && active(distance) == 32 && active(step_thresh) == 12,
                "cfg_o.comb after reset: depth %u distance %u step %u, expected 1, 32, 12", active(depth),
                active(distance), active(step_thresh));
    check.check(dut->cfg_load_o == 0, "load pulse high with no apply pending");

    // Only the fields stick, and a byte write changes only its byte
    bench.write(QF_COMB_CFG_OFFSET, 0xFFFFFFFFu);
    value = bench.read(QF_COMB_CFG_OFFSET);
    check.check(value == 0x001FFF0F, "COMB_CFG reads 0x%08x after writing ones, expected 0x001FFF0F", value);
    bench.write(QF_COMB_CFG_OFFSET, 0x5AC3A5E1u, 0x1);
    bench.write(QF_COMB_CFG_OFFSET, 0x00090000u, 0x4);
    value = bench.read(QF_COMB_CFG_OFFSET);
    check.check(value == 0x0009FF01, "COMB_CFG reads 0x%08x after byte writes, expected 0x0009FF01", value);
    check.check(active(depth) == 1 && active(distance) == 32 && active(step_thresh) == 12,
                "cfg_o.comb changed by a shadow write");
    check.check(!(cfg_status(bench) & QF_CFG_STATUS_MATCH_MASK), "MATCH reads 1 with COMB_CFG changed in the shadow");

    // The pulse is high exactly in the first cycle that shows the loaded values
    const uint64_t loads = bench.loads();
    bench.write(QF_CTRL_OFFSET, QF_CTRL_APPLY_MASK);
    check.check(dut->cfg_load_o == 0 && active(depth) == 1, "load before the edge that follows the APPLY write");
    bench.step();
    check.check(dut->cfg_load_o == 1, "no load pulse in the first cycle after the load");
    check.check(active(depth) == 1 && active(distance) == 0xFF && active(step_thresh) == 9,
                "cfg_o.comb after the apply: depth %u distance %u step %u, expected 1, 255, 9", active(depth),
                active(distance), active(step_thresh));
    bench.step();
    check.check(dut->cfg_load_o == 0, "load pulse longer than one cycle");
    check.check(bench.loads() == loads + 1, "%llu load pulse cycles for one apply",
                static_cast<unsigned long long>(bench.loads() - loads));
    check.check(cfg_status(bench) == QF_CFG_STATUS_MATCH_MASK, "no MATCH after applying COMB_CFG");

    // An apply that loads unchanged values still pulses
    bench.write(QF_CTRL_OFFSET, QF_CTRL_APPLY_MASK);
    bench.step();
    check.check(dut->cfg_load_o == 1, "no load pulse for an apply of unchanged values");
    bench.step();

    // No pulse while a passage holds the request, one pulse after the passage ends
    bench.write(QF_COMB_CFG_OFFSET, 0x000C2004u);
    dut->passage_active_i = 1;
    dut->eval();
    const uint64_t held_from = bench.loads();
    bench.write(QF_CTRL_OFFSET, QF_CTRL_APPLY_MASK);
    for (int i = 0; i < 40; ++i) bench.step();
    check.check(bench.loads() == held_from && active(depth) == 1, "load pulse or load while a passage runs");
    dut->passage_active_i = 0;
    dut->eval();
    bench.step();
    check.check(dut->cfg_load_o == 1 && active(depth) == 4, "pulse %d depth %u in the cycle after the passage ended",
                dut->cfg_load_o, active(depth));
    bench.step();
    check.check(bench.loads() == held_from + 1, "%llu load pulse cycles for a held apply",
                static_cast<unsigned long long>(bench.loads() - held_from));

    // A write of APPLY at the edge of a held load gives a second load, with the pulse two cycles high
    bench.write(QF_COMB_CFG_OFFSET, 0x000C2001u);
    dut->passage_active_i = 1;
    dut->eval();
    bench.write(QF_CTRL_OFFSET, QF_CTRL_APPLY_MASK);
    bench.step();
    const uint64_t twice_from = bench.loads();
    dut->psel_i = 1;
    dut->pwrite_i = 1;
    dut->paddr_i = QF_CTRL_OFFSET;
    dut->pwdata_i = QF_CTRL_APPLY_MASK;
    dut->pstrb_i = 0xF;
    dut->eval();
    bench.step();
    dut->penable_i = 1;
    dut->passage_active_i = 0;
    dut->eval();
    bench.step();
    bench.idle();
    dut->eval();
    check.check(dut->cfg_load_o == 1 && active(depth) == 1, "first of two loads: pulse %d depth %u", dut->cfg_load_o,
                active(depth));
    bench.step();
    check.check(dut->cfg_load_o == 1, "no pulse for the second load after an APPLY write at the load edge");
    bench.step();
    check.check(dut->cfg_load_o == 0 && bench.loads() == twice_from + 2, "%llu pulse cycles for two loads, expected 2",
                static_cast<unsigned long long>(bench.loads() - twice_from));
    check.check(cfg_status(bench) == QF_CFG_STATUS_MATCH_MASK, "pending or no MATCH after the second load");
    expect_cfg_o(bench, model, "combiner configuration back at reset values");
  }

  // Combiner status of each channel, restart counts in cause order
  check.progress("combiner status registers");
  {
    std::vector<uint32_t> words(kStatusWords, 0);
    auto put = [&](const char* name, int c, uint32_t value) {
      const Field* f = find_field(bench.status(), name, kChannels - 1 - c);
      check.check(f != nullptr, "status field %s of channel %d not found", name, c);
      if (f) set_bits(words.data(), f->struct_lsb, f->struct_width, value);
    };
    const char* restart_names[] = {"COMB_RESTART01.FRAME",   "COMB_RESTART01.LOOP",    "COMB_RESTART23.CONFIG",
                                   "COMB_RESTART23.LOCK",    "COMB_RESTART45.PASSAGE", "COMB_RESTART45.CONTENT",
                                   "COMB_RESTART67.STEP",    "COMB_RESTART67.DEPTH"};
    auto restart = [](int c, int cause) { return 0x1000u * (cause + 1) + 0x10u * c + 0x5u; };
    for (int c = 0; c < kChannels; ++c) {
      put("COMB_STATUS.DEPTH", c, 6 + c);
      put("COMB_STATUS.FLIP", c, c & 1);
      put("COMB_COUNT.COMBINED", c, 0x0A01u + c);
      put("COMB_COUNT.STEP", c, 0x0B02u + c);
      put("COMB_CORRECT.COUNT", c, 0xFC03u + c);
      for (int cause = 0; cause < 8; ++cause) put(restart_names[cause], c, restart(c, cause));
    }
    bench.drive_status(words);
    for (int c = 0; c < kChannels; ++c) {
      const uint32_t base = 0x600u + 0x20u * c;
      const uint32_t want[] = {
          static_cast<uint32_t>(6 + c) | static_cast<uint32_t>(c & 1) << 4,
          (0x0B02u + c) << 16 | (0x0A01u + c),
          0xFC03u + c,
          restart(c, 1) << 16 | restart(c, 0),
          restart(c, 3) << 16 | restart(c, 2),
          restart(c, 5) << 16 | restart(c, 4),
          restart(c, 7) << 16 | restart(c, 6),
      };
      for (int r = 0; r < 7; ++r) {
        const uint32_t got = bench.read(base + 4u * r);
        check.check(got == want[r], "channel %d: 0x%03x reads 0x%08x, expected 0x%08x", c, base + 4u * r, got, want[r]);
      }
      check.check(bench.read(base + 0x1C, true) == 0, "0x%03x after the combiner block is mapped", base + 0x1C);
    }
    check.check(bench.read(QF_FR_REPEAT_OFFSET(0)) == 0 && bench.read(QF_MON_STATUS_OFFSET) == 0,
                "a combiner field shows in another status register");
    for (int c = 0; c < kChannels; ++c) {
      const uint32_t before = bench.read(QF_COMB_COUNT_OFFSET(c));
      bench.write(QF_COMB_COUNT_OFFSET(c), 0, 0xF, true);
      check.check(bench.read(QF_COMB_COUNT_OFFSET(c)) == before, "write to read-only COMB_COUNT of channel %d", c);
    }
    bench.drive_status(std::vector<uint32_t>(kStatusWords, 0));
  }
  for (const auto& f : bench.host()) {
    uint32_t value = (bench.read(f.offset) & field_mask(f)) >> f.lsb;
    check.check(value == f.reset, "%s reset 0x%x, header 0x%x", f.name, value, f.reset);
  }

  // Every status field is readable where the header places it
  check.progress("status fields");
  for (int round = 0; round < 4; ++round) {
    std::vector<uint32_t> words(kStatusWords);
    for (auto& w : words) w = static_cast<uint32_t>(rng());
    if (round == 0) std::fill(words.begin(), words.end(), 0xFFFFFFFFu);
    words[kStatusWords - 1] &= kStatusTopMask;
    bench.drive_status(words);
    std::map<uint32_t, uint32_t> expected;
    for (const auto& f : bench.status()) {
      expected[f.offset] |= get_bits(words.data(), f.struct_lsb, f.struct_width) << f.lsb;
    }
    for (const auto& item : expected) {
      uint32_t value = bench.read(item.first);
      check.check(value == item.second, "status 0x%03x read 0x%08x expected 0x%08x", item.first, value,
                  item.second);
    }
  }
  bench.drive_status(std::vector<uint32_t>(kStatusWords, 0));

  // Host counters from the record path
  for (int round = 0; round < 4; ++round) {
    uint32_t slots = rng() % 9;
    uint32_t seq = rng() & 0xFFFF;
    dut->slots_used_i = slots;
    dut->seq_next_i = seq;
    uint32_t buf = bench.read(QF_BUF_STATUS_OFFSET);
    check.check((buf & QF_BUF_STATUS_SLOTS_MASK) == slots, "BUF_STATUS.SLOTS %u expected %u",
                buf & QF_BUF_STATUS_SLOTS_MASK, slots);
    check.check(bench.read(QF_REC_SEQ_OFFSET) == seq, "REC_SEQ.NEXT");
  }

  // Full writes to every configuration register read back the shadow, cfg_o holds
  check.progress("shadow writes and apply");
  for (int round = 0; round < 3; ++round) {
    for (uint32_t offset : bench.cfg_regs()) {
      uint32_t data = static_cast<uint32_t>(rng());
      bench.write(offset, data);
      model.shadow[offset] = data & bench.cfg_mask(offset);
    }
    expect_shadow(bench, model, "full writes");
    expect_cfg_o(bench, model, "before apply");
    uint32_t status = cfg_status(bench);
    check.check((status & QF_CFG_STATUS_MATCH_MASK) == (cfg_equal(model) ? QF_CFG_STATUS_MATCH_MASK : 0),
                "CFG_STATUS.MATCH before apply");
    bench.write(QF_CTRL_OFFSET, QF_CTRL_APPLY_MASK);
    expect_cfg_o(bench, model, "apply written, transfer at the next edge");
    bench.step();
    model.active = applied(model.shadow);
    expect_cfg_o(bench, model, "after apply");
    status = cfg_status(bench);
    check.check(status == QF_CFG_STATUS_MATCH_MASK, "CFG_STATUS after apply 0x%x", status);
  }

  // Partial strobes write only the strobed bytes
  check.progress("partial strobes");
  std::vector<uint32_t> offsets(bench.cfg_regs().begin(), bench.cfg_regs().end());
  for (int round = 0; round < 200; ++round) {
    uint32_t offset = offsets[rng() % offsets.size()];
    uint32_t data = static_cast<uint32_t>(rng());
    uint32_t strb = rng() & 0xF;
    bench.write(offset, data, strb);
    uint32_t mask = strobe_mask(strb) & bench.cfg_mask(offset);
    model.shadow[offset] = (model.shadow[offset] & ~mask) | (data & mask);
    uint32_t value = bench.read(offset);
    check.check(value == model.shadow[offset], "strobe 0x%x to 0x%03x read 0x%08x expected 0x%08x", strb,
                offset, value, model.shadow[offset]);
  }
  bench.write(QF_CTRL_OFFSET, QF_CTRL_APPLY_MASK);
  bench.step();
  model.active = applied(model.shadow);
  expect_cfg_o(bench, model, "after strobe apply");

  // Errors: unmapped, unaligned and read-only writes, with no effect
  check.progress("pslverr cases");
  std::set<uint32_t> mapped(bench.cfg_regs());
  mapped.insert(bench.status_regs().begin(), bench.status_regs().end());
  for (const auto& f : bench.host()) mapped.insert(f.offset);
  mapped.insert(QF_TIME_LO_OFFSET);
  int unmapped_checked = 0;
  for (uint32_t addr = 0; addr < 0x1000; addr += 4) {
    if (mapped.count(addr)) continue;
    if (addr > 0x600 && (rng() % 16) != 0) continue;
    bench.read(addr, true);
    bench.write(addr, static_cast<uint32_t>(rng()), 0xF, true);
    ++unmapped_checked;
  }
  check.check(unmapped_checked > 100, "checked %d unmapped addresses", unmapped_checked);
  for (uint32_t offset : offsets) {
    uint32_t skew = 1 + rng() % 3;
    bench.read(offset + skew, true);
    bench.write(offset + skew, static_cast<uint32_t>(rng()), 0xF, true);
  }
  const uint32_t read_only[] = {QF_ID_OFFSET, QF_VERSION_OFFSET, QF_CFG_STATUS_OFFSET, QF_REC_SEQ_OFFSET,
                                QF_TIME_LO_OFFSET, QF_TIME_HI_OFFSET};
  for (uint32_t offset : read_only) bench.write(offset, 0xFFFFFFFFu, 0xF, true);
  // FAULT is read from the monitor but takes W1C writes, so it is no read-only register
  for (uint32_t offset : bench.status_regs()) {
    if (offset != QF_FAULT_OFFSET) bench.write(offset, 0xFFFFFFFFu, 0xF, true);
  }
  expect_shadow(bench, model, "after error writes");
  check.check(bench.read(QF_ID_OFFSET) == QF_ID_VALUE_RESET, "ID unchanged");
  check.check(cfg_status(bench) == QF_CFG_STATUS_MATCH_MASK, "no apply from error writes");

  // Protection attributes are ignored
  {
    uint32_t value = 0;
    bool error = bench.transfer(true, QF_VOTE_CFG_OFFSET, 0xA5A55A5A, 0xF, nullptr, 7);
    check.check(!error, "write with pprot 7 accepted");
    model.shadow[QF_VOTE_CFG_OFFSET] = 0xA5A55A5A;
    error = bench.transfer(false, QF_VOTE_CFG_OFFSET, 0, 0, &value, 5);
    check.check(!error && value == 0xA5A55A5A, "read with pprot 5");
  }

  // Apply waits while a passage or self-test runs
  check.progress("apply held by passage and self-test");
  for (int round = 0; round < 6; ++round) {
    uint32_t offset = offsets[rng() % offsets.size()];
    uint32_t data = static_cast<uint32_t>(rng());
    bench.write(offset, data);
    model.shadow[offset] = data & bench.cfg_mask(offset);
    bool passage = (round % 2) == 0;
    dut->passage_active_i = passage;
    dut->selftest_active_i = !passage;
    dut->eval();
    bench.write(QF_CTRL_OFFSET, QF_CTRL_APPLY_MASK);
    for (int i = 0; i < 50; ++i) bench.step();
    expect_cfg_o(bench, model, "held");
    uint32_t status = cfg_status(bench);
    check.check(status & QF_CFG_STATUS_APPLY_PENDING_MASK, "APPLY_PENDING while held");
    check.check(bench.read(QF_CTRL_OFFSET) == QF_CTRL_APPLY_MASK, "CTRL.APPLY reads 1 while pending");

    // Shadow writes while pending are taken by the later apply
    data = static_cast<uint32_t>(rng());
    bench.write(offset, data);
    model.shadow[offset] = data & bench.cfg_mask(offset);

    // Release the gate and expect the transfer at the next edge
    dut->passage_active_i = 0;
    dut->selftest_active_i = 0;
    dut->eval();
    bench.step();
    model.active = applied(model.shadow);
    expect_cfg_o(bench, model, "released");
    check.check(cfg_status(bench) == QF_CFG_STATUS_MATCH_MASK, "pending cleared after release");
  }

  // Apply meets a passage start in the same cycle: no transfer
  check.progress("apply meets passage start");
  {
    uint32_t offset = QF_PASS_HOLD_OFFSET;
    bench.write(offset, 0x0000BEEF);
    model.shadow[offset] = 0x0000BEEF & bench.cfg_mask(offset);
    // Write APPLY with the passage rising in the cycle after the write, where the transfer would be
    dut->psel_i = 1;
    dut->pwrite_i = 1;
    dut->paddr_i = QF_CTRL_OFFSET;
    dut->pwdata_i = QF_CTRL_APPLY_MASK;
    dut->pstrb_i = 0xF;
    dut->eval();
    bench.step();
    dut->penable_i = 1;
    dut->eval();
    bench.step();
    bench.idle();
    dut->passage_active_i = 1;
    dut->eval();
    bench.step();
    expect_cfg_o(bench, model, "passage rose with pending apply");
    for (int i = 0; i < 20; ++i) bench.step();
    expect_cfg_o(bench, model, "passage active");
    dut->passage_active_i = 0;
    dut->eval();
    bench.step();
    model.active = applied(model.shadow);
    expect_cfg_o(bench, model, "passage ended");
  }

  // The apply loads the abort hold no higher than the entry hold, the shadow keeps what was written
  check.progress("abort hold clamped to the entry hold at apply");
  {
    const Field* abort_field = nullptr;
    const Field* entry_field = nullptr;
    for (const auto& f : bench.cfg()) {
      if (std::string(f.name) == "INJ_RAMP.ABORT_HOLD") abort_field = &f;
      if (std::string(f.name) == "PASS_HOLD.ENTRY_HOLD") entry_field = &f;
    }
    check.check(abort_field && entry_field, "abort and entry hold fields not found in the header");
    struct Pair {
      uint32_t entry;
      uint32_t abort;
      uint32_t loaded;
    };
    const std::vector<Pair> pairs = {{4, 9, 4},   {4, 4, 4},     {4, 1, 1},       {0, 2, 0},   {3, 0, 0},
                                     {1, 255, 1}, {255, 254, 254}, {200, 255, 200}, {9, 8, 8}};
    for (const Pair& pair : pairs) {
      if (!abort_field || !entry_field) break;
      const uint32_t hold = (static_cast<uint32_t>(rng()) & QF_PASS_HOLD_EXIT_HOLD_MASK) | pair.entry;
      const uint32_t ramp = (static_cast<uint32_t>(rng()) & QF_INJ_RAMP_RAMP_STEP_MASK) |
                            (pair.abort << QF_INJ_RAMP_ABORT_HOLD_LSB);
      bench.write(QF_PASS_HOLD_OFFSET, hold);
      bench.write(QF_INJ_RAMP_OFFSET, ramp);
      model.shadow[QF_PASS_HOLD_OFFSET] = hold;
      model.shadow[QF_INJ_RAMP_OFFSET] = ramp;
      bench.write(QF_CTRL_OFFSET, QF_CTRL_APPLY_MASK);
      bench.step();
      model.active = applied(model.shadow);
      expect_cfg_o(bench, model, "after an apply of the two holds");
      check.check(bench.cfg_field(*abort_field) == pair.loaded && bench.cfg_field(*entry_field) == pair.entry,
                  "entry %u abort %u: cfg_o holds entry %u abort %u, expected abort %u", pair.entry, pair.abort,
                  bench.cfg_field(*entry_field), bench.cfg_field(*abort_field), pair.loaded);
      const uint32_t back = bench.read(QF_INJ_RAMP_OFFSET);
      check.check(back == ramp, "entry %u abort %u: INJ_RAMP reads 0x%08x after the apply, written 0x%08x",
                  pair.entry, pair.abort, back, ramp);
      const uint32_t status = cfg_status(bench);
      check.check(status == QF_CFG_STATUS_MATCH_MASK, "entry %u abort %u: CFG_STATUS 0x%x after the apply, expected MATCH",
                  pair.entry, pair.abort, status);
    }

    // Raising the entry hold alone lets the written abort hold through at the next apply
    if (abort_field && entry_field) {
      const uint32_t ramp = 80u;
      bench.write(QF_INJ_RAMP_OFFSET, ramp | (12u << QF_INJ_RAMP_ABORT_HOLD_LSB));
      bench.write(QF_PASS_HOLD_OFFSET, 5u);
      model.shadow[QF_INJ_RAMP_OFFSET] = ramp | (12u << QF_INJ_RAMP_ABORT_HOLD_LSB);
      model.shadow[QF_PASS_HOLD_OFFSET] = 5u;
      bench.write(QF_CTRL_OFFSET, QF_CTRL_APPLY_MASK);
      bench.step();
      model.active = applied(model.shadow);
      check.check(bench.cfg_field(*abort_field) == 5u, "abort hold 12 over entry hold 5 loaded as %u",
                  bench.cfg_field(*abort_field));
      bench.write(QF_PASS_HOLD_OFFSET, 20u);
      model.shadow[QF_PASS_HOLD_OFFSET] = 20u;
      check.check(!(cfg_status(bench) & QF_CFG_STATUS_MATCH_MASK), "MATCH reads 1 after the entry hold changed");
      bench.write(QF_CTRL_OFFSET, QF_CTRL_APPLY_MASK);
      bench.step();
      model.active = applied(model.shadow);
      expect_cfg_o(bench, model, "after raising the entry hold");
      check.check(bench.cfg_field(*abort_field) == 12u, "abort hold 12 under entry hold 20 loaded as %u",
                  bench.cfg_field(*abort_field));
      check.check(cfg_status(bench) == QF_CFG_STATUS_MATCH_MASK, "MATCH after raising the entry hold");
    }
  }

  // Interrupt causes: latch, W1C, and set winning over a clear in one cycle
  check.progress("interrupt causes");
  {
    bench.write(QF_IRQ_ENABLE_OFFSET, 0x3FF);
    check.check(bench.read(QF_IRQ_ENABLE_OFFSET) == 0x3FF, "IRQ_ENABLE reads back without an apply");
    bench.write(QF_IRQ_STATUS_OFFSET, 0x3FF);
    bench.step();
    check.check(bench.read(QF_IRQ_STATUS_OFFSET) == 0, "IRQ_STATUS clear");
    check.check(dut->irq_o == 0, "irq low with no cause");

    // Each cause from its source, one cycle pulses; status bit positions from the package
    struct Cause {
      uint32_t mask;
      int status_bit;  // -1 for the record path inputs
      int input;       // 1 record, 2 drop
    };
    std::vector<Cause> causes;
    auto status_bit = [&](const char* name, int channel) {
      int seen = 0;
      for (const auto& f : bench.status()) {
        if (std::string(f.name) == name) {
          if (seen == kChannels - 1 - channel || channel < 0) return f.struct_lsb;
          ++seen;
        }
      }
      return -1;
    };
    causes.push_back({QF_IRQ_STATUS_RECORD_MASK, -1, 1});
    causes.push_back({QF_IRQ_STATUS_OVERFLOW_MASK, -1, 2});
    causes.push_back({QF_IRQ_STATUS_REJECT_MASK, status_bit("VOTE_EVENTS.EV_REJECT", -1), 0});
    for (int c = 0; c < kChannels; ++c) {
      causes.push_back({QF_IRQ_STATUS_ADC_FAULT_MASK, status_bit("FE_STATUS.EV_FAULT", c), 0});
      causes.push_back({QF_IRQ_STATUS_LOCK_LOSS_MASK, status_bit("CR_STATUS.EV_LOCK_LOSS", c), 0});
      causes.push_back({QF_IRQ_STATUS_LOCK_LOSS_MASK, status_bit("ST_STATUS.EV_LOCK_LOSS", c), 0});
    }
    causes.push_back({QF_IRQ_STATUS_PPS_MASK, status_bit("TB_STATUS.EV_PPS_FAULT", -1), 0});
    causes.push_back(
        {QF_IRQ_STATUS_SELFTEST_OUTSIDE_MASK, status_bit("VOTE_EVENTS.EV_SELFTEST_OUTSIDE", -1), 0});
    causes.push_back({QF_IRQ_STATUS_PASSAGE_MASK, status_bit("PASS_STATUS.EV_PASSAGE", -1), 0});
    causes.push_back({QF_IRQ_STATUS_FAULT_MASK, status_bit("MON_STATUS.EV_FAULT", -1), 0});
    causes.push_back({QF_IRQ_STATUS_SELFTEST_MASK, status_bit("INJ_STATUS.EV_DONE", -1), 0});
    causes.push_back({QF_IRQ_STATUS_SELFTEST_MASK, status_bit("INJ_STATUS.EV_ABORT", -1), 0});

    auto pulse = [&](const Cause& cause, bool on) {
      if (cause.input == 1) dut->ev_record_i = on;
      if (cause.input == 2) dut->ev_drop_i = on;
      if (cause.status_bit >= 0) {
        std::vector<uint32_t> words(kStatusWords, 0);
        if (on) set_bits(words.data(), cause.status_bit, 1, 1);
        bench.drive_status(words);
      }
      dut->eval();
    };

    uint32_t lost = 0;
    for (const auto& cause : causes) {
      check.check(cause.status_bit != -1 || cause.input != 0, "cause table entry found");
      pulse(cause, true);
      bench.step();
      pulse(cause, false);
      if (cause.input == 2) ++lost;
      check.check(dut->irq_o == 0, "irq registered one cycle after the latch");
      bench.step();
      check.check(dut->irq_o == 1, "irq for cause 0x%02x", cause.mask);
      uint32_t status = bench.read(QF_IRQ_STATUS_OFFSET);
      check.check(status == cause.mask, "IRQ_STATUS 0x%02x expected 0x%02x", status, cause.mask);

      // W1C of the bit in the same cycle as a new event of it: the event wins
      dut->psel_i = 1;
      dut->pwrite_i = 1;
      dut->paddr_i = QF_IRQ_STATUS_OFFSET;
      dut->pwdata_i = cause.mask;
      dut->pstrb_i = 0xF;
      dut->eval();
      bench.step();
      dut->penable_i = 1;
      pulse(cause, true);
      bench.step();
      pulse(cause, false);
      if (cause.input == 2) ++lost;
      bench.idle();
      dut->eval();
      status = bench.read(QF_IRQ_STATUS_OFFSET);
      check.check(status == cause.mask, "set wins over W1C: 0x%02x expected 0x%02x", status, cause.mask);

      // A plain W1C clears it, irq falls
      bench.write(QF_IRQ_STATUS_OFFSET, cause.mask);
      check.check(bench.read(QF_IRQ_STATUS_OFFSET) == 0, "W1C clears 0x%02x", cause.mask);
      bench.step();
      check.check(dut->irq_o == 0, "irq low after clear of 0x%02x", cause.mask);
    }

    // Disabled causes latch but do not raise irq_o
    bench.write(QF_IRQ_ENABLE_OFFSET, 0xFE);
    pulse(causes[0], true);
    bench.step();
    pulse(causes[0], false);
    for (int i = 0; i < 3; ++i) bench.step();
    check.check(dut->irq_o == 0, "masked cause keeps irq low");
    check.check(bench.read(QF_IRQ_STATUS_OFFSET) == QF_IRQ_STATUS_RECORD_MASK, "masked cause latched");

    // The mask acts at once, also while a passage holds the apply back
    check.progress("interrupt mask during a passage");
    dut->passage_active_i = 1;
    dut->eval();
    for (int i = 0; i < 10; ++i) bench.step();
    bench.write(QF_IRQ_ENABLE_OFFSET, 0x01, 0x1);
    check.check(dut->irq_o == 0, "irq still low at the edge of the enabling write");
    bench.step();
    check.check(dut->irq_o == 1, "irq one cycle after the enabling write in a passage");
    check.check(bench.read(QF_IRQ_ENABLE_OFFSET) == 0x01, "IRQ_ENABLE 0x%02x expected 0x01",
                bench.read(QF_IRQ_ENABLE_OFFSET));
    check.check(cfg_status(bench) == QF_CFG_STATUS_MATCH_MASK, "IRQ_ENABLE write leaves the shadow alone");
    expect_cfg_o(bench, model, "after an IRQ_ENABLE write");
    bench.write(QF_IRQ_ENABLE_OFFSET, 0xFFFFFC00u, 0xE);
    check.check(bench.read(QF_IRQ_ENABLE_OFFSET) == 0x01, "unstrobed byte of IRQ_ENABLE kept");
    check.check(dut->irq_o == 1, "irq high while RECORD is enabled");
    bench.write(QF_IRQ_ENABLE_OFFSET, 0xFFFFFFFEu);
    check.check(dut->irq_o == 1, "irq still high at the edge of the masking write");
    bench.step();
    check.check(dut->irq_o == 0, "irq low one cycle after the masking write");
    check.check(bench.read(QF_IRQ_ENABLE_OFFSET) == 0x3FE, "reserved bits of IRQ_ENABLE read 0");
    bench.write(QF_CTRL_OFFSET, QF_CTRL_APPLY_MASK);
    dut->passage_active_i = 0;
    dut->eval();
    bench.step();
    check.check(bench.read(QF_IRQ_ENABLE_OFFSET) == 0x3FE, "apply leaves IRQ_ENABLE alone");
    check.check(dut->irq_o == 0, "masked cause keeps irq low after the apply");
    bench.write(QF_IRQ_STATUS_OFFSET, 0xFF, 0xE);
    check.check(bench.read(QF_IRQ_STATUS_OFFSET) == QF_IRQ_STATUS_RECORD_MASK,
                "W1C in an unstrobed byte has no effect");
    bench.write(QF_IRQ_STATUS_OFFSET, 0xFF);

    // Overflow flag and lost count in BUF_STATUS
    uint32_t buf = bench.read(QF_BUF_STATUS_OFFSET);
    check.check((buf & QF_BUF_STATUS_OVERFLOW_MASK) != 0, "BUF_STATUS.OVERFLOW latched");
    check.check(((buf & QF_BUF_STATUS_LOST_MASK) >> QF_BUF_STATUS_LOST_LSB) == lost, "LOST %u expected %u",
                (buf & QF_BUF_STATUS_LOST_MASK) >> QF_BUF_STATUS_LOST_LSB, lost);
    bench.write(QF_BUF_STATUS_OFFSET, QF_BUF_STATUS_OVERFLOW_MASK | QF_BUF_STATUS_LOST_MASK);
    buf = bench.read(QF_BUF_STATUS_OFFSET);
    check.check((buf & QF_BUF_STATUS_OVERFLOW_MASK) == 0, "BUF_STATUS.OVERFLOW cleared");
    check.check(((buf & QF_BUF_STATUS_LOST_MASK) >> QF_BUF_STATUS_LOST_LSB) == lost, "LOST is read-only");
    for (int i = 0; i < 70000; ++i) {
      dut->ev_drop_i = 1;
      bench.step();
    }
    dut->ev_drop_i = 0;
    buf = bench.read(QF_BUF_STATUS_OFFSET);
    check.check((buf & QF_BUF_STATUS_LOST_MASK) == QF_BUF_STATUS_LOST_MASK, "LOST saturates");
    bench.write(QF_IRQ_STATUS_OFFSET, 0xFF);
  }

  // Self-test requests and fault clears leave as one-cycle pulses after the access phase
  check.progress("host request pulses");
  {
    auto watch = [&](uint32_t addr, uint32_t data, uint32_t strb, bool* request, uint32_t* clear) {
      int request_cycles = 0;
      int clear_cycles = 0;
      *request = false;
      *clear = 0;
      dut->psel_i = 1;
      dut->penable_i = 0;
      dut->pwrite_i = 1;
      dut->paddr_i = addr;
      dut->pwdata_i = data;
      dut->pstrb_i = strb;
      dut->eval();
      bench.step();
      dut->penable_i = 1;
      dut->eval();
      check.check(dut->ctrl_o_selftest == 0 && dut->ctrl_o_fault_clear == 0, "no pulse before the access");
      bench.step();
      bench.idle();
      dut->eval();
      for (int i = 0; i < 4; ++i) {
        if (dut->ctrl_o_selftest) {
          ++request_cycles;
          *request = true;
        }
        if (dut->ctrl_o_fault_clear) {
          ++clear_cycles;
          *clear = dut->ctrl_o_fault_clear;
        }
        bench.step();
      }
      check.check(request_cycles <= 1 && clear_cycles <= 1, "pulses last one cycle (%d, %d)", request_cycles,
                  clear_cycles);
    };
    bool request = false;
    uint32_t clear = 0;
    watch(QF_CTRL_OFFSET, QF_CTRL_SELFTEST_MASK, 0xF, &request, &clear);
    check.check(request && clear == 0, "CTRL.SELFTEST gives a request pulse");
    check.check((bench.read(QF_CTRL_OFFSET) & QF_CTRL_SELFTEST_MASK) == 0, "CTRL.SELFTEST reads 0");
    watch(QF_CTRL_OFFSET, QF_CTRL_SELFTEST_MASK, 0xE, &request, &clear);
    check.check(!request, "CTRL.SELFTEST in an unstrobed byte has no effect");
    for (int round = 0; round < 8; ++round) {
      uint32_t data = static_cast<uint32_t>(rng());
      uint32_t strb = static_cast<uint32_t>(rng() % 16);
      watch(QF_FAULT_OFFSET, data, strb, &request, &clear);
      uint32_t expected = data & strobe_mask(strb);
      check.check(!request && clear == expected, "FAULT write 0x%08x strobe 0x%x clears 0x%08x, expected 0x%08x",
                  data, strb, clear, expected);
    }

    // Clears of FaultStamp: bit 7 of each channel byte, per strobed byte
    watch(QF_FAULT_OFFSET, 0x00808080, 0xF, &request, &clear);
    check.check(!request && clear == 0x00808080, "FAULT write of the stamp bits clears 0x%08x", clear);
    watch(QF_FAULT_OFFSET, 0x80808080, 0x2, &request, &clear);
    check.check(clear == 0x00008000, "FAULT stamp bits with byte 1 strobed clear 0x%08x, expected 0x00008000", clear);
    watch(QF_FAULT_OFFSET, 0x00000080, 0xE, &request, &clear);
    check.check(clear == 0, "FaultStamp of channel 0 in an unstrobed byte cleared 0x%08x", clear);
  }

  // 64-bit time read as a latched pair across a carry into the high word
  check.progress("latched time reads");
  for (int round = 0; round < 8; ++round) {
    uint64_t start = (static_cast<uint64_t>(rng() & 0xFFFF) << 32) | (0xFFFFFFFFull - (rng() % 8));
    bench.set_time(start);
    uint64_t setup_time = bench.time();
    uint32_t low = bench.read(QF_TIME_LO_OFFSET);
    for (int i = 0; i < 20; ++i) bench.step();
    uint32_t high = bench.read(QF_TIME_HI_OFFSET);
    uint64_t value = (static_cast<uint64_t>(high) << 32) | low;
    check.check(value == setup_time, "time pair 0x%016llx expected 0x%016llx",
                static_cast<unsigned long long>(value), static_cast<unsigned long long>(setup_time));
    uint32_t again = bench.read(QF_TIME_HI_OFFSET);
    check.check(again == high, "TIME_HI holds until the next TIME_LO read");
  }

  // Reset in mid-APB: a write in its access phase is lost, the bus restarts cleanly
  check.progress("reset in mid-transfer");
  for (int phase = 0; phase < 2; ++phase) {
    dut->psel_i = 1;
    dut->pwrite_i = 1;
    dut->paddr_i = QF_CR_FREQ_CLAMP_OFFSET;
    dut->pwdata_i = 0xDEAD0000 + phase;
    dut->pstrb_i = 0xF;
    dut->penable_i = 0;
    dut->eval();
    if (phase == 1) {
      bench.step();
      dut->penable_i = 1;
      dut->eval();
    }
    dut->rst_ni = 0;
    dut->eval();
    check.check(dut->pready_o == 0 && dut->pslverr_o == 0, "outputs low as reset asserts");
    bench.step();
    bench.reset(3);
    for (const auto& f : bench.cfg()) {
      model.shadow[f.offset] = 0;
    }
    for (const auto& f : bench.cfg()) model.shadow[f.offset] |= (f.reset << f.lsb) & field_mask(f);
    model.active = model.shadow;
    expect_cfg_o(bench, model, "after mid-transfer reset");
    uint32_t value = bench.read(QF_CR_FREQ_CLAMP_OFFSET);
    check.check(value == QF_CR_FREQ_CLAMP_VALUE_RESET, "write cut by reset left no trace: 0x%08x", value);
    check.check(bench.read(QF_IRQ_STATUS_OFFSET) == 0, "IRQ_STATUS reset");
    check.check(bench.read(QF_IRQ_ENABLE_OFFSET) == 0, "IRQ_ENABLE reset");
    check.check(dut->irq_o == 0, "irq low after reset");
  }

  return check.finish();
}
