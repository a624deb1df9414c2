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

  localparam int unsigned Pairs = 8;
  localparam int unsigned PairWidth = SampleWidth + 2;
  localparam int unsigned SplitWidth = PairWidth + 4;
  localparam int unsigned CountWidth = 5;
  localparam int unsigned IndexWidth = 7;
  localparam int unsigned CosWidth = 16;
  localparam int unsigned UnitShift = 4;
  localparam int unsigned UnitWidth = CosWidth - UnitShift;
  localparam int unsigned UnitSumWidth = UnitWidth + 5;
  localparam int unsigned TurnWidth = UnitSumWidth + 3;
  localparam int unsigned TurnIterations = 16;
  localparam int unsigned ProductWidth = PairWidth + CosWidth;
  localparam int unsigned MaxShift = 19;
  localparam int unsigned MeanWidth = SampleWidth + MaxShift;
  localparam int unsigned LimitWidth = SampleWidth + 8;
  localparam int unsigned MarginSumWidth = LimitWidth + 1;
  localparam logic [IndexWidth-1:0] QuarterTurnIndex = IndexWidth'(63);
  localparam logic [IndexWidth-1:0] LastIndex = IndexWidth'(127);
  localparam logic [CountWidth-1:0] ShortestBit = CountWidth'(SamplesPerBit - 1);
  localparam logic [CountWidth-1:0] LongestBit = CountWidth'(SamplesPerBit + 1);
  localparam logic [CountWidth-1:0] LastSummed = CountWidth'(SamplesPerBit + 1);

  typedef enum logic [3:0] {
    TestIdle,
    TestTurn,
    TestLookup,
    TestTable,
    TestRotate,
    TestLoad,
    TestScan,
    TestSum,
    TestDecide
  } test_state_e;

  typedef struct packed {
    logic [CountWidth-1:0] count;
    logic                  armed;
    logic                  above_floor;
    logic [LimitWidth-1:0] limit;
  } bit_info_t;

  logic                             valid_d1_q;
  logic                             valid_d2_q;
  logic                             valid_d3_q;
  logic                             first_q;
  logic signed [   SampleWidth-1:0] hold_re_q;
  logic signed [   SampleWidth-1:0] hold_im_q;

  logic        [    CountWidth-1:0] count_q;
  logic        [               1:0] started_q;
  bit_info_t                        current_q;
  bit_info_t                        middle_q;
  bit_info_t                        oldest_q;
  logic signed [     PairWidth-1:0] current_re_q        [Pairs];
  logic signed [     PairWidth-1:0] current_im_q        [Pairs];
  logic signed [     PairWidth-1:0] middle_re_q         [Pairs];
  logic signed [     PairWidth-1:0] middle_im_q         [Pairs];
  logic signed [     PairWidth-1:0] oldest_re_q         [Pairs];
  logic signed [     PairWidth-1:0] oldest_im_q         [Pairs];

  logic                             unit_index_valid_q;
  logic                             unit_valid_q;
  logic        [    IndexWidth-1:0] unit_cos_index_q;
  logic        [    IndexWidth-1:0] unit_sin_index_q;
  logic                             unit_sin_negative_q;
  logic signed [     UnitWidth-1:0] unit_re_q;
  logic signed [     UnitWidth-1:0] unit_im_q;
  logic        [    CountWidth-1:0] unit_count_q;
  logic signed [  UnitSumWidth-1:0] current_unit_re_q;
  logic signed [  UnitSumWidth-1:0] current_unit_im_q;
  logic signed [  UnitSumWidth-1:0] middle_unit_re_q;
  logic signed [  UnitSumWidth-1:0] middle_unit_im_q;

  logic        [     MeanWidth-1:0] noise_acc_q;
  logic        [     MeanWidth-1:0] level_acc_q;
  logic        [   SampleWidth-1:0] noise_mean_q;
  logic        [   SampleWidth-1:0] level_mean_q;
  logic        [               7:0] thresh_q;
  logic        [               7:0] snr_floor_q;
  logic        [    LimitWidth-1:0] floor_product_q;
  logic        [    LimitWidth-1:0] limit_product_q;
  logic                             snr_ok_q;
  logic        [    LimitWidth-1:0] limit_q;

  test_state_e                      state_q;
  logic        [               2:0] pair_q;
  logic                             turn_start_q;
  logic signed [     TurnWidth-1:0] turn_re_q;
  logic signed [     TurnWidth-1:0] turn_im_q;
  logic signed [     PairWidth-1:0] test_re_q           [Pairs];
  logic signed [     PairWidth-1:0] test_im_q           [Pairs];
  logic        [    LimitWidth-1:0] test_limit_q;
  logic        [    IndexWidth-1:0] cos_index_q;
  logic        [    IndexWidth-1:0] sin_index_q;
  logic                             sin_negative_q;
  logic signed [      CosWidth-1:0] cos_q;
  logic signed [      CosWidth-1:0] sin_q;
  logic signed [  ProductWidth-1:0] product_re_q;
  logic signed [  ProductWidth-1:0] product_im_q;
  logic                             product_valid_q;
  logic        [               2:0] product_pair_q;
  logic signed [    SplitWidth-1:0] turned_q            [Pairs];
  logic signed [    SplitWidth-1:0] after_q;
  logic signed [    SplitWidth-1:0] before_q;
  logic        [               1:0] load_q;
  logic        [               2:0] split_q;
  logic        [    LimitWidth-1:0] margin_q;
  logic        [    LimitWidth-1:0] previous_margin_q;
  logic                             margin_valid_q;
  logic        [MarginSumWidth-1:0] largest_q;
  logic        [              15:0] slip_count_q;
  logic                             ev_slip_q;

  logic                             close_bit;
  logic                             test_ready;
  logic        [               2:0] pair_index;
  logic        [    IndexWidth-1:0] error_index;
  logic        [    ErrorWidth-1:0] error_magnitude;
  logic signed [      CosWidth-1:0] unit_cos;
  logic signed [      CosWidth-1:0] unit_sin;
  logic        [   SampleWidth-1:0] real_magnitude;
  logic        [   SampleWidth-1:0] imag_magnitude;
  logic        [               4:0] mean_shift;
  logic                             turn_done;
  logic signed [    ErrorWidth-1:0] turn_angle;
  logic        [    ErrorWidth-1:0] turn_magnitude;
  logic        [    IndexWidth-1:0] turn_index;
  logic signed [      CosWidth-1:0] cos_value;
  logic signed [      CosWidth-1:0] sin_value;
  logic        [    LimitWidth-1:0] before_magnitude;
  logic        [    LimitWidth-1:0] after_magnitude;
  logic        [MarginSumWidth-1:0] margin_pair;

  function automatic logic [LimitWidth-1:0] magnitude(input logic signed [SplitWidth-1:0] value);
    return LimitWidth'(value[SplitWidth-1] ? $unsigned(-value) : $unsigned(value));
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

  // Sum each bit in pairs of samples and keep the two bits before it
  // Samples 16 and 17 of a long bit join the last pair, and later ones are not summed.
  assign close_bit  = valid_d3_q && first_q;
  assign pair_index = (count_q >= CountWidth'(2 * Pairs)) ? 3'(Pairs - 1) : count_q[3:1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      started_q <= '0;
      current_q <= '0;
      middle_q  <= '0;
      oldest_q  <= '0;
    end else if (restart_i) begin
      count_q   <= '0;
      started_q <= '0;
      current_q <= '0;
      middle_q  <= '0;
      oldest_q  <= '0;
    end else if (valid_d3_q) begin
      if (close_bit) begin
        count_q <= CountWidth'(1);
        if (started_q != 2'd3) begin
          started_q <= started_q + 1'b1;
        end
        oldest_q <= middle_q;
        middle_q <= current_q;
        middle_q.count <= count_q;
        middle_q.armed <= current_q.armed && tracking_i && bit_lock_i;
        current_q.armed <= tracking_i && bit_lock_i;
        current_q.above_floor <= snr_ok_q;
        current_q.limit <= limit_q;
      end else begin
        current_q.armed <= current_q.armed && tracking_i && bit_lock_i;
        if (count_q != '1) begin
          count_q <= count_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < Pairs; p++) begin
        current_re_q[p] <= '0;
        current_im_q[p] <= '0;
        middle_re_q[p]  <= '0;
        middle_im_q[p]  <= '0;
        oldest_re_q[p]  <= '0;
        oldest_im_q[p]  <= '0;
      end
    end else if (valid_d3_q) begin
      if (close_bit) begin
        for (int p = 0; p < Pairs; p++) begin
          oldest_re_q[p]  <= middle_re_q[p];
          oldest_im_q[p]  <= middle_im_q[p];
          middle_re_q[p]  <= current_re_q[p];
          middle_im_q[p]  <= current_im_q[p];
          current_re_q[p] <= '0;
          current_im_q[p] <= '0;
        end
        current_re_q[0] <= PairWidth'(hold_re_q);
        current_im_q[0] <= PairWidth'(hold_im_q);
      end else if (count_q <= LastSummed) begin
        current_re_q[pair_index] <= current_re_q[pair_index] + PairWidth'(hold_re_q);
        current_im_q[pair_index] <= current_im_q[pair_index] + PairWidth'(hold_im_q);
      end
    end
  end

  // Look up the unit vector of each doubled-phase error
  // sin e is read from the same table as cos(|e| - pi/2) with the sign of e.
  assign error_magnitude = error_i[ErrorWidth-1] ? $unsigned(-error_i) : $unsigned(error_i);
  assign error_index = (error_magnitude >> (ErrorWidth - 1 - IndexWidth)) > ErrorWidth'(LastIndex) ?
      LastIndex : IndexWidth'(error_magnitude >> (ErrorWidth - 1 - IndexWidth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_index_valid_q <= 1'b0;
      unit_valid_q <= 1'b0;
    end else begin
      unit_index_valid_q <= error_valid_i;
      unit_valid_q <= unit_index_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (error_valid_i) begin
      unit_cos_index_q <= error_index;
      unit_sin_index_q <= error_index[IndexWidth-1] ? error_index - 7'd64 :
          QuarterTurnIndex - error_index;
      unit_sin_negative_q <= error_i[ErrorWidth-1];
    end
  end

  qf_cr_cos_table u_unit_cos (
      .index_i(unit_cos_index_q),
      .cos_o  (unit_cos)
  );

  qf_cr_cos_table u_unit_sin (
      .index_i(unit_sin_index_q),
      .cos_o  (unit_sin)
  );

  always_ff @(posedge clk_i) begin
    if (unit_index_valid_q) begin
      unit_re_q <= UnitWidth'(unit_cos >>> UnitShift);
      unit_im_q <= UnitWidth'((unit_sin_negative_q ? -unit_sin : unit_sin) >>> UnitShift);
    end
  end

  // Sum the unit vectors of each bit, from its second sample to the first of the next
  // The error of a sample is looked up four cycles before the bit strobe of that sample can close
  // the bit, so the first sample's error still counts with the bit before.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_count_q <= '0;
      current_unit_re_q <= '0;
      current_unit_im_q <= '0;
      middle_unit_re_q <= '0;
      middle_unit_im_q <= '0;
    end else if (restart_i) begin
      unit_count_q <= '0;
      current_unit_re_q <= '0;
      current_unit_im_q <= '0;
      middle_unit_re_q <= '0;
      middle_unit_im_q <= '0;
    end else if (close_bit) begin
      unit_count_q <= '0;
      middle_unit_re_q <= current_unit_re_q;
      middle_unit_im_q <= current_unit_im_q;
      current_unit_re_q <= '0;
      current_unit_im_q <= '0;
    end else if (unit_valid_q && unit_count_q <= LastSummed) begin
      unit_count_q <= unit_count_q + 1'b1;
      current_unit_re_q <= current_unit_re_q + UnitSumWidth'(unit_re_q);
      current_unit_im_q <= current_unit_im_q + UnitSumWidth'(unit_im_q);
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

  // Scale the limit and check the Eb/N0 floor, both in sixteenths of the mean |Im|
  // The settings and each product are registered before use, because the configuration arrives
  // late from the register block and a result is needed only once per sample.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thresh_q <= '0;
      snr_floor_q <= '0;
    end else begin
      thresh_q <= thresh_i;
      snr_floor_q <= snr_floor_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      noise_mean_q <= '0;
      level_mean_q <= '0;
      floor_product_q <= '0;
      limit_product_q <= '0;
      snr_ok_q <= 1'b0;
      limit_q <= '0;
    end else if (restart_i) begin
      noise_mean_q <= '0;
      level_mean_q <= '0;
      floor_product_q <= '0;
      limit_product_q <= '0;
      snr_ok_q <= 1'b0;
      limit_q <= '0;
    end else begin
      noise_mean_q <= SampleWidth'(noise_acc_q >> mean_shift);
      level_mean_q <= SampleWidth'(level_acc_q >> mean_shift);
      floor_product_q <= LimitWidth'(noise_mean_q) * LimitWidth'(snr_floor_q);
      limit_product_q <= LimitWidth'(noise_mean_q) * LimitWidth'(thresh_q);
      snr_ok_q <= LimitWidth'({level_mean_q, 4'b0000}) >= floor_product_q;
      limit_q <= limit_product_q >> 4;
    end
  end

  // Test the oldest bit once the two after it are in
  assign test_ready = close_bit && started_q == 2'd3 && oldest_q.armed && oldest_q.above_floor &&
      middle_q.armed && current_q.armed && tracking_i && bit_lock_i &&
      oldest_q.count >= ShortestBit && oldest_q.count <= LongestBit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= TestIdle;
      pair_q <= '0;
      load_q <= '0;
      split_q <= '0;
      turn_start_q <= 1'b0;
      product_valid_q <= 1'b0;
      margin_valid_q <= 1'b0;
      slip_count_q <= '0;
      ev_slip_q <= 1'b0;
    end else if (restart_i) begin
      state_q <= TestIdle;
      turn_start_q <= 1'b0;
      product_valid_q <= 1'b0;
      margin_valid_q <= 1'b0;
      ev_slip_q <= 1'b0;
    end else begin
      ev_slip_q <= 1'b0;
      turn_start_q <= 1'b0;
      product_valid_q <= 1'b0;
      margin_valid_q <= 1'b0;
      unique case (state_q)
        TestIdle: begin
          if (test_ready) begin
            state_q <= TestTurn;
            turn_start_q <= 1'b1;
          end
        end
        TestTurn: begin
          if (turn_done) begin
            state_q <= TestLookup;
          end
        end
        TestLookup: begin
          state_q <= TestTable;
        end
        TestTable: begin
          state_q <= TestRotate;
          pair_q  <= 3'd1;
        end
        TestRotate: begin
          product_valid_q <= 1'b1;
          pair_q <= pair_q + 1'b1;
          if (pair_q == 3'(Pairs - 1)) begin
            state_q <= TestLoad;
            load_q  <= '0;
          end
        end
        TestLoad: begin
          load_q <= load_q + 1'b1;
          if (load_q == 2'd2) begin
            state_q <= TestScan;
            split_q <= 3'd1;
          end
        end
        TestScan: begin
          margin_valid_q <= 1'b1;
          split_q <= split_q + 1'b1;
          if (split_q == 3'(Pairs - 1)) begin
            state_q <= TestSum;
          end
        end
        TestSum: begin
          state_q <= TestDecide;
        end
        TestDecide: begin
          state_q <= TestIdle;
          if (largest_q > MarginSumWidth'({test_limit_q, 1'b0})) begin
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

  // Take the pairs under test and the summed unit vectors of the two bits after them
  always_ff @(posedge clk_i) begin
    if (test_ready) begin
      for (int p = 0; p < Pairs; p++) begin
        test_re_q[p] <= oldest_re_q[p];
        test_im_q[p] <= oldest_im_q[p];
      end
      test_limit_q <= oldest_q.limit;
      turn_re_q <= TurnWidth'(middle_unit_re_q) + TurnWidth'(current_unit_re_q);
      turn_im_q <= TurnWidth'(middle_unit_im_q) + TurnWidth'(current_unit_im_q);
    end
  end

  // Measure the angle of the summed unit vectors, twice the loop's move after a step
  /* verilator lint_off PINCONNECTEMPTY */
  qf_cr_cordic #(
      .Width     (TurnWidth),
      .AngleWidth(ErrorWidth),
      .Iterations(TurnIterations),
      .Vectoring (1'b1)
  ) u_turn (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(turn_start_q),
      .x_i    (turn_re_q),
      .y_i    (turn_im_q),
      .angle_i('0),
      .done_o (turn_done),
      .x_o    (),
      .y_o    (),
      .angle_o(turn_angle)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Read the cosine and sine of half that angle, at |t| / 2^13 in steps of pi/128
  assign turn_magnitude = turn_angle[ErrorWidth-1] ? $unsigned(-turn_angle) : $unsigned(turn_angle);
  assign turn_index = (turn_magnitude >> (ErrorWidth - IndexWidth)) > ErrorWidth'(QuarterTurnIndex) ?
      QuarterTurnIndex : IndexWidth'(turn_magnitude >> (ErrorWidth - IndexWidth));

  qf_cr_cos_table u_cos (
      .index_i(cos_index_q),
      .cos_o  (cos_value)
  );

  qf_cr_cos_table u_sin (
      .index_i(sin_index_q),
      .cos_o  (sin_value)
  );

  always_ff @(posedge clk_i) begin
    if (state_q == TestTurn && turn_done) begin
      cos_index_q <= turn_index;
      sin_index_q <= QuarterTurnIndex - turn_index;
      sin_negative_q <= turn_angle[ErrorWidth-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == TestTable) begin
      cos_q <= cos_value;
      sin_q <= sin_negative_q ? -sin_value : sin_value;
    end
  end

  // Turn pairs 1 to 7 back as Re(z e^-jt) = re cos t + im sin t
  always_ff @(posedge clk_i) begin
    if (state_q == TestRotate) begin
      product_re_q   <= test_re_q[pair_q] * cos_q;
      product_im_q   <= test_im_q[pair_q] * sin_q;
      product_pair_q <= pair_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (product_valid_q) begin
      turned_q[product_pair_q] <= SplitWidth'((product_re_q + product_im_q) >>> (CosWidth - 1));
    end
  end

  // Load the sides of the first split, then move the split one pair at a time
  // The last turned pair is written in the first load cycle, so it is added last.
  always_ff @(posedge clk_i) begin
    if (state_q == TestLoad) begin
      unique case (load_q)
        2'd0: begin
          after_q  <= turned_q[1] + turned_q[2] + turned_q[3];
          before_q <= SplitWidth'(test_re_q[0]);
        end
        2'd1: after_q <= after_q + turned_q[4] + turned_q[5];
        default: after_q <= after_q + turned_q[6] + turned_q[7];
      endcase
    end else if (state_q == TestScan) begin
      after_q  <= after_q - turned_q[split_q];
      before_q <= before_q + SplitWidth'(test_re_q[split_q]);
    end
  end

  // Take the margin of each split, the smaller side when the signs are opposite
  assign before_magnitude = magnitude(before_q);
  assign after_magnitude  = magnitude(after_q);

  always_ff @(posedge clk_i) begin
    if (state_q == TestScan) begin
      if (before_q[SplitWidth-1] == after_q[SplitWidth-1]) begin
        margin_q <= '0;
      end else begin
        margin_q <= (before_magnitude < after_magnitude) ? before_magnitude : after_magnitude;
      end
    end
  end

  // Keep the largest sum of the margins of two neighbouring splits
  assign margin_pair = MarginSumWidth'(previous_margin_q) + MarginSumWidth'(margin_q);

  always_ff @(posedge clk_i) begin
    if (state_q == TestLoad) begin
      previous_margin_q <= '0;
      largest_q <= '0;
    end else if (margin_valid_q) begin
      previous_margin_q <= margin_q;
      if (margin_pair > largest_q) begin
        largest_q <= margin_pair;
      end
    end
  end

  assign slip_count_o = slip_count_q;
  assign ev_slip_o = ev_slip_q;

  // The strobe marks a sample two cycles old, and a test ends before the next sample
  a_strobe_after_sample :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bit_strobe_i |-> valid_d2_q);

  a_test_before_next_bit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_bit |-> state_q == TestIdle);

  a_unit_before_close :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_bit |-> !unit_valid_q);

  // Restart drops the bits held and under test and starts the means afresh
  a_restart_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restart_i |=> state_q == TestIdle && !ev_slip_q && started_q == '0 && noise_acc_q == '0
      && level_acc_q == '0);

  a_restart_not_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restart_i |=> $stable(slip_count_q));

  a_slip_after_test :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ev_slip_q |-> $past(
      state_q == TestDecide
  ));

endmodule
