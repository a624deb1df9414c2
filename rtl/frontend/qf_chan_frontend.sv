// Channel front end

module qf_chan_frontend
  import qf_pkg::*;
#(
    parameter type cfg_t = qf_pkg::qf_fe_cfg_t,
    parameter type chan_cfg_t = qf_pkg::qf_chan_cfg_t,
    parameter type iq_t = qf_pkg::qf_iq_t,
    parameter type status_t = qf_pkg::qf_fe_status_t
) (
    input  logic                     clk_i,
    // Assertions read the reset in disable iff, which is not a second reset path
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  cfg_t                     cfg_i,
    // Only the gain is used here, the delays serve later stages
    /* verilator lint_off UNUSEDSIGNAL */
    input  chan_cfg_t                chan_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     adc_strobe_i,
    input  logic      [AdcWidth-1:0] adc_data_i,
    output iq_t                      iq_o,
    output status_t                  status_o
);

  localparam int unsigned PhaseWidth = 3;

  logic sample_valid;
  logic signed [AdcWidth-1:0] sample;
  logic [PhaseWidth-1:0] sample_phase;
  logic early;
  logic [15:0] early_count;

  logic [AdcWidth-1:0] stuck_mask;
  logic frozen;
  logic clip_fault;
  logic [15:0] clip_count;
  logic window_fault;

  logic corrected_valid;
  logic signed [IqWidth-1:0] corrected;
  logic [PhaseWidth-1:0] corrected_phase;

  logic mixed_valid;
  logic signed [IqWidth-1:0] mixed_i;
  logic signed [IqWidth-1:0] mixed_q;
  logic [1:0] mixed_phase;

  logic [15:0] sat_count;

  // Capture and strobe check
  qf_fe_capture u_capture (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .adc_strobe_i  (adc_strobe_i),
      .adc_data_i    (adc_data_i),
      .sample_valid_o(sample_valid),
      .sample_o      (sample),
      .sample_phase_o(sample_phase),
      .early_o       (early),
      .early_count_o (early_count)
  );

  // ADC health
  qf_fe_adc_monitor u_monitor (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clip_limit_i  (cfg_i.clip_limit),
      .sample_valid_i(sample_valid),
      .sample_i      (sample),
      .stuck_mask_o  (stuck_mask),
      .frozen_o      (frozen),
      .clip_fault_o  (clip_fault),
      .clip_count_o  (clip_count),
      .fault_event_o (window_fault)
  );

  // DC removal and mixing
  qf_fe_dc_remove u_dc_remove (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dc_shift_i    (cfg_i.dc_shift),
      .sample_valid_i(sample_valid),
      .sample_i      (sample),
      .sample_phase_i(sample_phase),
      .out_valid_o   (corrected_valid),
      .out_o         (corrected),
      .out_phase_o   (corrected_phase)
  );

  qf_fe_mixer u_mixer (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (corrected_valid),
      .in_i       (corrected),
      .in_phase_i (corrected_phase),
      .out_valid_o(mixed_valid),
      .out_i_o    (mixed_i),
      .out_q_o    (mixed_q),
      .out_phase_o(mixed_phase)
  );

  // Decimation filter and gain
  qf_fe_fir #(
      .iq_t(iq_t)
  ) u_fir (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .gain_i     (chan_cfg_i.gain),
      .in_valid_i (mixed_valid),
      .in_i_i     (mixed_i),
      .in_q_i     (mixed_q),
      .in_phase_i (mixed_phase),
      .iq_o       (iq_o),
      .sat_count_o(sat_count)
  );

  // Status
  always_comb begin
    status_o = '0;
    status_o.strobe_early_count = early_count;
    status_o.stuck_mask = stuck_mask;
    status_o.frozen = frozen;
    status_o.clip_fault = clip_fault;
    status_o.clip_count = clip_count;
    status_o.sat_count = sat_count;
    status_o.ev_fault = early || window_fault;
  end

  // Fixed latency, one output for every fourth sample
  localparam int unsigned ExpectDepth = LatFrontEnd - 1;

  logic [ExpectDepth-1:0] expect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
    end else begin
      expect_q <= {expect_q[ExpectDepth-2:0], sample_valid && sample_phase[1:0] == 2'd3};
    end
  end

  a_output_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expect_q[ExpectDepth-1] |-> iq_o.valid);

  // The long $past is a 14-bit shift register in simulation only
  /* verilator lint_off TICKCOUNT */
  a_output_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) iq_o.valid |-> $past(
      sample_valid && sample_phase[1:0] == 2'd3, LatFrontEnd - 1
  ));
  /* verilator lint_on TICKCOUNT */

endmodule
