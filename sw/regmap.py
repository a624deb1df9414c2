#!/usr/bin/env python3
"""Register map generator"""

import argparse
import os
import re
import sys

RO, RW, W1C, W1S = "RO", "RW", "W1C", "W1S"
CHANNELS = 3

# Each register: name, offset, stride per channel (0 for one instance), fields.
# Each field: name, msb, lsb, access, reset, meaning. The reset is a number, None for
# live status, or the path of a configuration field whose value is read from CfgReset.
REGISTERS = [
    # Host
    ("ID", 0x000, 0, [
        ("VALUE", 31, 0, RO, 0x51464254, "Block identifier, ASCII QFBT"),
    ]),
    ("VERSION", 0x004, 0, [
        ("MINOR", 15, 0, RO, 0x0000, "Register map minor version"),
        ("MAJOR", 31, 16, RO, 0x0001, "Register map major version"),
    ]),
    ("CTRL", 0x008, 0, [
        ("APPLY", 0, 0, W1S, 0, "Write 1 to apply the shadow configuration. Reads 1 until the shadow is taken"),
        ("SELFTEST", 1, 1, W1S, 0, "Write 1 to request a self-test. Reads 0, the request shows in INJ_STATUS.PENDING"),
    ]),
    ("CFG_STATUS", 0x00C, 0, [
        ("APPLY_PENDING", 0, 0, RO, 0, "An apply request waits for the passage or self-test to end"),
        ("MATCH", 1, 1, RO, 1, "The active configuration equals the shadow as an apply would load it"),
    ]),
    ("IRQ_STATUS", 0x010, 0, [
        ("RECORD", 0, 0, W1C, 0, "A record was written into the buffer"),
        ("OVERFLOW", 1, 1, W1C, 0, "A record was dropped because all slots were full"),
        ("REJECT", 2, 2, W1C, 0, "The voter rejected a telegram group"),
        ("ADC_FAULT", 3, 3, W1C, 0, "A channel front end reported an ADC fault"),
        ("LOCK_LOSS", 4, 4, W1C, 0, "A channel lost carrier or timing lock"),
        ("PPS", 5, 5, W1C, 0, "The time base reported a 1PPS fault"),
        ("SELFTEST_OUTSIDE", 6, 6, W1C, 0, "A self-test telegram was accepted outside a self-test"),
        ("PASSAGE", 7, 7, W1C, 0, "A passage event was reported"),
        ("FAULT", 8, 8, W1C, 0, "The safety monitor latched a new fault bit"),
        ("SELFTEST", 9, 9, W1C, 0, "A self-test ended with a result or was aborted"),
    ]),
    ("IRQ_ENABLE", 0x014, 0, [
        ("ENABLE", 9, 0, RW, 0x000, "Interrupt enable per cause, bit positions as IRQ_STATUS. Takes effect at once"),
    ]),
    ("BUF_STATUS", 0x020, 0, [
        ("SLOTS", 3, 0, RO, 0, "Complete records held in the buffer, 0 to 8"),
        ("OVERFLOW", 8, 8, W1C, 0, "A record was dropped since the last clear"),
        ("LOST", 31, 16, RO, 0, "Dropped records, saturating at 65,535"),
    ]),
    ("REC_SEQ", 0x024, 0, [
        ("NEXT", 15, 0, RO, 0, "Sequence number that the next record will carry"),
    ]),
    ("TIME_LO", 0x030, 0, [
        ("VALUE", 31, 0, RO, None, "Current time bits 31 to 0. A read latches bits 63 to 32"),
    ]),
    ("TIME_HI", 0x034, 0, [
        ("VALUE", 31, 0, RO, 0, "Time bits 63 to 32 latched by the last TIME_LO read"),
    ]),
    ("FAULT", 0x040, 0, [
        ("CHAN0", 7, 0, W1C, 0, "Latched fault causes of channel 0: bit 0 ADC, 1 lock loss, 2 CRC, 3 missing copy, 4 content, 5 self-test, 6 passage, 7 stamp (status.mon.fault). Acts at once"),
        ("CHAN1", 15, 8, W1C, 0, "Latched fault causes of channel 1, bit positions as CHAN0"),
        ("CHAN2", 23, 16, W1C, 0, "Latched fault causes of channel 2, bit positions as CHAN0"),
        ("BLOCK", 31, 24, W1C, 0, "Latched block faults: bit 24 watchdog, 25 overflow, 26 self-test overdue, 27 self-test telegram outside a self-test, 28 early ADC strobe"),
    ]),
    # Configuration
    ("CHAN_ENABLE", 0x100, 0, [
        ("MASK", 2, 0, RW, "chan_enable", "Channels taking part in the vote and passage fusion (cfg.chan_enable)"),
    ]),
    ("FE_CFG", 0x104, 0, [
        ("DC_SHIFT", 3, 0, RW, "fe.dc_shift", "DC removal integrator shift (cfg.fe.dc_shift)"),
        ("CLIP_LIMIT", 27, 16, RW, "fe.clip_limit", "Full-scale samples per window that flag clipping (cfg.fe.clip_limit)"),
    ]),
    ("CHAN_GAIN", 0x110, 0x10, [
        ("GAIN", 15, 0, RW, "chan.gain", "Front-end gain, 0x0100 is unity (cfg.chan[c].gain)"),
    ]),
    ("CHAN_DELAY", 0x114, 0x10, [
        ("ANALOG", 15, 0, RW, "chan.analog_delay", "Analog group delay in ticks (cfg.chan[c].analog_delay)"),
        ("PHASE", 31, 16, RW, "chan.phase_delay", "Carrier phase delay (cfg.chan[c].phase_delay)"),
    ]),
    ("CHAN_CROSSING", 0x118, 0x10, [
        ("OFFSET", 15, 0, RW, "chan.crossing_offset", "Signed ticks added to the crossing estimate before the boundary candidate is chosen (cfg.chan[c].crossing_offset)"),
    ]),
    ("CR_GAIN", 0x140, 0, [
        ("KP_ACQ_SHIFT", 4, 0, RW, "cr.kp_acq_shift", "Proportional gain shift in acquisition (cfg.cr.kp_acq_shift)"),
        ("KI_ACQ_SHIFT", 12, 8, RW, "cr.ki_acq_shift", "Integral gain shift in acquisition (cfg.cr.ki_acq_shift)"),
        ("KP_TRK_SHIFT", 20, 16, RW, "cr.kp_trk_shift", "Proportional gain shift in tracking (cfg.cr.kp_trk_shift)"),
        ("KI_TRK_SHIFT", 28, 24, RW, "cr.ki_trk_shift", "Integral gain shift in tracking (cfg.cr.ki_trk_shift)"),
    ]),
    ("CR_WINDOW", 0x144, 0, [
        ("LOCK_WINDOW_LOG2", 3, 0, RW, "cr.lock_window_log2", "Lock detector window, log2 of bits (cfg.cr.lock_window_log2)"),
        ("SLIP_WINDOW_LOG2", 11, 8, RW, "cr.slip_window_log2", "Slip detector level and noise averaging, log2 of bits (cfg.cr.slip_window_log2)"),
        ("SLIP_THRESH", 23, 16, RW, "cr.slip_thresh", "Slip threshold in sixteenths of the mean magnitude of the derotated quadrature part (cfg.cr.slip_thresh)"),
        ("SLIP_SNR_FLOOR", 31, 24, RW, "cr.slip_snr_floor", "Slip detector armed only while the mean magnitude of the derotated in-phase part is at least this many sixteenths of that of the quadrature part (cfg.cr.slip_snr_floor)"),
    ]),
    ("CR_LOCK_THRESH", 0x148, 0, [
        ("ENTER", 15, 0, RW, "cr.lock_enter_thresh", "Lock entry threshold (cfg.cr.lock_enter_thresh)"),
        ("EXIT", 31, 16, RW, "cr.lock_exit_thresh", "Lock exit threshold (cfg.cr.lock_exit_thresh)"),
    ]),
    ("CR_HOLD", 0x14C, 0, [
        ("LOCK_ENTER_HOLD", 7, 0, RW, "cr.lock_enter_hold", "Windows above the entry threshold to declare lock (cfg.cr.lock_enter_hold)"),
        ("LOCK_EXIT_HOLD", 15, 8, RW, "cr.lock_exit_hold", "Windows below the exit threshold to lose lock (cfg.cr.lock_exit_hold)"),
        ("GEAR_HOLD", 23, 16, RW, "cr.gear_hold", "Locked windows before the tracking gains apply (cfg.cr.gear_hold)"),
    ]),
    ("CR_FREQ_CLAMP", 0x150, 0, [
        ("VALUE", 31, 0, RW, "cr.freq_clamp", "Frequency integrator clamp (cfg.cr.freq_clamp)"),
    ]),
    ("ST_GAIN", 0x160, 0, [
        ("KP_ACQ_SHIFT", 4, 0, RW, "st.kp_acq_shift", "Proportional gain shift in acquisition (cfg.st.kp_acq_shift)"),
        ("KI_ACQ_SHIFT", 12, 8, RW, "st.ki_acq_shift", "Integral gain shift in acquisition (cfg.st.ki_acq_shift)"),
        ("KP_TRK_SHIFT", 20, 16, RW, "st.kp_trk_shift", "Proportional gain shift in tracking (cfg.st.kp_trk_shift)"),
        ("KI_TRK_SHIFT", 28, 24, RW, "st.ki_trk_shift", "Integral gain shift in tracking (cfg.st.ki_trk_shift)"),
    ]),
    ("ST_WINDOW", 0x164, 0, [
        ("STEP_SHIFT", 3, 0, RW, "st.step_shift", "Strobe step shift (cfg.st.step_shift)"),
        ("QUALITY_WINDOW_LOG2", 11, 8, RW, "st.quality_window_log2", "Quality window, log2 of bits (cfg.st.quality_window_log2)"),
        ("WINDOW_HALF", 23, 16, RW, "st.window_half", "Half width of the crossing window (cfg.st.window_half)"),
        ("HIST_CROSSINGS", 29, 24, RW, "st.hist_crossings", "0 skips acquisition, other values enable it (cfg.st.hist_crossings)"),
    ]),
    ("ST_LOCK", 0x168, 0, [
        ("LOCK_THRESH", 15, 0, RW, "st.lock_thresh", "Timing lock threshold (cfg.st.lock_thresh)"),
        ("LOCK_HOLD", 23, 16, RW, "st.lock_hold", "Windows below the threshold to declare lock (cfg.st.lock_hold)"),
        ("GEAR_HOLD", 31, 24, RW, "st.gear_hold", "Locked windows before the tracking gains apply (cfg.st.gear_hold)"),
    ]),
    ("ST_ACQUIRE", 0x16C, 0, [
        ("ACQUIRE_THRESH", 7, 0, RW, "st.acquire_thresh", "Reversal estimate magnitude, in 1/256 of full scale, at which its bit phase is handed to the loop (cfg.st.acquire_thresh)"),
        ("ACQUIRE_SHIFT", 11, 8, RW, "st.acquire_shift", "Leak of the reversal sum, 2^-n per sample (cfg.st.acquire_shift)"),
    ]),
    ("ST_EXIT", 0x170, 0, [
        ("EXIT_WINDOW_LOG2", 3, 0, RW, "st.exit_window_log2", "Exit window, log2 of bits, counted from lock entry (cfg.st.exit_window_log2)"),
        ("EXIT_FAR", 15, 8, RW, "st.exit_far", "A measured crossing further than this from the boundary is far, in 1/16 sample (cfg.st.exit_far)"),
        ("EXIT_HOLD", 23, 16, RW, "st.exit_hold", "Bad exit windows in a row that drop timing lock, 0 acts as 1 (cfg.st.exit_hold)"),
    ]),
    ("ST_EXIT_THRESH", 0x174, 0, [
        ("EXIT_THRESH", 15, 0, RW, "st.exit_thresh", "Far crossings per exit window at or above which the window reads bad (cfg.st.exit_thresh)"),
        ("REACQUIRE_THRESH", 31, 16, RW, "st.reacquire_thresh", "Quality at or above which a bad window with no good one before it restarts acquisition while unlocked (cfg.st.reacquire_thresh)"),
    ]),
    ("ST_MOVE", 0x178, 0, [
        ("CONFIRM_WINDOW_LOG2", 3, 0, RW, "st.confirm_window_log2", "Confirmation window of the slaved strobe, log2 of bits (cfg.st.confirm_window_log2)"),
        ("WATCH_LOG2", 7, 4, RW, "st.watch_log2", "Watch limit of a confirmed strobe, log2 of quarter running mean magnitudes (cfg.st.watch_log2)"),
        ("MOVE_WINDOW_LOG2", 11, 8, RW, "st.move_window_log2", "Move window of the slaved strobe, log2 of bits (cfg.st.move_window_log2)"),
        ("MOVE_MARGIN", 23, 16, RW, "st.move_margin", "Gate sum margin in 1/64 of the running mean magnitude per counted reversal (cfg.st.move_margin)"),
        ("WATCH_MARGIN", 31, 24, RW, "st.watch_margin", "Watch margin subtracted per counted reversal, in 1/64 of the running mean magnitude (cfg.st.watch_margin)"),
    ]),
    ("VOTE_CFG", 0x17C, 0, [
        ("WINDOW_CYCLES", 15, 0, RW, "vote.window_cycles", "Group window in cycles (cfg.vote.window_cycles)"),
        ("JOIN_TOLERANCE", 31, 16, RW, "vote.join_tolerance", "Join tolerance in ticks (cfg.vote.join_tolerance)"),
    ]),
    ("VOTE_STAMP", 0x198, 0, [
        ("TOLERANCE", 7, 0, RW, "vote.stamp_tolerance", "Largest distance in ticks between two locked member stamps that agree (cfg.vote.stamp_tolerance)"),
    ]),
    ("PASS_ENTRY_THRESH", 0x180, 0, [
        ("VALUE", 31, 0, RW, "pass.entry_thresh", "Envelope entry threshold (cfg.pass.entry_thresh)"),
    ]),
    ("PASS_EXIT_THRESH", 0x184, 0, [
        ("VALUE", 31, 0, RW, "pass.exit_thresh", "Envelope exit threshold (cfg.pass.exit_thresh)"),
    ]),
    ("PASS_HOLD", 0x188, 0, [
        ("ENTRY_HOLD", 7, 0, RW, "pass.entry_hold", "Envelope samples above entry to open (cfg.pass.entry_hold)"),
        ("EXIT_HOLD", 15, 8, RW, "pass.exit_hold", "Envelope samples below exit to close (cfg.pass.exit_hold)"),
    ]),
    ("PASS_STOPPED_LIMIT", 0x18C, 0, [
        ("VALUE", 23, 0, RW, "pass.stopped_limit", "Envelope samples before a passage counts as stopped (cfg.pass.stopped_limit)"),
    ]),
    ("TB_CTRL", 0x190, 0, [
        ("PPS_ENABLE", 0, 0, RW, "tb.pps_enable", "Discipline the time base to 1PPS (cfg.tb.pps_enable)"),
        ("KP_SHIFT", 12, 8, RW, "tb.kp_shift", "Proportional gain shift (cfg.tb.kp_shift)"),
        ("KI_SHIFT", 20, 16, RW, "tb.ki_shift", "Integral gain shift (cfg.tb.ki_shift)"),
    ]),
    ("TB_NOMINAL_SECOND", 0x194, 0, [
        ("VALUE", 31, 0, RW, "tb.nominal_second", "Ticks in one nominal second (cfg.tb.nominal_second)"),
    ]),
    ("INJ_INTERVAL", 0x1A0, 0, [
        ("VALUE", 31, 0, RW, "inj.interval", "Bit periods from the end of a self-test to the next automatic one, 0 for requests only (cfg.inj.interval)"),
    ]),
    ("INJ_CTRL", 0x1A4, 0, [
        ("QUIET_TIME", 15, 0, RW, "inj.quiet_time", "Envelope samples below the exit threshold before a self-test starts (cfg.inj.quiet_time)"),
        ("REPEAT_COUNT", 19, 16, RW, "inj.repeat_count", "Test telegrams per self-test, 0 acts as 1 (cfg.inj.repeat_count)"),
        ("HEADER_LOW", 31, 20, RW, "inj.header_low", "Low 12 bits of the test telegram header (cfg.inj.header_low)"),
    ]),
    ("INJ_AMPLITUDE", 0x1A8, 0, [
        ("VALUE", 15, 0, RW, "inj.amplitude", "Peak of the modulator input in LSBs (cfg.inj.amplitude)"),
    ]),
    ("INJ_FREQ", 0x1AC, 0, [
        ("VALUE", 31, 0, RW, "inj.freq_word", "Carrier phase step per cycle in 2^-32 turns (cfg.inj.freq_word)"),
    ]),
    ("INJ_SEED", 0x1B0, 0, [
        ("VALUE", 30, 0, RW, "inj.prbs_seed", "Data PRBS seed, zero acts as all ones (cfg.inj.prbs_seed)"),
    ]),
    ("INJ_RAMP", 0x1B4, 0, [
        ("RAMP_STEP", 11, 0, RW, "inj.ramp_step", "Cycles between two steps of the DAC offset ramp, 0 switches the offset in one cycle (cfg.inj.ramp_step)"),
        ("ABORT_HOLD", 23, 16, RW, "inj.abort_hold", "Envelope samples in a row above the entry threshold that abort a self-test, 0 acts as 1. An apply loads at most PASS_HOLD.ENTRY_HOLD (cfg.inj.abort_hold)"),
    ]),
    ("MON_LIMIT", 0x1C0, 0, [
        ("ADC", 7, 0, RW, "mon.adc_limit", "ADC fault level that latches the channel's ADC fault, 0 off (cfg.mon.adc_limit)"),
        ("LOCK", 15, 8, RW, "mon.lock_limit", "Lock-loss level that latches a fault, 0 off (cfg.mon.lock_limit)"),
        ("CRC", 23, 16, RW, "mon.crc_limit", "CRC-failure level that latches a fault, 0 off (cfg.mon.crc_limit)"),
        ("MISSING", 31, 24, RW, "mon.missing_limit", "Missing-copy level that latches a fault, 0 off (cfg.mon.missing_limit)"),
    ]),
    ("MON_LEAK", 0x1C4, 0, [
        ("PERIOD", 15, 0, RW, "mon.leak_period", "Bit periods between two decrements of every health level, used while TELEGRAMS is 0 (cfg.mon.leak_period)"),
        ("TELEGRAMS", 23, 16, RW, "mon.leak_telegrams", "Good telegrams of a channel per decrement of its health levels, 0 for the time leak (cfg.mon.leak_telegrams)"),
    ]),
    ("MON_WATCHDOG", 0x1C8, 0, [
        ("TIME", 23, 0, RW, "mon.watchdog_time", "Bit periods allowed between telegram records during a passage (cfg.mon.watchdog_time)"),
    ]),
    ("MON_SPREAD", 0x1CC, 0, [
        ("LIMIT", 31, 0, RW, "mon.spread_limit", "Largest spread of the channels' entry or exit stamps in ticks (cfg.mon.spread_limit)"),
    ]),
    ("MON_OVERDUE", 0x1D0, 0, [
        ("TIME", 31, 0, RW, "mon.overdue_time", "Bit periods allowed without a passed self-test, 0 off (cfg.mon.overdue_time)"),
    ]),
    ("MON_SAFE_MASK", 0x1D4, 0, [
        ("MASK", 31, 0, RW, "mon.safe_mask", "Latched faults that assert the safe state, bit positions as FAULT (cfg.mon.safe_mask)"),
    ]),
    ("MON_STAMP", 0x1D8, 0, [
        ("LIMIT", 7, 0, RW, "mon.stamp_limit", "Stamp disagreement level that latches a fault, 0 off (cfg.mon.stamp_limit)"),
    ]),
    ("COMB_CFG", 0x1E0, 0, [
        ("DEPTH", 3, 0, RW, "comb.depth", "Repeats combined at most, 1 turns combining off (cfg.comb.depth)"),
        ("DISTANCE", 15, 8, RW, "comb.distance", "Largest content distance in bits at which a combined copy is delivered (cfg.comb.distance)"),
        ("STEP_THRESH", 20, 16, RW, "comb.step_thresh", "Disagreements among the last 16 bits of a repeat that declare a polarity step (cfg.comb.step_thresh)"),
    ]),
    # Channel status
    ("FE_STATUS", 0x400, 0x40, [
        ("STUCK_MASK", 11, 0, RO, None, "ADC bits found stuck (status.fe[c].stuck_mask)"),
        ("FROZEN", 16, 16, RO, None, "ADC output frozen (status.fe[c].frozen)"),
        ("CLIP_FAULT", 17, 17, RO, None, "Clipping fault (status.fe[c].clip_fault)"),
        ("EV_FAULT", 18, 18, RO, None, "Fault event, one cycle (status.fe[c].ev_fault)"),
    ]),
    ("FE_STROBE_EARLY", 0x404, 0x40, [
        ("COUNT", 15, 0, RO, None, "Early strobes (status.fe[c].strobe_early_count)"),
    ]),
    ("FE_COUNT", 0x408, 0x40, [
        ("CLIP", 15, 0, RO, None, "Full-scale samples (status.fe[c].clip_count)"),
        ("SAT", 31, 16, RO, None, "Saturated outputs (status.fe[c].sat_count)"),
    ]),
    ("CR_STATUS", 0x40C, 0x40, [
        ("LOCK", 0, 0, RO, None, "Carrier lock (status.cr[c].lock)"),
        ("TRACKING", 1, 1, RO, None, "Tracking gains in use (status.cr[c].tracking)"),
        ("EV_LOCK_LOSS", 2, 2, RO, None, "Lock loss event, one cycle (status.cr[c].ev_lock_loss)"),
        ("EV_SLIP", 3, 3, RO, None, "Slip event, one cycle (status.cr[c].ev_slip)"),
        ("LOCK_METRIC", 31, 16, RO, None, "Lock metric (status.cr[c].lock_metric)"),
    ]),
    ("CR_FREQ", 0x410, 0x40, [
        ("ESTIMATE", 31, 0, RO, None, "Frequency estimate (status.cr[c].freq_estimate)"),
    ]),
    ("CR_COUNT", 0x414, 0x40, [
        ("LOCK_LOSS", 15, 0, RO, None, "Lock losses (status.cr[c].lock_loss_count)"),
        ("SLIP", 31, 16, RO, None, "Cycle slips (status.cr[c].slip_count)"),
    ]),
    ("ST_STATUS", 0x418, 0x40, [
        ("LOCK", 0, 0, RO, None, "Timing lock (status.st[c].lock)"),
        ("TRACKING", 1, 1, RO, None, "Tracking gains in use (status.st[c].tracking)"),
        ("EV_LOCK_LOSS", 2, 2, RO, None, "Lock loss event, one cycle (status.st[c].ev_lock_loss)"),
        ("QUALITY", 31, 16, RO, None, "Timing quality (status.st[c].quality)"),
    ]),
    ("ST_COUNT", 0x41C, 0x40, [
        ("LOCK_LOSS", 15, 0, RO, None, "Lock losses (status.st[c].lock_loss_count)"),
        ("WATCH", 31, 16, RO, None, "Confirmations withdrawn by the watch (status.st[c].watch_count)"),
    ]),
    ("FR_STATUS", 0x420, 0x40, [
        ("STATE", 1, 0, RO, None, "Framer state: 0 hunt, 1 unconfirmed, 2 confirmed (status.fr[c].state)"),
        ("EV_CRC_FAIL", 2, 2, RO, None, "CRC failure event, one cycle (status.fr[c].ev_crc_fail)"),
        ("SYNC", 31, 16, RO, None, "Sync words found (status.fr[c].sync_count)"),
    ]),
    ("FR_CRC", 0x424, 0x40, [
        ("OK", 15, 0, RO, None, "CRC-valid telegrams (status.fr[c].crc_ok_count)"),
        ("FAIL", 31, 16, RO, None, "CRC failures (status.fr[c].crc_fail_count)"),
    ]),
    ("FR_REPEAT", 0x428, 0x40, [
        ("COUNT", 15, 0, RO, None, "Repeated telegrams that matched (status.fr[c].repeat_count)"),
        ("TIMEOUT", 31, 16, RO, None, "Captures dropped because no bit came for 2,560 cycles (status.fr[c].timeout_count)"),
    ]),
    # Shared status
    ("VOTE_COUNT", 0x500, 0, [
        ("ACCEPTED", 15, 0, RO, None, "Accepted telegrams (status.vote.accepted_count)"),
        ("REJECTED", 31, 16, RO, None, "Rejected groups (status.vote.rejected_count)"),
    ]),
    ("VOTE_CLASS", 0x504, 0, [
        ("SELFTEST", 15, 0, RO, None, "Self-test records (status.vote.selftest_count)"),
        ("OUTLIER", 31, 16, RO, None, "Members dropped as outliers (status.vote.outlier_count)"),
    ]),
    ("VOTE_EVENTS", 0x508, 0, [
        ("EV_REJECT", 0, 0, RO, None, "Reject event, one cycle (status.vote.ev_reject)"),
        ("EV_SELFTEST_OUTSIDE", 1, 1, RO, None, "Self-test telegram outside a self-test, one cycle (status.vote.ev_selftest_outside)"),
    ]),
    ("VOTE_LOST", 0x50C, 0, [
        ("COUNT", 15, 0, RO, None, "Completions the voter could not take (status.vote.lost_count)"),
    ]),
    ("VOTE_DISAGREE", 0x510, 0x4, [
        ("COUNT", 15, 0, RO, None, "Disagreeing bits of channel c (status.vote.disagree_count[c])"),
    ]),
    ("VOTE_STAMP_COUNT", 0x51C, 0, [
        ("APART", 15, 0, RO, None, "Locked member stamps marked apart, one per channel (status.vote.stamp_apart_count)"),
        ("UNTRUSTED", 31, 16, RO, None, "Records whose fused stamp is not trusted (status.vote.stamp_untrusted_count)"),
    ]),
    ("PASS_STATUS", 0x520, 0, [
        ("ACTIVE", 0, 0, RO, None, "Passage active (status.pass.active)"),
        ("STOPPED", 1, 1, RO, None, "Passage reported as stopped (status.pass.stopped)"),
        ("EV_PASSAGE", 2, 2, RO, None, "Passage event, one cycle (status.pass.ev_passage)"),
        ("CHAN_OPEN", 6, 4, RO, None, "Channels with an open passage (status.pass.chan_open)"),
        ("COUNT", 31, 16, RO, None, "Passages (status.pass.passage_count)"),
    ]),
    ("PASS_DROP", 0x524, 0, [
        ("COUNT", 15, 0, RO, None, "Passage records dropped with the fusion queue full (status.pass.drop_count)"),
    ]),
    ("TB_STATUS", 0x540, 0, [
        ("HOLDOVER", 0, 0, RO, None, "No 1PPS for 1.5 s (status.tb.holdover)"),
        ("PPS_VALID", 1, 1, RO, None, "1PPS accepted (status.tb.pps_valid)"),
        ("EV_PPS_FAULT", 2, 2, RO, None, "1PPS fault event, one cycle (status.tb.ev_pps_fault)"),
    ]),
    ("TB_INCREMENT", 0x544, 0, [
        ("VALUE", 31, 0, RO, None, "Fractional increment per cycle (status.tb.increment)"),
    ]),
    ("TB_PPS_COUNT", 0x548, 0, [
        ("OUTLIER", 15, 0, RO, None, "1PPS outliers (status.tb.outlier_count)"),
        ("MISSING", 31, 16, RO, None, "Missing 1PPS pulses (status.tb.missing_count)"),
    ]),
    ("TB_RESEED", 0x54C, 0, [
        ("COUNT", 15, 0, RO, None, "Phase re-seeds (status.tb.reseed_count)"),
    ]),
    ("INJ_STATUS", 0x560, 0, [
        ("STATE", 2, 0, RO, None, "Injector state: 0 idle, 1 quiet, 2 prepare, 3 send, 4 settle (status.inj.state)"),
        ("ACTIVE", 4, 4, RO, None, "Self-test active (status.inj.active)"),
        ("PENDING", 5, 5, RO, None, "A self-test request waits (status.inj.pending)"),
        ("LAST_ABORTED", 6, 6, RO, None, "The last self-test was aborted (status.inj.last_aborted)"),
        ("EV_DONE", 7, 7, RO, None, "Self-test result event, one cycle (status.inj.ev_done)"),
        ("EV_ABORT", 8, 8, RO, None, "Self-test abort event, one cycle (status.inj.ev_abort)"),
        ("EV_ABORT_TELEGRAM", 9, 9, RO, None, "The abort event was caused by an accepted real telegram alone, one cycle (status.inj.ev_abort_telegram)"),
        ("LAST_PASS", 18, 16, RO, None, "Channels that passed the last completed self-test (status.inj.last_pass)"),
        ("LAST_FAIL", 22, 20, RO, None, "Channels that failed the last completed self-test (status.inj.last_fail)"),
    ]),
    ("INJ_COUNT", 0x564, 0, [
        ("PASS", 15, 0, RO, None, "Self-tests passed by every enabled channel (status.inj.pass_count)"),
        ("FAIL", 31, 16, RO, None, "Self-tests failed by at least one channel (status.inj.fail_count)"),
    ]),
    ("INJ_ABORT", 0x568, 0, [
        ("COUNT", 15, 0, RO, None, "Self-tests aborted by a real field (status.inj.abort_count)"),
    ]),
    ("MON_STATUS", 0x580, 0, [
        ("HEALTHY", 2, 0, RO, None, "Healthy channels (status.mon.healthy)"),
        ("SAFE_STATE", 4, 4, RO, None, "Safe state asserted (status.mon.safe_state)"),
        ("EV_FAULT", 5, 5, RO, None, "New fault event, one cycle (status.mon.ev_fault)"),
    ]),
    ("MON_LEVEL", 0x590, 0x4, [
        ("ADC", 7, 0, RO, None, "ADC fault level of channel c (status.mon.level[c].adc)"),
        ("LOCK", 15, 8, RO, None, "Lock-loss level of channel c (status.mon.level[c].lock)"),
        ("CRC", 23, 16, RO, None, "CRC-failure level of channel c (status.mon.level[c].crc)"),
        ("MISSING", 31, 24, RO, None, "Missing-copy level of channel c (status.mon.level[c].missing)"),
    ]),
    ("MON_STAMP_LEVEL", 0x59C, 0, [
        ("CHAN0", 7, 0, RO, None, "Stamp disagreement level of channel 0 (status.mon.level[0].stamp)"),
        ("CHAN1", 15, 8, RO, None, "Stamp disagreement level of channel 1 (status.mon.level[1].stamp)"),
        ("CHAN2", 23, 16, RO, None, "Stamp disagreement level of channel 2 (status.mon.level[2].stamp)"),
    ]),
    # Combiner status
    ("COMB_STATUS", 0x600, 0x20, [
        ("DEPTH", 3, 0, RO, None, "Repeats in the accumulation (status.comb[c].depth)"),
        ("FLIP", 4, 4, RO, None, "A polarity correction is stored (status.comb[c].flip)"),
    ]),
    ("COMB_COUNT", 0x604, 0x20, [
        ("COMBINED", 15, 0, RO, None, "Combined copies delivered (status.comb[c].combined_count)"),
        ("STEP", 31, 16, RO, None, "Polarity steps declared (status.comb[c].step_count)"),
    ]),
    ("COMB_CORRECT", 0x608, 0x20, [
        ("COUNT", 15, 0, RO, None, "Corrections of the accumulation (status.comb[c].correct_count)"),
    ]),
    ("COMB_RESTART01", 0x60C, 0x20, [
        ("FRAME", 15, 0, RO, None, "Restarts of cause Frame (status.comb[c].restart_count[0])"),
        ("LOOP", 31, 16, RO, None, "Restarts of cause Loop (status.comb[c].restart_count[1])"),
    ]),
    ("COMB_RESTART23", 0x610, 0x20, [
        ("CONFIG", 15, 0, RO, None, "Restarts of cause Config (status.comb[c].restart_count[2])"),
        ("LOCK", 31, 16, RO, None, "Restarts of cause Lock (status.comb[c].restart_count[3])"),
    ]),
    ("COMB_RESTART45", 0x614, 0x20, [
        ("PASSAGE", 15, 0, RO, None, "Restarts of cause Passage (status.comb[c].restart_count[4])"),
        ("CONTENT", 31, 16, RO, None, "Restarts of cause Content (status.comb[c].restart_count[5])"),
    ]),
    ("COMB_RESTART67", 0x618, 0x20, [
        ("STEP", 15, 0, RO, None, "Restarts of cause Step (status.comb[c].restart_count[6])"),
        ("DEPTH", 31, 16, RO, None, "Restarts of cause Depth (status.comb[c].restart_count[7])"),
    ]),
]

