// Symbol timing with the crossing loop free

module tb_timing_preslave_top
  import qf_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               carrier_lock_i,
    input  logic        [ 4:0] kp_acq_shift_i,
    input  logic        [ 4:0] kp_trk_shift_i,
    input  logic        [ 7:0] window_half_i,
    input  qf_time_t           time_i,
    input  logic               ref_valid_i,
    input  logic signed [15:0] ref_i_i,
    input  logic signed [15:0] ref_q_i,
    input  logic        [15:0] ref_phase_i,
    output logic               bit_valid_o,
    output logic               bit_locked_o,
    output logic signed [15:0] bit_level_o,
    output logic               lock_o,
    output logic               tracking_o,
    output logic        [15:0] quality_o,
    output logic        [15:0] lock_loss_count_o,
    output logic               ev_lock_loss_o
);

  qf_st_cfg_t cfg;
  qf_ref_iq_t ref_sample;
  qf_bit_t bit_out;
  qf_st_status_t status;

  // Take the reset settings with the loop gains and window of the case
  always_comb begin
    cfg = CfgReset.st;
    cfg.kp_acq_shift = kp_acq_shift_i;
    cfg.kp_trk_shift = kp_trk_shift_i;
    cfg.window_half = window_half_i;
  end

  assign ref_sample = '{valid: ref_valid_i, i: ref_i_i, q: ref_q_i, phase: ref_phase_i};

  qf_symbol_timing u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .restart_i     (1'b0),
      .carrier_lock_i(carrier_lock_i),
      .cfg_i         (cfg),
      .chan_cfg_i    (ChanCfgReset),
      .time_i        (time_i),
      .ref_i         (ref_sample),
      .bit_o         (bit_out),
      .status_o      (status)
  );

  assign bit_valid_o = bit_out.valid;
  assign bit_locked_o = bit_out.locked;
  assign bit_level_o = bit_out.level;
  assign lock_o = status.lock;
  assign tracking_o = status.tracking;
  assign quality_o = status.quality;
  assign lock_loss_count_o = status.lock_loss_count;
  assign ev_lock_loss_o = status.ev_lock_loss;

endmodule
