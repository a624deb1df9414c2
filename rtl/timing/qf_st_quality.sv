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
    input  qf_st_cfg_t                     cfg_i,
    input  logic                           clear_i,
    input  logic                           crossing_i,
    input  logic          [ErrorWidth-1:0] abs_error_i,
    input  logic                           strobe_i,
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
  localparam int unsigned RemainderWidth = CrossCountWidth + QualityWidth + 1;
  localparam int unsigned DivStepWidth = $clog2(QualityWidth + 1);
  localparam logic [QualityWidth-1:0] QualityMax = '1;

  logic [BitCountWidth-1:0] window_bits_q;
  logic [CrossCountWidth-1:0] window_crossings_q;
  logic [SumWidth-1:0] window_sum_q;
  logic window_end;

  logic divide_busy_q;
  logic [DivStepWidth-1:0] divide_step_q;
  logic [RemainderWidth-1:0] remainder_q;
  logic [CrossCountWidth-1:0] divisor_q;
  logic [QualityWidth-1:0] quotient_q;
  logic quality_valid_q;

  logic [QualityWidth-1:0] quality_q;
  logic lock_q;
  logic tracking_q;
  logic [7:0] good_count_q;
  logic [8:0] bad_count_q;
  logic [7:0] gear_count_q;
  logic [15:0] lock_loss_count_q;
  logic ev_lock_loss_q;
  logic reacquire_q;

  logic window_good;
  logic lock_drop;
  logic [7:0] hold_target;
  logic [8:0] exit_target;
  logic [RemainderWidth-1:0] divisor_shifted_q;
  logic [DivStepWidth-1:0] divide_step_d;
  logic [CrossCountWidth-1:0] divisor_d;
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
  // The quotient saturates, and a window with no crossing reads as the worst quality.
  // The shifted divisor is registered from the next step and divisor, so that the variable shift
  // stays out of the compare and subtract of the following cycle.
  always_comb begin
    divide_step_d = divide_step_q;
    if (window_end && !clear_i) begin
      divide_step_d = DivStepWidth'(QualityWidth);
    end else if (divide_busy_q && divide_step_q != '0) begin
      divide_step_d = divide_step_q - 1'b1;
    end
  end

  assign divisor_d = window_end ? window_crossings_q : divisor_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      divide_busy_q     <= 1'b0;
      divide_step_q     <= '0;
      divisor_shifted_q <= '0;
      quality_valid_q   <= 1'b0;
    end else begin
      quality_valid_q   <= 1'b0;
      divide_step_q     <= divide_step_d;
      divisor_shifted_q <= RemainderWidth'(divisor_d) << divide_step_d;
      if (window_end && !clear_i) begin
        divide_busy_q <= 1'b1;
      end else if (divide_busy_q && divide_step_q == '0) begin
        divide_busy_q   <= 1'b0;
        quality_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (window_end) begin
      remainder_q <= RemainderWidth'({window_sum_q, QualityFrac'(0)});
      divisor_q   <= window_crossings_q;
      quotient_q  <= '0;
    end else if (divide_busy_q) begin
      if (divide_step_q == DivStepWidth'(QualityWidth)) begin
        if (divisor_q == '0 || remainder_q >= divisor_shifted_q) begin
          quotient_q <= QualityMax;
        end
      end else if (quotient_q != QualityMax) begin
        if (remainder_q >= divisor_shifted_q) begin
          remainder_q <= remainder_q - divisor_shifted_q;
          quotient_q[divide_step_q[DivStepWidth-2:0]] <= 1'b1;
        end
      end
    end
  end

  // Decide lock from consecutive windows
  assign window_good = quotient_q < cfg_i.lock_thresh;
  assign hold_target = (cfg_i.lock_hold == '0) ? 8'd1 : cfg_i.lock_hold;
  // Drop lock only after twice the hold in bad windows. At 12 dB about one locked window in forty
  // reads bad, and two in a row came often enough to break a telegram.
  assign exit_target = {hold_target, 1'b0};
  assign lock_drop = quality_valid_q && lock_q && !window_good && (bad_count_q + 1'b1 >= exit_target);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quality_q <= QualityMax;
      lock_q <= 1'b0;
      good_count_q <= '0;
      bad_count_q <= '0;
      lock_loss_count_q <= '0;
      ev_lock_loss_q <= 1'b0;
      reacquire_q <= 1'b0;
    end else begin
      ev_lock_loss_q <= 1'b0;
      reacquire_q <= 1'b0;
      if (quality_valid_q) begin
        quality_q <= quotient_q;
        if (!lock_q) begin
          if (window_good) begin
            good_count_q <= good_count_q + 1'b1;
            if (good_count_q + 1'b1 >= hold_target) begin
              lock_q <= 1'b1;
              good_count_q <= '0;
              bad_count_q <= '0;
            end
          end else begin
            // Keep the histogram after a single bad window that follows a good one, because at
            // 10 dB about one window in eight reads bad with the phase right
            good_count_q <= '0;
            reacquire_q  <= good_count_q == '0;
          end
        end else if (!window_good) begin
          bad_count_q <= bad_count_q + 1'b1;
          if (lock_drop) begin
            lock_q <= 1'b0;
            bad_count_q <= '0;
            good_count_q <= '0;
            ev_lock_loss_q <= 1'b1;
            reacquire_q <= 1'b1;
            if (!(&lock_loss_count_q)) begin
              lock_loss_count_q <= lock_loss_count_q + 1'b1;
            end
          end
        end else begin
          bad_count_q <= '0;
        end
      end
    end
  end

  // Shift to tracking gains after the gear hold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q   <= 1'b0;
      gear_count_q <= '0;
    end else if (!lock_q || lock_drop) begin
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
          ev_lock_loss: ev_lock_loss_q
      };

  // Window ends never overlap a division
  a_divider_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_end |-> !divide_busy_q);

  a_tracking_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracking_q |-> lock_q);

  a_exit_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_q |-> bad_count_q < exit_target);

  a_loss_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_lock_loss_q |=> !ev_lock_loss_q);

endmodule