# Record header word W0 and its flags: field, msb, lsb
RECORD_HEADER = [
    ("TYPE", 63, 60),
    ("LENGTH", 59, 54),
    ("SEQUENCE", 53, 38),
    ("FLAGS", 37, 32),
    ("MEMBER", 31, 29),
    ("CRC_OK", 28, 26),
    ("AGREE", 25, 23),
    ("REPEAT", 22, 20),
    ("OUTLIER", 19, 17),
    ("PRELOCK", 16, 14),
    ("STAMP_APART", 13, 11),
]
RECORD_TYPES = [("TELEGRAM", 1), ("SELFTEST", 2), ("PASS_ENTRY", 3), ("PASS_EXIT", 4), ("PASS_STOPPED", 5)]
RECORD_FLAGS = [("SELFTEST_OUTSIDE", 0), ("STAMP_UNTRUSTED", 1), ("CENTRE_VALID", 0)]


PACKAGE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "rtl", "pkg", "qf_pkg.sv")


def parse_number(text, constants):
    """Value of a SystemVerilog literal or package constant."""
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d*)'([dhbDHB])([0-9a-fA-F]+)", text)
    if match:
        return int(match.group(3), {"d": 10, "h": 16, "b": 2}[match.group(2).lower()])
    if re.fullmatch(r"\d+", text):
        return int(text)
    if text in constants:
        return constants[text]
    sys.exit("regmap: cannot read the value %r in the package" % text)


