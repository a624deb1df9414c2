// Symbol timing with default settings

module tb_timing_reset_top
  import qf_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               restart_i,
    input  logic               carrier_lock_i,
    input  qf_time_t           time_i,
    input  logic               ref_valid_i,
    input  logic signed [15:0] ref_i_i,
    input  logic signed [15:0] ref_q_i,
    input  logic        [15:0] ref_phase_i,
    output logic               bit_valid_o,
    output logic signed [15:0] bit_level_o,
    output qf_time_t           bit_stamp_o,
    output logic               bit_locked_o,
    output logic               lock_o,
    output logic        [15:0] quality_o,
    output logic               slaved_o,
    output logic               window_divide_o,
    output logic        [31:0] lat_front_end_o,
    output logic        [31:0] lat_carrier_o,
    output logic        [31:0] lat_boundary_o,
    output logic        [31:0] fir_taps_o
);

  // Take the reset settings
  tb_timing_top u_timing (
      .kp_acq_shift_i       (CfgReset.st.kp_acq_shift),
      .ki_acq_shift_i       (CfgReset.st.ki_acq_shift),
      .kp_trk_shift_i       (CfgReset.st.kp_trk_shift),
      .ki_trk_shift_i       (CfgReset.st.ki_trk_shift),
      .step_shift_i         (CfgReset.st.step_shift),
      .window_half_i        (CfgReset.st.window_half),
      .hist_crossings_i     (CfgReset.st.hist_crossings),
      .quality_window_log2_i(CfgReset.st.quality_window_log2),
      .lock_thresh_i        (CfgReset.st.lock_thresh),
      .lock_hold_i          (CfgReset.st.lock_hold),
      .gear_hold_i          (CfgReset.st.gear_hold),
      .watch_log2_i         (CfgReset.st.watch_log2),
      .watch_margin_i       (CfgReset.st.watch_margin),
      .analog_delay_i       (ChanCfgReset.analog_delay),
      .phase_delay_i        (ChanCfgReset.phase_delay),
      .crossing_offset_i    (ChanCfgReset.crossing_offset),
      .tracking_o           (),
      .lock_loss_count_o    (),
      .watch_count_o        (),
      .ev_lock_loss_o       (),
      .coarse_valid_o       (),
      .coarse_error_o       (),
      .*
  );

endmodule
