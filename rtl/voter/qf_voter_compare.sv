// Bitwise majority, copy equality and disagreement counts

module qf_voter_compare (
    input  logic                                                                   clk_i,
    input  logic                                                                   rst_ni,
    input  logic                                                                   clear_i,
    input  logic                                                                   valid_i,
    input  qf_pkg::qf_chan_mask_t                                                  member_i,
    input  logic                  [qf_pkg::NumChannels-1:0][qf_pkg::WordWidth-1:0] data_i,
    input  logic                  [  qf_pkg::WordWidth-1:0]                        expect_i,
    output logic                                                                   busy_o,
    output logic                  [                    2:0]                        equal_o,
    output qf_pkg::qf_chan_mask_t                                                  expect_equal_o,
    output logic                  [qf_pkg::NumChannels-1:0][                 10:0] disagree_o
);

  import qf_pkg::*;

  localparam int unsigned Stages = 5;
  localparam int unsigned Groups = WordWidth / 8;
  localparam int unsigned CountWidth = 11;

  // Pair order in equal_o: {1-2, 0-2, 0-1}
  localparam int unsigned Pair01 = 0;
  localparam int unsigned Pair02 = 1;
  localparam int unsigned Pair12 = 2;

  logic          [     Stages-1:0]                      stage_q;
  logic          [NumChannels-1:0][ WordWidth-1:0]      lane_q;
  logic          [NumChannels-1:0][ WordWidth-1:0]      lane_d;
  logic          [NumChannels-1:0][ WordWidth-1:0]      raw_q;
  logic          [  WordWidth-1:0]                      expect_q;
  qf_chan_mask_t                                        word_expect_q;
  qf_chan_mask_t                                        expect_equal_q;
  logic          [  WordWidth-1:0]                      majority_q;
  logic          [NumChannels-1:0][ WordWidth-1:0]      held_q;
  logic          [            2:0]                      word_equal_q;
  logic          [NumChannels-1:0][ WordWidth-1:0]      flip_q;
  logic          [NumChannels-1:0][    Groups-1:0][3:0] partial_q;
  logic          [NumChannels-1:0][           6:0]      word_count_q;
  logic          [            2:0]                      equal_q;
  logic          [NumChannels-1:0][CountWidth-1:0]      count_q;

  logic          [  WordWidth-1:0]                      fill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[Stages-2:0], valid_i};
    end
  end

  // Stand in the lowest member's word for a missing channel
  always_comb begin
    fill = member_i[0] ? data_i[0] : (member_i[1] ? data_i[1] : data_i[2]);
    for (int c = 0; c < NumChannels; c++) begin
      lane_d[c] = member_i[c] ? data_i[c] : fill;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      lane_q   <= lane_d;
      raw_q    <= data_i;
      expect_q <= expect_i;
    end
  end

  // Compare every channel's own word with the expected word
  always_ff @(posedge clk_i) begin
    if (stage_q[0]) begin
      for (int c = 0; c < NumChannels; c++) begin
        word_expect_q[c] <= (raw_q[c] == expect_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_equal_q <= '0;
    end else if (clear_i) begin
      expect_equal_q <= '1;
    end else if (stage_q[1]) begin
      expect_equal_q <= expect_equal_q & word_expect_q;
    end
  end

  // Vote each bit and compare the copies
  always_ff @(posedge clk_i) begin
    if (stage_q[0]) begin
      majority_q <= (lane_q[0] & lane_q[1]) | (lane_q[0] & lane_q[2]) | (lane_q[1] & lane_q[2]);
      held_q <= lane_q;
      word_equal_q[Pair01] <= (lane_q[0] == lane_q[1]);
      word_equal_q[Pair02] <= (lane_q[0] == lane_q[2]);
      word_equal_q[Pair12] <= (lane_q[1] == lane_q[2]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q[1]) begin
      for (int c = 0; c < NumChannels; c++) begin
        flip_q[c] <= member_i[c] ? (held_q[c] ^ majority_q) : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      equal_q <= '0;
    end else if (clear_i) begin
      equal_q <= '1;
    end else if (stage_q[1]) begin
      equal_q <= equal_q & word_equal_q;
    end
  end

  // Count the flipped bits in two steps
  always_ff @(posedge clk_i) begin
    if (stage_q[2]) begin
      for (int c = 0; c < NumChannels; c++) begin
        for (int g = 0; g < Groups; g++) begin
          partial_q[c][g] <= 4'($countones(flip_q[c][g*8+:8]));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q[3]) begin
      for (int c = 0; c < NumChannels; c++) begin
        word_count_q[c] <= 7'(partial_q[c][0]) + 7'(partial_q[c][1]) + 7'(partial_q[c][2]) +
            7'(partial_q[c][3]) + 7'(partial_q[c][4]) + 7'(partial_q[c][5]) + 7'(partial_q[c][6]) +
            7'(partial_q[c][7]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i) begin
      count_q <= '0;
    end else if (stage_q[4]) begin
      for (int c = 0; c < NumChannels; c++) begin
        count_q[c] <= count_q[c] + CountWidth'(word_count_q[c]);
      end
    end
  end

  assign busy_o = valid_i || (|stage_q);
  assign equal_o = equal_q;
  assign expect_equal_o = expect_equal_q;
  assign disagree_o = count_q;

  // Clear only between passes, so that no word of the last pass lands after it
  a_clear_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(clear_i && busy_o));

  // Hold the members while a word is in the pipeline
  a_member_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_o || member_i == $past(member_i));

  // A pass of one bank's words keeps each count within its width
  for (genvar c = 0; c < NumChannels; c++) begin : g_count_check
    a_count_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count_q[c] <= CountWidth'(BankWords * WordWidth));
  end

endmodule
