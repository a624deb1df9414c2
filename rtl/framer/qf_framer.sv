// Differential detector and framer

module qf_framer #(
    parameter type bit_t = qf_pkg::qf_bit_t,
    parameter type read_t = qf_pkg::qf_bank_read_t,
    parameter type done_t = qf_pkg::qf_frame_done_t,
    parameter type status_t = qf_pkg::qf_fr_status_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            restart_i,
    input  logic    [                  3:0] watch_log2_i,
    input  bit_t                            bit_i,
    input  logic    [ qf_pkg::NumBanks-1:0] hold_i,
    input  read_t                           read_i,
    output logic    [qf_pkg::WordWidth-1:0] read_data_o,
    output done_t                           done_o,
    output status_t                         status_o
);

  import qf_pkg::*;

  localparam int unsigned PositionWidth = $clog2(TelegramBits);
  localparam int unsigned LastPayload = PayloadBits;
  localparam int unsigned LastCrc = PayloadBits + CrcBits;
  localparam int unsigned QualityWidth = 26;
  localparam int unsigned CountWidth = 16;
  localparam int unsigned RamWords = NumBanks * BankWords;
  localparam int unsigned RamAddrWidth = $clog2(RamWords);
  localparam logic [1:0] CoastErrors = 2'd3;
  localparam int unsigned IdleWidth = $clog2(FramerIdleCycles + 1);
  localparam int unsigned QuietCycles = 9;
  localparam int unsigned ReversalWidth = 10;
  localparam logic [ReversalWidth-1:0] HoldBaseReversals = ReversalWidth'(4);
  localparam logic [ReversalWidth-1:0] HoldMaxReversals = ReversalWidth'(1023);
  localparam logic [3:0] HoldMaxShift = 4'd7;

  logic                                    det_valid;
  logic                                    det_hard;
  logic            [                 15:0] det_magnitude;
  logic            [                  5:0] det_errors;
  logic                                    det_full;
  logic            [                 20:0] det_sum;
  qf_time_t                                det_first_stamp;
  logic                                    det_first_locked;
  logic                                    det_locked;
  logic            [                  5:0] det_run_ones;
  logic                                    det_run_whole;

  qf_frame_state_e                         state_q;
  logic                                    capture_q;
  logic            [    PositionWidth-1:0] position_q;
  logic                                    ignore_q;
  logic                                    rival_q;
  logic            [                  1:0] miss_q;
  logic                                    fail_q;
  logic            [          CrcBits-1:0] crc_q;
  logic            [        WordWidth-1:0] word_q;
  logic            [BankWordAddrWidth-1:0] word_index_q;
  logic                                    write_q;
  logic                                    last_q;
  logic                                    finish_q;
  logic                                    bank_q;
  logic                                    stored_q;
  logic                                    ref_bank_q;
  logic                                    ref_valid_q;
  logic                                    ref_pending_q;
  logic                                    ref_inflight_q;
  logic            [        WordWidth-1:0] ref_word_q;
  logic                                    equal_q;
  logic                                    crc_ok_q;
  logic            [     QualityWidth-1:0] quality_sum_q;
  qf_time_t                                sync_stamp_q;
  logic                                    sync_locked_q;
  logic            [                  1:0] sync_errors_q;
  done_t                                   done_q;
  logic            [       CountWidth-1:0] sync_count_q;
  logic            [       CountWidth-1:0] crc_ok_count_q;
  logic            [       CountWidth-1:0] crc_fail_count_q;
  logic            [       CountWidth-1:0] repeat_count_q;
  logic                                    ev_crc_fail_q;
  logic            [        IdleWidth-1:0] idle_cycles_q;
  logic            [       CountWidth-1:0] timeout_count_q;
  logic            [                 20:0] fade_floor_q;
  logic            [    ReversalWidth-1:0] bit_limit_q;
  logic            [    ReversalWidth-1:0] hold_limit_q;
  logic            [    ReversalWidth-1:0] hold_count_q;
  logic                                    hold_start_q;
  logic                                    hold_open_q;
  logic                                    hold_held_q;

  logic            [    PositionWidth-1:0] position_next;
  logic                                    sync_found;
  logic                                    at_expected;
  logic                                    hunt_start;
  logic                                    expected_start;
  logic                                    coast_start;
  logic                                    capture_start;
  logic                                    preferred_bank;
  logic                                    forced_bank;
  logic                                    crc_feedback;
  logic            [        WordWidth-1:0] write_data;
  logic                                    ram_write;
  logic                                    ref_read;
  logic                                    ram_read;
  logic            [     RamAddrWidth-1:0] ram_read_addr;
  logic            [        WordWidth-1:0] ram_read_data;
  logic                                    repeat_match;
  logic                                    bit_timeout;
  logic                                    restart_pending_q;
  logic                                    restart_take;
  logic                                    signal_fade;
  logic                                    capture_drop;
  logic            [    ReversalWidth-1:0] watch_limit;
  logic                                    hold_reached;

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
  assign position_next = position_q + 1'b1;
  assign at_expected = (position_next == '0);
  assign sync_found = det_full && (det_errors <= 6'(SyncMaxErrors));
  assign hunt_start = (state_q == FrameHunt) && sync_found && !(ignore_q && at_expected);
  assign expected_start = (state_q == FrameConfirmed) && at_expected && sync_found;
  assign coast_start = (state_q == FrameConfirmed) && at_expected && !sync_found && (miss_q < 2'd2);
  assign capture_start = det_valid && !signal_fade && !capture_q &&
      (hunt_start || expected_start || coast_start);

  // Write the bank that does not hold the last good telegram, unless the voter holds it
  assign preferred_bank = !ref_bank_q;
  assign forced_bank = hold_i[preferred_bank] && !hold_i[ref_bank_q];

  assign crc_feedback = crc_q[CrcBits-1] ^ det_hard;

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
      write_q <= 1'b0;
      last_q <= 1'b0;
      finish_q <= 1'b0;
      bank_q <= 1'b0;
      stored_q <= 1'b0;
      ref_bank_q <= 1'b1;
      ref_valid_q <= 1'b0;
      ref_pending_q <= 1'b0;
      ref_inflight_q <= 1'b0;
      equal_q <= 1'b0;
      word_index_q <= '0;
      sync_count_q <= '0;
      crc_ok_count_q <= '0;
      crc_fail_count_q <= '0;
      repeat_count_q <= '0;
      timeout_count_q <= '0;
      fade_floor_q <= '0;
    end else begin
      write_q <= 1'b0;
      finish_q <= 1'b0;
      ref_inflight_q <= 1'b0;

      // Advance one bit
      if (det_valid && !signal_fade) begin
        position_q <= position_next;
        if (capture_q) begin
          if (sync_found) begin
            rival_q <= 1'b1;
          end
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
          word_index_q <= '0;
          ignore_q <= 1'b0;
          rival_q <= 1'b0;
          if (state_q == FrameHunt) begin
            state_q <= FrameUnconfirmed;
          end
          if (coast_start) begin
            miss_q <= miss_q + 1'b1;
          end else begin
            miss_q <= '0;
            fade_floor_q <= det_sum >> FramerFadeShift;
            sync_count_q <= sync_count_q + {15'd0, ~&sync_count_q};
          end
          bank_q   <= forced_bank ? ref_bank_q : preferred_bank;
          stored_q <= 1'b1;
          if (forced_bank) begin
            ref_valid_q <= 1'b0;
          end
          ref_pending_q <= ref_valid_q && !forced_bank;
          equal_q <= ref_valid_q && !forced_bank;
        end else begin
          if (at_expected) begin
            ignore_q <= 1'b0;
          end
          if (state_q == FrameConfirmed && at_expected) begin
            state_q <= FrameHunt;
            miss_q  <= '0;
            fail_q  <= 1'b0;
          end
        end
      end

      // Fetch the reference word from the other bank when the voter leaves the port free
      if (ref_read) begin
        ref_pending_q  <= 1'b0;
        ref_inflight_q <= 1'b1;
      end

      // Write a finished word and compare it with the reference
      if (write_q) begin
        if (hold_i[bank_q]) begin
          stored_q <= 1'b0;
        end
        if (ref_pending_q || ref_inflight_q || write_data != ref_word_q) begin
          equal_q <= 1'b0;
        end
        word_index_q <= word_index_q + 1'b1;
        ref_pending_q <= equal_q && !last_q;
        finish_q <= last_q;
      end

      // Close the telegram
      if (finish_q) begin
        if (crc_ok_q) begin
          state_q <= FrameConfirmed;
          fail_q <= 1'b0;
          crc_ok_count_q <= crc_ok_count_q + {15'd0, ~&crc_ok_count_q};
          if (stored_q) begin
            ref_bank_q  <= bank_q;
            ref_valid_q <= 1'b1;
          end
        end else begin
          crc_fail_count_q <= crc_fail_count_q + {15'd0, ~&crc_fail_count_q};
          if (state_q == FrameUnconfirmed) begin
            state_q  <= FrameHunt;
            ignore_q <= rival_q;
            miss_q   <= '0;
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
        ref_pending_q <= 1'b0;
        if (capture_q) begin
          timeout_count_q <= timeout_count_q + {15'd0, ~&timeout_count_q};
        end
      end
    end
  end

  // Payload shift, CRC and soft quality
  always_ff @(posedge clk_i) begin
    if (det_valid) begin
      if (capture_q) begin
        word_q <= {word_q[WordWidth-2:0], det_hard};
        quality_sum_q <= quality_sum_q + QualityWidth'(det_magnitude);
        if (position_next <= PositionWidth'(LastPayload)) begin
          crc_q <= {crc_q[CrcBits-2:0], 1'b0} ^ (crc_feedback ? CrcPolynomial : '0);
        end
      end else if (capture_start) begin
        crc_q <= CrcInit;
        quality_sum_q <= QualityWidth'(det_sum);
        sync_stamp_q <= det_first_stamp;
        sync_locked_q <= det_first_locked;
        sync_errors_q <= coast_start ? CoastErrors : det_errors[1:0];
      end
    end
  end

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_ok_q <= 1'b0;
    end else if (write_q && last_q) begin
      crc_ok_q <= ((crc_q ^ CrcFinalXor) == word_q[CrcBits-1:0]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (ref_inflight_q) begin
      ref_word_q <= ram_read_data;
    end
  end

  // Telegram banks, the voter has the read port first
  assign write_data = last_q ? {word_q[CrcBits-1:0], {(WordWidth - CrcBits) {1'b0}}} : word_q;
  assign ram_write = write_q && stored_q && !hold_i[bank_q];
  assign ref_read = ref_pending_q && !read_i.enable;
  assign ram_read = read_i.enable || ref_read;
  assign ram_read_addr = read_i.enable ? {read_i.bank, read_i.word} : {ref_bank_q, word_index_q};

  qf_ram_2p #(
      .Words(RamWords),
      .Width(WordWidth)
  ) u_banks (
      .clk_i       (clk_i),
      .write_i     (ram_write),
      .write_addr_i({bank_q, word_index_q}),
      .write_data_i(write_data),
      .read_i      (ram_read),
      .read_addr_i (ram_read_addr),
      .read_data_o (ram_read_data)
  );

  assign read_data_o  = ram_read_data;

  // Report the telegram
  assign repeat_match = crc_ok_q && equal_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
      ev_crc_fail_q <= 1'b0;
    end else begin
      done_q.valid  <= finish_q && stored_q;
      ev_crc_fail_q <= finish_q && !crc_ok_q;
      if (finish_q) begin
        done_q.bank <= bank_q;
        done_q.crc_ok <= crc_ok_q;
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

  // A held bank is never written
  a_held_bank_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_q && stored_q |-> !hold_i[bank_q]);

  // The voter holds at most one bank of a channel
  a_one_bank_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&hold_i));

  // Completion is a one-cycle pulse
  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o.valid |=> !done_o.valid);

  // A time-out never meets a bit or a closing telegram
  a_timeout_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bit_timeout || restart_take |-> !det_valid && !write_q && !finish_q && !done_q.valid);

  // Each reference word is fetched before its word is written
  a_reference_fetched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_q && equal_q |-> !ref_pending_q && !ref_inflight_q);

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

endmodule
