// Passage agreement between channels

module qf_mon_passage #(
    parameter type event_t = qf_pkg::qf_pass_event_t
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                  [                   31:0] spread_limit_i,
    input  logic                                            passage_active_i,
    input  qf_pkg::qf_chan_mask_t                           chan_open_i,
    input  event_t                [qf_pkg::NumChannels-1:0] event_i,
    input  qf_pkg::qf_chan_mask_t                           included_i,
    output qf_pkg::qf_chan_mask_t                           fire_o
);

  import qf_pkg::*;

  localparam int unsigned HalfWidth = TimeWidth / 2;
  localparam int unsigned DelayWidth = 7;
  localparam logic [DelayWidth-1:0] EvaluateDelay = DelayWidth'(64);
  localparam int unsigned Kinds = 2;
  localparam int unsigned KindEntry = 0;
  localparam int unsigned KindExit = 1;
  localparam int unsigned Pairs = 3;

  // Pair p compares channels PairFirst[p] and PairSecond[p]
  localparam int unsigned PairFirst[Pairs] = '{0, 0, 1};
  localparam int unsigned PairSecond[Pairs] = '{1, 2, 2};

  logic                                                           active_q;
  logic          [DelayWidth-1:0]                                 delay_q;
  logic                                                           waiting_q;
  qf_chan_mask_t                                                  seen_q;
  qf_time_t      [     Kinds-1:0][NumChannels-1:0]                stamp_q;
  qf_chan_mask_t [     Kinds-1:0]                                 held_q;

  logic                                                           evaluate;
  logic          [     Kinds-1:0][      Pairs-1:0]                take;
  logic          [     Kinds-1:0][      Pairs-1:0][  HalfWidth:0] low_q;
  logic          [     Kinds-1:0][      Pairs-1:0][HalfWidth-1:0] high_q;
  logic          [   HalfWidth:0]                                 floor_q;
  logic          [     Kinds-1:0][      Pairs-1:0]                compare_q;
  qf_chan_mask_t                                                  absent_q;
  logic                                                           stage_q;
  logic          [     Kinds-1:0][      Pairs-1:0]                apart_q;
  logic          [     Kinds-1:0][      Pairs-1:0]                pair_used_q;
  logic                                                           judge_q;
  qf_chan_mask_t                                                  absent_late_q;

  // Start the evaluation a fixed time after the passage ends
  // The last compensated exit reaches the monitor a few cycles after passage_active falls, so the
  // stamps are judged 64 cycles later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      waiting_q <= 1'b0;
      delay_q   <= '0;
    end else begin
      active_q <= passage_active_i;
      if (active_q && !passage_active_i) begin
        waiting_q <= 1'b1;
        delay_q   <= DelayWidth'(1);
      end else if (waiting_q) begin
        delay_q <= delay_q + 1'b1;
        if (evaluate) begin
          waiting_q <= 1'b0;
        end
      end
    end
  end

  assign evaluate = waiting_q && (delay_q == EvaluateDelay);

  // Collect open flags and stamps until the evaluation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
      held_q <= '0;
    end else begin
      if (evaluate) begin
        seen_q <= '0;
        held_q <= '0;
      end
      for (int c = 0; c < NumChannels; c++) begin
        if (chan_open_i[c] && passage_active_i) begin
          seen_q[c] <= 1'b1;
        end
        if (event_i[c].valid && event_i[c].kind == PassEntry) begin
          held_q[KindEntry][c] <= 1'b1;
          held_q[KindExit][c]  <= 1'b0;
        end
        if (event_i[c].valid && event_i[c].kind == PassExit) begin
          held_q[KindExit][c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumChannels; c++) begin
      if (event_i[c].valid && event_i[c].kind == PassEntry) begin
        stamp_q[KindEntry][c] <= event_i[c].stamp;
      end
      if (event_i[c].valid && event_i[c].kind == PassExit) begin
        stamp_q[KindExit][c] <= event_i[c].stamp;
      end
    end
  end

  // Split each pair difference into halves
  // The high halves are subtracted without the borrow, and the borrow is folded into the range
  // test of the next cycle, because a 64-bit subtract does not fit in one cycle.
  always_comb begin
    for (int k = 0; k < Kinds; k++) begin
      for (int p = 0; p < Pairs; p++) begin
        take[k][p] = held_q[k][PairFirst[p]] && held_q[k][PairSecond[p]] &&
            included_i[PairFirst[p]] && included_i[PairSecond[p]];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (evaluate) begin
      for (int k = 0; k < Kinds; k++) begin
        for (int p = 0; p < Pairs; p++) begin
          low_q[k][p] <= {1'b0, stamp_q[k][PairFirst[p]][HalfWidth-1:0]} -
              {1'b0, stamp_q[k][PairSecond[p]][HalfWidth-1:0]};
          high_q[k][p] <= stamp_q[k][PairFirst[p]][TimeWidth-1:HalfWidth] -
              stamp_q[k][PairSecond[p]][TimeWidth-1:HalfWidth];
        end
      end
      compare_q <= take;
      absent_q  <= included_i & ~seen_q;
    end
  end

  // Keep the low half of minus the limit ready
  always_ff @(posedge clk_i) begin
    floor_q <= {1'b1, {HalfWidth{1'b0}}} - {1'b0, spread_limit_i};
  end

  // Mark the pairs whose difference lies outside minus the limit to the limit
  // A difference d in [0, limit] has a high half of 0, and one in [-limit, -1] has a high half
  // of all ones and a low half of at least 2^32 - limit.
  always_ff @(posedge clk_i) begin
    if (stage_q) begin
      for (int k = 0; k < Kinds; k++) begin
        for (int p = 0; p < Pairs; p++) begin
          apart_q[k][p] <= !(((high_q[k][p] == HalfWidth'(low_q[k][p][HalfWidth])) &&
              (low_q[k][p][HalfWidth-1:0] <= spread_limit_i)) ||
              ((high_q[k][p] == (low_q[k][p][HalfWidth] ? '0 : '1)) &&
              ({1'b0, low_q[k][p][HalfWidth-1:0]} >= floor_q)));
        end
      end
      pair_used_q   <= compare_q;
      absent_late_q <= absent_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= 1'b0;
      judge_q <= 1'b0;
    end else begin
      stage_q <= evaluate;
      judge_q <= stage_q;
    end
  end

  // Blame the channel that disagrees with all others, else every channel in a disagreement
  always_comb begin
    fire_o = '0;
    if (judge_q) begin
      fire_o = absent_late_q;
      for (int k = 0; k < Kinds; k++) begin
        fire_o |= blame(pair_used_q[k], apart_q[k] & pair_used_q[k]);
      end
    end
  end

  function automatic qf_chan_mask_t blame(logic [Pairs-1:0] used, logic [Pairs-1:0] apart);
    qf_chan_mask_t partners;
    qf_chan_mask_t against_all;
    qf_chan_mask_t against_any;
    for (int c = 0; c < NumChannels; c++) begin
      partners[c] = 1'b0;
      against_all[c] = 1'b1;
      against_any[c] = 1'b0;
      for (int p = 0; p < Pairs; p++) begin
        if (used[p] && (PairFirst[p] == c || PairSecond[p] == c)) begin
          partners[c] = 1'b1;
          against_all[c] &= apart[p];
          against_any[c] |= apart[p];
        end
      end
      against_all[c] &= partners[c];
    end
    return (against_all != '0) ? against_all : against_any;
  endfunction

  // One evaluation per passage end
  a_one_evaluation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(evaluate && stage_q));

endmodule