def parse_pattern(text, pos, constants):
    """Parse an assignment pattern or value starting at pos, return (value, pos)."""
    while text[pos].isspace():
        pos += 1
    if text.startswith("'{", pos):
        pos += 2
        value = {}
        while True:
            while text[pos].isspace() or text[pos] == ",":
                pos += 1
            if text[pos] == "}":
                return value, pos + 1
            match = re.compile(r"(\w+)\s*:").match(text, pos)
            if not match:
                sys.exit("regmap: unexpected text in the package near %r" % text[pos:pos + 30])
            item, pos = parse_pattern(text, match.end(), constants)
            value[match.group(1)] = item
    if text[pos] == "{":
        end = text.index("}", pos)
        return [constants[name.strip()] for name in text[pos + 1:end].split(",")], end + 1
    match = re.compile(r"[^,}\n]+").match(text, pos)
    return parse_number(match.group(0), constants), match.end()


def package_resets(path=PACKAGE):
    """Flatten CfgReset into {"unit.field": value}; per-channel fields must agree."""
    with open(path) as handle:
        text = re.sub(r"//[^\n]*", "", handle.read())
    constants = {}
    for match in re.finditer(r"localparam\s+[\w\s\[\]:-]*?\b(\w+)\s*=\s*([^;{]+);", text):
        try:
            constants[match.group(1)] = parse_number(match.group(2), constants)
        except SystemExit:
            pass
    for name in ("ChanCfgReset", "CfgReset"):
        match = re.search(r"\b%s\s*=\s*" % name, text)
        if not match:
            sys.exit("regmap: %s not found in the package" % name)
        constants[name], _ = parse_pattern(text, match.end(), constants)
    flat = {}
    for unit, value in constants["CfgReset"].items():
        if isinstance(value, dict):
            for field, number in value.items():
                flat["%s.%s" % (unit, field)] = number
        elif isinstance(value, list):
            for field in value[0]:
                numbers = {entry[field] for entry in value}
                if len(numbers) != 1:
                    sys.exit("regmap: channels differ in %s.%s reset" % (unit, field))
                flat["%s.%s" % (unit, field)] = numbers.pop()
        else:
            flat[unit] = value
    return flat


