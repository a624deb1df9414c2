// Self-test injector

module qf_selftest_injector
  import qf_pkg::*;
#(
    parameter type cfg_t = qf_pkg::qf_inj_cfg_t,
    parameter type level_t = qf_pkg::qf_env_level_t,
    parameter type expect_read_t = qf_pkg::qf_expect_read_t,
    parameter type result_t = qf_pkg::qf_vote_result_t,
    parameter type status_t = qf_pkg::qf_inj_status_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  cfg_t                            cfg_i,
    input  qf_chan_mask_t                   chan_enable_i,
    input  logic                            request_i,
    input  level_t        [NumChannels-1:0] level_i,
    input  expect_read_t                    expect_read_i,
    output logic          [  WordWidth-1:0] expect_data_o,
    // Only the decision and exact-copy fields of a vote count here
    /* verilator lint_off UNUSEDSIGNAL */
    input  result_t                         result_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            active_o,
    output logic                            dac_en_o,
    output logic          [   DacUnits-1:0] dac_unit_o,
    output logic                            framer_restart_o,
    output logic                            loop_restart_o,
    output status_t                         status_o
);

  localparam int unsigned LatInject = 4;
  localparam int unsigned PrepareCycles = PayloadBits + 1;
  localparam int unsigned SettleCycles = 20 * CyclesPerBit + LatInject - 1;
  localparam int unsigned StepWidth = 16;
  localparam int unsigned RampWidth = 3;
  localparam int unsigned RampLevels = 7;
  localparam int unsigned RampStepWidth = 12;
  localparam int unsigned RampSpanWidth = RampStepWidth + 3;
  localparam int unsigned RampStartStep = PrepareCycles + LatInject - 2;
  localparam int unsigned HoldWidth = 8;
  localparam int unsigned QuietWidth = 16;
  localparam int unsigned CountWidth = 16;
  localparam int unsigned IntervalWidth = 32;
  localparam int unsigned BitCycleWidth = $clog2(CyclesPerBit);
  localparam int unsigned SequenceWidth = 14;

  typedef logic [QuietWidth-1:0] quiet_count_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [HoldWidth-1:0] hold_t;

  function automatic count_t saturate_increment(count_t value);
    return value + count_t'(~&value);
  endfunction

  // Control state
  qf_inj_state_e                     state_q;
  qf_inj_state_e                     state_next;
  logic                              pending_q;
  logic          [    StepWidth-1:0] step_q;
  qf_chan_mask_t                     seen_q;

  // Quiet counts, field runs and interval
  quiet_count_t  [  NumChannels-1:0] quiet_count_q;
  hold_t         [  NumChannels-1:0] entry_run_q;
  logic          [BitCycleWidth-1:0] bit_cycle_q;
  logic          [IntervalWidth-1:0] interval_count_q;
  logic                              interval_fired_q;

  // Results
  qf_chan_mask_t                     last_pass_q;
  qf_chan_mask_t                     last_fail_q;
  logic                              last_aborted_q;
  count_t                            pass_count_q;
  count_t                            fail_count_q;
  count_t                            abort_count_q;
  logic                              ev_done_q;
  logic                              ev_abort_q;
  logic                              ev_abort_telegram_q;

  // Offset ramp
  logic          [    StepWidth-1:0] prepare_last_q;
  logic          [    StepWidth-1:0] settle_last_q;
  logic                              ramp_up_q;
  logic                              ramp_down_q;
  logic          [    RampWidth-1:0] ramp_level_q;
  logic          [RampStepWidth-1:0] ramp_count_q;
  logic          [              2:0] end_delay_q;
  logic                              ramp_enable;
  logic                              ramp_start_up;
  logic                              ramp_start_down;
  logic                              ramp_step_end;
  logic                              efm_ramp;
  logic          [RampSpanWidth-1:0] ramp_span;
  hold_t                             abort_hold;

  logic                              active;
  logic                              request;
  logic                              interval_request;
  qf_chan_mask_t                     field_seen;
  qf_chan_mask_t                     quiet_channel;
  logic                              quiet;
  logic                              abort;
  logic                              real_telegram;
  logic                              prepare_load;
  logic                              prepare_build;
  logic                              prepare_done;
  logic                              settle_done;
  qf_chan_mask_t                     seen_next;
  qf_chan_mask_t                     pass_next;

  logic                              tx_bit;
  logic                              tx_final;
  logic          [SequenceWidth-1:0] tx_sequence;
  logic                              tx_advance;
  logic                              tx_end;
  logic                              tx_sending;
  logic                              tx_bit_start;
  logic                              efm_run;
  logic signed   [             15:0] efm_input;

  assign active = state_q == InjPrepare || state_q == InjSend || state_q == InjSettle;

  // Check each channel for field and quiet
  assign abort_hold = (cfg_i.abort_hold == '0) ? hold_t'(1) : cfg_i.abort_hold;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      field_seen[c] = chan_enable_i[c] && level_i[c].valid && level_i[c].above_entry
          && ({1'b0, entry_run_q[c]} + 1'b1 >= {1'b0, abort_hold});
      quiet_channel[c] = !chan_enable_i[c]
          || (quiet_count_q[c] >= cfg_i.quiet_time && quiet_count_q[c] != '0);
    end
  end

  // A real telegram accepted below the exit threshold also counts as a field
  assign real_telegram = result_i.valid && result_i.accepted && !result_i.selftest;
  // A self-test with no enabled channel would judge nothing, so it waits for one
  assign quiet = &quiet_channel && chan_enable_i != '0;
  assign abort = active && (|field_seen || real_telegram);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_count_q <= '0;
    end else if (real_telegram) begin
      quiet_count_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (level_i[c].valid) begin
          quiet_count_q[c] <= level_i[c].below_exit ? saturate_increment(quiet_count_q[c]) : '0;
        end
      end
    end
  end

  // Count envelope samples in a row above the entry threshold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_run_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (level_i[c].valid) begin
          entry_run_q[c] <= level_i[c].above_entry ? entry_run_q[c] + hold_t'(~&entry_run_q[c]) : '0;
        end
      end
    end
  end

  // Count the interval in bit periods
  assign interval_request = !interval_fired_q && cfg_i.interval != '0
      && interval_count_q >= cfg_i.interval;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bit_cycle_q <= '0;
      interval_count_q <= '0;
      interval_fired_q <= 1'b0;
    end else if (settle_done && !abort) begin
      bit_cycle_q <= '0;
      interval_count_q <= '0;
      interval_fired_q <= 1'b0;
    end else if (!active) begin
      if (bit_cycle_q == BitCycleWidth'(CyclesPerBit - 1)) begin
        bit_cycle_q <= '0;
        if (!(&interval_count_q)) begin
          interval_count_q <= interval_count_q + 1'b1;
        end
      end else begin
        bit_cycle_q <= bit_cycle_q + 1'b1;
      end
      if (interval_request) begin
        interval_fired_q <= 1'b1;
      end
    end
  end

  assign request = request_i || interval_request;

  // Lengthen the preparation and settling by the ramp
  assign ramp_enable = cfg_i.ramp_step != '0;
  assign ramp_span = {cfg_i.ramp_step, 3'b000} - RampSpanWidth'(cfg_i.ramp_step);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prepare_last_q <= StepWidth'(PrepareCycles - 1);
      settle_last_q  <= StepWidth'(SettleCycles - 1);
    end else begin
      prepare_last_q <= StepWidth'(PrepareCycles - 1) + StepWidth'(ramp_span);
      settle_last_q  <= StepWidth'(SettleCycles - 1) + StepWidth'(ramp_span);
    end
  end

  // Time the preparation and settling
  assign prepare_load = state_q == InjPrepare && step_q == '0;
  assign prepare_build = state_q == InjPrepare && step_q != '0 && step_q < StepWidth'(PrepareCycles);
  assign prepare_done = state_q == InjPrepare && step_q == prepare_last_q;
  assign settle_done = state_q == InjSettle && step_q == settle_last_q;

  // Step the sequence
  always_comb begin
    state_next = state_q;
    unique case (state_q)
      InjIdle: begin
        if (request) state_next = InjQuiet;
      end
      InjQuiet: begin
        if (quiet) state_next = InjPrepare;
      end
      InjPrepare: begin
        if (prepare_done) state_next = InjSend;
      end
      InjSend: begin
        if (tx_end) state_next = InjSettle;
      end
      InjSettle: begin
        if (settle_done) state_next = (pending_q || request) ? InjQuiet : InjIdle;
      end
      default: state_next = InjIdle;
    endcase
    // Retry an aborted self-test once the field has gone
    if (abort) begin
      state_next = InjQuiet;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= InjIdle;
      pending_q <= 1'b0;
      step_q <= '0;
    end else begin
      state_q <= state_next;
      if (state_next == InjPrepare) begin
        pending_q <= 1'b0;
      end else if (request || abort) begin
        pending_q <= 1'b1;
      end
      step_q <= (state_next == state_q) ? step_q + 1'b1 : '0;
    end
  end

  // Collect channels with an exact single copy
  assign seen_next = seen_q | ((result_i.valid && (state_q == InjSend || state_q == InjSettle)) ?
      result_i.expect_match & ~result_i.combined : '0);
  assign pass_next = seen_next & chan_enable_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
      last_pass_q <= '0;
      last_fail_q <= '0;
      last_aborted_q <= 1'b0;
      pass_count_q <= '0;
      fail_count_q <= '0;
      abort_count_q <= '0;
      ev_done_q <= 1'b0;
      ev_abort_q <= 1'b0;
      ev_abort_telegram_q <= 1'b0;
    end else begin
      ev_done_q <= 1'b0;
      ev_abort_q <= 1'b0;
      ev_abort_telegram_q <= 1'b0;
      seen_q <= prepare_load ? '0 : seen_next;
      if (abort) begin
        last_aborted_q <= 1'b1;
        abort_count_q <= saturate_increment(abort_count_q);
        ev_abort_q <= 1'b1;
        ev_abort_telegram_q <= !(|field_seen);
      end else if (settle_done) begin
        last_pass_q <= pass_next;
        last_fail_q <= chan_enable_i & ~seen_next;
        last_aborted_q <= 1'b0;
        if (chan_enable_i != '0 && pass_next == chan_enable_i) begin
          pass_count_q <= saturate_increment(pass_count_q);
        end else begin
          fail_count_q <= saturate_increment(fail_count_q);
        end
        ev_done_q <= 1'b1;
      end
    end
  end

  // Send the telegram
  qf_selftest_telegram #(
      .expect_read_t(expect_read_t)
  ) u_telegram (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (prepare_load),
      .build_i      (prepare_build),
      .header_i     ({SelfTestHeaderMark, cfg_i.header_low}),
      .seed_i       (cfg_i.prbs_seed),
      .repeat_i     (cfg_i.repeat_count),
      .advance_i    (tx_advance),
      .bit_o        (tx_bit),
      .final_o      (tx_final),
      .sequence_o   (tx_sequence),
      .expect_read_i(expect_read_i),
      .expect_data_o(expect_data_o)
  );

  qf_selftest_carrier u_carrier (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .freq_word_i(cfg_i.freq_word),
      .amplitude_i(cfg_i.amplitude),
      .start_i    (prepare_done && !abort),
      .stop_i     (abort),
      .bit_i      (tx_bit),
      .final_i    (tx_final),
      .advance_o  (tx_advance),
      .end_o      (tx_end),
      .sending_o  (tx_sending),
      .bit_start_o(tx_bit_start),
      .run_o      (efm_run),
      .x_o        (efm_input)
  );

  // Ramp the offset elements on before the first bit and off after the last
  // The ramp up starts at a fixed step of the preparation, which the ramp lengthens by its own
  // span, so that its last cycle meets the first modulated cycle. The ramp down starts from the
  // send end, delayed to the cycle after the last modulated one.
  assign ramp_start_up = state_q == InjPrepare && step_q == StepWidth'(RampStartStep) && ramp_enable
      && !abort;
  assign ramp_start_down = end_delay_q[2] && ramp_enable && !abort;
  assign ramp_step_end = ramp_count_q == cfg_i.ramp_step - 1'b1;
  assign efm_ramp = (ramp_up_q || ramp_down_q) && !abort;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_delay_q <= '0;
    end else begin
      end_delay_q <= abort ? '0 : {end_delay_q[1:0], tx_end};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ramp_up_q <= 1'b0;
      ramp_down_q <= 1'b0;
      ramp_level_q <= '0;
      ramp_count_q <= '0;
    end else if (abort) begin
      ramp_up_q <= 1'b0;
      ramp_down_q <= 1'b0;
      ramp_level_q <= '0;
      ramp_count_q <= '0;
    end else if (ramp_start_up) begin
      ramp_up_q <= 1'b1;
      ramp_level_q <= RampWidth'(1);
      ramp_count_q <= '0;
    end else if (ramp_start_down) begin
      ramp_down_q  <= 1'b1;
      ramp_level_q <= RampWidth'(RampLevels);
      ramp_count_q <= '0;
    end else if (ramp_up_q || ramp_down_q) begin
      if (!ramp_step_end) begin
        ramp_count_q <= ramp_count_q + 1'b1;
      end else begin
        ramp_count_q <= '0;
        if (ramp_up_q && ramp_level_q == RampWidth'(RampLevels)) begin
          ramp_up_q <= 1'b0;
          ramp_level_q <= '0;
        end else if (ramp_down_q && ramp_level_q == RampWidth'(1)) begin
          ramp_down_q  <= 1'b0;
          ramp_level_q <= '0;
        end else begin
          ramp_level_q <= ramp_up_q ? ramp_level_q + 1'b1 : ramp_level_q - 1'b1;
        end
      end
    end
  end

  qf_selftest_efm u_efm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .run_i       (efm_run),
      .x_i         (efm_input),
      .ramp_i      (efm_ramp),
      .ramp_level_i(ramp_level_q),
      .enable_o    (dac_en_o),
      .units_o     (dac_unit_o)
  );

  // Drive the outputs
  assign active_o = active;

  // Restart every framer when a self-test ends, so that a real transponder is framed afresh
  // An abort by an accepted real telegram restarts nothing, because the channels already hold that
  // transponder and its next sync follows at once.
  assign framer_restart_o = ev_done_q || (ev_abort_q && !ev_abort_telegram_q);

  // Restart the carrier and timing loops while a self-test builds its telegram and when it ends
  // A loop still locked to the last field, or falsely to noise, would meet the next preamble with
  // its tracking gains and could miss the sync.
  assign loop_restart_o = framer_restart_o || state_q == InjPrepare;

  always_comb begin
    status_o = '0;
    status_o.state = state_q;
    status_o.active = active;
    status_o.pending = pending_q;
    status_o.last_pass = last_pass_q;
    status_o.last_fail = last_fail_q;
    status_o.last_aborted = last_aborted_q;
    status_o.pass_count = pass_count_q;
    status_o.fail_count = fail_count_q;
    status_o.abort_count = abort_count_q;
    status_o.ev_done = ev_done_q;
    status_o.ev_abort = ev_abort_q;
    status_o.ev_abort_telegram = ev_abort_telegram_q;
  end

  // Count cycles for the latency assertion
  logic [31:0] send_cycle_q;
  logic [31:0] dac_cycle_q;
  logic        modulated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_cycle_q <= '0;
      dac_cycle_q  <= '0;
      modulated_q  <= 1'b0;
    end else begin
      send_cycle_q <= tx_sending ? send_cycle_q + 1'b1 : '0;
      dac_cycle_q  <= modulated_q ? dac_cycle_q + 1'b1 : '0;
      modulated_q  <= efm_run;
    end
  end

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_bit_start && !abort ##1 !abort [* LatInject - 1]
      |=> dac_en_o && modulated_q && dac_cycle_q == $past(
      send_cycle_q, LatInject
  ));

  // The ramp meets the modulated cycles on both sides with no gap
  a_ramp_up_join :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ramp_up_q && !abort ##1 !ramp_up_q && !abort |-> efm_run && $past(
      ramp_level_q
  ) == RampWidth'(RampLevels));

  a_ramp_down_join :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ramp_start_down |-> efm_run ##1 !efm_run && efm_ramp);

  a_ramp_down_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ramp_down_q && !abort ##1 !ramp_down_q && !abort |-> $past(
      ramp_level_q
  ) == RampWidth'(1));

  a_ramp_in_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ramp_up_q |-> state_q == InjPrepare || state_q == InjSend);

  a_ramp_down_in_settle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ramp_down_q |-> state_q == InjSettle);

  a_no_test_without_channel :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == InjQuiet && state_next == InjPrepare |-> chan_enable_i != '0);

  a_send_in_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_sending |-> state_q == InjSend);

  a_dac_while_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dac_en_o |-> active);

  a_idle_dac :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dac_en_o |-> dac_unit_o == '0);

  a_end_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      active
  ) |-> status_o.ev_done || status_o.ev_abort);

  a_sequence_complete :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_end |-> tx_sequence == SequenceWidth'(PreambleBits)
      + (SequenceWidth'((cfg_i.repeat_count == '0) ? 4'd1 : cfg_i.repeat_count) << 10));

  a_abort_retry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort |=> state_q == InjQuiet && pending_q);

  a_real_telegram_clears_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) real_telegram |=> quiet_count_q == '0);

  a_events_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ev_done_q && ev_abort_q));

  // A combined copy never marks its channel as seen
  a_seen_single_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (seen_next & ~seen_q & result_i.combined) == '0);

  a_abort_cause :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_abort_telegram_q |-> ev_abort_q);

endmodule
