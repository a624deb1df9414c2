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

  qf_st_cfg_t cfg;
  qf_chan_cfg_t chan_cfg;
  qf_ref_iq_t ref_sample;
  qf_bit_t bit_out;
  qf_st_status_t status;

  // Take the reset settings
  assign cfg = CfgReset.st;
  assign chan_cfg = ChanCfgReset;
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
  assign bit_level_o = bit_out.level;
  assign bit_stamp_o = bit_out.stamp;
  assign bit_locked_o = bit_out.locked;
  assign lock_o = status.lock;
  assign quality_o = status.quality;
  assign slaved_o = u_dut.u_strobe.slaved_q;

  // Expose the start of each quality window's division
  assign window_divide_o = u_dut.u_quality.divide_start_q;

  assign lat_front_end_o = LatFrontEnd;
  assign lat_carrier_o = LatCarrier;
  assign lat_boundary_o = LatBoundary;
  assign fir_taps_o = FirTaps;

endmodule
