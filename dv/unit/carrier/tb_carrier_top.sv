// Carrier recovery under test

module tb_carrier_top
  import qf_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        restart_i,
    input  logic [ 4:0] kp_acq_shift_i,
    input  logic [ 4:0] ki_acq_shift_i,
    input  logic [ 4:0] kp_trk_shift_i,
    input  logic [ 4:0] ki_trk_shift_i,
    input  logic [ 3:0] lock_window_log2_i,
    input  logic [15:0] lock_enter_thresh_i,
    input  logic [15:0] lock_exit_thresh_i,
    input  logic [ 7:0] lock_enter_hold_i,
    input  logic [ 7:0] lock_exit_hold_i,
    input  logic [ 7:0] gear_hold_i,
    input  logic [ 3:0] slip_window_log2_i,
    input  logic [31:0] freq_clamp_i,
    input  logic [ 7:0] slip_thresh_i,
    input  logic [ 7:0] slip_snr_floor_i,
    input  logic        bit_strobe_i,
    input  logic        bit_lock_i,
    input  logic        iq_valid_i,
    input  logic [15:0] iq_i_i,
    input  logic [15:0] iq_q_i,
    output logic        ref_valid_o,
    output logic [15:0] ref_i_o,
    output logic [15:0] ref_q_o,
    output logic [15:0] ref_phase_o,
    output logic        lock_o,
    output logic        tracking_o,
    output logic [15:0] lock_metric_o,
    output logic [31:0] freq_estimate_o,
    output logic [15:0] lock_loss_count_o,
    output logic [15:0] slip_count_o,
    output logic        ev_lock_loss_o,
    output logic        ev_slip_o
);

  qf_cr_cfg_t    cfg;
  qf_iq_t        iq;
  qf_ref_iq_t    ref_iq;
  qf_cr_status_t status;

  assign cfg.kp_acq_shift = kp_acq_shift_i;
  assign cfg.ki_acq_shift = ki_acq_shift_i;
  assign cfg.kp_trk_shift = kp_trk_shift_i;
  assign cfg.ki_trk_shift = ki_trk_shift_i;
  assign cfg.lock_window_log2 = lock_window_log2_i;
  assign cfg.lock_enter_thresh = lock_enter_thresh_i;
  assign cfg.lock_exit_thresh = lock_exit_thresh_i;
  assign cfg.lock_enter_hold = lock_enter_hold_i;
  assign cfg.lock_exit_hold = lock_exit_hold_i;
  assign cfg.gear_hold = gear_hold_i;
  assign cfg.slip_window_log2 = slip_window_log2_i;
  assign cfg.freq_clamp = freq_clamp_i;
  assign cfg.slip_thresh = slip_thresh_i;
  assign cfg.slip_snr_floor = slip_snr_floor_i;

  assign iq.valid = iq_valid_i;
  assign iq.i = iq_i_i;
  assign iq.q = iq_q_i;

  qf_carrier_recovery u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .restart_i   (restart_i),
      .cfg_i       (cfg),
      .iq_i        (iq),
      .bit_strobe_i(bit_strobe_i),
      .bit_lock_i  (bit_lock_i),
      .ref_o       (ref_iq),
      .status_o    (status)
  );

  assign ref_valid_o = ref_iq.valid;
  assign ref_i_o = ref_iq.i;
  assign ref_q_o = ref_iq.q;
  assign ref_phase_o = ref_iq.phase;
  assign lock_o = status.lock;
  assign tracking_o = status.tracking;
  assign lock_metric_o = status.lock_metric;
  assign freq_estimate_o = status.freq_estimate;
  assign lock_loss_count_o = status.lock_loss_count;
  assign slip_count_o = status.slip_count;
  assign ev_lock_loss_o = status.ev_lock_loss;
  assign ev_slip_o = status.ev_slip;

endmodule
