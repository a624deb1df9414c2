// Channel front end under test

module tb_frontend_top
  import qf_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic        [         3:0] dc_shift_i,
    input  logic        [        11:0] clip_limit_i,
    input  logic        [        15:0] gain_i,
    input  logic                       adc_strobe_i,
    input  logic        [AdcWidth-1:0] adc_data_i,
    output logic                       iq_valid_o,
    output logic signed [ IqWidth-1:0] iq_i_o,
    output logic signed [ IqWidth-1:0] iq_q_o,
    output logic        [        15:0] strobe_early_count_o,
    output logic        [AdcWidth-1:0] stuck_mask_o,
    output logic                       frozen_o,
    output logic                       clip_fault_o,
    output logic        [        15:0] clip_count_o,
    output logic        [        15:0] sat_count_o,
    output logic                       ev_fault_o
);

  qf_fe_cfg_t cfg;
  qf_chan_cfg_t chan_cfg;
  qf_iq_t iq;
  qf_fe_status_t status;

  always_comb begin
    cfg = '0;
    cfg.dc_shift = dc_shift_i;
    cfg.clip_limit = clip_limit_i;
    chan_cfg = ChanCfgReset;
    chan_cfg.gain = gain_i;
  end

  qf_chan_frontend u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg_i       (cfg),
      .chan_cfg_i  (chan_cfg),
      .adc_strobe_i(adc_strobe_i),
      .adc_data_i  (adc_data_i),
      .iq_o        (iq),
      .status_o    (status)
  );

  assign iq_valid_o = iq.valid;
  assign iq_i_o = iq.i;
  assign iq_q_o = iq.q;
  assign strobe_early_count_o = status.strobe_early_count;
  assign stuck_mask_o = status.stuck_mask;
  assign frozen_o = status.frozen;
  assign clip_fault_o = status.clip_fault;
  assign clip_count_o = status.clip_count;
  assign sat_count_o = status.sat_count;
  assign ev_fault_o = status.ev_fault;

endmodule
