// Carrier slip detector

module qf_cr_slip #(
    parameter int unsigned SampleWidth = 16,
    parameter int unsigned ErrorWidth  = 20
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          restart_i,
    input  logic        [            3:0] window_log2_i,
    input  logic        [            7:0] thresh_i,
    input  logic        [            7:0] snr_floor_i,
    input  logic                          tracking_i,
    input  logic                          bit_lock_i,
    input  logic                          bit_strobe_i,
    input  logic                          sample_valid_i,
    input  logic signed [SampleWidth-1:0] sample_i_i,
    input  logic signed [SampleWidth-1:0] sample_q_i,
    input  logic                          error_valid_i,
    input  logic signed [ ErrorWidth-1:0] error_i,
    output logic        [           15:0] slip_count_o,
    output logic                          ev_slip_o
);

  import qf_pkg::SamplesPerBit;

  localparam int unsigned Quarters = 4;
  localparam int unsigned QuarterWidth = SampleWidth + 3;
  localparam int unsigned SplitWidth = QuarterWidth + 2;
  localparam int unsigned CountWidth = 5;
  localparam int unsigned ErrorSumWidth = ErrorWidth + CountWidth;
  localparam int unsigned MaxShift = 19;
  localparam int unsigned MeanWidth = SampleWidth + MaxShift;
  localparam int unsigned CosWidth = 16;
  localparam int unsigned ProductWidth = QuarterWidth + CosWidth;
  localparam int unsigned LimitWidth = SampleWidth + 8;
  localparam int unsigned IndexWidth = 7;
  localparam logic [IndexWidth-1:0] QuarterTurnIndex = IndexWidth'(63);
  localparam logic [CountWidth-1:0] ShortestBit = CountWidth'(SamplesPerBit - 1);
  localparam logic [CountWidth-1:0] LongestBit = CountWidth'(SamplesPerBit + 1);
  localparam logic [CountWidth-1:0] LastInner = CountWidth'(SamplesPerBit - 2);

  typedef enum logic [2:0] {
    TestIdle,
    TestLookup,
    TestTable,
    TestRotate,
    TestDrain,
    TestSum,
    TestDecide
  } test_state_e;

  logic                            valid_d1_q;
  logic                            valid_d2_q;
  logic                            valid_d3_q;
  logic                            first_q;
  logic signed [  SampleWidth-1:0] hold_re_q;
  logic signed [  SampleWidth-1:0] hold_im_q;

  logic        [   CountWidth-1:0] count_q;
  logic signed [ QuarterWidth-1:0] sum_re_q        [    Quarters];
  logic signed [ QuarterWidth-1:0] sum_im_q        [    Quarters];
  logic                            started_q;
  logic                            bit_armed_q;
  logic        [   CountWidth-1:0] held_count_q;
  logic signed [ QuarterWidth-1:0] held_re_q       [    Quarters];
  logic signed [ QuarterWidth-1:0] held_im_q       [    Quarters];
  logic                            held_armed_q;
  logic signed [ErrorSumWidth-1:0] error_sum_q;

  logic        [    MeanWidth-1:0] noise_acc_q;
  logic        [    MeanWidth-1:0] level_acc_q;
  logic        [  SampleWidth-1:0] noise_mean_q;
  logic        [  SampleWidth-1:0] level_mean_q;
  logic                            snr_ok_q;
  logic        [   LimitWidth-1:0] limit_q;

  test_state_e                     state_q;
  logic        [              1:0] quarter_q;
  logic signed [ QuarterWidth-1:0] test_re_q       [    Quarters];
  logic signed [ QuarterWidth-1:0] test_im_q       [    Quarters];
  logic signed [ErrorSumWidth-1:0] turn_sum_q;
  logic        [   IndexWidth-1:0] cos_index_q;
  logic        [   IndexWidth-1:0] sin_index_q;
  logic                            sin_negative_q;
  logic signed [     CosWidth-1:0] cos_q;
  logic signed [     CosWidth-1:0] sin_q;
  logic signed [ ProductWidth-1:0] product_re_q;
  logic signed [ ProductWidth-1:0] product_im_q;
  logic                            product_valid_q;
  logic signed [ QuarterWidth-1:0] turned_q        [1:Quarters-1];
  logic signed [   SplitWidth-1:0] before_q        [1:Quarters-1];
  logic signed [   SplitWidth-1:0] after_q         [1:Quarters-1];
  logic        [   LimitWidth+1:0] limit_one_q;
  logic        [   LimitWidth+1:0] limit_two_q;
  logic        [   LimitWidth+1:0] limit_three_q;
  logic        [             15:0] slip_count_q;
  logic                            ev_slip_q;

  logic                            close_bit;
  logic        [              1:0] quarter_index;
  logic        [  SampleWidth-1:0] real_magnitude;
  logic        [  SampleWidth-1:0] imag_magnitude;
  logic        [              4:0] mean_shift;
  logic signed [ErrorSumWidth-1:0] error_sum_next;
  logic signed [ErrorSumWidth-1:0] turn_mean;
  logic        [ErrorSumWidth-1:0] turn_magnitude;
  logic        [   IndexWidth-1:0] turn_index;
  logic signed [     CosWidth-1:0] cos_value;
  logic signed [     CosWidth-1:0] sin_value;
  logic        [     Quarters-1:1] split_slip;

  function automatic logic [SplitWidth-1:0] magnitude(input logic signed [SplitWidth-1:0] value);
    return value[SplitWidth-1] ? $unsigned(-value) : $unsigned(value);
  endfunction

  // Wait two cycles for the bit strobe of each sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_d1_q <= 1'b0;
      valid_d2_q <= 1'b0;
      valid_d3_q <= 1'b0;
      first_q <= 1'b0;
    end else begin
      valid_d1_q <= sample_valid_i;
      valid_d2_q <= valid_d1_q;
      valid_d3_q <= valid_d2_q;
      if (valid_d2_q) begin
        first_q <= bit_strobe_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sample_valid_i) begin
      hold_re_q <= sample_i_i;
      hold_im_q <= sample_q_i;
    end
  end

  // Sum each quarter of the bit
  // The first and last samples stay out, so a strobe one sample off puts no data reversal into
  // the outer quarters.
  assign close_bit = valid_d3_q && first_q;
  assign quarter_index = count_q[3:2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      started_q <= 1'b0;
      bit_armed_q <= 1'b0;
      held_count_q <= '0;
      held_armed_q <= 1'b0;
      for (int q = 0; q < Quarters; q++) begin
        sum_re_q[q]  <= '0;
        sum_im_q[q]  <= '0;
        held_re_q[q] <= '0;
        held_im_q[q] <= '0;
      end
    end else if (restart_i) begin
      count_q <= '0;
      started_q <= 1'b0;
      bit_armed_q <= 1'b0;
      held_count_q <= '0;
      held_armed_q <= 1'b0;
      for (int q = 0; q < Quarters; q++) begin
        sum_re_q[q]  <= '0;
        sum_im_q[q]  <= '0;
        held_re_q[q] <= '0;
        held_im_q[q] <= '0;
      end
    end else if (valid_d3_q) begin
      if (close_bit) begin
        held_count_q <= count_q;
        held_armed_q <= started_q && bit_armed_q && tracking_i && bit_lock_i;
        started_q <= 1'b1;
        bit_armed_q <= tracking_i && bit_lock_i && snr_ok_q;
        count_q <= CountWidth'(1);
        for (int q = 0; q < Quarters; q++) begin
          held_re_q[q] <= sum_re_q[q];
          held_im_q[q] <= sum_im_q[q];
          sum_re_q[q]  <= '0;
          sum_im_q[q]  <= '0;
        end
      end else begin
        bit_armed_q <= bit_armed_q && tracking_i && bit_lock_i;
        if (count_q != '1) begin
          count_q <= count_q + 1'b1;
        end
        if (count_q <= LastInner) begin
          sum_re_q[quarter_index] <= sum_re_q[quarter_index] + QuarterWidth'(hold_re_q);
          sum_im_q[quarter_index] <= sum_im_q[quarter_index] + QuarterWidth'(hold_im_q);
        end
      end
    end
  end

  // Sum the doubled-phase error over the bit
  assign error_sum_next = error_sum_q + ErrorSumWidth'(error_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_sum_q <= '0;
    end else if (restart_i) begin
      error_sum_q <= '0;
    end else if (close_bit) begin
      error_sum_q <= error_valid_i ? ErrorSumWidth'(error_i) : '0;
    end else if (error_valid_i) begin
      error_sum_q <= error_sum_next;
    end
  end

  // Average |Im| and |Re| over about 2^window bits
  // The means are registered every cycle and the sums move only every 40 cycles, so the update
  // can take the registered mean instead of a second barrel shift.
  assign real_magnitude = hold_re_q[SampleWidth-1] ? $unsigned(-hold_re_q) : $unsigned(hold_re_q);
  assign imag_magnitude = hold_im_q[SampleWidth-1] ? $unsigned(-hold_im_q) : $unsigned(hold_im_q);
  assign mean_shift = ({1'b0, window_log2_i} > 5'(MaxShift - 4)) ? 5'(MaxShift) :
      {1'b0, window_log2_i} + 5'd4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      noise_acc_q <= '0;
      level_acc_q <= '0;
    end else if (restart_i) begin
      noise_acc_q <= '0;
      level_acc_q <= '0;
    end else if (valid_d3_q) begin
      noise_acc_q <= noise_acc_q - MeanWidth'(noise_mean_q) + MeanWidth'(imag_magnitude);
      level_acc_q <= level_acc_q - MeanWidth'(level_mean_q) + MeanWidth'(real_magnitude);
    end
  end

  // Scale the threshold and check the Eb/N0 floor, both in sixteenths of the mean |Im|
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      noise_mean_q <= '0;
      level_mean_q <= '0;
      snr_ok_q <= 1'b0;
      limit_q <= '0;
    end else if (restart_i) begin
      noise_mean_q <= '0;
      level_mean_q <= '0;
      snr_ok_q <= 1'b0;
      limit_q <= '0;
    end else begin
      noise_mean_q <= SampleWidth'(noise_acc_q >> mean_shift);
      level_mean_q <= SampleWidth'(level_acc_q >> mean_shift);
      snr_ok_q <= (LimitWidth'({level_mean_q, 4'b0000}) >=
                   LimitWidth'(noise_mean_q) * LimitWidth'(snr_floor_i));
      limit_q <= (LimitWidth'(noise_mean_q) * LimitWidth'(thresh_i)) >> 4;
    end
  end

  // Widen the threshold by the square root of each side's length (sqrt 3, 7 and 11 in Q.6)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_one_q   <= '0;
      limit_two_q   <= '0;
      limit_three_q <= '0;
    end else if (restart_i) begin
      limit_one_q   <= '0;
      limit_two_q   <= '0;
      limit_three_q <= '0;
    end else begin
      limit_one_q   <= (LimitWidth + 2)'(((LimitWidth + 8)'(limit_q) * 111) >> 6);
      limit_two_q   <= (LimitWidth + 2)'(((LimitWidth + 8)'(limit_q) * 169) >> 6);
      limit_three_q <= (LimitWidth + 2)'(((LimitWidth + 8)'(limit_q) * 212) >> 6);
    end
  end

  // Turn by half the mean doubled-phase error of the bit that has just ended
  assign turn_mean = turn_sum_q >>> 4;
  assign turn_magnitude = turn_mean[ErrorSumWidth-1] ? $unsigned(-turn_mean) : $unsigned(turn_mean);
  assign turn_index = (turn_magnitude >> (ErrorWidth - IndexWidth)) > ErrorSumWidth'(QuarterTurnIndex) ?
      QuarterTurnIndex : turn_magnitude[ErrorWidth-1-:IndexWidth];

  qf_cr_cos_table u_cos (
      .index_i(cos_index_q),
      .cos_o  (cos_value)
  );

  qf_cr_cos_table u_sin (
      .index_i(sin_index_q),
      .cos_o  (sin_value)
  );

  // Test the held bit once the next one has ended
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TestIdle;
      quarter_q <= '0;
      product_valid_q <= 1'b0;
      slip_count_q <= '0;
      ev_slip_q <= 1'b0;
    end else if (restart_i) begin
      state_q <= TestIdle;
      product_valid_q <= 1'b0;
      ev_slip_q <= 1'b0;
    end else begin
      ev_slip_q <= 1'b0;
      product_valid_q <= 1'b0;
      unique case (state_q)
        TestIdle: begin
          if (close_bit && held_armed_q && bit_armed_q && tracking_i && bit_lock_i &&
              held_count_q >= ShortestBit && held_count_q <= LongestBit) begin
            state_q <= TestLookup;
          end
        end
        TestLookup: begin
          state_q <= TestTable;
        end
        TestTable: begin
          state_q   <= TestRotate;
          quarter_q <= 2'd1;
        end
        TestRotate: begin
          product_valid_q <= 1'b1;
          if (quarter_q == 2'(Quarters - 1)) begin
            state_q <= TestDrain;
          end
          quarter_q <= quarter_q + 1'b1;
        end
        TestDrain: begin
          state_q <= TestSum;
        end
        TestSum: begin
          state_q <= TestDecide;
        end
        TestDecide: begin
          state_q <= TestIdle;
          if (|split_slip) begin
            ev_slip_q <= 1'b1;
            if (slip_count_q != '1) begin
              slip_count_q <= slip_count_q + 1'b1;
            end
          end
        end
        default: state_q <= TestIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == TestIdle && close_bit) begin
      test_re_q  <= held_re_q;
      test_im_q  <= held_im_q;
      turn_sum_q <= error_sum_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == TestLookup) begin
      cos_index_q <= turn_index;
      sin_index_q <= QuarterTurnIndex - turn_index;
      sin_negative_q <= turn_mean[ErrorSumWidth-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == TestTable) begin
      cos_q <= cos_value;
      sin_q <= sin_negative_q ? -sin_value : sin_value;
    end
  end

  // Rotate quarters 1 to 3 as Re(z e^-jt) = re cos t + im sin t
  always_ff @(posedge clk_i) begin
    if (state_q == TestRotate) begin
      product_re_q <= test_re_q[quarter_q] * cos_q;
      product_im_q <= test_im_q[quarter_q] * sin_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (product_valid_q) begin
      turned_q[quarter_q-1'b1] <= QuarterWidth'((product_re_q + product_im_q) >>> (CosWidth - 1));
    end
  end

  // Sum each side of the three splits
  always_ff @(posedge clk_i) begin
    if (state_q == TestSum) begin
      before_q[1] <= SplitWidth'(test_re_q[0]);
      before_q[2] <= SplitWidth'(test_re_q[0]) + SplitWidth'(test_re_q[1]);
      before_q[3] <= SplitWidth'(test_re_q[0]) + SplitWidth'(test_re_q[1]) +
          SplitWidth'(test_re_q[2]);
      after_q[1] <= SplitWidth'(turned_q[1]) + SplitWidth'(turned_q[2]) + SplitWidth'(turned_q[3]);
      after_q[2] <= SplitWidth'(turned_q[2]) + SplitWidth'(turned_q[3]);
      after_q[3] <= SplitWidth'(turned_q[3]);
    end
  end

  // Opposite signs, each side beyond its threshold
  assign split_slip[1] = (before_q[1][SplitWidth-1] != after_q[1][SplitWidth-1]) &&
      ((LimitWidth + 2)'(magnitude(
      before_q[1]
  )) > limit_one_q) && ((LimitWidth + 2)'(magnitude(
      after_q[1]
  )) > limit_three_q);
  assign split_slip[2] = (before_q[2][SplitWidth-1] != after_q[2][SplitWidth-1]) &&
      ((LimitWidth + 2)'(magnitude(
      before_q[2]
  )) > limit_two_q) && ((LimitWidth + 2)'(magnitude(
      after_q[2]
  )) > limit_two_q);
  assign split_slip[3] = (before_q[3][SplitWidth-1] != after_q[3][SplitWidth-1]) &&
      ((LimitWidth + 2)'(magnitude(
      before_q[3]
  )) > limit_three_q) && ((LimitWidth + 2)'(magnitude(
      after_q[3]
  )) > limit_one_q);

  assign slip_count_o = slip_count_q;
  assign ev_slip_o = ev_slip_q;

  // The strobe marks a sample two cycles old, and a test ends before the next sample
  a_strobe_after_sample :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bit_strobe_i |-> valid_d2_q);

  a_test_before_next_bit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_bit |-> state_q == TestIdle);

  // Restart drops the bit under test and starts the means afresh
  a_restart_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restart_i |=> state_q == TestIdle && !ev_slip_q && !started_q && !held_armed_q && noise_acc_q == '0
      && level_acc_q == '0);

  a_restart_not_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restart_i |=> $stable(slip_count_q));

  a_slip_after_test :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_slip_q |-> $past(
      state_q == TestDecide
  ));

endmodule
