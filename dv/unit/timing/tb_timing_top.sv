// Symbol timing under test

module tb_timing_top
  import qf_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               restart_i,
    input  logic               carrier_lock_i,
    input  logic        [ 4:0] kp_acq_shift_i,
    input  logic        [ 4:0] ki_acq_shift_i,
    input  logic        [ 4:0] kp_trk_shift_i,
    input  logic        [ 4:0] ki_trk_shift_i,
    input  logic        [ 3:0] step_shift_i,
    input  logic        [ 7:0] window_half_i,
    input  logic        [ 5:0] hist_crossings_i,
    input  logic        [ 3:0] quality_window_log2_i,
    input  logic        [15:0] lock_thresh_i,
    input  logic        [ 7:0] lock_hold_i,
    input  logic        [ 7:0] gear_hold_i,
    input  logic        [ 3:0] watch_log2_i,
    input  logic        [ 7:0] watch_margin_i,
    input  logic        [15:0] analog_delay_i,
    input  logic        [15:0] phase_delay_i,
    input  logic        [15:0] crossing_offset_i,
    input  qf_time_t           time_i,
    input  logic               ref_valid_i,
    input  logic signed [15:0] ref_i_i,
    input  logic signed [15:0] ref_q_i,
    input  logic        [15:0] ref_phase_i,
    output logic               bit_valid_o,
    output logic               bit_locked_o,
    output logic signed [15:0] bit_level_o,
    output qf_time_t           bit_stamp_o,
    output logic               lock_o,
    output logic               tracking_o,
    output logic        [15:0] quality_o,
    output logic        [15:0] lock_loss_count_o,
    output logic        [15:0] watch_count_o,
    output logic               ev_lock_loss_o,
    output logic               slaved_o,
    output logic               window_divide_o,
    output logic               coarse_valid_o,
    output logic signed [14:0] coarse_error_o,
    output logic        [31:0] lat_front_end_o,
    output logic        [31:0] lat_carrier_o,
    output logic        [31:0] lat_boundary_o,
    output logic        [31:0] fir_taps_o
);

  qf_st_cfg_t cfg;
  qf_chan_cfg_t chan_cfg;
  qf_ref_iq_t ref_sample;
  qf_bit_t bit_out;
  qf_st_status_t status;

  assign cfg = '{
          kp_acq_shift: kp_acq_shift_i,
          ki_acq_shift: ki_acq_shift_i,
          kp_trk_shift: kp_trk_shift_i,
          ki_trk_shift: ki_trk_shift_i,
          step_shift: step_shift_i,
          window_half: window_half_i,
          hist_crossings: hist_crossings_i,
          quality_window_log2: quality_window_log2_i,
          lock_thresh: lock_thresh_i,
          lock_hold: lock_hold_i,
          gear_hold: gear_hold_i,
          acquire_shift: CfgReset.st.acquire_shift,
          acquire_thresh: CfgReset.st.acquire_thresh,
          exit_window_log2: CfgReset.st.exit_window_log2,
          exit_far: CfgReset.st.exit_far,
          exit_thresh: CfgReset.st.exit_thresh,
          exit_hold: CfgReset.st.exit_hold,
          reacquire_thresh: CfgReset.st.reacquire_thresh,
          confirm_window_log2: CfgReset.st.confirm_window_log2,
          move_window_log2: CfgReset.st.move_window_log2,
          move_margin: CfgReset.st.move_margin,
          watch_log2: watch_log2_i,
          watch_margin: watch_margin_i
      };
  assign chan_cfg = '{
          gain: 16'h0100,
          analog_delay: analog_delay_i,
          phase_delay: phase_delay_i,
          crossing_offset: crossing_offset_i
      };
  assign ref_sample = '{valid: ref_valid_i, i: ref_i_i, q: ref_q_i, phase: ref_phase_i};

  qf_symbol_timing u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .restart_i     (restart_i),
      .carrier_lock_i(carrier_lock_i),
      .cfg_i         (cfg),
      .chan_cfg_i    (chan_cfg),
      .time_i        (time_i),
      .ref_i         (ref_sample),
      .bit_o         (bit_out),
      .status_o      (status)
  );

  assign bit_valid_o = bit_out.valid;
  assign bit_locked_o = bit_out.locked;
  assign bit_level_o = bit_out.level;
  assign bit_stamp_o = bit_out.stamp;
  assign lock_o = status.lock;
  assign tracking_o = status.tracking;
  assign quality_o = status.quality;
  assign lock_loss_count_o = status.lock_loss_count;
  assign watch_count_o = status.watch_count;
  assign ev_lock_loss_o = status.ev_lock_loss;
  assign slaved_o = u_dut.u_strobe.slaved_q;

  // Expose the start of each quality window's division
  assign window_divide_o = u_dut.u_quality.divide_start_q;

  // Expose the distance between the crossing estimate and the chosen candidate
  assign coarse_valid_o = u_dut.u_refine.stage_q[3];
  assign coarse_error_o = u_dut.u_refine.grid_q - u_dut.u_refine.coarse_pos_q[14:0];

  assign lat_front_end_o = LatFrontEnd;
  assign lat_carrier_o = LatCarrier;
  assign lat_boundary_o = LatBoundary;
  assign fir_taps_o = FirTaps;

endmodule
