// Framer under test

module tb_framer_top
  import qf_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             restart_i,
    input  logic     [                  3:0] watch_log2_i,
    input  logic     [   CombDepthWidth-1:0] comb_depth_cfg_i,
    input  logic     [CombDistanceWidth-1:0] comb_distance_cfg_i,
    input  logic                             bit_valid_i,
    input  logic     [        SoftWidth-1:0] bit_level_i,
    input  qf_time_t                         bit_stamp_i,
    input  logic                             bit_locked_i,
    input  logic                             comb_valid_i,
    input  logic                             comb_bit_i,
    input  logic     [   CombDepthWidth-1:0] comb_depth_i,
    input  logic                             comb_voided_i,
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
    output logic                             ctl_start_o,
    output logic                             ctl_coasted_o,
    output logic                             ctl_same_phase_o,
    output logic                             ctl_drop_o,
    output logic                             ctl_finish_o,
    output logic                             ctl_combined_o,
    output logic                             ctl_content_o,
    output logic     [                  1:0] state_o,
    output logic     [                 15:0] sync_count_o,
    output logic     [                 15:0] crc_ok_count_o,
    output logic     [                 15:0] crc_fail_count_o,
    output logic     [                 15:0] repeat_count_o,
    output logic                             ev_crc_fail_o,
    output logic     [                 15:0] timeout_count_o
);

  qf_bit_t bit_in;
  qf_comb_bit_t comb_in;
  qf_comb_cfg_t comb_cfg;
  qf_bank_read_t read;
  qf_frame_done_t done;
  qf_comb_ctl_t comb_ctl;
  qf_fr_status_t status;

  assign bit_in.valid = bit_valid_i;
  assign bit_in.level = bit_level_i;
  assign bit_in.stamp = bit_stamp_i;
  assign bit_in.locked = bit_locked_i;
  assign comb_in.valid = comb_valid_i;
  assign comb_in.bit_value = comb_bit_i;
  assign comb_in.depth = comb_depth_i;
  assign comb_in.voided = comb_voided_i;
  assign comb_cfg.depth = comb_depth_cfg_i;
  assign comb_cfg.distance = comb_distance_cfg_i;
  assign comb_cfg.step_thresh = 5'd12;
  assign read.enable = read_enable_i;
  assign read.bank = read_bank_i;
  assign read.word = read_word_i;

  qf_framer u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .restart_i   (restart_i),
      .watch_log2_i(watch_log2_i),
      .comb_cfg_i  (comb_cfg),
      .bit_i       (bit_in),
      .comb_i      (comb_in),
      .hold_i      (hold_i),
      .read_i      (read),
      .read_data_o (read_data_o),
      .done_o      (done),
      .comb_ctl_o  (comb_ctl),
      .status_o    (status)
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
  assign ctl_start_o = comb_ctl.start;
  assign ctl_coasted_o = comb_ctl.coasted;
  assign ctl_same_phase_o = comb_ctl.same_phase;
  assign ctl_drop_o = comb_ctl.drop;
  assign ctl_finish_o = comb_ctl.finish;
  assign ctl_combined_o = comb_ctl.combined;
  assign ctl_content_o = comb_ctl.content;
  assign state_o = status.state;
  assign sync_count_o = status.sync_count;
  assign crc_ok_count_o = status.crc_ok_count;
  assign crc_fail_count_o = status.crc_fail_count;
  assign repeat_count_o = status.repeat_count;
  assign ev_crc_fail_o = status.ev_crc_fail;
  assign timeout_count_o = status.timeout_count;

endmodule
