// Framer and combiner of one channel under test

module tb_comb_chain_top
  import qf_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             framer_restart_i,
    input  logic                             loop_restart_i,
    input  logic                             apply_i,
    input  logic     [   CombDepthWidth-1:0] cfg_depth_i,
    input  logic     [CombDistanceWidth-1:0] cfg_distance_i,
    input  logic     [                  4:0] cfg_step_thresh_i,
    input  logic     [                  3:0] watch_log2_i,
    input  logic                             carrier_lock_i,
    input  logic                             timing_lock_i,
    input  logic                             open_i,
    input  logic                             bit_valid_i,
    input  logic     [        SoftWidth-1:0] bit_level_i,
    input  qf_time_t                         bit_stamp_i,
    input  logic                             bit_locked_i,
    input  logic     [         NumBanks-1:0] hold_i,
    input  logic                             read_enable_i,
    input  logic     [        BankWidth-1:0] read_bank_i,
    input  logic     [BankWordAddrWidth-1:0] read_word_i,
    output logic     [        WordWidth-1:0] read_data_o,
    output logic                             done_valid_o,
    output logic     [   CombDepthWidth-1:0] done_depth_o,
    output logic     [        BankWidth-1:0] done_bank_o,
    output logic                             done_crc_ok_o,
    output logic                             done_repeat_match_o,
    output logic     [                  1:0] done_sync_errors_o,
    output logic     [                 15:0] done_quality_o,
    output qf_time_t                         done_stamp_o,
    output logic                             done_stamp_locked_o,
    output logic                             done_stamp_held_o,
    output logic     [                  1:0] state_o,
    output logic     [                 15:0] sync_count_o,
    output logic     [                 15:0] crc_ok_count_o,
    output logic     [                 15:0] crc_fail_count_o,
    output logic     [                 15:0] repeat_count_o,
    output logic                             ev_crc_fail_o,
    output logic     [                 15:0] timeout_count_o,
    output logic                             ctl_start_o,
    output logic                             ctl_coasted_o,
    output logic                             ctl_same_phase_o,
    output logic                             ctl_drop_o,
    output logic                             ctl_finish_o,
    output logic                             ctl_combined_o,
    output logic                             ctl_content_o,
    output logic                             comb_valid_o,
    output logic                             comb_bit_o,
    output logic     [   CombDepthWidth-1:0] comb_depth_o,
    output logic                             comb_voided_o,
    output logic     [   CombDepthWidth-1:0] acc_depth_o,
    output logic                             flip_o,
    output logic     [                 15:0] combined_count_o,
    output logic     [                 15:0] step_count_o,
    output logic     [                 15:0] correct_count_o,
    output logic     [    CombCauses*16-1:0] restart_count_o
);

  qf_comb_cfg_t cfg;
  qf_bit_t bit_in;
  qf_bank_read_t read;
  qf_frame_done_t done;
  qf_fr_status_t frame_status;
  qf_comb_ctl_t ctl;
  qf_comb_bit_t comb;
  qf_comb_status_t comb_status;

  assign cfg.depth = cfg_depth_i;
  assign cfg.distance = cfg_distance_i;
  assign cfg.step_thresh = cfg_step_thresh_i;
  assign bit_in.valid = bit_valid_i;
  assign bit_in.level = bit_level_i;
  assign bit_in.stamp = bit_stamp_i;
  assign bit_in.locked = bit_locked_i;
  assign read.enable = read_enable_i;
  assign read.bank = read_bank_i;
  assign read.word = read_word_i;

  qf_framer u_framer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .restart_i   (framer_restart_i),
      .watch_log2_i(watch_log2_i),
      .comb_cfg_i  (cfg),
      .bit_i       (bit_in),
      .comb_i      (comb),
      .hold_i      (hold_i),
      .read_i      (read),
      .read_data_o (read_data_o),
      .done_o      (done),
      .comb_ctl_o  (ctl),
      .status_o    (frame_status)
  );

  qf_combiner u_combiner (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg),
      .restart_i     (loop_restart_i),
      .apply_i       (apply_i),
      .carrier_lock_i(carrier_lock_i),
      .timing_lock_i (timing_lock_i),
      .open_i        (open_i),
      .bit_i         (bit_in),
      .ctl_i         (ctl),
      .comb_o        (comb),
      .status_o      (comb_status)
  );

  assign done_valid_o = done.valid;
  assign done_depth_o = done.depth;
  assign done_bank_o = done.bank;
  assign done_crc_ok_o = done.crc_ok;
  assign done_repeat_match_o = done.repeat_match;
  assign done_sync_errors_o = done.sync_errors;
  assign done_quality_o = done.quality;
  assign done_stamp_o = done.stamp;
  assign done_stamp_locked_o = done.stamp_locked;
  assign done_stamp_held_o = done.stamp_held;
  assign state_o = frame_status.state;
  assign sync_count_o = frame_status.sync_count;
  assign crc_ok_count_o = frame_status.crc_ok_count;
  assign crc_fail_count_o = frame_status.crc_fail_count;
  assign repeat_count_o = frame_status.repeat_count;
  assign ev_crc_fail_o = frame_status.ev_crc_fail;
  assign timeout_count_o = frame_status.timeout_count;
  assign ctl_start_o = ctl.start;
  assign ctl_coasted_o = ctl.coasted;
  assign ctl_same_phase_o = ctl.same_phase;
  assign ctl_drop_o = ctl.drop;
  assign ctl_finish_o = ctl.finish;
  assign ctl_combined_o = ctl.combined;
  assign ctl_content_o = ctl.content;
  assign comb_valid_o = comb.valid;
  assign comb_bit_o = comb.bit_value;
  assign comb_depth_o = comb.depth;
  assign comb_voided_o = comb.voided;
  assign acc_depth_o = comb_status.depth;
  assign flip_o = comb_status.flip;
  assign combined_count_o = comb_status.combined_count;
  assign step_count_o = comb_status.step_count;
  assign correct_count_o = comb_status.correct_count;
  assign restart_count_o = comb_status.restart_count;

endmodule
