// Safety monitor

module qf_safety_monitor #(
    parameter type cfg_t = qf_pkg::qf_mon_cfg_t,
    parameter type fe_status_t = qf_pkg::qf_fe_status_t,
    parameter type cr_status_t = qf_pkg::qf_cr_status_t,
    parameter type st_status_t = qf_pkg::qf_st_status_t,
    parameter type event_t = qf_pkg::qf_pass_event_t,
    parameter type result_t = qf_pkg::qf_vote_result_t,
    parameter type inj_status_t = qf_pkg::qf_inj_status_t,
    parameter type level_t = qf_pkg::qf_mon_level_t,
    parameter type status_t = qf_pkg::qf_mon_status_t
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  cfg_t                                            cfg_i,
    input  qf_pkg::qf_chan_mask_t                           chan_enable_i,
    input  fe_status_t            [qf_pkg::NumChannels-1:0] fe_status_i,
    input  cr_status_t            [qf_pkg::NumChannels-1:0] cr_status_i,
    input  st_status_t            [qf_pkg::NumChannels-1:0] st_status_i,
    input  qf_pkg::qf_chan_mask_t                           chan_open_i,
    input  logic                                            passage_active_i,
    input  event_t                [qf_pkg::NumChannels-1:0] pass_event_i,
    // Only the events and masks are read from the results and the injector status
    /* verilator lint_off UNUSEDSIGNAL */
    input  result_t                                         result_i,
    input  inj_status_t                                     inj_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                            selftest_outside_i,
    input  logic                                            ev_drop_i,
    input  logic                                            tvalid_i,
    input  logic                                            tready_i,
    input  logic                                            tlast_i,
    // The stream is observed for the record type of each first word
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  [  qf_pkg::WordWidth-1:0] tdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  [ qf_pkg::FaultWidth-1:0] fault_clear_i,
    output qf_pkg::qf_chan_mask_t                           healthy_o,
    output logic                                            safe_state_o,
    output status_t                                         status_o
);

  import qf_pkg::*;

  localparam int unsigned PhaseWidth = $clog2(CyclesPerBit);
  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(CyclesPerBit - 1);
  localparam int unsigned ChanFaultBits = FaultStamp + 1;
  localparam logic [FaultWidth-1:0] UsedBits = used_bits();
  localparam int unsigned RecTypeWidth = $bits(qf_rec_type_e);
  localparam int unsigned GoodCountBits = $bits(cfg_i.leak_telegrams);
  localparam int unsigned LeakBits = $bits(cfg_i.leak_period);

  qf_chan_mask_t                                      adc_q;
  qf_chan_mask_t                                      lock_q;
  qf_chan_mask_t                                      crc_q;
  qf_chan_mask_t                                      missing_q;
  qf_chan_mask_t                                      stamp_q;
  qf_chan_mask_t                                      content_q;
  qf_chan_mask_t                                      good_q;
  logic          [NumChannels-1:0][GoodCountBits-1:0] good_count_q;
  qf_chan_mask_t                                      selftest_pass_q;
  qf_chan_mask_t                                      selftest_fail_q;
  logic                                               selftest_passed_q;
  logic                                               drop_q;
  logic                                               strobe_q;
  logic          [NumChannels-1:0][     AdcWidth-1:0] stuck_before_q;
  qf_chan_mask_t                                      frozen_before_q;
  qf_chan_mask_t                                      clip_before_q;
  logic          [NumChannels-1:0][             15:0] early_before_q;
  qf_chan_mask_t                                      window_fault;
  logic                                               early_strobe;
  qf_chan_mask_t                                      window_held;
  logic                                               early_saturated;
  logic          [ FaultWidth-1:0]                    renew;
  logic                                               owed_q;
  logic                                               outside_q;
  logic                                               active_q;
  logic                                               active_before_q;
  logic                                               in_record_q;
  logic                                               telegram_q;
  logic                                               record_end_q;
  logic          [ PhaseWidth-1:0]                    phase_q;
  logic          [   LeakBits-1:0]                    leak_count_q;
  logic          [ FaultWidth-1:0]                    fault_q;
  logic                                               ev_fault_q;
  logic                                               safe_q;
  logic                                               live_q;

  qf_chan_mask_t                                      other_valid;
  logic                                               handshake;
  logic                                               telegram;
  logic                                               bit_tick;
  logic                                               leak;
  qf_chan_mask_t                                      good_leak;
  qf_chan_mask_t                                      chan_leak;
  qf_chan_mask_t                                      judged;
  logic          [NumChannels-1:0][FaultChanBits-1:0] chan_fire;
  level_t        [NumChannels-1:0]                    level;
  qf_chan_mask_t                                      passage_fire;
  logic                                               watchdog_fire;
  logic                                               overdue_fire;
  logic          [ FaultWidth-1:0]                    fire;
  logic          [ FaultWidth-1:0]                    fault_d;
  qf_chan_mask_t                                      healthy;
  logic                                               safe_d;

  // Judge a self-test over the channels that are enabled and healthy at its end
  assign judged = chan_enable_i & healthy;

  // Register the channel events with their qualifiers
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      other_valid[c] = (result_i.crc_ok & ~(NumChannels'(1) << c)) != '0;
    end
  end

  // Split the window faults of each channel from the dropped strobes they share
  // The front end folds both into ev_fault, so the window results are compared with their last
  // values and a dropped strobe is seen as a step of strobe_early_count.
  always_comb begin
    early_strobe = 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      window_fault[c] = ((fe_status_i[c].stuck_mask & ~stuck_before_q[c]) != '0) ||
          (fe_status_i[c].frozen && !frozen_before_q[c]) ||
          (fe_status_i[c].clip_fault && !clip_before_q[c]);
      early_strobe |= (fe_status_i[c].strobe_early_count != early_before_q[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stuck_before_q  <= '0;
      frozen_before_q <= '0;
      clip_before_q   <= '0;
      early_before_q  <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        stuck_before_q[c]  <= fe_status_i[c].stuck_mask;
        frozen_before_q[c] <= fe_status_i[c].frozen;
        clip_before_q[c]   <= fe_status_i[c].clip_fault;
        early_before_q[c]  <= fe_status_i[c].strobe_early_count;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adc_q <= '0;
      lock_q <= '0;
      crc_q <= '0;
      missing_q <= '0;
      stamp_q <= '0;
      content_q <= '0;
      good_q <= '0;
      selftest_pass_q <= '0;
      selftest_fail_q <= '0;
      selftest_passed_q <= 1'b0;
      drop_q <= 1'b0;
      strobe_q <= 1'b0;
      outside_q <= 1'b0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        adc_q[c] <= window_fault[c];
        lock_q[c] <= (cr_status_i[c].ev_lock_loss || st_status_i[c].ev_lock_loss) && chan_open_i[c];
        crc_q[c] <= result_i.valid && result_i.joined[c] && !result_i.crc_ok[c] &&
            chan_open_i[c] && other_valid[c];
        missing_q[c] <= result_i.valid && result_i.accepted && result_i.eligible[c] &&
            chan_open_i[c] && !(result_i.joined[c] && result_i.crc_ok[c]);
        stamp_q[c] <= result_i.valid && result_i.accepted && result_i.stamp_apart[c];
        content_q[c] <= result_i.valid && result_i.accepted && result_i.member[c] &&
            !result_i.combined[c] &&
            result_i.crc_ok[c] && !result_i.agree[c];
        good_q[c] <= result_i.valid && result_i.accepted && !result_i.selftest &&
            result_i.member[c] && result_i.crc_ok[c] && result_i.agree[c] &&
            !result_i.stamp_apart[c];
      end
      selftest_pass_q <= (inj_status_i.ev_done && !inj_status_i.ev_abort) ?
          inj_status_i.last_pass & ~inj_status_i.last_fail : '0;
      selftest_fail_q <= (inj_status_i.ev_done && !inj_status_i.ev_abort) ?
          inj_status_i.last_fail : '0;
      selftest_passed_q <= inj_status_i.ev_done && !inj_status_i.ev_abort &&
          (inj_status_i.last_fail & judged) == '0 && $countones(
          inj_status_i.last_pass & judged
      ) >= 2;
      drop_q <= ev_drop_i;
      strobe_q <= early_strobe;
      outside_q <= selftest_outside_i;
    end
  end

  // Find the end of each telegram record on the stream
  assign handshake = tvalid_i && tready_i;
  assign telegram  = in_record_q ? telegram_q : (tdata_i[WordWidth-1-:RecTypeWidth] == RecTelegram);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_record_q <= 1'b0;
      telegram_q <= 1'b0;
      record_end_q <= 1'b0;
      active_q <= 1'b0;
      active_before_q <= 1'b0;
    end else begin
      if (handshake) begin
        in_record_q <= !tlast_i;
        telegram_q  <= telegram;
      end
      record_end_q <= handshake && tlast_i && telegram;
      active_q <= passage_active_i;
      active_before_q <= active_q;
    end
  end

  // Step the leak every leak_period bit periods
  // The count numbers the bit period in progress from 1, so the tick compares a register with the
  // period of its own cycle and no adder sits in front of the compare. It steps only while below
  // the period, so it never wraps.
  assign bit_tick = (phase_q == LastPhase);
  assign leak = bit_tick && (cfg_i.leak_period != '0) && (leak_count_q >= cfg_i.leak_period);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      leak_count_q <= LeakBits'(1);
    end else begin
      phase_q <= bit_tick ? '0 : phase_q + 1'b1;
      if (cfg_i.leak_period == '0 || leak) begin
        leak_count_q <= LeakBits'(1);
      end else if (bit_tick) begin
        leak_count_q <= leak_count_q + 1'b1;
      end
    end
  end

  // Step the leak of each channel on its own good telegrams, or on time when that is off
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      good_leak[c] = good_q[c] &&
          ({1'b0, good_count_q[c]} + (GoodCountBits + 1)'(1) >= {1'b0, cfg_i.leak_telegrams});
      chan_leak[c] = (cfg_i.leak_telegrams != '0) ? good_leak[c] : leak;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      good_count_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (cfg_i.leak_telegrams == '0 || good_leak[c]) begin
          good_count_q[c] <= '0;
        end else if (good_q[c]) begin
          good_count_q[c] <= good_count_q[c] + 1'b1;
        end
      end
    end
  end

  // Channel health
  for (genvar c = 0; c < NumChannels; c++) begin : g_chan
    qf_mon_health #(
        .level_t(level_t)
    ) u_health (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .adc_limit_i    (cfg_i.adc_limit),
        .lock_limit_i   (cfg_i.lock_limit),
        .crc_limit_i    (cfg_i.crc_limit),
        .missing_limit_i(cfg_i.missing_limit),
        .stamp_limit_i  (cfg_i.stamp_limit),
        .leak_i         (chan_leak[c]),
        .adc_i          (adc_q[c]),
        .lock_i         (lock_q[c]),
        .crc_i          (crc_q[c]),
        .missing_i      (missing_q[c]),
        .stamp_i        (stamp_q[c]),
        .content_i      (content_q[c]),
        .selftest_pass_i(selftest_pass_q[c]),
        .selftest_fail_i(selftest_fail_q[c]),
        .clear_i        (fault_clear_i[FaultChanBits*c+:FaultChanBits]),
        .latched_i      (fault_q[FaultChanBits*c+:FaultChanBits]),
        .fire_o         (chan_fire[c]),
        .level_o        (level[c])
    );
  end

  // Passage agreement
  qf_mon_passage #(
      .event_t(event_t)
  ) u_passage (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .spread_limit_i  (cfg_i.spread_limit),
      .passage_active_i(passage_active_i),
      .chan_open_i     (chan_open_i),
      .event_i         (pass_event_i),
      .included_i      (chan_enable_i & healthy),
      .fire_o          (passage_fire)
  );

  // Keep the watchdog running after a passage that delivered no telegram record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= 1'b0;
    end else if (active_q && !active_before_q) begin
      owed_q <= 1'b1;
    end else if (record_end_q || (watchdog_fire && !active_q)) begin
      owed_q <= 1'b0;
    end
  end

  // Telegram-path watchdog and overdue self-test
  // The watchdog's expiry falls in the input cycle before it fires, so its limit is compared a
  // cycle ahead. The overdue timer expires and fires in the same update cycle.
  qf_mon_timer #(
      .Width       (24),
      .CompareAhead(1'b1)
  ) u_watchdog (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .limit_i  (cfg_i.watchdog_time),
      .run_i    (active_q || owed_q),
      .hold_i   (1'b0),
      .restart_i((active_q && !active_before_q) || record_end_q),
      .expire_o (watchdog_fire)
  );

  qf_mon_timer #(
      .Width       (32),
      .CompareAhead(1'b0)
  ) u_overdue (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .limit_i  (cfg_i.overdue_time),
      .run_i    (1'b1),
      .hold_i   (active_q),
      .restart_i(selftest_passed_q),
      .expire_o (overdue_fire)
  );

  // Find the causes that persist without new events
  // A window result that stays set and a saturated strobe count never step again, so a clear of
  // their bits fires the rule anew. The last cycle's inputs are read from the edge registers.
  always_comb begin
    early_saturated = 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      window_held[c] = (stuck_before_q[c] != '0) || frozen_before_q[c] || clip_before_q[c];
      early_saturated |= (early_before_q[c] == '1);
    end
  end

  always_comb begin
    renew = '0;
    for (int c = 0; c < NumChannels; c++) begin
      renew[FaultChanBits*c+FaultAdc] = window_held[c] && (cfg_i.adc_limit != '0);
    end
    renew[FaultStrobe] = early_saturated;
  end

  // Gather the firing rules into the fault word
  always_comb begin
    fire = renew & fault_q & fault_clear_i;
    for (int c = 0; c < NumChannels; c++) begin
      fire[FaultChanBits*c+:FaultChanBits] |= chan_fire[c];
      fire[FaultChanBits*c+FaultPassage] |= passage_fire[c];
    end
    fire[FaultWatchdog] |= watchdog_fire;
    fire[FaultOverflow] |= drop_q;
    fire[FaultOverdue] |= overdue_fire;
    fire[FaultSelfTestOutside] |= outside_q;
    fire[FaultStrobe] |= strobe_q;
  end

  // A clear meeting a firing of the same bit leaves it set
  assign fault_d = (fault_q & ~fault_clear_i) | fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_q <= '0;
      ev_fault_q <= 1'b0;
    end else begin
      fault_q <= fault_d;
      ev_fault_q <= (fire & (~fault_q | fault_clear_i)) != '0;
    end
  end

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      healthy[c] = (fault_q[FaultChanBits*c+:ChanFaultBits] == '0);
    end
  end

  // Request the safe state, also while the block is held in reset
  assign safe_d = ((fault_q & cfg_i.safe_mask) != '0) || ($countones(chan_enable_i & healthy) < 2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      safe_q <= 1'b1;
      live_q <= 1'b0;
    end else begin
      safe_q <= safe_d;
      live_q <= 1'b1;
    end
  end

  assign healthy_o = healthy;
  assign safe_state_o = safe_q;

  always_comb begin
    status_o = '0;
    status_o.fault = fault_q;
    status_o.healthy = healthy;
    status_o.safe_state = safe_q;
    status_o.level = level;
    status_o.ev_fault = ev_fault_q;
  end

  function automatic logic [FaultWidth-1:0] used_bits();
    logic [FaultWidth-1:0] bits;
    bits = '0;
    for (int c = 0; c < NumChannels; c++) begin
      bits[FaultChanBits*c+:ChanFaultBits] = '1;
    end
    for (int b = FaultBlockLsb; b <= FaultStrobe; b++) begin
      bits[b] = 1'b1;
    end
    return bits;
  endfunction

  // Safe state follows its causes one cycle later
  a_safe_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_q |-> safe_state_o == $past(safe_d));

  // Safe state is requested in the first cycle after reset
  a_safe_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !live_q |-> safe_state_o);

  // A dropped strobe latches its block bit two cycles later
  a_strobe_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) early_strobe |-> ##2 fault_q[FaultStrobe]);

  // Single-event rules latch their bit two cycles after the input
  a_overflow_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_drop_i |-> ##2 fault_q[FaultOverflow]);

  a_outside_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      selftest_outside_i |-> ##2 fault_q[FaultSelfTestOutside]);

  for (genvar c = 0; c < NumChannels; c++) begin : g_latency
    a_content_latency :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        result_i.valid && result_i.accepted && result_i.member[c] && result_i.crc_ok[c] &&
        !result_i.agree[c] && !result_i.combined[c] |-> ##2
        !healthy_o[c] && fault_q[FaultChanBits*c+FaultContent]);

    // A combined copy never counts as a content fault
    a_combined_no_content :
    assert property (@(posedge clk_i) disable iff (!rst_ni) result_i.combined[c] |=> !content_q[c]);

    // A stamp event at limit 1 latches its bit and masks the channel two cycles later
    a_stamp_latency :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        result_i.valid && result_i.accepted && result_i.stamp_apart[c] ##1
        cfg_i.stamp_limit == 8'd1 |=> !healthy_o[c] && fault_q[FaultChanBits*c+FaultStamp]);

    a_adc_latency :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        window_fault[c] ##1 cfg_i.adc_limit == 8'd1 |=> fault_q[FaultChanBits*c+FaultAdc]);

    // A masked stamp fault reaches the safe state three cycles after its result
    a_masked_stamp_safe :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        result_i.valid && result_i.accepted && result_i.stamp_apart[c] ##1
        cfg_i.stamp_limit == 8'd1 && cfg_i.safe_mask[FaultChanBits*c+FaultStamp] ##1
        cfg_i.safe_mask[FaultChanBits*c+FaultStamp] |=> safe_state_o);

    // A latched stamp fault removes its channel from the vote
    a_stamp_unhealthy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fault_q[FaultChanBits*c+FaultStamp] |-> !healthy_o[c]);
  end

  // A masked fault reaches the safe state three cycles after its input
  a_masked_overflow_safe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ev_drop_i && cfg_i.safe_mask[FaultOverflow] ##1 cfg_i.safe_mask[FaultOverflow] ##1
      cfg_i.safe_mask[FaultOverflow] |=> safe_state_o);

  // A good telegram of a channel never counts as one of its failures
  for (genvar c = 0; c < NumChannels; c++) begin : g_good
    a_good_not_failed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        good_q[c] |-> !crc_q[c] && !missing_q[c] && !content_q[c] && !stamp_q[c]);
  end

  // A passed self-test has two judged channels that passed
  a_selftest_passed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inj_status_i.ev_done && !inj_status_i.ev_abort && $countones(
      inj_status_i.last_pass & judged
  ) < 2 |=> !selftest_passed_q);

  // A clear never takes while its cause persists
  a_renew_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (renew & fault_q & fault_clear_i) != '0 |=> (fault_q & $past(
      renew & fault_q & fault_clear_i
  )) == $past(
      renew & fault_q & fault_clear_i
  ));

  // The leak count never wraps to 0
  a_leak_count_nonzero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leak_count_q != '0);

  // Bits outside the named faults never set
  a_unused_bits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fault_q & ~UsedBits) == '0);

endmodule
