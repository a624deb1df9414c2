// Stamp comparison of the locked members

module qf_voter_stamps #(
    parameter int unsigned ToleranceWidth = 8
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            start_i,
    input  logic                  [     ToleranceWidth-1:0] tolerance_i,
    input  qf_pkg::qf_time_t      [qf_pkg::NumChannels-1:0] stamps_i,
    input  qf_pkg::qf_chan_mask_t                           agree_i,
    input  qf_pkg::qf_chan_mask_t                           stamp_locked_i,
    input  qf_pkg::qf_chan_mask_t                           stamp_held_i,
    output logic                                            valid_o,
    output qf_pkg::qf_chan_mask_t                           apart_o,
    output logic                                            untrusted_o,
    output qf_pkg::qf_chan_mask_t                           fuse_o
);

  import qf_pkg::*;

  localparam int unsigned Pairs = 3;
  localparam int unsigned HalfWidth = TimeWidth / 2;

  // Pair order as in the copy comparison: {1-2, 0-2, 0-1}
  localparam int unsigned Pair01 = 0;
  localparam int unsigned Pair02 = 1;
  localparam int unsigned Pair12 = 2;

  logic                          stage_q;
  logic                          valid_q;
  logic          [    Pairs-1:0] forward_borrow_q;
  logic          [    Pairs-1:0] backward_borrow_q;
  logic          [    Pairs-1:0] forward_low_near_q;
  logic          [    Pairs-1:0] backward_low_near_q;
  logic          [    Pairs-1:0] near_q;

  logic          [  HalfWidth:0] forward_low         [Pairs];
  logic          [  HalfWidth:0] backward_low        [Pairs];
  logic          [HalfWidth-1:0] forward_high        [Pairs];
  logic          [HalfWidth-1:0] backward_high       [Pairs];
  qf_chan_mask_t                 locked;
  qf_chan_mask_t                 held;
  logic                          held_decides;
  logic          [    Pairs-1:0] pair_locked;
  logic          [    Pairs-1:0] agreeing;
  qf_chan_mask_t                 paired;
  logic                          compared;
  qf_chan_mask_t                 kept;

  function automatic int unsigned pair_first(int unsigned pair);
    return (pair == Pair12) ? 1 : 0;
  endfunction

  function automatic int unsigned pair_second(int unsigned pair);
    return (pair == Pair01) ? 1 : 2;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= 1'b0;
      valid_q <= 1'b0;
    end else begin
      stage_q <= start_i;
      if (start_i) begin
        valid_q <= 1'b0;
      end else if (stage_q) begin
        valid_q <= 1'b1;
      end
    end
  end

  // Subtract the low halves both ways and test them against the tolerance
  always_comb begin
    for (int unsigned p = 0; p < Pairs; p++) begin
      forward_low[p] = {1'b0, stamps_i[pair_first(p)][HalfWidth-1:0]} -
          {1'b0, stamps_i[pair_second(p)][HalfWidth-1:0]};
      backward_low[p] = {1'b0, stamps_i[pair_second(p)][HalfWidth-1:0]} -
          {1'b0, stamps_i[pair_first(p)][HalfWidth-1:0]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      for (int unsigned p = 0; p < Pairs; p++) begin
        forward_borrow_q[p] <= forward_low[p][HalfWidth];
        backward_borrow_q[p] <= backward_low[p][HalfWidth];
        forward_low_near_q[p] <= forward_low[p][HalfWidth-1:ToleranceWidth] == '0 &&
            forward_low[p][ToleranceWidth-1:0] <= tolerance_i;
        backward_low_near_q[p] <= backward_low[p][HalfWidth-1:ToleranceWidth] == '0 &&
            backward_low[p][ToleranceWidth-1:0] <= tolerance_i;
      end
    end
  end

  // Finish with the high halves, which must cancel for a pair within the tolerance
  always_comb begin
    for (int unsigned p = 0; p < Pairs; p++) begin
      forward_high[p] = stamps_i[pair_first(p)][TimeWidth-1:HalfWidth] -
          stamps_i[pair_second(p)][TimeWidth-1:HalfWidth] - HalfWidth'(forward_borrow_q[p]);
      backward_high[p] = stamps_i[pair_second(p)][TimeWidth-1:HalfWidth] -
          stamps_i[pair_first(p)][TimeWidth-1:HalfWidth] - HalfWidth'(backward_borrow_q[p]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q) begin
      for (int unsigned p = 0; p < Pairs; p++) begin
        near_q[p] <= (forward_high[p] == '0 && forward_low_near_q[p]) ||
            (backward_high[p] == '0 && backward_low_near_q[p]);
      end
    end
  end

  // Apply the table to the locked agreeing members
  assign locked = agree_i & stamp_locked_i;

  always_comb begin
    for (int unsigned p = 0; p < Pairs; p++) begin
      pair_locked[p] = locked[pair_first(p)] && locked[pair_second(p)];
    end
  end

  assign agreeing = pair_locked & near_q;
  assign paired = {
    agreeing[Pair02] || agreeing[Pair12],
    agreeing[Pair01] || agreeing[Pair12],
    agreeing[Pair01] || agreeing[Pair02]
  };
  assign compared = (pair_locked != '0);
  assign held = locked & stamp_held_i;

  // Let the held one of two disagreeing locked members decide
  assign held_decides = $countones(locked) == 2 && agreeing == '0 && $countones(held) == 1;

  always_comb begin
    if (!compared) begin
      apart_o = '0;
    end else if (held_decides) begin
      apart_o = locked & ~held;
    end else begin
      apart_o = locked & ~paired;
    end
  end

  // Fuse the held stamps that are not apart, else every agreeing one untrusted
  assign kept = held & ~apart_o;
  assign untrusted_o = (kept == '0);
  assign fuse_o = (kept != '0) ? kept : agree_i;

  assign valid_o = valid_q;

`ifndef SYNTHESIS
  // Reference test of each pair on the full signed difference
  function automatic logic [Pairs-1:0] reference_near(qf_time_t [NumChannels-1:0] stamps,
                                                      logic [ToleranceWidth-1:0] tolerance);
    logic signed [TimeWidth-1:0] difference;
    logic        [TimeWidth-1:0] distance;
    logic        [    Pairs-1:0] near;
    for (int unsigned p = 0; p < Pairs; p++) begin
      difference = signed'(stamps[pair_first(p)] - stamps[pair_second(p)]);
      distance = (difference < 0) ? TimeWidth'(-difference) : TimeWidth'(difference);
      near[p] = distance <= TimeWidth'(tolerance);
    end
    return near;
  endfunction

  // The split comparison equals the full 64-bit one
  a_near_split :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_q |=> near_q == reference_near(
      $past(stamps_i, 2), $past(tolerance_i, 2)
  ));
`endif

  // Apart members are locked agreeing ones, and a held member outside them is always kept
  a_apart_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (apart_o & ~locked) == '0);

  a_untrusted_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) untrusted_o == ((held & ~apart_o) == '0));

endmodule
