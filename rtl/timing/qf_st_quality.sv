// Timing quality and lock

// Only the quality and lock fields of the configuration are read here
/* verilator lint_off UNUSEDSIGNAL */
module qf_st_quality
  import qf_pkg::*;
#(
    parameter int unsigned ErrorWidth = 8
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           restart_i,
    input  qf_st_cfg_t                     cfg_i,
    input  logic                           clear_i,
    input  logic                           crossing_i,
    input  logic          [ErrorWidth-1:0] abs_error_i,
    input  logic                           strobe_i,
    input  logic                           assist_i,
    input  logic                           watch_i,
    output logic                           reacquire_o,
    output qf_st_status_t                  status_o
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned QualityWidth = 16;
  localparam int unsigned QualityFrac = 4;
  localparam int unsigned MaxWindowLog2 = 15;
  localparam int unsigned BitCountWidth = MaxWindowLog2 + 1;
  localparam int unsigned CrossCountWidth = MaxWindowLog2 + 6;
  localparam int unsigned SumWidth = CrossCountWidth + ErrorWidth;
  localparam int unsigned DividendWidth = SumWidth + QualityFrac;
  localparam int unsigned HeadWidth = CrossCountWidth + 1;
  localparam logic [QualityWidth-1:0] QualityMax = '1;
  localparam int unsigned FarCountWidth = 16;
  localparam int unsigned ExitHoldWidth = 8;

  logic [BitCountWidth-1:0] window_bits_q;
  logic [CrossCountWidth-1:0] window_crossings_q;
  logic [SumWidth-1:0] window_sum_q;
  logic window_end;

  logic divide_start_q;
  logic [DividendWidth-1:0] dividend_q;
  logic [CrossCountWidth-1:0] divisor_q;
  logic saturate;
  logic saturate_q;
  logic divide_busy;
  logic quality_valid;
  logic [QualityWidth-1:0] divide_quotient;
  logic [QualityWidth-1:0] quotient;
  logic in_flight_q;
  logic discard_q;
  logic window_taken;

  logic [QualityWidth-1:0] quality_q;
  logic lock_q;
  logic tracking_q;
  logic [7:0] good_count_q;
  logic [7:0] gear_count_q;
  logic [BitCountWidth-1:0] exit_bits_q;
  logic [FarCountWidth-1:0] far_count_q;
  logic [ExitHoldWidth-1:0] exit_bad_q;
  logic [15:0] lock_loss_count_q;
  logic [15:0] watch_count_q;
  logic ev_lock_loss_q;
  logic reacquire_q;

  logic window_good;
  logic window_reacquire;
  logic lock_enter;
  logic lock_drop;
  logic [7:0] hold_target;
  logic [ExitHoldWidth-1:0] exit_target;
  logic [BitCountWidth-1:0] exit_length;
  logic exit_end;
  logic exit_bad;
  logic far_crossing;
  logic [BitCountWidth-1:0] window_length;

  assign window_length = BitCountWidth'(1) << cfg_i.quality_window_log2;
  assign window_end = strobe_i && (window_bits_q + 1'b1 >= window_length);

  // Accumulate crossing errors over the bit window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_bits_q <= '0;
      window_crossings_q <= '0;
      window_sum_q <= '0;
    end else if (clear_i || window_end) begin
      window_bits_q <= '0;
      window_crossings_q <= '0;
      window_sum_q <= '0;
    end else begin
      if (strobe_i) begin
        window_bits_q <= window_bits_q + 1'b1;
      end
      if (crossing_i && !(&window_crossings_q)) begin
        window_crossings_q <= window_crossings_q + 1'b1;
        window_sum_q <= window_sum_q + SumWidth'(abs_error_i);
      end
    end
  end

  // Divide the error sum by the crossing count
  // A quotient that would not fit, and a window with no crossing, read as the worst quality. The
  // divider then runs on 0 / 1, so that every window's quality comes after the same latency.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      divide_start_q <= 1'b0;
    end else begin
      divide_start_q <= window_end && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (window_end) begin
      dividend_q <= {window_sum_q, QualityFrac'(0)};
      divisor_q  <= window_crossings_q;
    end
    if (divide_start_q) begin
      saturate_q <= saturate;
    end
  end

  assign saturate = HeadWidth'(dividend_q[DividendWidth-1:QualityWidth]) >= HeadWidth'(divisor_q);

  qf_divider #(
      .DividendWidth(DividendWidth),
      .DivisorWidth (CrossCountWidth),
      .QuotientWidth(QualityWidth)
  ) u_divider (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (divide_start_q),
      .dividend_i(saturate ? '0 : dividend_q),
      .divisor_i (saturate ? CrossCountWidth'(1) : divisor_q),
      .busy_o    (divide_busy),
      .done_o    (quality_valid),
      .quotient_o(divide_quotient)
  );

  assign quotient = saturate_q ? QualityMax : divide_quotient;

  // Discard a window whose mean is still being formed when a restart comes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= 1'b0;
      discard_q   <= 1'b0;
    end else begin
      if (window_end && !clear_i) begin
        in_flight_q <= 1'b1;
      end else if (quality_valid) begin
        in_flight_q <= 1'b0;
      end
      if (restart_i && ((window_end && !clear_i) || in_flight_q)) begin
        discard_q <= 1'b1;
      end else if (quality_valid) begin
        discard_q <= 1'b0;
      end
    end
  end

  assign window_taken = quality_valid && !discard_q;

  // Enter lock on consecutive good windows
  assign window_good = quotient < cfg_i.lock_thresh;
  assign window_reacquire = quotient >= cfg_i.reacquire_thresh;
  assign hold_target = (cfg_i.lock_hold == '0) ? 8'd1 : cfg_i.lock_hold;
  assign lock_enter = window_taken && !lock_q && window_good
      && (good_count_q + 1'b1 >= hold_target || assist_i);

  // Count far crossings over exit windows while locked
  // The mean error of a locked window overlaps that of noise at 6.2 dB, while the share of
  // crossings more than exit_far from the boundary does not, so lock is dropped on that count.
  assign exit_length = BitCountWidth'(1) << cfg_i.exit_window_log2;
  assign exit_end = lock_q && strobe_i && (exit_bits_q + 1'b1 >= exit_length);
  assign far_crossing = crossing_i && (abs_error_i > cfg_i.exit_far);
  assign exit_bad = far_count_q >= cfg_i.exit_thresh;
  assign exit_target = (cfg_i.exit_hold == '0) ? ExitHoldWidth'(1) : cfg_i.exit_hold;
  assign lock_drop = exit_end && exit_bad && (exit_bad_q + 1'b1 >= exit_target);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exit_bits_q <= '0;
      far_count_q <= '0;
      exit_bad_q  <= '0;
    end else if (restart_i || clear_i || !lock_q || exit_end) begin
      exit_bits_q <= '0;
      far_count_q <= '0;
      if (!lock_q || restart_i || lock_drop) begin
        exit_bad_q <= '0;
      end else if (exit_end) begin
        exit_bad_q <= exit_bad ? exit_bad_q + 1'b1 : '0;
      end
    end else begin
      if (strobe_i) begin
        exit_bits_q <= exit_bits_q + 1'b1;
      end
      if (far_crossing && !(&far_count_q)) begin
        far_count_q <= far_count_q + 1'b1;
      end
    end
  end

  // Decide lock
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quality_q <= QualityMax;
      lock_q <= 1'b0;
      good_count_q <= '0;
      lock_loss_count_q <= '0;
      ev_lock_loss_q <= 1'b0;
      reacquire_q <= 1'b0;
    end else begin
      ev_lock_loss_q <= 1'b0;
      reacquire_q <= 1'b0;
      // Drop lock on a restart without counting a loss, because the input changed source
      if (restart_i) begin
        quality_q <= QualityMax;
        lock_q <= 1'b0;
        good_count_q <= '0;
      end else begin
        if (window_taken) begin
          quality_q <= quotient;
        end
        if (lock_enter) begin
          lock_q <= 1'b1;
          good_count_q <= '0;
        end else if (window_taken && !lock_q) begin
          if (window_good) begin
            good_count_q <= good_count_q + 1'b1;
          end else begin
            // Stay out of acquisition after a bad window that follows a good one or reads below
            // the reacquire threshold
            good_count_q <= '0;
            reacquire_q  <= good_count_q == '0 && window_reacquire;
          end
        end
        if (lock_drop) begin
          lock_q <= 1'b0;
          good_count_q <= '0;
          ev_lock_loss_q <= 1'b1;
          reacquire_q <= 1'b1;
          if (!(&lock_loss_count_q)) begin
            lock_loss_count_q <= lock_loss_count_q + 1'b1;
          end
        end
      end
    end
  end

  // Shift to tracking gains after the gear hold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q   <= 1'b0;
      gear_count_q <= '0;
    end else if (!lock_q || lock_drop || restart_i) begin
      tracking_q   <= 1'b0;
      gear_count_q <= '0;
    end else if (!tracking_q) begin
      if (gear_count_q >= cfg_i.gear_hold) begin
        tracking_q <= 1'b1;
      end else if (strobe_i) begin
        gear_count_q <= gear_count_q + 1'b1;
      end
    end
  end

  assign reacquire_o = reacquire_q;
  assign status_o = '{
          lock: lock_q,
          tracking: tracking_q,
          quality: quality_q,
          lock_loss_count: lock_loss_count_q,
          watch_count: watch_count_q,
          ev_lock_loss: ev_lock_loss_q
      };

  // Count the withdrawals by the watch, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_count_q <= '0;
    end else if (watch_i && !(&watch_count_q)) begin
      watch_count_q <= watch_count_q + 1'b1;
    end
  end

  // Window ends never overlap a division
  a_divider_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_end |-> !divide_busy && !divide_start_q);

  a_tracking_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracking_q |-> lock_q);

  a_exit_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_q |-> exit_bad_q < exit_target);

  a_enter_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(lock_enter && lock_drop));

  a_exit_unlocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lock_q |=> exit_bits_q == '0 && far_count_q == '0);

  a_discard_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) discard_q |-> in_flight_q);

  a_loss_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_lock_loss_q |=> !ev_lock_loss_q);

  a_watch_count_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_count_q != $past(
      watch_count_q
  ) |-> watch_count_q == $past(
      watch_count_q
  ) + 1'b1 && $past(
      watch_i
  ));

  a_watch_count_saturates :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &watch_count_q |=> &watch_count_q);

endmodule
