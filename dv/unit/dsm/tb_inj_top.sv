// Injector under test

module tb_inj_top
  import qf_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic          [           11:0] ramp_step_i,
    input  logic          [            7:0] abort_hold_i,
    input  logic          [            3:0] repeat_count_i,
    input  logic          [           15:0] quiet_time_i,
    input  qf_chan_mask_t                   chan_enable_i,
    input  logic                            request_i,
    input  logic          [NumChannels-1:0] level_valid_i,
    input  logic          [NumChannels-1:0] level_above_entry_i,
    input  logic          [NumChannels-1:0] level_below_exit_i,
    input  logic                            result_valid_i,
    input  logic                            result_accepted_i,
    input  logic                            result_selftest_i,
    input  qf_chan_mask_t                   result_expect_match_i,
    input  qf_chan_mask_t                   result_combined_i,
    output logic                            active_o,
    output logic                            dac_en_o,
    output logic          [   DacUnits-1:0] dac_unit_o,
    output logic          [            2:0] state_o,
    output logic                            pending_o,
    output logic                            ev_done_o,
    output logic                            ev_abort_o,
    output qf_chan_mask_t                   last_pass_o,
    output qf_chan_mask_t                   last_fail_o
);

  qf_inj_cfg_t cfg;
  qf_env_level_t [NumChannels-1:0] level;
  qf_expect_read_t expect_read;
  qf_vote_result_t result;
  qf_inj_status_t status;
  logic [WordWidth-1:0] expect_data;

  // Reset configuration with the ramp, hold and length under test
  always_comb begin
    cfg = CfgReset.inj;
    cfg.ramp_step = ramp_step_i;
    cfg.abort_hold = abort_hold_i;
    cfg.repeat_count = repeat_count_i;
    cfg.quiet_time = quiet_time_i;
    for (int c = 0; c < NumChannels; c++) begin
      level[c].valid = level_valid_i[c];
      level[c].above_entry = level_above_entry_i[c];
      level[c].below_exit = level_below_exit_i[c];
    end
  end

  assign expect_read = '0;

  // Vote outcome with only the fields the injector reads
  always_comb begin
    result = '0;
    result.valid = result_valid_i;
    result.accepted = result_accepted_i;
    result.selftest = result_selftest_i;
    result.expect_match = result_expect_match_i;
    result.combined = result_combined_i;
  end

  qf_selftest_injector u_injector (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg),
      .chan_enable_i   (chan_enable_i),
      .request_i       (request_i),
      .level_i         (level),
      .expect_read_i   (expect_read),
      .expect_data_o   (expect_data),
      .result_i        (result),
      .active_o        (active_o),
      .dac_en_o        (dac_en_o),
      .dac_unit_o      (dac_unit_o),
      .framer_restart_o(),
      .loop_restart_o  (),
      .status_o        (status)
  );

  assign state_o = status.state;
  assign pending_o = status.pending;
  assign ev_done_o = status.ev_done;
  assign ev_abort_o = status.ev_abort;
  assign last_pass_o = status.last_pass;
  assign last_fail_o = status.last_fail;

endmodule
