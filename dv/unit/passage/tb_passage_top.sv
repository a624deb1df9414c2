// Passage channels and fusion under test

module tb_passage_top
  import qf_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic          [           31:0]              entry_thresh_i,
    input  logic          [           31:0]              exit_thresh_i,
    input  logic          [            7:0]              entry_hold_i,
    input  logic          [            7:0]              exit_hold_i,
    input  logic          [           23:0]              stopped_limit_i,
    input  qf_chan_mask_t                                chan_enable_i,
    input  logic          [NumChannels-1:0][       15:0] analog_delay_i,
    input  qf_time_t                                     time_i,
    input  logic                                         iq_valid_i,
    input  logic          [NumChannels-1:0][IqWidth-1:0] iq_i_i,
    input  logic          [NumChannels-1:0][IqWidth-1:0] iq_q_i,
    input  logic          [           31:0]              odo_count_i,
    input  qf_time_t                                     odo_stamp_i,
    input  logic                                         rec_ready_i,
    input  logic                                         selftest_i,
    output qf_chan_mask_t                                open_o,
    output logic          [NumChannels-1:0]              event_valid_o,
    output logic          [NumChannels-1:0][        1:0] event_kind_o,
    output logic          [NumChannels-1:0]              event_centre_valid_o,
    output qf_time_t      [NumChannels-1:0]              event_stamp_o,
    output logic          [NumChannels-1:0][       31:0] event_before_o,
    output logic          [NumChannels-1:0]              level_valid_o,
    output logic          [NumChannels-1:0]              level_above_o,
    output logic          [NumChannels-1:0]              level_below_o,
    output logic                                         passage_active_o,
    output logic                                         rec_valid_o,
    output logic                                         rec_last_o,
    output logic          [  WordWidth-1:0]              rec_data_o,
    output logic                                         status_active_o,
    output qf_chan_mask_t                                status_chan_open_o,
    output logic                                         status_stopped_o,
    output logic          [           15:0]              status_passage_count_o,
    output logic          [           15:0]              status_drop_count_o,
    output logic                                         status_ev_passage_o,
    output logic          [           31:0]              lat_front_end_o,
    output logic          [           31:0]              fir_taps_o
);

  qf_pass_cfg_t cfg;
  qf_odo_t odo;
  qf_iq_t [NumChannels-1:0] iq;
  qf_pass_event_t [NumChannels-1:0] event_raw;
  qf_env_level_t [NumChannels-1:0] level;
  qf_pass_event_t [NumChannels-1:0] event_payload;
  qf_pass_event_t [NumChannels-1:0] event_comp;
  logic [NumChannels-1:0] comp_valid;
  qf_time_t [NumChannels-1:0] comp_stamp;
  qf_rec_word_t rec;
  qf_pass_status_t status;

  always_comb begin
    cfg = '0;
    cfg.entry_thresh = entry_thresh_i;
    cfg.exit_thresh = exit_thresh_i;
    cfg.entry_hold = entry_hold_i;
    cfg.exit_hold = exit_hold_i;
    cfg.stopped_limit = stopped_limit_i;
    odo.count = odo_count_i;
    odo.stamp = odo_stamp_i;
  end

  for (genvar c = 0; c < NumChannels; c++) begin : g_chan
    always_comb begin
      iq[c].valid = iq_valid_i;
      iq[c].i = iq_i_i[c];
      iq[c].q = iq_q_i[c];
    end

    qf_passage_chan u_chan (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .cfg_i     (cfg),
        .time_i    (time_i),
        .iq_i      (iq[c]),
        .selftest_i(selftest_i),
        .open_o    (open_o[c]),
        .event_o   (event_raw[c]),
        .level_o   (level[c])
    );

    assign level_valid_o[c] = level[c].valid;
    assign level_above_o[c] = level[c].above_entry;
    assign level_below_o[c] = level[c].below_exit;

    qf_event_comp #(
        .payload_t  (qf_pass_event_t),
        .PathLatency(LatEnvelope)
    ) u_comp (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .analog_delay_i(analog_delay_i[c]),
        .req_valid_i   (event_raw[c].valid),
        .req_stamp_i   (event_raw[c].stamp),
        .req_payload_i (event_raw[c]),
        .rsp_valid_o   (comp_valid[c]),
        .rsp_stamp_o   (comp_stamp[c]),
        .rsp_payload_o (event_payload[c])
    );

    always_comb begin
      event_comp[c] = event_payload[c];
      event_comp[c].valid = comp_valid[c];
      event_comp[c].stamp = comp_stamp[c];
    end

    assign event_valid_o[c] = event_raw[c].valid;
    assign event_kind_o[c] = event_raw[c].kind;
    assign event_centre_valid_o[c] = event_raw[c].centre_valid;
    assign event_stamp_o[c] = event_raw[c].stamp;
    assign event_before_o[c] = event_raw[c].centre_before;
  end

  qf_passage_fusion u_fusion (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg),
      .chan_enable_i   (chan_enable_i),
      .chan_open_i     (open_o),
      .event_i         (event_comp),
      .odo_i           (odo),
      .passage_active_o(passage_active_o),
      .rec_o           (rec),
      .rec_ready_i     (rec_ready_i),
      .status_o        (status)
  );

  assign rec_valid_o = rec.valid;
  assign rec_last_o = rec.last;
  assign rec_data_o = rec.data;
  assign status_active_o = status.active;
  assign status_chan_open_o = status.chan_open;
  assign status_stopped_o = status.stopped;
  assign status_passage_count_o = status.passage_count;
  assign status_drop_count_o = status.drop_count;
  assign status_ev_passage_o = status.ev_passage;
  assign lat_front_end_o = LatFrontEnd;
  assign fir_taps_o = FirTaps;

endmodule
