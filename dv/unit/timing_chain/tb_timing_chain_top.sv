// Channel chain to symbol timing

module tb_timing_chain_top
  import qf_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        adc_strobe_i,
    input  logic        [ AdcWidth-1:0] adc_data_i,
    input  qf_time_t                    time_i,
    input  logic        [         15:0] analog_delay_i,
    input  logic        [         15:0] phase_delay_i,
    input  logic        [         15:0] crossing_offset_i,
    input  logic        [          3:0] step_shift_i,
    output logic                        bit_valid_o,
    output logic                        bit_locked_o,
    output logic        [SoftWidth-1:0] bit_level_o,
    output qf_time_t                    bit_stamp_o,
    output logic                        comp_valid_o,
    output qf_time_t                    comp_stamp_o,
    output logic        [SoftWidth-1:0] comp_level_o,
    output logic                        comp_locked_o,
    output logic                        st_lock_o,
    output logic                        st_slaved_o,
    output logic                        st_moved_o,
    output logic        [         15:0] st_quality_o,
    output logic        [         15:0] st_watch_count_o,
    output logic                        cr_lock_o,
    output logic                        ref_valid_o,
    output logic        [         15:0] ref_phase_o,
    output logic                        coarse_valid_o,
    output logic signed [         14:0] coarse_error_o,
    output logic                        average_valid_o,
    output logic signed [         14:0] average_error_o,
    output logic        [         31:0] lat_boundary_o
);

  qf_chan_cfg_t chan_cfg;
  qf_st_cfg_t st_cfg;
  qf_iq_t fe_iq;
  qf_ref_iq_t cr_ref;
  qf_bit_t st_bit;
  qf_fe_status_t fe_status;
  qf_cr_status_t cr_status;
  qf_st_status_t st_status;
  logic [SoftWidth:0] comp_payload;

  assign chan_cfg = '{
          gain: ChanCfgReset.gain,
          analog_delay: analog_delay_i,
          phase_delay: phase_delay_i,
          crossing_offset: crossing_offset_i
      };

  always_comb begin
    st_cfg = CfgReset.st;
    st_cfg.step_shift = step_shift_i;
  end

  qf_chan_frontend u_frontend (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (CfgReset.fe),
      .chan_cfg_i  (chan_cfg),
      .adc_strobe_i(adc_strobe_i),
      .adc_data_i  (adc_data_i),
      .iq_o        (fe_iq),
      .status_o    (fe_status)
  );

  qf_carrier_recovery u_carrier (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .restart_i   (1'b0),
      .cfg_i       (CfgReset.cr),
      .iq_i        (fe_iq),
      .bit_strobe_i(st_bit.valid),
      .bit_lock_i  (st_status.lock),
      .ref_o       (cr_ref),
      .status_o    (cr_status)
  );

  qf_symbol_timing u_timing (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .restart_i     (1'b0),
      .carrier_lock_i(cr_status.lock),
      .cfg_i         (st_cfg),
      .chan_cfg_i    (chan_cfg),
      .time_i        (time_i),
      .ref_i         (cr_ref),
      .bit_o         (st_bit),
      .status_o      (st_status)
  );

  // Refer the stamp to the antenna plane
  qf_event_comp #(
      .payload_t  (logic [SoftWidth:0]),
      .PathLatency(LatBoundary)
  ) u_comp (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .analog_delay_i(analog_delay_i),
      .req_valid_i   (st_bit.valid),
      .req_stamp_i   (st_bit.stamp),
      .req_payload_i ({st_bit.locked, st_bit.level}),
      .rsp_valid_o   (comp_valid_o),
      .rsp_stamp_o   (comp_stamp_o),
      .rsp_payload_o (comp_payload)
  );

  assign bit_valid_o = st_bit.valid;
  assign bit_locked_o = st_bit.locked;
  assign bit_level_o = st_bit.level;
  assign bit_stamp_o = st_bit.stamp;
  assign comp_level_o = comp_payload[SoftWidth-1:0];
  assign comp_locked_o = comp_payload[SoftWidth];
  assign st_lock_o = st_status.lock;

  // Expose the slaved strobe and its moves by one candidate
  assign st_slaved_o = u_timing.u_strobe.slaved_q;
  assign st_moved_o = u_timing.u_strobe.move_apply_q != '0 && u_timing.step_q == 5'd7;
  assign st_quality_o = st_status.quality;
  assign st_watch_count_o = st_status.watch_count;
  assign cr_lock_o = cr_status.lock;
  assign ref_valid_o = cr_ref.valid;
  assign ref_phase_o = cr_ref.phase;
  assign lat_boundary_o = LatBoundary;

  // Expose the distance between the shifted crossing estimate and the chosen candidate
  assign coarse_valid_o = u_timing.u_refine.stage_q[3];
  assign coarse_error_o = u_timing.u_refine.grid_q - u_timing.u_refine.coarse_pos_q[14:0];

  // Expose the same distance for the averaged boundary phase that chooses the candidate
  assign average_valid_o = u_timing.u_refine.stage_q[9];
  assign average_error_o = u_timing.u_refine.choice_q;

endmodule
