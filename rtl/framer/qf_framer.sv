// Differential detector and framer

module qf_framer #(
    parameter type bit_t = qf_pkg::qf_bit_t,
    parameter type read_t = qf_pkg::qf_bank_read_t,
    parameter type done_t = qf_pkg::qf_frame_done_t,
    parameter type status_t = qf_pkg::qf_fr_status_t,
    parameter type comb_cfg_t = qf_pkg::qf_comb_cfg_t,
    parameter type ctl_t = qf_pkg::qf_comb_ctl_t,
    parameter type comb_t = qf_pkg::qf_comb_bit_t
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              restart_i,
    input  logic      [                  3:0] watch_log2_i,
    input  comb_cfg_t                         comb_cfg_i,
    input  bit_t                              bit_i,
    input  comb_t                             comb_i,
    input  logic      [ qf_pkg::NumBanks-1:0] hold_i,
    input  read_t                             read_i,
    output logic      [qf_pkg::WordWidth-1:0] read_data_o,
    output done_t                             done_o,
    output ctl_t                              comb_ctl_o,
    output status_t                           status_o
);

  import qf_pkg::*;

  localparam int unsigned PositionWidth = $clog2(TelegramBits);
  localparam int unsigned LastPayload = PayloadBits;
  localparam int unsigned LastCrc = PayloadBits + CrcBits;
  localparam int unsigned QualityWidth = 26;
  localparam int unsigned CountWidth = 16;
  localparam logic [1:0] CoastErrors = 2'd3;
  localparam int unsigned IdleWidth = $clog2(FramerIdleCycles + 1);
  localparam int unsigned QuietCycles = 9;
  localparam int unsigned ReversalWidth = 10;
  localparam logic [ReversalWidth-1:0] HoldBaseReversals = ReversalWidth'(4);
  localparam logic [ReversalWidth-1:0] HoldMaxReversals = ReversalWidth'(1023);
  localparam logic [3:0] HoldMaxShift = 4'd7;
  localparam int unsigned DistanceWidth = 10;
  localparam logic [CombDepthWidth-1:0] SingleDepth = CombDepthWidth'(1);
  localparam logic [CombDepthWidth-1:0] MinCombinedDepth = CombDepthWidth'(2);
  localparam logic [CombDepthWidth-1:0] MaxDepth = CombDepthWidth'(CombMaxDepth);

  logic                                 det_valid;
  logic                                 det_hard;
  logic            [              15:0] det_magnitude;
  logic            [               5:0] det_errors;
  logic                                 det_full;
  logic            [              20:0] det_sum;
  qf_time_t                             det_first_stamp;
  logic                                 det_first_locked;
  logic                                 det_locked;
  logic            [               5:0] det_run_ones;
  logic                                 det_run_whole;

  qf_frame_state_e                      state_q;
  logic                                 capture_q;
  logic            [ PositionWidth-1:0] position_q;
  logic                                 ignore_q;
  logic                                 rival_q;
  logic            [               1:0] miss_q;
  logic                                 fail_q;
  logic            [CombDepthWidth-1:0] held_fails_q;
  logic                                 phase_known_q;
  logic                                 coasted_q;
  logic                                 write_q;
  logic                                 last_q;
  logic                                 finish_q;
  logic                                 combined_bit_q;
  logic            [ DistanceWidth-1:0] distance_q;
  logic                                 distance_over_q;
  logic                                 distance_clean_q;
  logic            [  QualityWidth-1:0] quality_sum_q;
  qf_time_t                             sync_stamp_q;
  logic                                 sync_locked_q;
  logic            [               1:0] sync_errors_q;
  done_t                                done_q;
  ctl_t                                 ctl_q;
  logic            [    CountWidth-1:0] sync_count_q;
  logic            [    CountWidth-1:0] crc_ok_count_q;
  logic            [    CountWidth-1:0] crc_fail_count_q;
  logic            [    CountWidth-1:0] repeat_count_q;
  logic                                 ev_crc_fail_q;
  logic            [     IdleWidth-1:0] idle_cycles_q;
  logic            [    CountWidth-1:0] timeout_count_q;
  logic            [              20:0] fade_floor_q;
  logic            [ ReversalWidth-1:0] bit_limit_q;
  logic            [ ReversalWidth-1:0] hold_limit_q;
  logic            [ ReversalWidth-1:0] hold_count_q;
  logic                                 hold_start_q;
  logic                                 hold_open_q;
  logic                                 hold_held_q;

  logic            [ PositionWidth-1:0] position_next;
  logic                                 sync_found;
  logic                                 at_expected;
  logic                                 hunt_start;
  logic                                 expected_start;
  logic                                 coast_start;
  logic                                 capture_start;
  logic                                 capture_bit;
  logic                                 payload_bit;
  logic                                 crc_check;
  logic            [     WordWidth-1:0] single_word;
  logic            [     WordWidth-1:0] combined_word;
  logic                                 single_crc_ok;
  logic                                 combined_crc_ok;
  logic            [     BankWidth-1:0] single_bank;
  logic            [     BankWidth-1:0] combined_bank;
  logic                                 stored;
  logic                                 single_equal;
  logic                                 combined_equal;
  logic            [CombDepthWidth-1:0] effective_depth;
  logic                                 combining;
  logic                                 accumulated;
  logic                                 combined_eligible;
  logic                                 deliver_combined;
  logic                                 delivered_ok;
  logic                                 content_trip;
  logic                                 phase_spent;
  logic                                 repeat_match;
  ctl_t                                 ctl_d;
  logic                                 bit_timeout;
  logic                                 restart_pending_q;
  logic                                 restart_take;
  logic                                 signal_fade;
  logic                                 capture_drop;
  logic            [ ReversalWidth-1:0] watch_limit;
  logic                                 hold_reached;

  // Detector and correlator
  qf_framer_detect #(
      .bit_t(bit_t)
  ) u_detect (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .restart_i     (capture_drop),
      .bit_i         (bit_i),
      .bit_valid_o   (det_valid),
      .hard_o        (det_hard),
      .magnitude_o   (det_magnitude),
      .sync_errors_o (det_errors),
      .window_full_o (det_full),
      .window_sum_o  (det_sum),
      .first_stamp_o (det_first_stamp),
      .first_locked_o(det_first_locked),
      .locked_o      (det_locked),
      .run_ones_o    (det_run_ones),
      .run_whole_o   (det_run_whole)
  );

  // Time the gap since the last bit
  // The counter stops one past the limit, so a silent input gives a single time-out.
  assign bit_timeout = !bit_i.valid && (idle_cycles_q == IdleWidth'(FramerIdleCycles - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_cycles_q <= IdleWidth'(FramerIdleCycles);
    end else if (bit_i.valid) begin
      idle_cycles_q <= '0;
    end else if (idle_cycles_q != IdleWidth'(FramerIdleCycles)) begin
      idle_cycles_q <= idle_cycles_q + 1'b1;
    end
  end

  // Drop the phase when the soft magnitude falls 12 dB below that of the last found sync
  assign signal_fade = det_valid && (capture_q || state_q == FrameConfirmed) && (det_sum < fade_floor_q);
  assign capture_drop = bit_timeout || signal_fade || restart_take;

  // Hold a restart until the last bit has left the pipeline and its telegram has closed
  assign restart_take = (restart_i || restart_pending_q) && !bit_i.valid &&
      (idle_cycles_q >= IdleWidth'(QuietCycles));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_pending_q <= 1'b0;
    end else begin
      restart_pending_q <= (restart_i || restart_pending_q) && !restart_take;
    end
  end

  // Decide where a capture starts
  // A phase that is held unconfirmed between repeats looks only at its expected position, like a
  // confirmed one.
  assign position_next = position_q + 1'b1;
  assign at_expected = (position_next == '0);
  assign sync_found = det_full && (det_errors <= 6'(SyncMaxErrors));
  assign hunt_start = (state_q == FrameHunt) && sync_found && !(ignore_q && at_expected);
  assign expected_start = (state_q != FrameHunt) && at_expected && sync_found;
  assign coast_start = (state_q == FrameConfirmed) && at_expected && !sync_found && (miss_q < 2'd2);
  assign capture_start = det_valid && !signal_fade && !capture_q &&
      (hunt_start || expected_start || coast_start);

  // Limit the configured depth to 1 to 8
  always_comb begin
    if (comb_cfg_i.depth == '0) begin
      effective_depth = SingleDepth;
    end else if (comb_cfg_i.depth > MaxDepth) begin
      effective_depth = MaxDepth;
    end else begin
      effective_depth = comb_cfg_i.depth;
    end
  end

  // Decide the delivered copy
  assign combining = effective_depth >= MinCombinedDepth;
  assign accumulated = comb_i.depth >= MinCombinedDepth;
  assign combined_eligible = combining && accumulated && combined_crc_ok && !comb_i.voided &&
      !coasted_q && !distance_over_q;
  assign deliver_combined = !single_crc_ok && combined_eligible;
  assign delivered_ok = single_crc_ok || deliver_combined;
  assign content_trip = accumulated && (distance_over_q || (single_crc_ok && !distance_clean_q));
  assign phase_spent = (held_fails_q + 1'b1) >= effective_depth;

  // Framing state and capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FrameHunt;
      capture_q <= 1'b0;
      position_q <= '0;
      ignore_q <= 1'b0;
      rival_q <= 1'b0;
      miss_q <= '0;
      fail_q <= 1'b0;
      held_fails_q <= '0;
      phase_known_q <= 1'b0;
      coasted_q <= 1'b0;
      write_q <= 1'b0;
      last_q <= 1'b0;
      finish_q <= 1'b0;
      distance_q <= '0;
      distance_over_q <= 1'b0;
      distance_clean_q <= 1'b0;
      sync_count_q <= '0;
      crc_ok_count_q <= '0;
      crc_fail_count_q <= '0;
      repeat_count_q <= '0;
      timeout_count_q <= '0;
      fade_floor_q <= '0;
    end else begin
      write_q  <= 1'b0;
      finish_q <= 1'b0;

      // Advance one bit
      if (det_valid && !signal_fade) begin
        position_q <= position_next;
        if (capture_q) begin
          if (sync_found) begin
            rival_q <= 1'b1;
          end
          distance_q <= distance_q + DistanceWidth'(det_hard ^ combined_bit_q);
          if (position_next == PositionWidth'(LastCrc)) begin
            capture_q <= 1'b0;
            write_q <= 1'b1;
            last_q <= 1'b1;
          end else if (position_next[5:0] == '0 && position_next <= PositionWidth'(LastPayload)) begin
            write_q <= 1'b1;
          end
        end else if (capture_start) begin
          capture_q <= 1'b1;
          position_q <= '0;
          last_q <= 1'b0;
          ignore_q <= 1'b0;
          rival_q <= 1'b0;
          phase_known_q <= 1'b1;
          coasted_q <= coast_start;
          distance_q <= '0;
          if (state_q == FrameHunt) begin
            state_q <= FrameUnconfirmed;
            held_fails_q <= '0;
          end
          if (coast_start) begin
            miss_q <= miss_q + 1'b1;
          end else begin
            miss_q <= '0;
            fade_floor_q <= det_sum >> FramerFadeShift;
            sync_count_q <= sync_count_q + {15'd0, ~&sync_count_q};
          end
        end else begin
          if (at_expected) begin
            ignore_q <= 1'b0;
          end
          if (state_q != FrameHunt && at_expected) begin
            state_q <= FrameHunt;
            miss_q  <= '0;
            fail_q  <= 1'b0;
          end
        end
      end

      // Weigh the distance against the limit while the last words are written
      if (write_q) begin
        finish_q <= last_q;
        if (last_q) begin
          distance_over_q  <= distance_q > DistanceWidth'(comb_cfg_i.distance);
          distance_clean_q <= distance_q == '0;
        end
      end

      // Close the telegram
      if (finish_q) begin
        if (delivered_ok) begin
          state_q <= FrameConfirmed;
          fail_q <= 1'b0;
          crc_ok_count_q <= crc_ok_count_q + {15'd0, ~&crc_ok_count_q};
        end else begin
          crc_fail_count_q <= crc_fail_count_q + {15'd0, ~&crc_fail_count_q};
          if (state_q == FrameUnconfirmed) begin
            if (phase_spent) begin
              state_q  <= FrameHunt;
              ignore_q <= rival_q;
              miss_q   <= '0;
            end else begin
              held_fails_q <= held_fails_q + 1'b1;
            end
          end else if (fail_q) begin
            state_q <= FrameHunt;
            fail_q  <= 1'b0;
            miss_q  <= '0;
          end else begin
            fail_q <= 1'b1;
          end
        end
        if (repeat_match) begin
          repeat_count_q <= repeat_count_q + {15'd0, ~&repeat_count_q};
        end
      end

      // Drop an open capture and the frame phase when the bits stop or fade
      if (capture_drop) begin
        state_q <= FrameHunt;
        capture_q <= 1'b0;
        position_q <= '0;
        last_q <= 1'b0;
        ignore_q <= 1'b0;
        miss_q <= '0;
        fail_q <= 1'b0;
        phase_known_q <= 1'b0;
        if (capture_q) begin
          timeout_count_q <= timeout_count_q + {15'd0, ~&timeout_count_q};
        end
      end
    end
  end

  // Take each combined bit one cycle ahead of its own decision
  always_ff @(posedge clk_i) begin
    if (comb_i.valid) begin
      combined_bit_q <= comb_i.bit_value;
    end
  end

  // Soft quality and sync marks
  always_ff @(posedge clk_i) begin
    if (det_valid) begin
      if (capture_q) begin
        quality_sum_q <= quality_sum_q + QualityWidth'(det_magnitude);
      end else if (capture_start) begin
        quality_sum_q <= QualityWidth'(det_sum);
        sync_stamp_q  <= det_first_stamp;
        sync_locked_q <= det_first_locked;
        sync_errors_q <= coast_start ? CoastErrors : det_errors[1:0];
      end
    end
  end

  // Single and combined copies
  assign capture_bit = det_valid && capture_q;
  assign payload_bit = position_next <= PositionWidth'(LastPayload);
  assign crc_check   = write_q && last_q;

  qf_framer_copy u_single (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (capture_start),
      .shift_i  (capture_bit),
      .payload_i(payload_bit),
      .bit_i    (det_hard),
      .check_i  (crc_check),
      .word_o   (single_word),
      .crc_ok_o (single_crc_ok)
  );

  qf_framer_copy u_combined (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (capture_start),
      .shift_i  (capture_bit),
      .payload_i(payload_bit),
      .bit_i    (combined_bit_q),
      .check_i  (crc_check),
      .word_o   (combined_word),
      .crc_ok_o (combined_crc_ok)
  );

  // Telegram banks
  qf_framer_banks #(
      .read_t(read_t)
  ) u_banks (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .start_i         (capture_start),
      .drop_i          (capture_drop),
      .hold_i          (hold_i),
      .write_i         (write_q),
      .last_i          (last_q),
      .single_word_i   (single_word),
      .combined_word_i (combined_word),
      .close_i         (finish_q),
      .keep_i          (delivered_ok),
      .combined_i      (deliver_combined),
      .read_i          (read_i),
      .read_data_o     (read_data_o),
      .single_bank_o   (single_bank),
      .combined_bank_o (combined_bank),
      .stored_o        (stored),
      .single_equal_o  (single_equal),
      .combined_equal_o(combined_equal)
  );

  // Take the reversal count of the hold with each bit
  assign watch_limit = (watch_log2_i > HoldMaxShift) ? HoldMaxReversals :
      ReversalWidth'(HoldBaseReversals << watch_log2_i);

  always_ff @(posedge clk_i) begin
    if (bit_i.valid) begin
      bit_limit_q <= watch_limit;
    end
  end

  // Hold the locked mark of the sync stamp over the next H reversals
  assign hold_reached = det_hard && (hold_count_q + 1'b1 == hold_limit_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_start_q <= 1'b0;
      hold_open_q  <= 1'b0;
      hold_held_q  <= 1'b0;
      hold_limit_q <= HoldMaxReversals;
      hold_count_q <= '0;
    end else begin
      hold_start_q <= 1'b0;

      // Start with the sync window, which the detector has counted up to its first unlocked bit
      if (capture_start) begin
        hold_start_q <= 1'b1;
        hold_open_q  <= 1'b0;
        hold_held_q  <= 1'b0;
        hold_limit_q <= bit_limit_q;
        hold_count_q <= '0;
      end else if (hold_start_q) begin
        if (ReversalWidth'(det_run_ones) >= hold_limit_q) begin
          hold_held_q  <= 1'b1;
          hold_count_q <= hold_limit_q;
        end else begin
          hold_open_q  <= det_run_whole;
          hold_count_q <= ReversalWidth'(det_run_ones);
        end
      end else if (det_valid && capture_q && hold_open_q) begin
        // Count the reversals of the captured bits until H or an unlocked bit
        if (!det_locked) begin
          hold_open_q <= 1'b0;
        end else if (det_hard) begin
          hold_count_q <= hold_count_q + 1'b1;
          if (hold_reached) begin
            hold_open_q <= 1'b0;
            hold_held_q <= 1'b1;
          end
        end
      end
    end
  end

  // Report the telegram
  assign repeat_match = deliver_combined ? combined_equal : (single_crc_ok && single_equal);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
      ev_crc_fail_q <= 1'b0;
    end else begin
      done_q.valid  <= finish_q && stored;
      ev_crc_fail_q <= finish_q && !delivered_ok;
      if (finish_q) begin
        done_q.depth <= deliver_combined ? comb_i.depth : SingleDepth;
        done_q.bank <= deliver_combined ? combined_bank : single_bank;
        done_q.crc_ok <= delivered_ok;
        done_q.repeat_match <= repeat_match;
        done_q.sync_errors <= sync_errors_q;
        done_q.quality <= quality_sum_q[QualityWidth-1-:16];
        done_q.stamp_locked <= sync_locked_q;
        done_q.stamp_held <= hold_held_q;
        done_q.stamp <= sync_stamp_q;
      end
    end
  end

  assign done_o = done_q;

  // Tell the combiner where repeats start and end
  always_comb begin
    ctl_d = '0;
    ctl_d.start = capture_start;
    ctl_d.coasted = capture_start && coast_start;
    ctl_d.same_phase = capture_start && phase_known_q && at_expected;
    ctl_d.drop = capture_drop;
    ctl_d.finish = finish_q;
    ctl_d.combined = finish_q && deliver_combined && stored;
    ctl_d.content = finish_q && content_trip;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q <= '0;
    end else begin
      ctl_q <= ctl_d;
    end
  end

  assign comb_ctl_o = ctl_q;

  always_comb begin
    status_o = '0;
    status_o.state = state_q;
    status_o.sync_count = sync_count_q;
    status_o.crc_ok_count = crc_ok_count_q;
    status_o.crc_fail_count = crc_fail_count_q;
    status_o.repeat_count = repeat_count_q;
    status_o.ev_crc_fail = ev_crc_fail_q;
    status_o.timeout_count = timeout_count_q;
  end

  // Completion is a one-cycle pulse
  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o.valid |=> !done_o.valid);

  // A time-out never meets a bit or a closing telegram
  a_timeout_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bit_timeout || restart_take |-> !det_valid && !write_q && !finish_q && !done_q.valid);

  // A held stamp is a locked one
  a_held_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o.valid && done_o.stamp_held |-> done_o.stamp_locked);

  // H is at least four, because 4 << 8 wraps to zero in ten bits
  a_hold_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_limit_q >= HoldBaseReversals);

  // The hold counts no reversal past H
  a_hold_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_count_q <= hold_limit_q);

  // An open hold has not reached H
  a_hold_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_open_q |-> !hold_held_q && hold_count_q < hold_limit_q);

  // Bits arrive after the previous telegram has closed
  a_bit_after_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni) det_valid |-> !(write_q || finish_q));

  // The combined bit arrives one cycle ahead of the detector's bit
  a_combined_bit_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni) comb_i.valid |=> det_valid);

  a_combined_bit_present :
  assert property (@(posedge clk_i) disable iff (!rst_ni) det_valid |-> $past(comb_i.valid));

  // Only 992 positions are counted, so the distance stays below its 1,023 limit
  a_distance_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) distance_q <= DistanceWidth'(LastCrc));

  // A combined copy is CRC-valid, found at its own sync and spans two repeats or more
  a_combined_delivery :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      comb_ctl_o.combined |-> done_o.valid && done_o.crc_ok && done_o.depth >= MinCombinedDepth &&
      done_o.sync_errors != CoastErrors);

  // No combined copy of a voided repeat, nor with combining off
  a_combined_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) comb_ctl_o.combined |-> !$past(
      comb_i.voided
  ) && $past(
      combining
  ));

  // A single copy has depth 1
  a_single_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o.valid && !comb_ctl_o.combined |-> done_o.depth == SingleDepth);

  // Every completion finishes its repeat in the same cycle
  a_finish_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o.valid |-> comb_ctl_o.finish);

  // Qualifiers come only with their pulse
  a_ctl_qualifiers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (comb_ctl_o.coasted || comb_ctl_o.same_phase |-> comb_ctl_o.start) and
      (comb_ctl_o.combined || comb_ctl_o.content |-> comb_ctl_o.finish));

  // Start, drop and finish are one-cycle pulses that never coincide
  a_ctl_pulses :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {comb_ctl_o.start, comb_ctl_o.drop, comb_ctl_o.finish}
  ) and(comb_ctl_o.start || comb_ctl_o.finish |=> !comb_ctl_o.start && !comb_ctl_o.finish));

  // A start or finish never meets a bit or a combined bit
  a_ctl_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      comb_ctl_o.start || comb_ctl_o.finish |-> !bit_i.valid && !comb_i.valid);

  // A held phase has failed fewer than D repeats
  a_held_fails :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_fails_q < MaxDepth);

endmodule
