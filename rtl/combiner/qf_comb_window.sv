// Step window and change-point search

module qf_comb_window #(
    localparam int unsigned PositionWidth = qf_pkg::CombPositionWidth,
    localparam int unsigned ValueWidth = qf_pkg::CombAccWidth,
    localparam int unsigned CountWidth = $clog2(qf_pkg::CombWindow + 1)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     clear_i,
    input  logic                     insert_i,
    input  logic                     flag_i,
    input  logic [PositionWidth-1:0] position_i,
    input  logic [   CountWidth-1:0] thresh_i,
    input  logic                     value_valid_i,
    input  logic [   ValueWidth-1:0] value_i,
    input  logic                     flush_i,
    output logic                     write_o,
    output logic [PositionWidth-1:0] write_addr_o,
    output logic [   ValueWidth-1:0] write_data_o,
    output logic                     split_valid_o,
    output logic [PositionWidth-1:0] split_o,
    output logic                     busy_o
);

  import qf_pkg::*;

  localparam int unsigned Window = CombWindow;
  localparam int unsigned ScoreWidth = CountWidth + 1;
  localparam int unsigned Levels = $clog2(Window);
  localparam int unsigned Splits = Window + 1;
  localparam int unsigned SplitWidth = $clog2(Splits);
  localparam int unsigned TreeLeaves = 2 ** SplitWidth;
  localparam int unsigned SearchStages = 3;
  localparam logic signed [ScoreWidth-1:0] NoScore = {1'b1, {(ScoreWidth - 1) {1'b0}}};
  localparam logic [PositionWidth-1:0] FlushFirst = PositionWidth'(CombPositions - Window);
  localparam logic [PositionWidth-1:0] FlushLast = PositionWidth'(CombPositions - 1);

  // The window is a shift register, oldest bit at index 0, so the bit that leaves it is always
  // at index 0 and the flush writes the positions in order.
  logic        [       Window-1:0] flag_q;
  logic        [       Window-1:0] valid_q;
  logic        [   ValueWidth-1:0] value_q          [      Window];
  logic        [   CountWidth-1:0] count_q;
  logic        [   CountWidth-1:0] length_q;
  logic                            flush_q;
  logic        [PositionWidth-1:0] flush_position_q;
  logic        [ SearchStages-1:0] search_q;
  logic        [       Window-1:0] snap_flag_q;
  logic        [       Window-1:0] snap_valid_q;
  logic        [PositionWidth-1:0] base_q;
  logic        [   SplitWidth-1:0] first_q;
  logic signed [   ScoreWidth-1:0] prefix_q         [      Window];
  logic        [   SplitWidth-1:0] best_q;

  logic        [       Window-1:0] flag_next;
  logic        [       Window-1:0] valid_next;
  logic        [   CountWidth-1:0] count_next;
  logic        [   CountWidth-1:0] length_next;
  logic                            declare;
  logic signed [   ScoreWidth-1:0] prefix           [    Levels+1] [    Window];
  logic signed [   ScoreWidth-1:0] tree_score       [SplitWidth+1] [TreeLeaves];
  logic        [   SplitWidth-1:0] tree_index       [SplitWidth+1] [TreeLeaves];
  logic        [   SplitWidth-1:0] best_split;

  // Insert the new bit and count the disagreements
  assign flag_next = {flag_i, flag_q[Window-1:1]};
  assign valid_next = {1'b1, valid_q[Window-1:1]};
  assign count_next = count_q - CountWidth'(valid_q[0] && flag_q[0]) + CountWidth'(flag_i);
  assign length_next = valid_q[0] ? length_q : length_q + 1'b1;
  assign declare = insert_i && (count_next >= thresh_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_q <= '0;
      valid_q <= '0;
      count_q <= '0;
      length_q <= '0;
      flush_q <= 1'b0;
      flush_position_q <= '0;
    end else if (clear_i) begin
      valid_q  <= '0;
      count_q  <= '0;
      length_q <= '0;
      flush_q  <= 1'b0;
    end else if (insert_i) begin
      flag_q <= flag_next;
      if (declare) begin
        valid_q  <= '0;
        count_q  <= '0;
        length_q <= '0;
      end else begin
        valid_q  <= valid_next;
        count_q  <= count_next;
        length_q <= length_next;
      end
    end else if (flush_i) begin
      flush_q <= 1'b1;
      flush_position_q <= FlushFirst;
    end else if (flush_q) begin
      flag_q <= {1'b0, flag_q[Window-1:1]};
      valid_q <= {1'b0, valid_q[Window-1:1]};
      flush_position_q <= flush_position_q + 1'b1;
      if (flush_position_q == FlushLast) begin
        flush_q  <= 1'b0;
        length_q <= '0;
        count_q  <= '0;
      end
    end
  end

  // Shift the stored values with the flags, the new value lands two cycles after its flag
  always_ff @(posedge clk_i) begin
    if (insert_i || (flush_q && !clear_i)) begin
      for (int k = 0; k < Window - 1; k++) begin
        value_q[k] <= value_q[k+1];
      end
    end
    if (value_valid_i) begin
      value_q[Window-1] <= value_i;
    end
  end

  // Store the bit that leaves the window, or the next one of the flush
  assign write_o = (insert_i || (flush_q && !clear_i)) && valid_q[0];
  assign write_addr_o = flush_q ? flush_position_q : position_i - PositionWidth'(Window);
  assign write_data_o = value_q[0];

  // Take the window at a declaration, newest bit at index Window-1
  always_ff @(posedge clk_i) begin
    if (declare) begin
      snap_flag_q <= flag_next;
      snap_valid_q <= valid_next;
      base_q <= position_i - PositionWidth'(Window - 1);
      first_q <= SplitWidth'(Window) - SplitWidth'(length_next);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_q <= '0;
    end else begin
      search_q <= {search_q[SearchStages-2:0], declare};
    end
  end

  // Score each split as a running sum, +1 for an agreeing bit and -1 for a disagreeing one
  always_comb begin
    for (int k = 0; k < Window; k++) begin
      if (!snap_valid_q[k]) begin
        prefix[0][k] = '0;
      end else if (snap_flag_q[k]) begin
        prefix[0][k] = -ScoreWidth'(1);
      end else begin
        prefix[0][k] = ScoreWidth'(1);
      end
    end
    for (int l = 0; l < Levels; l++) begin
      for (int k = 0; k < Window; k++) begin
        if (k >= (1 << l)) begin
          prefix[l+1][k] = prefix[l][k] + prefix[l][k-(1<<l)];
        end else begin
          prefix[l+1][k] = prefix[l][k];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (search_q[0]) begin
      prefix_q <= prefix[Levels];
    end
  end

  // Find the earliest split with the highest score in a tree
  // Split m puts the first m window entries before it, and its score is prefix_q[m-1] plus the
  // disagreement count, which is the same for every split.
  always_comb begin
    for (int m = 0; m < TreeLeaves; m++) begin
      tree_index[0][m] = SplitWidth'(m);
      if (m == 0) begin
        tree_score[0][m] = '0;
      end else if (m < Splits) begin
        tree_score[0][m] = prefix_q[m-1];
      end else begin
        tree_score[0][m] = NoScore;
      end
    end
    for (int l = 0; l < SplitWidth; l++) begin
      for (int m = 0; m < TreeLeaves; m++) begin
        if (m < (TreeLeaves >> (l + 1))) begin
          if (tree_score[l][2*m+1] > tree_score[l][2*m]) begin
            tree_score[l+1][m] = tree_score[l][2*m+1];
            tree_index[l+1][m] = tree_index[l][2*m+1];
          end else begin
            tree_score[l+1][m] = tree_score[l][2*m];
            tree_index[l+1][m] = tree_index[l][2*m];
          end
        end else begin
          tree_score[l+1][m] = NoScore;
          tree_index[l+1][m] = '0;
        end
      end
    end
  end

  // Splits before the first bit of a short window score like the split at its start
  assign best_split = (tree_index[SplitWidth][0] > first_q) ? tree_index[SplitWidth][0] : first_q;

  always_ff @(posedge clk_i) begin
    if (search_q[1]) begin
      best_q <= best_split;
    end
  end

  assign split_valid_o = search_q[SearchStages-1];
  assign split_o = base_q + PositionWidth'(best_q);
  assign busy_o = flush_q || (search_q != '0);

  // A bit enters only while no flush runs and no search is open
  a_insert_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      insert_i |-> !flush_q && !flush_i && (search_q == '0));

  // The value of a bit arrives apart from every shift
  a_value_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) value_valid_i |-> !insert_i && !flush_q);

  // Disagreements never exceed the bits in the window
  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_q <= length_q && length_q <= CountWidth'(Window));

  // Outside a flush the valid entries are the newest length_q
  a_valid_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !flush_q |-> (valid_q == ~(Window'({Window{1'b1}}) >> length_q)));

  // A declared split lies in the window, p + 1 at the latest
  a_split_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      split_valid_o |-> best_q >= first_q && best_q <= SplitWidth'(Window));

endmodule
