// Carrier phase at the anchor

module qf_st_phase
  import qf_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      sample_valid_i,
    input  logic signed [IqWidth-1:0] sample_i_i,
    input  logic signed [IqWidth-1:0] sample_q_i,
    input  logic        [       14:0] sample_phase_i,
    input  logic                      restart_i,
    input  logic                      start_i,
    output logic                      done_o,
    output logic        [       14:0] phase_o
);

  // Window of eight samples, three to ten before the sample ahead of the anchor
  localparam int unsigned Depth = 12;
  localparam int unsigned Window = 8;
  localparam int unsigned First = 4;
  localparam int unsigned GridWidth = 15;
  localparam int unsigned PartWidth = IqWidth + 1;
  localparam int unsigned SumWidth = IqWidth + 4;
  localparam int unsigned ScaledWidth = SumWidth + 14;
  localparam int unsigned QuotientWidth = 12;
  localparam int unsigned HeadWidth = ScaledWidth - QuotientWidth;
  localparam logic [QuotientWidth-1:0] QuotientMax = '1;
  localparam int unsigned TrackShift = 2;
  localparam int unsigned StepCountMax = 32;

  logic signed [PartWidth-1:0] quad_q[Depth];
  logic [PartWidth-1:0] magnitude_q[Depth];
  logic [GridWidth-1:0] phase_q[Depth];

  logic [5:0] stage_q;
  logic signed [SumWidth-1:0] quad_pair_q[Window/2];
  logic [SumWidth-1:0] magnitude_pair_q[Window/2];
  logic signed [GridWidth+2:0] spread_pair_q[Window/2];
  logic [GridWidth-1:0] base_q;

  logic signed [SumWidth-1:0] quad_sum_q;
  logic [SumWidth-1:0] magnitude_sum_q;
  logic signed [GridWidth+2:0] spread_q;

  logic negative_q;
  logic [ScaledWidth-1:0] scaled_high_q;
  logic [ScaledWidth-1:0] scaled_low_q;
  logic [GridWidth-1:0] centre_q;
  logic [GridWidth-1:0] extension_q;

  logic [ScaledWidth-1:0] dividend_q;
  logic [SumWidth-1:0] divisor_q;
  logic overflow;
  logic [ScaledWidth-1:0] divide_dividend;
  logic [SumWidth-1:0] divide_divisor;
  logic divide_busy;
  logic divide_done;
  logic [QuotientWidth-1:0] quotient_q;
  logic [GridWidth-1:0] extrapolated_q;
  logic negative_hold_q;
  logic done_out_q;
  logic [GridWidth-1:0] result_q;

  logic [GridWidth-1:0] centre_prev_q;
  logic [GridWidth-1:0] ref_step_q;
  logic [5:0] step_count_q;
  logic [2:0] step_shift;
  logic signed [GridWidth-1:0] step_error;
  logic [GridWidth-1:0] step_mean_q;
  logic track_valid_q;
  logic [2:0] track_stage_q;
  logic [GridWidth-1:0] predicted_q;
  logic signed [GridWidth-1:0] innovation_q;
  logic [GridWidth-1:0] track_q;

  logic [SumWidth-1:0] quad_abs;

  // Keep the recent samples folded onto the positive real axis
  always_ff @(posedge clk_i) begin
    if (sample_valid_i) begin
      quad_q[0] <= sample_i_i[IqWidth-1] ? -PartWidth'(sample_q_i) : PartWidth'(sample_q_i);
      magnitude_q[0] <= sample_i_i[IqWidth-1] ? -PartWidth'(sample_i_i) : PartWidth'(sample_i_i);
      phase_q[0] <= sample_phase_i;
      for (int index = 1; index < Depth; index++) begin
        quad_q[index] <= quad_q[index-1];
        magnitude_q[index] <= magnitude_q[index-1];
        phase_q[index] <= phase_q[index-1];
      end
    end
  end

  // Step the estimate stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[4:0], start_i};
    end
  end

  // Pair the window samples and take the phases against the newest one
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      for (int pair = 0; pair < Window / 2; pair++) begin
        quad_pair_q[pair] <= SumWidth'(quad_q[First+2*pair]) + SumWidth'(quad_q[First+2*pair+1]);
        magnitude_pair_q[pair] <= SumWidth'(magnitude_q[First+2*pair]) + SumWidth'(magnitude_q[First+2*pair+1]);
        spread_pair_q[pair] <= (GridWidth + 3)'($signed(
            phase_q[First+2*pair] - phase_q[First]
        )) + (GridWidth + 3)'($signed(
            phase_q[First+2*pair+1] - phase_q[First]
        ));
      end
      base_q <= phase_q[First];
    end
  end

  // Sum the window
  always_ff @(posedge clk_i) begin
    if (stage_q[0]) begin
      quad_sum_q <= (quad_pair_q[0] + quad_pair_q[1]) + (quad_pair_q[2] + quad_pair_q[3]);
      magnitude_sum_q <= (magnitude_pair_q[0] + magnitude_pair_q[1]) + (magnitude_pair_q[2] + magnitude_pair_q[3]);
      spread_q <= (spread_pair_q[0] + spread_pair_q[1]) + (spread_pair_q[2] + spread_pair_q[3]);
    end
  end

  // Scale the quadrature sum to phase units, 65536 per turn
  // The factor 10430 = 2^13 + 2^11 + 2^7 + 2^6 - 2 is 65536 / 2π, so the quotient is the mean
  // residual angle for small angles.
  assign quad_abs = quad_sum_q[SumWidth-1] ? SumWidth'(-quad_sum_q) : SumWidth'(quad_sum_q);

  always_ff @(posedge clk_i) begin
    if (stage_q[1]) begin
      negative_q <= quad_sum_q[SumWidth-1];
      scaled_high_q <= (ScaledWidth'(quad_abs) << 13) + (ScaledWidth'(quad_abs) << 11);
      scaled_low_q <= (ScaledWidth'(quad_abs) << 7) + (ScaledWidth'(quad_abs) << 6) - (ScaledWidth'(quad_abs) << 1);
      centre_q <= base_q + GridWidth'(spread_q >>> 3);
    end
  end

  // Hold the operands of the divide
  always_ff @(posedge clk_i) begin
    if (stage_q[2]) begin
      dividend_q <= scaled_high_q + scaled_low_q;
      divisor_q <= magnitude_sum_q;
      negative_hold_q <= negative_q;
    end
  end

  // Divide by the magnitude sum
  // A quotient of 4096 or more, or an empty window, saturates. The divider is then given
  // QuotientMax over one, so that it returns the saturated value with the usual latency.
  assign overflow = dividend_q[ScaledWidth-1:QuotientWidth] >= HeadWidth'(divisor_q);
  assign divide_dividend = overflow ? ScaledWidth'(QuotientMax) : dividend_q;
  assign divide_divisor = overflow ? SumWidth'(1) : divisor_q;

  qf_divider #(
      .DividendWidth(ScaledWidth),
      .DivisorWidth (SumWidth),
      .QuotientWidth(QuotientWidth)
  ) u_divider (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (stage_q[3]),
      .dividend_i(divide_dividend),
      .divisor_i (divide_divisor),
      .busy_o    (divide_busy),
      .done_o    (divide_done),
      .quotient_o(quotient_q)
  );

  // Step the reference from the previous anchor
  always_ff @(posedge clk_i) begin
    if (stage_q[2]) begin
      ref_step_q <= centre_q - centre_prev_q;
      centre_prev_q <= centre_q;
    end
  end

  // Average the reference step over bits
  // Take the mean, because a single step carries the wander of the loop's reference.
  assign step_error = $signed(ref_step_q - step_mean_q);

  always_comb begin
    if (step_count_q >= 6'(StepCountMax)) step_shift = 3'd5;
    else if (step_count_q >= 6'd16) step_shift = 3'd4;
    else if (step_count_q >= 6'd8) step_shift = 3'd3;
    else if (step_count_q >= 6'd4) step_shift = 3'd2;
    else if (step_count_q >= 6'd2) step_shift = 3'd1;
    else step_shift = 3'd0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_count_q <= '0;
      step_mean_q  <= '0;
    end else if (restart_i && step_count_q != '0) begin
      step_count_q <= 6'd1;
    end else if (stage_q[3]) begin
      if (step_count_q != 6'(StepCountMax)) begin
        step_count_q <= step_count_q + 1'b1;
      end
      if (step_count_q != '0) begin
        step_mean_q <= step_mean_q + GridWidth'(step_error >>> step_shift);
      end
    end
  end

  // Carry the window centre to the sample before the anchor
  // The centre lies 6.5 samples back, which is 13/32 of a mean step of 16 samples.
  always_ff @(posedge clk_i) begin
    if (stage_q[4]) begin
      extension_q <= GridWidth'(($signed(step_mean_q) >>> 2) + ($signed(step_mean_q) >>> 3) +
                                ($signed(step_mean_q) >>> 5));
    end
    if (stage_q[5]) begin
      extrapolated_q <= centre_q + extension_q;
    end
  end

  // Add the residual to the extrapolated reference
  always_ff @(posedge clk_i) begin
    if (divide_done) begin
      result_q <= negative_hold_q ? extrapolated_q - GridWidth'(quotient_q)
                                  : extrapolated_q + GridWidth'(quotient_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_out_q <= 1'b0;
    end else begin
      done_out_q <= divide_done;
    end
  end

  // Smooth the estimate across bits
  // The prediction moves by the mean reference step from one anchor to the next, and each new
  // estimate pulls it a quarter of the way. Eight samples alone are too noisy at 12 dB, and the
  // reference alone carries the reversal kicks.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_stage_q <= '0;
      track_valid_q <= 1'b0;
    end else begin
      track_stage_q <= {track_stage_q[1:0], done_out_q};
      if (track_stage_q[2]) begin
        track_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_out_q) begin
      predicted_q <= track_q + step_mean_q;
    end
    if (track_stage_q[0]) begin
      innovation_q <= $signed(result_q - predicted_q);
    end
    if (track_stage_q[1]) begin
      track_q <= track_valid_q ? predicted_q + GridWidth'(innovation_q >>> TrackShift) : result_q;
    end
  end

  assign done_o  = track_stage_q[2];
  assign phase_o = track_q;

  a_single_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> stage_q == '0 && !divide_busy);

endmodule
