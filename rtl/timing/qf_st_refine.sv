// Boundary stamp refinement

module qf_st_refine
  import qf_pkg::*;
#(
    parameter int unsigned CoarseWidth = 5
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic     [           15:0] analog_delay_i,
    input  logic     [           15:0] phase_delay_i,
    input  logic     [           15:0] crossing_offset_i,
    input  logic                       restart_i,
    input  logic                       own_i,
    input  logic                       hold_i,
    input  logic                       start_i,
    input  logic     [           14:0] carrier_phase_i,
    input  logic     [            3:0] sample_index_i,
    input  logic     [CoarseWidth-1:0] coarse_i,
    input  qf_time_t                   anchor_time_i,
    output logic                       done_o,
    output qf_time_t                   stamp_o,
    output logic     [           14:0] grid_base_o,
    output logic                       config_change_o
);

  // One IQ sample spans half a carrier period, so a sample is 2^15 phase units
  localparam int unsigned GridWidth = 15;
  localparam int unsigned UnitShift = 11;
  localparam int GridOffsetRaw = 16384 + (7 - int'(FirTaps)) * 4096;
  localparam int GridOffsetInt = ((GridOffsetRaw % 32768) + 32768) % 32768;
  localparam logic [GridWidth-1:0] GridOffset = GridWidth'(GridOffsetInt);

  localparam int unsigned DelayWidth = 17;
  localparam int unsigned TripleWidth = 19;
  localparam int unsigned ScaledWidth = 40;
  localparam int unsigned ScaleFrac = 8;
  localparam int unsigned RefinedWidth = 20;
  localparam int unsigned TickFrac = 12;
  localparam int unsigned ProductWidth = RefinedWidth + 3;
  localparam int unsigned OffsetWidth = ProductWidth - TickFrac;
  localparam int unsigned Stages = 13;
  localparam int unsigned StampLowWidth = 16;
  localparam int unsigned StampHighWidth = TimeWidth - StampLowWidth;

  // The crossing offset spans 2^15 ticks either way, which is 2^10 samples and a fraction
  localparam int unsigned CrossingWidth = GridWidth + 11;
  localparam int unsigned WholeWidth = CrossingWidth - GridWidth;
  localparam int unsigned TicksPerSample = TicksPerCarrierPeriod / 2;
  localparam int unsigned WholeTicksWidth = WholeWidth + $unsigned($clog2(TicksPerSample));
  localparam int unsigned PositionWidth = GridWidth + 2;

  // Boundary position in samples modulo one bit, which is exactly 16 half carrier periods
  localparam int unsigned SlotWidth = 4;
  localparam int unsigned BitPhaseWidth = GridWidth + SlotWidth;
  localparam int unsigned AverageShift = 7;
  localparam int unsigned AverageCountWidth = 8;
  localparam logic [PositionWidth+1:0] HalfUnit = (PositionWidth + 2)'(1 << (UnitShift - 1));
  localparam logic signed [BitPhaseWidth-1:0] AdjustLimit = BitPhaseWidth'(1 << (GridWidth + 1)) - 1'b1;

  logic signed [DelayWidth-1:0] delay_diff_q;
  logic signed [TripleWidth-1:0] delay_triple_q;
  logic signed [ScaledWidth-1:0] delay_scaled1_q;
  logic signed [ScaledWidth-1:0] delay_scaled2_q;
  logic signed [ScaledWidth-1:0] delay_scaled3_q;
  logic [GridWidth-1:0] delay_phase_q;

  logic signed [TripleWidth-1:0] crossing_triple_q;
  logic signed [ScaledWidth-1:0] crossing_scaled1_q;
  logic signed [ScaledWidth-1:0] crossing_scaled2_q;
  logic signed [ScaledWidth-1:0] crossing_scaled3_q;
  logic signed [CrossingWidth-1:0] crossing_phase_q;
  logic signed [WholeTicksWidth-1:0] crossing_ticks_q;
  logic signed [WholeWidth-1:0] crossing_whole;

  logic [Stages-1:0] stage_q;
  logic [GridWidth-1:0] grid_q;
  logic [CoarseWidth-1:0] coarse_q;
  logic [GridWidth-1:0] crossing_frac_q;
  logic signed [PositionWidth-1:0] coarse_pos_q;
  qf_time_t anchor_time_q;
  logic signed [RefinedWidth-1:0] refined_q;
  logic signed [ProductWidth-1:0] scaled_q;
  logic signed [OffsetWidth-1:0] offset_q;
  qf_time_t stamp_q;
  logic [1:0] anchor_carry_q;
  logic [StampHighWidth-1:0] anchor_up_q;
  logic [StampHighWidth-1:0] anchor_down_q;
  logic signed [StampLowWidth+1:0] stamp_low;
  logic [StampHighWidth-1:0] stamp_high;

  logic [SlotWidth-1:0] index_q;
  logic [GridWidth-1:0] grid_prev_q;
  logic [SlotWidth-1:0] grid_wraps_q;
  logic signed [PositionWidth+1:0] coarse_grid_q;
  logic [BitPhaseWidth-1:0] bit_phase_q;
  logic signed [BitPhaseWidth-1:0] innovation_q;
  logic [BitPhaseWidth-1:0] average_q;
  logic [AverageCountWidth-1:0] average_count_q;
  logic [2:0] average_shift;
  logic [AverageCountWidth-1:0] average_next;
  logic [GridWidth-1:0] delay_phase_prev_q;
  logic signed [CrossingWidth-1:0] crossing_phase_prev_q;
  logic config_change_q;
  logic signed [BitPhaseWidth-1:0] adjust_q;
  logic signed [RefinedWidth-1:0] shifted_pos_q;
  logic signed [GridWidth-1:0] choice_q;
  logic own_q;
  logic hold_q;
  logic [GridWidth-1:0] grid_base_q;

  // Convert the group minus phase delay to carrier phase units
  // The factor 4096/5 is 768 * 16/15, and 16/15 is built from three shifted adds.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_diff_q <= '0;
      delay_triple_q <= '0;
      delay_scaled1_q <= '0;
      delay_scaled2_q <= '0;
      delay_scaled3_q <= '0;
      delay_phase_q <= '0;
    end else begin
      delay_diff_q <= $signed({1'b0, analog_delay_i}) - $signed({1'b0, phase_delay_i});
      delay_triple_q <= TripleWidth'(delay_diff_q) + (TripleWidth'(delay_diff_q) <<< 1);
      delay_scaled1_q <= (ScaledWidth'(delay_triple_q) <<< 16) + (ScaledWidth'(delay_triple_q) <<< 12);
      delay_scaled2_q <= delay_scaled1_q + (delay_scaled1_q >>> 8);
      delay_scaled3_q <= delay_scaled2_q + (delay_scaled2_q >>> 16);
      delay_phase_q <= GridWidth'((delay_scaled3_q + ScaledWidth'(1 << (ScaleFrac - 1))) >>> ScaleFrac);
    end
  end

  assign crossing_whole = $signed(crossing_phase_q[CrossingWidth-1:GridWidth]);

  // Convert the crossing offset to phase units the same way
  // Only the fraction of a sample steers the candidate choice, and the whole samples go straight
  // into the stamp at 40 ticks each, so the refined offset keeps its range.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crossing_triple_q  <= '0;
      crossing_scaled1_q <= '0;
      crossing_scaled2_q <= '0;
      crossing_scaled3_q <= '0;
      crossing_phase_q   <= '0;
      crossing_ticks_q   <= '0;
    end else begin
      crossing_triple_q <= TripleWidth'($signed(
          crossing_offset_i
      )) + (TripleWidth'($signed(
          crossing_offset_i
      )) <<< 1);
      crossing_scaled1_q <= (ScaledWidth'(crossing_triple_q) <<< 16) + (ScaledWidth'(crossing_triple_q) <<< 12);
      crossing_scaled2_q <= crossing_scaled1_q + (crossing_scaled1_q >>> 8);
      crossing_scaled3_q <= crossing_scaled2_q + (crossing_scaled2_q >>> 16);
      crossing_phase_q <= CrossingWidth'((crossing_scaled3_q + ScaledWidth'(1 << (ScaleFrac - 1))) >>> ScaleFrac);
      crossing_ticks_q <= (WholeTicksWidth'(crossing_whole) <<< 5) + (WholeTicksWidth'(crossing_whole) <<< 3);
    end
  end

  // Step the refinement stages
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[Stages-2:0], start_i};
    end
  end

  // Place the candidate grid relative to the anchor sample
  // The whole crossing ticks go into the low anchor bits at the start and their carry into the
  // high bits one cycle later, which keeps a 64-bit carry chain out of a single cycle.
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      grid_q <= delay_phase_q - carrier_phase_i;
      coarse_q <= coarse_i;
      index_q <= sample_index_i + SlotWidth'(crossing_whole);
      crossing_frac_q <= crossing_phase_q[GridWidth-1:0];
      {anchor_carry_q, anchor_time_q[StampLowWidth-1:0]} <= $signed(
          {2'b00, anchor_time_i[StampLowWidth-1:0]}
      ) + $signed(
          {{(StampLowWidth + 2 - WholeTicksWidth) {crossing_ticks_q[WholeTicksWidth-1]}}, crossing_ticks_q}
      );
      anchor_time_q[TimeWidth-1:StampLowWidth] <= anchor_time_i[TimeWidth-1:StampLowWidth];
    end
    if (stage_q[0]) begin
      grid_q <= grid_q - GridOffset;
      if (anchor_carry_q == 2'b01) begin
        anchor_time_q[TimeWidth-1:StampLowWidth] <= anchor_time_q[TimeWidth-1:StampLowWidth] + 1'b1;
      end else if (anchor_carry_q == 2'b11) begin
        anchor_time_q[TimeWidth-1:StampLowWidth] <= anchor_time_q[TimeWidth-1:StampLowWidth] - 1'b1;
      end
    end
  end

  // Take the strobe's flags with each request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_q  <= 1'b0;
      hold_q <= 1'b0;
    end else if (start_i) begin
      own_q  <= own_i;
      hold_q <= hold_i;
    end
  end

  // Shift the coarse estimate by the crossing offset
  always_ff @(posedge clk_i) begin
    if (stage_q[0]) begin
      coarse_pos_q <= $signed({2'b00, crossing_frac_q}) - $signed({1'b0, coarse_q, UnitShift'(0)});
    end
  end

  // Count the wraps of the candidate grid
  // The grid moves slowly with the carrier phase, so a step of more than half a grid spacing
  // between two bits is read as a wrap.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grid_prev_q  <= '0;
      grid_wraps_q <= '0;
    end else if (stage_q[1]) begin
      grid_prev_q <= grid_q;
      if (grid_q < grid_prev_q && grid_prev_q - grid_q > GridWidth'(1 << (GridWidth - 1))) begin
        grid_wraps_q <= grid_wraps_q + 1'b1;
      end else if (grid_q > grid_prev_q && grid_q - grid_prev_q > GridWidth'(1 << (GridWidth - 1))) begin
        grid_wraps_q <= grid_wraps_q - 1'b1;
      end
    end
  end

  // Place the estimate on the carrier's own count of half periods
  // The integer bit phase is truncated, so half a unit is taken off to centre it.
  always_ff @(posedge clk_i) begin
    if (stage_q[1]) begin
      coarse_grid_q <= (PositionWidth + 2)'(coarse_pos_q) - (PositionWidth + 2)'({1'b0, grid_q}) - HalfUnit;
    end
    if (stage_q[2]) begin
      bit_phase_q <= {index_q - grid_wraps_q, GridWidth'(0)} + BitPhaseWidth'(coarse_grid_q);
    end
  end

  // Average the boundary phase over many bits
  // The boundary keeps its place among the 16 half periods of a bit, so the average can be as
  // long as the noise needs. It grows from each restart with a gain of 1/2^k, 2^k being the
  // largest power of two not above the bits taken so far.
  assign average_next = average_count_q + 1'b1;

  always_comb begin
    average_shift = 3'd0;
    for (int bit_index = 1; bit_index <= AverageShift; bit_index++) begin
      if (average_next >= AverageCountWidth'(1 << bit_index)) average_shift = 3'(bit_index);
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q[3]) begin
      innovation_q <= $signed(bit_phase_q - average_q);
    end
  end

  // Restart the average when the delays change, because the grid moves under it. A slaved strobe
  // holds the average, which would otherwise follow the strobe's own candidate before it is
  // confirmed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_phase_prev_q <= '0;
      crossing_phase_prev_q <= '0;
      config_change_q <= 1'b0;
    end else begin
      delay_phase_prev_q <= delay_phase_q;
      crossing_phase_prev_q <= crossing_phase_q;
      config_change_q <= delay_phase_q != delay_phase_prev_q || crossing_phase_q != crossing_phase_prev_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      average_q <= '0;
      average_count_q <= '0;
    end else if (restart_i || config_change_q) begin
      average_count_q <= '0;
    end else if (stage_q[4] && (average_count_q == '0 || !hold_q)) begin
      if (average_count_q == '0) begin
        average_q <= bit_phase_q;
      end else begin
        average_q <= average_q + BitPhaseWidth'(innovation_q >>> average_shift);
      end
      if (average_count_q < AverageCountWidth'(1 << AverageShift)) begin
        average_count_q <= average_next;
      end
    end
  end

  // Move the estimate onto the average, at most two samples
  // A slaved strobe on a confirmed candidate lies on the grid, so its own estimate is taken.
  always_ff @(posedge clk_i) begin
    if (stage_q[5]) begin
      adjust_q <= own_q ? '0 : $signed(average_q - bit_phase_q);
    end
    if (stage_q[6]) begin
      if (adjust_q > AdjustLimit) begin
        shifted_pos_q <= RefinedWidth'(coarse_pos_q) + RefinedWidth'(AdjustLimit);
      end else if (adjust_q < -AdjustLimit) begin
        shifted_pos_q <= RefinedWidth'(coarse_pos_q) - RefinedWidth'(AdjustLimit);
      end else begin
        shifted_pos_q <= RefinedWidth'(coarse_pos_q) + RefinedWidth'(adjust_q);
      end
    end
  end

  // Pick the candidate nearest the averaged estimate
  always_ff @(posedge clk_i) begin
    if (stage_q[7]) begin
      choice_q <= $signed(grid_q - shifted_pos_q[GridWidth-1:0]);
    end
    if (stage_q[8]) begin
      refined_q <= RefinedWidth'(choice_q) + shifted_pos_q;
    end
  end

  // Scale phase units to ticks and round
  always_ff @(posedge clk_i) begin
    if (stage_q[9]) begin
      scaled_q <= ProductWidth'(refined_q) + (ProductWidth'(refined_q) <<< 2);
    end
    if (stage_q[10]) begin
      offset_q <= OffsetWidth'((scaled_q + ProductWidth'(1 << (TickFrac - 1))) >>> TickFrac);
    end
    if (stage_q[11]) begin
      stamp_q <= {stamp_high, stamp_low[StampLowWidth-1:0]};
    end
  end

  // Add the offset to the low anchor bits only
  // The offset is far smaller than 2^16 ticks, so the high bits move by at most one. They are
  // prepared one up and one down while the offset is still being formed, which keeps a 64-bit
  // carry chain out of the last stage.
  always_ff @(posedge clk_i) begin
    if (stage_q[1]) begin
      anchor_up_q   <= anchor_time_q[TimeWidth-1:StampLowWidth] + 1'b1;
      anchor_down_q <= anchor_time_q[TimeWidth-1:StampLowWidth] - 1'b1;
    end
  end

  assign stamp_low = $signed(
      {2'b00, anchor_time_q[StampLowWidth-1:0]}
  ) + $signed(
      {{(StampLowWidth + 2 - OffsetWidth) {offset_q[OffsetWidth-1]}}, offset_q}
  );

  always_comb begin
    case (stamp_low[StampLowWidth+1:StampLowWidth])
      2'b01:   stamp_high = anchor_up_q;
      2'b11:   stamp_high = anchor_down_q;
      default: stamp_high = anchor_time_q[TimeWidth-1:StampLowWidth];
    endcase
  end

  assign done_o  = stage_q[12];
  assign stamp_o = stamp_q;

  // Give the strobe the crossing offset less the delay difference, which places its grid
  always_ff @(posedge clk_i) begin
    grid_base_q <= crossing_phase_q[GridWidth-1:0] - delay_phase_q;
  end

  assign grid_base_o = grid_base_q;
  assign config_change_o = config_change_q;

  // Refined offset stays within half a sample of the coarse range moved by up to two samples
  localparam int MinOffset = -((1 << CoarseWidth) * 5 / 2 + 20 + 2 * int'(TicksPerSample));
  localparam int MaxOffset = 3 * int'(TicksPerSample) + 20;

  a_offset_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_q[11] |-> (int'(offset_q) >= MinOffset && int'(offset_q) <= MaxOffset));

  // The grid constant assumes the boundary stamp reference of LatBoundary
  a_lat_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      LatBoundary == LatFrontEnd + LatCarrier + CyclesPerAdcSample * (FirTaps - 1) / 2
      && (CyclesPerAdcSample * (FirTaps - 1)) % 2 == 0);

  // The crossing ticks are at most one bit wider than the low anchor bits, so the split add
  // carries or borrows at most one
  a_ticks_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni) WholeTicksWidth <= StampLowWidth + 1);

  a_single_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> stage_q == '0);

  a_average_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      average_count_q <= AverageCountWidth'(1 << AverageShift));

endmodule