def resolve_resets():
    """Replace configuration paths by the package's reset values."""
    resets = package_resets()
    resolved = []
    for reg, offset, stride, fields in REGISTERS:
        rows = []
        for field, msb, lsb, access, reset, meaning in fields:
            if isinstance(reset, str):
                if reset not in resets:
                    sys.exit("regmap: %s not in CfgReset" % reset)
                reset = resets[reset]
            rows.append((field, msb, lsb, access, reset, meaning))
        resolved.append((reg, offset, stride, rows))
    return resolved

ACCESS_CODE = {RO: 0, RW: 1, W1C: 2, W1S: 3}


def header():
    lines = [
        "/* Qufu-BTM register map */",
        "/* Generated by sw/regmap.py from its register table and the package reset values. */",
        "/* Edit the table or the package and run make regmap, which overwrites this file. */",
        "",
        "#ifndef QF_REGS_H",
        "#define QF_REGS_H",
        "",
        "#define QF_CHANNELS %du" % CHANNELS,
        "",
        "/* Field access */",
    ]
    for name, code in ACCESS_CODE.items():
        lines.append("#define QF_ACCESS_%s %du" % (name, code))
    for reg, offset, stride, fields in REGISTERS:
        lines.append("")
        if stride:
            lines.append("/* %s, one per channel */" % reg)
            lines.append("#define QF_%s_STRIDE 0x%03Xu" % (reg, stride))
            lines.append("#define QF_%s_OFFSET(c) (0x%03Xu + QF_%s_STRIDE * (c))" % (reg, offset, reg))
        else:
            lines.append("/* %s */" % reg)
            lines.append("#define QF_%s_OFFSET 0x%03Xu" % (reg, offset))
        for field, msb, lsb, access, reset, _ in fields:
            width = msb - lsb + 1
            mask = ((1 << width) - 1) << lsb
            prefix = "QF_%s_%s" % (reg, field)
            lines.append("#define %s_LSB %du" % (prefix, lsb))
            lines.append("#define %s_WIDTH %du" % (prefix, width))
            lines.append("#define %s_MASK 0x%08Xu" % (prefix, mask))
            lines.append("#define %s_ACCESS QF_ACCESS_%s" % (prefix, access))
            if reset is not None:
                lines.append("#define %s_RESET 0x%Xu" % (prefix, reset))
    lines += ["", "/* Record header word W0 */"]
    for field, msb, lsb in RECORD_HEADER:
        lines.append("#define QF_REC_HDR_%s_LSB %du" % (field, lsb))
        lines.append("#define QF_REC_HDR_%s_WIDTH %du" % (field, msb - lsb + 1))
    for name, value in RECORD_TYPES:
        lines.append("#define QF_REC_TYPE_%s %du" % (name, value))
    lines.append("/* FLAGS bits of telegram and passage records */")
    for name, bit in RECORD_FLAGS:
        lines.append("#define QF_REC_FLAG_%s %du" % (name, bit))
    lines += ["", "#endif /* QF_REGS_H */", ""]
    return "\n".join(lines)


