// Qufu-BTM receiver top level

module qf_top
  import qf_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // ADC samples
    input  logic                                 adc_strobe_i,
    input  logic [NumChannels-1:0][AdcWidth-1:0] adc_data_i,
    // Time references
    input  logic                                 pps_i,
    input  logic                                 odo_pulse_i,
    // APB4 registers
    input  logic                                 psel_i,
    input  logic                                 penable_i,
    input  logic                                 pwrite_i,
    input  logic [           11:0]               paddr_i,
    input  logic [           31:0]               pwdata_i,
    input  logic [            3:0]               pstrb_i,
    input  logic [            2:0]               pprot_i,
    output logic                                 pready_o,
    output logic [           31:0]               prdata_o,
    output logic                                 pslverr_o,
    // Record stream
    output logic                                 tvalid_o,
    input  logic                                 tready_i,
    output logic [  WordWidth-1:0]               tdata_o,
    output logic                                 tlast_o,
    // Interrupt, self-test DAC and safe state
    output logic                                 irq_o,
    output logic                                 dac_en_o,
    output logic [   DacUnits-1:0]               dac_unit_o,
    output logic                                 safe_state_o
);

  logic rst_n;

  qf_cfg_t cfg;
  qf_status_t status;
  qf_time_t time_now;
  qf_odo_t odo;
  logic passage_active;
  qf_chan_mask_t chan_open;

  qf_iq_t [NumChannels-1:0] fe_iq;
  qf_ref_iq_t [NumChannels-1:0] cr_ref;
  qf_bit_t [NumChannels-1:0] st_bit;
  qf_frame_done_t [NumChannels-1:0] fr_done_raw;
  qf_frame_done_t [NumChannels-1:0] fr_done;
  qf_bank_read_t [NumChannels-1:0] bank_read;
  logic [NumChannels-1:0][WordWidth-1:0] bank_read_data;
  logic [NumChannels-1:0][NumBanks-1:0] bank_hold;
  qf_pass_event_t [NumChannels-1:0] pass_event_raw;
  qf_pass_event_t [NumChannels-1:0] pass_event;

  qf_env_level_t [NumChannels-1:0] env_level;
  qf_expect_read_t expect_read;
  logic [WordWidth-1:0] expect_data;
  qf_vote_result_t vote_result;
  qf_host_ctrl_t host_ctrl;
  logic record_drop;
  logic selftest_active;
  qf_chan_mask_t chan_healthy;
  logic framer_restart;
  logic loop_restart;
  logic cfg_load;

  qf_comb_ctl_t [NumChannels-1:0] comb_ctl;
  qf_comb_bit_t [NumChannels-1:0] comb_bit;

  qf_rec_word_t vote_rec;
  logic vote_rec_ready;
  qf_rec_word_t pass_rec;
  logic pass_rec_ready;

  logic [NumChannels-1:0][15:0] analog_delay;

  // Reset release and event compensation
  qf_glue u_glue (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rst_no        (rst_n),
      .analog_delay_i(analog_delay),
      .done_i        (fr_done_raw),
      .done_o        (fr_done),
      .event_i       (pass_event_raw),
      .event_o       (pass_event)
  );

  // Time base, 1PPS discipline and odometer
  qf_timebase u_timebase (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .cfg_i      (cfg.tb),
      .pps_i      (pps_i),
      .odo_pulse_i(odo_pulse_i),
      .time_o     (time_now),
      .odo_o      (odo),
      .status_o   (status.tb)
  );

  // Channel paths
  for (genvar c = 0; c < NumChannels; c++) begin : g_chan
    qf_chan_frontend u_frontend (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .cfg_i       (cfg.fe),
        .chan_cfg_i  (cfg.chan[c]),
        .adc_strobe_i(adc_strobe_i),
        .adc_data_i  (adc_data_i[c]),
        .iq_o        (fe_iq[c]),
        .status_o    (status.fe[c])
    );

    qf_carrier_recovery u_carrier (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .restart_i   (loop_restart),
        .cfg_i       (cfg.cr),
        .iq_i        (fe_iq[c]),
        .bit_strobe_i(st_bit[c].valid),
        .bit_lock_i  (status.st[c].lock),
        .ref_o       (cr_ref[c]),
        .status_o    (status.cr[c])
    );

    qf_symbol_timing u_timing (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .restart_i     (loop_restart),
        .carrier_lock_i(status.cr[c].lock),
        .cfg_i         (cfg.st),
        .chan_cfg_i    (cfg.chan[c]),
        .time_i        (time_now),
        .ref_i         (cr_ref[c]),
        .bit_o         (st_bit[c]),
        .status_o      (status.st[c])
    );

    qf_combiner u_combiner (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .cfg_i         (cfg.comb),
        .restart_i     (loop_restart),
        .apply_i       (cfg_load),
        .carrier_lock_i(status.cr[c].lock),
        .timing_lock_i (status.st[c].lock),
        .open_i        (chan_open[c]),
        .bit_i         (st_bit[c]),
        .ctl_i         (comb_ctl[c]),
        .comb_o        (comb_bit[c]),
        .status_o      (status.comb[c])
    );

    qf_framer u_framer (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .restart_i   (framer_restart),
        .watch_log2_i(cfg.st.watch_log2),
        .comb_cfg_i  (cfg.comb),
        .bit_i       (st_bit[c]),
        .comb_i      (comb_bit[c]),
        .comb_ctl_o  (comb_ctl[c]),
        .hold_i      (bank_hold[c]),
        .read_i      (bank_read[c]),
        .read_data_o (bank_read_data[c]),
        .done_o      (fr_done_raw[c]),
        .status_o    (status.fr[c])
    );

    assign analog_delay[c] = cfg.chan[c].analog_delay;

    qf_passage_chan u_passage_chan (
        .clk_i     (clk_i),
        .rst_ni    (rst_n),
        .cfg_i     (cfg.pass),
        .time_i    (time_now),
        .iq_i      (fe_iq[c]),
        .selftest_i(dac_en_o),
        .open_o    (chan_open[c]),
        .level_o   (env_level[c]),
        .event_o   (pass_event_raw[c])
    );
  end

  // Telegram vote and record
  qf_voter u_voter (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .cfg_i            (cfg.vote),
      .chan_enable_i    (cfg.chan_enable),
      .chan_healthy_i   (chan_healthy),
      .selftest_active_i(selftest_active),
      .odo_i            (odo),
      .done_i           (fr_done),
      .hold_o           (bank_hold),
      .read_o           (bank_read),
      .read_data_i      (bank_read_data),
      .expect_read_o    (expect_read),
      .expect_data_i    (expect_data),
      .rec_o            (vote_rec),
      .rec_ready_i      (vote_rec_ready),
      .result_o         (vote_result),
      .status_o         (status.vote)
  );

  // Passage fusion and record
  qf_passage_fusion u_passage_fusion (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (cfg.pass),
      .chan_enable_i   (cfg.chan_enable),
      .chan_open_i     (chan_open),
      .event_i         (pass_event),
      .odo_i           (odo),
      .passage_active_o(passage_active),
      .rec_o           (pass_rec),
      .rec_ready_i     (pass_rec_ready),
      .status_o        (status.pass)
  );

  // Registers, record buffer and stream
  qf_host_if u_host (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pprot_i          (pprot_i),
      .pready_o         (pready_o),
      .prdata_o         (prdata_o),
      .pslverr_o        (pslverr_o),
      .passage_active_i (passage_active),
      .selftest_active_i(selftest_active),
      .time_i           (time_now),
      .status_i         (status),
      .vote_rec_i       (vote_rec),
      .vote_rec_ready_o (vote_rec_ready),
      .pass_rec_i       (pass_rec),
      .pass_rec_ready_o (pass_rec_ready),
      .tvalid_o         (tvalid_o),
      .tready_i         (tready_i),
      .tdata_o          (tdata_o),
      .tlast_o          (tlast_o),
      .irq_o            (irq_o),
      .cfg_o            (cfg),
      .ctrl_o           (host_ctrl),
      .cfg_load_o       (cfg_load),
      .ev_drop_o        (record_drop)
  );

  // Self-test injector
  qf_selftest_injector u_injector (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (cfg.inj),
      .chan_enable_i   (cfg.chan_enable),
      .request_i       (host_ctrl.selftest_request),
      .level_i         (env_level),
      .expect_read_i   (expect_read),
      .expect_data_o   (expect_data),
      .result_i        (vote_result),
      .active_o        (selftest_active),
      .dac_en_o        (dac_en_o),
      .dac_unit_o      (dac_unit_o),
      .framer_restart_o(framer_restart),
      .loop_restart_o  (loop_restart),
      .status_o        (status.inj)
  );

  // Safety monitor
  qf_safety_monitor u_monitor (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cfg_i             (cfg.mon),
      .chan_enable_i     (cfg.chan_enable),
      .fe_status_i       (status.fe),
      .cr_status_i       (status.cr),
      .st_status_i       (status.st),
      .chan_open_i       (chan_open),
      .passage_active_i  (passage_active),
      .pass_event_i      (pass_event),
      .result_i          (vote_result),
      .selftest_outside_i(status.vote.ev_selftest_outside),
      .inj_status_i      (status.inj),
      .ev_drop_i         (record_drop),
      .tvalid_i          (tvalid_o),
      .tready_i          (tready_i),
      .tlast_i           (tlast_o),
      .tdata_i           (tdata_o),
      .fault_clear_i     (host_ctrl.fault_clear),
      .healthy_o         (chan_healthy),
      .safe_state_o      (safe_state_o),
      .status_o          (status.mon)
  );

  // Record stream and DAC checks

  localparam int unsigned CreditWidth = 16;
  localparam int unsigned StampKinds = 4;
  localparam int unsigned TelegramStampWord = 2;
  localparam int unsigned PassageStampWord = 1;
  localparam int unsigned WordIndexWidth = 6;
  localparam int unsigned RecTypeWidth = $bits(qf_rec_type_e);

  logic vote_pass;
  logic vote_first_q;
  logic vote_start_q;
  logic telegram_start;
  logic telegram_drop;
  logic [CreditWidth-1:0] telegram_credit_q;
  logic [CreditWidth:0] credit_available;
  logic [1:0] credit_spent;

  logic stream_beat;
  logic [WordIndexWidth-1:0] stream_word_q;
  qf_rec_type_e stream_type_q;
  qf_rec_type_e stream_type;
  logic telegram_record;
  logic passage_record;
  logic stamp_beat;
  logic [1:0] stamp_kind;
  logic [StampKinds-1:0] stamp_seen_q;
  qf_time_t [StampKinds-1:0] stamp_last_q;

  // Votes that allow a telegram record
  assign vote_pass = vote_result.valid && vote_result.accepted && $countones(
      vote_result.agree & vote_result.crc_ok & vote_result.member
  ) >= 2;

  // Type of the record on the stream, from its header on the first word
  assign stream_beat = tvalid_o && tready_i;
  assign stream_type = (stream_word_q == '0) ? qf_rec_type_e'(tdata_o[WordWidth-1-:RecTypeWidth])
      : stream_type_q;

  // Sort the record kinds
  assign telegram_record = stream_type == RecTelegram || stream_type == RecSelfTest;
  assign passage_record = stream_type == RecPassEntry || stream_type == RecPassExit
      || stream_type == RecPassStopped;

  // Telegram records that start on the stream or are dropped at a full buffer
  assign telegram_start = stream_beat && stream_word_q == '0 && telegram_record;
  assign telegram_drop = record_drop && vote_start_q;
  assign credit_available = telegram_credit_q + (CreditWidth + 1)'(vote_pass);
  assign credit_spent = 2'(telegram_start) + 2'(telegram_drop);

  // Stamp word of each record kind. Telegram and self-test records share one order, and each
  // passage record type keeps its own.
  assign stamp_beat = stream_beat
      && ((telegram_record && stream_word_q == WordIndexWidth'(TelegramStampWord))
      || (passage_record && stream_word_q == WordIndexWidth'(PassageStampWord)));
  assign stamp_kind = telegram_record ? '0 : 2'(stream_type - RecPassEntry + 1'b1);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      vote_first_q <= 1'b1;
      vote_start_q <= 1'b0;
      telegram_credit_q <= '0;
      stream_word_q <= '0;
      stream_type_q <= RecTelegram;
      stamp_seen_q <= '0;
      stamp_last_q <= '0;
    end else begin
      vote_start_q <= vote_rec.valid && vote_rec_ready && vote_first_q;
      if (vote_rec.valid && vote_rec_ready) begin
        vote_first_q <= vote_rec.last;
      end
      telegram_credit_q <= CreditWidth'(credit_available - (CreditWidth + 1)'(credit_spent));
      if (stream_beat) begin
        stream_word_q <= tlast_o ? '0 : stream_word_q + 1'b1;
        stream_type_q <= stream_type;
      end
      if (stamp_beat) begin
        stamp_seen_q[stamp_kind] <= 1'b1;
        stamp_last_q[stamp_kind] <= tdata_o;
      end
    end
  end

  // Combining checks

  localparam int unsigned SyncErrorsWidth = 2;
  localparam int unsigned RecordDepthLsb = 16;
  localparam int unsigned RecordInfoWord = 1;
  localparam logic [SyncErrorsWidth-1:0] CoastedErrors = 2'd3;

  logic comb_used_q;
  logic [NumChannels-1:0] coasted_combined;
  logic comb_counts_zero;

  // Note a depth above 1 since reset
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      comb_used_q <= 1'b0;
    end else if (cfg.comb.depth > CombDepthWidth'(1)) begin
      comb_used_q <= 1'b1;
    end
  end

  // Gather the combining counts and the coasted members of a record on the stream
  always_comb begin
    comb_counts_zero = 1'b1;
    for (int c = 0; c < NumChannels; c++) begin
      if (status.comb[c].combined_count != '0 || status.comb[c].step_count != '0
          || status.comb[c].correct_count != '0 || status.comb[c].restart_count != '0) begin
        comb_counts_zero = 1'b0;
      end
      coasted_combined[c] = tdata_o[RecordDepthLsb+c*CombDepthWidth+:CombDepthWidth]
          >= CombDepthWidth'(2) && tdata_o[c*SyncErrorsWidth+:SyncErrorsWidth] == CoastedErrors;
    end
  end

  // A record never holds a combined copy of a repeat whose sync word was not found
  a_combined_has_sync :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      stream_beat && telegram_record && stream_word_q == WordIndexWidth'(RecordInfoWord)
      |-> coasted_combined == '0);

  // Depth 1 since reset leaves every combining count at zero
  a_depth_one_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_n) !comb_used_q |-> comb_counts_zero);

  // Every telegram record that starts on the stream or is dropped answers its own accepted vote
  a_telegram_vouched :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      credit_spent != '0 |-> credit_available >= (CreditWidth + 1)'(credit_spent));

  // The DAC elements rest while the DAC is disabled
  a_dac_idle :
  assert property (@(posedge clk_i) disable iff (!rst_n) !dac_en_o |-> dac_unit_o == '0);

  // Stamps of one record kind rise from record to record, compared across the time base wrap
  a_stamp_rises :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      stamp_beat && stamp_seen_q[stamp_kind] |-> $signed(
      tdata_o - stamp_last_q[stamp_kind]
  ) > 0);

endmodule
