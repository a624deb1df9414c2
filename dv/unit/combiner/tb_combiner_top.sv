// Combiner under test

module tb_combiner_top
  import qf_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic     [         CombDepthWidth-1:0] cfg_depth_i,
    input  logic     [      CombDistanceWidth-1:0] cfg_distance_i,
    input  logic     [                        4:0] cfg_step_thresh_i,
    input  logic                                   restart_i,
    input  logic                                   apply_i,
    input  logic                                   carrier_lock_i,
    input  logic                                   timing_lock_i,
    input  logic                                   open_i,
    input  logic                                   bit_valid_i,
    input  logic                                   bit_locked_i,
    input  logic     [              SoftWidth-1:0] bit_level_i,
    input  qf_time_t                               bit_stamp_i,
    input  logic                                   ctl_start_i,
    input  logic                                   ctl_coasted_i,
    input  logic                                   ctl_same_phase_i,
    input  logic                                   ctl_drop_i,
    input  logic                                   ctl_finish_i,
    input  logic                                   ctl_combined_i,
    input  logic                                   ctl_content_i,
    output logic                                   comb_valid_o,
    output logic                                   comb_bit_o,
    output logic     [         CombDepthWidth-1:0] comb_depth_o,
    output logic                                   comb_voided_o,
    output logic     [         CombDepthWidth-1:0] depth_o,
    output logic                                   flip_o,
    output logic     [                       15:0] combined_count_o,
    output logic     [                       15:0] step_count_o,
    output logic     [                       15:0] correct_count_o,
    output logic     [          CombCauses*16-1:0] restart_count_o
);

  qf_comb_cfg_t cfg;
  qf_bit_t bit_in;
  qf_comb_ctl_t ctl;
  qf_comb_bit_t comb;
  qf_comb_status_t status;

  assign cfg.depth = cfg_depth_i;
  assign cfg.distance = cfg_distance_i;
  assign cfg.step_thresh = cfg_step_thresh_i;
  assign bit_in.valid = bit_valid_i;
  assign bit_in.locked = bit_locked_i;
  assign bit_in.level = bit_level_i;
  assign bit_in.stamp = bit_stamp_i;
  assign ctl.start = ctl_start_i;
  assign ctl.coasted = ctl_coasted_i;
  assign ctl.same_phase = ctl_same_phase_i;
  assign ctl.drop = ctl_drop_i;
  assign ctl.finish = ctl_finish_i;
  assign ctl.combined = ctl_combined_i;
  assign ctl.content = ctl_content_i;

  qf_combiner u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg),
      .restart_i     (restart_i),
      .apply_i       (apply_i),
      .carrier_lock_i(carrier_lock_i),
      .timing_lock_i (timing_lock_i),
      .open_i        (open_i),
      .bit_i         (bit_in),
      .ctl_i         (ctl),
      .comb_o        (comb),
      .status_o      (status)
  );

  assign comb_valid_o = comb.valid;
  assign comb_bit_o = comb.bit_value;
  assign comb_depth_o = comb.depth;
  assign comb_voided_o = comb.voided;
  assign depth_o = status.depth;
  assign flip_o = status.flip;
  assign combined_count_o = status.combined_count;
  assign step_count_o = status.step_count;
  assign correct_count_o = status.correct_count;
  assign restart_count_o = status.restart_count;

endmodule