GROUPS = [
    (0x000, 0x100, "Host registers"),
    (0x100, 0x400, "Configuration registers (shadow)"),
    (0x400, 0x500, "Channel status registers (c = 0 to 2)"),
    (0x500, 0x600, "Shared status registers"),
    (0x600, 0x1000, "Combiner status registers (c = 0 to 2)"),
]


def rst_tables():
    out = []
    for low, high, title in GROUPS:
        out += ["", ".. list-table:: %s" % title, "   :header-rows: 1", "   :widths: 14 18 20 7 7 12 42", ""]
        out += ["   * - Address", "     - Register", "     - Field", "     - Bits", "     - Access",
                "     - Reset", "     - Meaning"]
        for reg, offset, stride, fields in REGISTERS:
            if not low <= offset < high:
                continue
            address = "0x%03X + 0x%X c" % (offset, stride) if stride else "0x%03X" % offset
            for index, (field, msb, lsb, access, reset, meaning) in enumerate(fields):
                bits = "%d" % lsb if msb == lsb else "%d:%d" % (msb, lsb)
                value = "live" if reset is None else "0x%X" % reset
                out.append("   * - %s" % (address if index == 0 else ""))
                out.append("     - %s" % (reg if index == 0 else ""))
                out += ["     - %s" % field, "     - %s" % bits, "     - %s" % access, "     - %s" % value,
                        "     - %s" % meaning]
    return "\n".join(line.rstrip() for line in out) + "\n"


