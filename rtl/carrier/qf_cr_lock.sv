// Carrier lock and gear

module qf_cr_lock #(
    parameter int unsigned ErrorWidth = 20
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         restart_i,
    input  logic        [           3:0] lock_window_log2_i,
    input  logic        [          15:0] lock_enter_thresh_i,
    input  logic        [          15:0] lock_exit_thresh_i,
    input  logic        [           7:0] lock_enter_hold_i,
    input  logic        [           7:0] lock_exit_hold_i,
    input  logic        [           7:0] gear_hold_i,
    input  logic                         error_valid_i,
    input  logic signed [ErrorWidth-1:0] error_i,
    output logic                         lock_o,
    output logic                         tracking_o,
    output logic        [          15:0] lock_metric_o,
    output logic        [          15:0] lock_loss_count_o,
    output logic                         ev_lock_loss_o
);

  import qf_pkg::SamplesPerBit;

  localparam int unsigned BitShift = $clog2(SamplesPerBit);
  localparam int unsigned MaxLog2 = 15;
  localparam int unsigned CountWidth = MaxLog2 + BitShift;
  localparam int unsigned CosWidth = 16;
  localparam int unsigned CosSumWidth = CosWidth + CountWidth;
  localparam int unsigned IndexWidth = 7;
  localparam int unsigned HoldWidth = 8;

  logic                          index_valid_q;
  logic        [ IndexWidth-1:0] index_q;
  logic                          cos_valid_q;
  logic signed [   CosWidth-1:0] cos_q;

  logic        [ CountWidth-1:0] lock_count_q;
  logic signed [CosSumWidth-1:0] cos_sum_q;
  logic                          lock_total_valid_q;
  logic signed [CosSumWidth-1:0] lock_total_q;
  logic                          lock_average_valid_q;
  logic signed [   CosWidth-1:0] lock_average_q;

  logic                          lock_q;
  logic                          tracking_q;
  logic        [  HoldWidth-1:0] enter_run_q;
  logic        [  HoldWidth-1:0] exit_run_q;
  logic        [  HoldWidth-1:0] held_windows_q;
  logic        [           15:0] lock_loss_count_q;
  logic                          ev_lock_loss_q;

  logic        [ ErrorWidth-1:0] magnitude;
  logic signed [   CosWidth-1:0] cos_value;
  logic        [ CountWidth-1:0] lock_last;
  logic signed [CosSumWidth-1:0] cos_sum_next;
  logic        [  HoldWidth-1:0] enter_need;
  logic        [  HoldWidth-1:0] exit_need;
  logic                          metric_high;
  logic                          metric_low;
  logic        [            4:0] lock_shift;

  // Look up the cosine of the error magnitude
  assign magnitude = $unsigned(error_i[ErrorWidth-1] ? -error_i : error_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_valid_q <= 1'b0;
      cos_valid_q   <= 1'b0;
    end else begin
      index_valid_q <= error_valid_i && !restart_i;
      cos_valid_q   <= index_valid_q && !restart_i;
    end
  end

  // The magnitude of the most negative error is a half turn, which lands in the last entry
  always_ff @(posedge clk_i) begin
    if (error_valid_i) begin
      index_q <= magnitude[ErrorWidth-1] ? {IndexWidth{1'b1}} : magnitude[ErrorWidth-2-:IndexWidth];
    end
  end

  qf_cr_cos_table u_cos_table (
      .index_i(index_q),
      .cos_o  (cos_value)
  );

  always_ff @(posedge clk_i) begin
    if (index_valid_q) begin
      cos_q <= cos_value;
    end
  end

  // Accumulate the lock window
  assign lock_shift = {1'b0, lock_window_log2_i} + 5'(BitShift);
  assign lock_last = (CountWidth'(1'b1) << lock_shift) - 1'b1;
  assign cos_sum_next = cos_sum_q + CosSumWidth'(cos_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_count_q <= '0;
      cos_sum_q <= '0;
      lock_total_valid_q <= 1'b0;
      lock_total_q <= '0;
    end else if (restart_i) begin
      lock_count_q <= '0;
      cos_sum_q <= '0;
      lock_total_valid_q <= 1'b0;
    end else begin
      lock_total_valid_q <= 1'b0;
      if (cos_valid_q) begin
        if (lock_count_q >= lock_last) begin
          lock_count_q <= '0;
          cos_sum_q <= '0;
          lock_total_valid_q <= 1'b1;
          lock_total_q <= cos_sum_next;
        end else begin
          lock_count_q <= lock_count_q + 1'b1;
          cos_sum_q <= cos_sum_next;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_average_valid_q <= 1'b0;
      lock_average_q <= '0;
    end else if (restart_i) begin
      lock_average_valid_q <= 1'b0;
      lock_average_q <= '0;
    end else begin
      lock_average_valid_q <= lock_total_valid_q;
      if (lock_total_valid_q) begin
        lock_average_q <= CosWidth'(lock_total_q >>> lock_shift);
      end
    end
  end

  // Decide lock and gear at each window end
  assign enter_need  = (lock_enter_hold_i == '0) ? HoldWidth'(1) : lock_enter_hold_i;
  assign exit_need   = (lock_exit_hold_i == '0) ? HoldWidth'(1) : lock_exit_hold_i;
  assign metric_high = lock_average_q >= $signed(lock_enter_thresh_i);
  assign metric_low  = lock_average_q < $signed(lock_exit_thresh_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= 1'b0;
      tracking_q <= 1'b0;
      enter_run_q <= '0;
      exit_run_q <= '0;
      held_windows_q <= '0;
      lock_loss_count_q <= '0;
      ev_lock_loss_q <= 1'b0;
    end else if (restart_i) begin
      // Drop lock without a loss event, because the signal has changed rather than faded
      lock_q <= 1'b0;
      tracking_q <= 1'b0;
      enter_run_q <= '0;
      exit_run_q <= '0;
      held_windows_q <= '0;
      ev_lock_loss_q <= 1'b0;
    end else begin
      ev_lock_loss_q <= 1'b0;
      if (lock_average_valid_q) begin
        if (!lock_q) begin
          if (metric_high && enter_run_q + 1'b1 >= enter_need) begin
            lock_q <= 1'b1;
            tracking_q <= gear_hold_i == '0;
            enter_run_q <= '0;
            held_windows_q <= '0;
          end else begin
            enter_run_q <= metric_high ? enter_run_q + 1'b1 : '0;
          end
        end else if (metric_low && exit_run_q + 1'b1 >= exit_need) begin
          lock_q <= 1'b0;
          tracking_q <= 1'b0;
          exit_run_q <= '0;
          ev_lock_loss_q <= 1'b1;
          if (lock_loss_count_q != '1) begin
            lock_loss_count_q <= lock_loss_count_q + 1'b1;
          end
        end else begin
          exit_run_q <= metric_low ? exit_run_q + 1'b1 : '0;
          if (!tracking_q) begin
            if (held_windows_q + 1'b1 >= gear_hold_i) begin
              tracking_q <= 1'b1;
            end
            held_windows_q <= held_windows_q + 1'b1;
          end
        end
      end
    end
  end

  assign lock_o = lock_q;
  assign tracking_o = tracking_q;
  assign lock_metric_o = $unsigned(lock_average_q);
  assign lock_loss_count_o = lock_loss_count_q;
  assign ev_lock_loss_o = ev_lock_loss_q;

  // Gear and event consistency
  a_tracking_needs_lock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracking_q |-> lock_q);

  a_loss_drops_lock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_lock_loss_q |-> !lock_q && !tracking_q);

  // Restart starts a new window and counts no loss
  a_restart_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restart_i |=> !lock_q && !tracking_q && !ev_lock_loss_q && lock_count_q == '0 && lock_average_q == '0);

  a_restart_not_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restart_i |=> $stable(lock_loss_count_q));

endmodule
