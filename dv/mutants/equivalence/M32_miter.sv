// Safety monitor against its planted copy

`define MONITOR_STATE(top) { \
    top.active_q, top.adc_q, top.clip_before_q, top.content_q, top.crc_q, top.drop_q, \
    top.early_before_q, top.ev_fault_q, top.fault_q, top.frozen_before_q, top.good_count_q, \
    top.good_q, top.in_record_q, top.leak_count_q, top.live_q, top.lock_q, \
    top.missing_q, top.outside_q, top.owed_q, top.phase_q, top.record_end_q, top.safe_q, \
    top.selftest_fail_q, top.selftest_pass_q, top.selftest_passed_q, top.strobe_q, \
    top.stuck_before_q, top.telegram_q, top.g_chan[0].u_health.run_q, \
    top.g_chan[0].u_health.u_adc.level_q, top.g_chan[0].u_health.u_lock.level_q, \
    top.g_chan[0].u_health.u_crc.level_q, top.g_chan[0].u_health.u_missing.level_q, \
    top.g_chan[1].u_health.run_q, top.g_chan[1].u_health.u_adc.level_q, \
    top.g_chan[1].u_health.u_lock.level_q, top.g_chan[1].u_health.u_crc.level_q, \
    top.g_chan[1].u_health.u_missing.level_q, top.g_chan[2].u_health.run_q, \
    top.g_chan[2].u_health.u_adc.level_q, top.g_chan[2].u_health.u_lock.level_q, \
    top.g_chan[2].u_health.u_crc.level_q, top.g_chan[2].u_health.u_missing.level_q, \
    top.u_passage.absent_late_q, top.u_passage.absent_q, top.u_passage.active_q, \
    top.u_passage.apart_q, top.u_passage.compare_q, top.u_passage.delay_q, top.u_passage.floor_q, \
    top.u_passage.held_q, top.u_passage.high_q, top.u_passage.judge_q, top.u_passage.low_q, \
    top.u_passage.pair_used_q, top.u_passage.seen_q, top.u_passage.stage_q, top.u_passage.stamp_q, \
    top.u_passage.waiting_q, top.u_watchdog.bits_q, top.u_watchdog.phase_q, \
    top.u_watchdog.g_ahead.reached_q, top.u_overdue.bits_q, top.u_overdue.phase_q}

// Datapath registers of the passage check that no reset reaches
`define PASSAGE_DATA(top) { \
    top.u_passage.stamp_q, top.u_passage.low_q, top.u_passage.high_q, top.u_passage.compare_q, \
    top.u_passage.absent_q, top.u_passage.floor_q, top.u_passage.apart_q, top.u_passage.pair_used_q, \
    top.u_passage.absent_late_q}

module M32_miter
  import qf_pkg::*;
(
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input qf_mon_cfg_t                                      cfg_i,
    input qf_chan_mask_t                                    chan_enable_i,
    input qf_fe_status_t   [NumChannels-1:0]                fe_status_i,
    input qf_cr_status_t   [NumChannels-1:0]                cr_status_i,
    input qf_st_status_t   [NumChannels-1:0]                st_status_i,
    input qf_chan_mask_t                                    chan_open_i,
    input logic                                             passage_active_i,
    input qf_pass_event_t  [NumChannels-1:0]                pass_event_i,
    input qf_vote_result_t                                  result_i,
    input qf_inj_status_t                                   inj_status_i,
    input logic                                             selftest_outside_i,
    input logic                                             ev_drop_i,
    input logic                                             tvalid_i,
    input logic                                             tready_i,
    input logic                                             tlast_i,
    input logic            [WordWidth-1:0]                  tdata_i,
    input logic            [FaultWidth-1:0]                 fault_clear_i
);

  logic           past_valid_q = 1'b0;
  qf_chan_mask_t  original_healthy;
  qf_chan_mask_t  mutant_healthy;
  logic           original_safe;
  logic           mutant_safe;
  qf_mon_status_t original_status;
  qf_mon_status_t mutant_status;

  qf_safety_monitor u_original (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .chan_enable_i     (chan_enable_i),
      .fe_status_i       (fe_status_i),
      .cr_status_i       (cr_status_i),
      .st_status_i       (st_status_i),
      .chan_open_i       (chan_open_i),
      .passage_active_i  (passage_active_i),
      .pass_event_i      (pass_event_i),
      .result_i          (result_i),
      .inj_status_i      (inj_status_i),
      .selftest_outside_i(selftest_outside_i),
      .ev_drop_i         (ev_drop_i),
      .tvalid_i          (tvalid_i),
      .tready_i          (tready_i),
      .tlast_i           (tlast_i),
      .tdata_i           (tdata_i),
      .fault_clear_i     (fault_clear_i),
      .healthy_o         (original_healthy),
      .safe_state_o      (original_safe),
      .status_o          (original_status)
  );

  qf_safety_monitor_mutant u_mutant (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg_i),
      .chan_enable_i     (chan_enable_i),
      .fe_status_i       (fe_status_i),
      .cr_status_i       (cr_status_i),
      .st_status_i       (st_status_i),
      .chan_open_i       (chan_open_i),
      .passage_active_i  (passage_active_i),
      .pass_event_i      (pass_event_i),
      .result_i          (result_i),
      .inj_status_i      (inj_status_i),
      .selftest_outside_i(selftest_outside_i),
      .ev_drop_i         (ev_drop_i),
      .tvalid_i          (tvalid_i),
      .tready_i          (tready_i),
      .tlast_i           (tlast_i),
      .tdata_i           (tdata_i),
      .fault_clear_i     (fault_clear_i),
      .healthy_o         (mutant_healthy),
      .safe_state_o      (mutant_safe),
      .status_o          (mutant_status)
  );

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
  end

  // Start from reset, both copies from one power-up state of the registers without reset
  always_comb begin
    if (!past_valid_q) begin
      assume (!rst_ni);
      assume (`PASSAGE_DATA(u_original) == `PASSAGE_DATA(u_mutant));
    end
  end

  // Compare the outputs
  always_comb begin
    a_outputs : assert (original_healthy == mutant_healthy && original_safe == mutant_safe &&
                        original_status == mutant_status);
  end

`ifndef OUTPUTS_ONLY
  // Hold every other register equal, and the previous passage flag equal whenever the passage
  // flag it is read with is high
  always_comb begin
    a_state : assert (`MONITOR_STATE(u_original) == `MONITOR_STATE(u_mutant));
    a_before : assert (!u_original.active_q || u_original.active_before_q == u_mutant.active_before_q);
  end
`endif

endmodule
