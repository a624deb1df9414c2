// Safety monitor under test

module tb_monitor_top
  import qf_pkg::*;
(
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic          [               7:0] adc_limit_i,
    input  logic          [               7:0] lock_limit_i,
    input  logic          [               7:0] crc_limit_i,
    input  logic          [               7:0] missing_limit_i,
    input  logic          [               7:0] stamp_limit_i,
    input  logic          [              15:0] leak_period_i,
    input  logic          [               7:0] leak_telegrams_i,
    input  logic          [              23:0] watchdog_time_i,
    input  logic          [              31:0] spread_limit_i,
    input  logic          [              31:0] overdue_time_i,
    input  logic          [    FaultWidth-1:0] safe_mask_i,
    input  qf_chan_mask_t                      chan_enable_i,
    input  logic          [   NumChannels-1:0] fe_ev_fault_i,
    input  logic          [   NumChannels-1:0] fe_frozen_i,
    input  logic          [   NumChannels-1:0] fe_clip_fault_i,
    input  logic          [12*NumChannels-1:0] fe_stuck_mask_i,
    input  logic          [16*NumChannels-1:0] fe_strobe_early_i,
    input  logic          [   NumChannels-1:0] cr_lock_i,
    input  logic          [   NumChannels-1:0] cr_ev_lock_loss_i,
    input  logic          [   NumChannels-1:0] cr_ev_slip_i,
    input  logic          [   NumChannels-1:0] st_lock_i,
    input  logic          [   NumChannels-1:0] st_ev_lock_loss_i,
    input  qf_chan_mask_t                      chan_open_i,
    input  logic                               passage_active_i,
    input  logic          [   NumChannels-1:0] pass_valid_i,
    input  logic          [ 2*NumChannels-1:0] pass_kind_i,
    input  logic          [   NumChannels-1:0] pass_centre_valid_i,
    input  qf_time_t                           pass_stamp0_i,
    input  qf_time_t                           pass_stamp1_i,
    input  qf_time_t                           pass_stamp2_i,
    input  logic                               result_valid_i,
    input  qf_chan_mask_t                      result_combined_i,
    input  logic                               result_conflict_i,
    input  logic                               result_accepted_i,
    input  logic                               result_selftest_i,
    input  qf_chan_mask_t                      result_eligible_i,
    input  qf_chan_mask_t                      result_joined_i,
    input  qf_chan_mask_t                      result_member_i,
    input  qf_chan_mask_t                      result_crc_ok_i,
    input  qf_chan_mask_t                      result_agree_i,
    input  qf_chan_mask_t                      result_expect_match_i,
    input  qf_chan_mask_t                      result_stamp_apart_i,
    input  logic                               result_stamp_untrusted_i,
    input  logic                               selftest_outside_i,
    input  logic                               inj_active_i,
    input  logic                               inj_ev_done_i,
    input  logic                               inj_ev_abort_i,
    input  logic                               inj_last_aborted_i,
    input  qf_chan_mask_t                      inj_last_pass_i,
    input  qf_chan_mask_t                      inj_last_fail_i,
    input  logic                               ev_drop_i,
    input  logic                               tvalid_i,
    input  logic                               tready_i,
    input  logic                               tlast_i,
    input  logic          [     WordWidth-1:0] tdata_i,
    input  logic          [    FaultWidth-1:0] fault_clear_i,
    output qf_chan_mask_t                      healthy_o,
    output logic                               safe_state_o,
    output logic          [    FaultWidth-1:0] fault_o,
    output qf_chan_mask_t                      status_healthy_o,
    output logic                               status_safe_state_o,
    output logic                               status_ev_fault_o,
    output logic          [32*NumChannels-1:0] level_o,
    output logic          [ 8*NumChannels-1:0] stamp_level_o
);

  qf_mon_cfg_t cfg;
  qf_fe_status_t [NumChannels-1:0] fe_status;
  qf_cr_status_t [NumChannels-1:0] cr_status;
  qf_st_status_t [NumChannels-1:0] st_status;
  qf_pass_event_t [NumChannels-1:0] pass_event;
  qf_vote_result_t result;
  qf_inj_status_t inj_status;
  qf_mon_status_t status;
  qf_time_t [NumChannels-1:0] pass_stamp;

  // Gather the configuration
  assign cfg.adc_limit = adc_limit_i;
  assign cfg.lock_limit = lock_limit_i;
  assign cfg.crc_limit = crc_limit_i;
  assign cfg.missing_limit = missing_limit_i;
  assign cfg.leak_period = leak_period_i;
  assign cfg.leak_telegrams = leak_telegrams_i;
  assign cfg.watchdog_time = watchdog_time_i;
  assign cfg.spread_limit = spread_limit_i;
  assign cfg.overdue_time = overdue_time_i;
  assign cfg.safe_mask = safe_mask_i;
  assign cfg.stamp_limit = stamp_limit_i;

  // Fill the per-channel status, unused counters at fixed values
  assign pass_stamp = {pass_stamp2_i, pass_stamp1_i, pass_stamp0_i};

  for (genvar c = 0; c < NumChannels; c++) begin : g_chan
    assign fe_status[c].strobe_early_count = fe_strobe_early_i[16*c+:16];
    assign fe_status[c].stuck_mask = fe_stuck_mask_i[12*c+:12];
    assign fe_status[c].frozen = fe_frozen_i[c];
    assign fe_status[c].clip_fault = fe_clip_fault_i[c];
    assign fe_status[c].clip_count = 16'd5;
    assign fe_status[c].sat_count = 16'd7;
    assign fe_status[c].ev_fault = fe_ev_fault_i[c];

    assign cr_status[c].lock = cr_lock_i[c];
    assign cr_status[c].tracking = cr_lock_i[c];
    assign cr_status[c].lock_metric = 16'h1000;
    assign cr_status[c].freq_estimate = 32'd0;
    assign cr_status[c].lock_loss_count = 16'd0;
    assign cr_status[c].slip_count = 16'd0;
    assign cr_status[c].ev_lock_loss = cr_ev_lock_loss_i[c];
    assign cr_status[c].ev_slip = cr_ev_slip_i[c];

    assign st_status[c].lock = st_lock_i[c];
    assign st_status[c].tracking = st_lock_i[c];
    assign st_status[c].quality = 16'h0100;
    assign st_status[c].lock_loss_count = 16'd0;
    assign st_status[c].watch_count = 16'd3;
    assign st_status[c].ev_lock_loss = st_ev_lock_loss_i[c];

    assign pass_event[c].valid = pass_valid_i[c];
    assign pass_event[c].kind = qf_pass_event_e'(pass_kind_i[2*c+:2]);
    assign pass_event[c].centre_valid = pass_centre_valid_i[c];
    assign pass_event[c].stamp = pass_stamp[c];
    assign pass_event[c].centre_before = 32'd0;

    assign level_o[32*c+:32] = {
      status.level[c].adc, status.level[c].lock, status.level[c].crc, status.level[c].missing
    };
    assign stamp_level_o[8*c+:8] = status.level[c].stamp;
  end

  // Vote outcome and injector status
  assign result.valid = result_valid_i;
  assign result.combined = result_combined_i;
  assign result.conflict = result_conflict_i;
  assign result.accepted = result_accepted_i;
  assign result.selftest = result_selftest_i;
  assign result.eligible = result_eligible_i;
  assign result.joined = result_joined_i;
  assign result.member = result_member_i;
  assign result.crc_ok = result_crc_ok_i;
  assign result.agree = result_agree_i;
  assign result.expect_match = result_expect_match_i;
  assign result.stamp_apart = result_stamp_apart_i;
  assign result.stamp_untrusted = result_stamp_untrusted_i;

  assign inj_status.state = inj_active_i ? InjSend : InjIdle;
  assign inj_status.active = inj_active_i;
  assign inj_status.pending = 1'b0;
  assign inj_status.last_pass = inj_last_pass_i;
  assign inj_status.last_fail = inj_last_fail_i;
  assign inj_status.last_aborted = inj_last_aborted_i;
  assign inj_status.pass_count = 16'd0;
  assign inj_status.fail_count = 16'd0;
  assign inj_status.abort_count = 16'd0;
  assign inj_status.ev_done = inj_ev_done_i;
  assign inj_status.ev_abort = inj_ev_abort_i;

  qf_safety_monitor u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg),
      .chan_enable_i     (chan_enable_i),
      .fe_status_i       (fe_status),
      .cr_status_i       (cr_status),
      .st_status_i       (st_status),
      .chan_open_i       (chan_open_i),
      .passage_active_i  (passage_active_i),
      .pass_event_i      (pass_event),
      .result_i          (result),
      .selftest_outside_i(selftest_outside_i),
      .inj_status_i      (inj_status),
      .ev_drop_i         (ev_drop_i),
      .tvalid_i          (tvalid_i),
      .tready_i          (tready_i),
      .tlast_i           (tlast_i),
      .tdata_i           (tdata_i),
      .fault_clear_i     (fault_clear_i),
      .healthy_o         (healthy_o),
      .safe_state_o      (safe_state_o),
      .status_o          (status)
  );

  assign fault_o = status.fault;
  assign status_healthy_o = status.healthy;
  assign status_safe_state_o = status.safe_state;
  assign status_ev_fault_o = status.ev_fault;

endmodule