def check():
    addresses = {}
    for reg, offset, stride, fields in REGISTERS:
        for copy in range(CHANNELS if stride else 1):
            address = offset + stride * copy
            if address in addresses:
                sys.exit("regmap: %s and %s share the address 0x%03X" % (addresses[address], reg, address))
            addresses[address] = reg
        used = 0
        for field, msb, lsb, _, reset, _ in fields:
            width = msb - lsb + 1
            mask = ((1 << width) - 1) << lsb
            if used & mask or msb > 31 or lsb > msb:
                sys.exit("regmap: field %s.%s overlaps or overflows" % (reg, field))
            if reset is not None and reset >> width:
                sys.exit("regmap: reset of %s.%s does not fit" % (reg, field))
            used |= mask
        if offset % 4:
            sys.exit("regmap: %s is not word aligned" % reg)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--header", help="write the C header here")
    parser.add_argument("--rst", help="write the register tables here")
    args = parser.parse_args()
    REGISTERS[:] = resolve_resets()
    check()
    if args.header:
        with open(args.header, "w") as handle:
            handle.write(header())
        print("regmap: wrote %s" % args.header)
    if args.rst:
        with open(args.rst, "w") as handle:
            handle.write(rst_tables())
        print("regmap: wrote %s" % args.rst)


if __name__ == "__main__":
    main()
