// Median or mean of channel times

module qf_passage_fuse_time
  import qf_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            start_i,
    input  qf_chan_mask_t                   mask_i,
    input  qf_time_t      [NumChannels-1:0] time_i,
    output logic                            done_o,
    output qf_time_t                        time_o
);

  localparam int unsigned Latency = 4;
  localparam int unsigned HalfWidth = TimeWidth / 2;

  logic     [    Latency-1:0] step_q;
  qf_time_t [NumChannels-1:0] time_q;
  logic                       below_01_q;
  logic                       below_12_q;
  logic                       below_02_q;
  logic     [            1:0] present_q;
  logic                       pair_wrap_q;
  qf_time_t                   median_q;
  qf_time_t                   single_q;
  qf_time_t                   pair_first_q;
  qf_time_t                   pair_second_q;
  qf_time_t                   single_pick_q;
  logic     [    HalfWidth:0] pair_low_q;
  logic     [  HalfWidth-1:0] pair_first_high_q;
  logic     [  HalfWidth-1:0] pair_second_high_q;
  logic     [    HalfWidth:0] pair_high_q;
  qf_time_t                   median_hold_q;
  qf_time_t                   single_hold_q;
  qf_time_t                   result_q;

  qf_time_t                   median;
  qf_time_t                   single;
  qf_time_t                   pair_first;
  qf_time_t                   pair_second;
  qf_time_t                   difference_01;
  qf_time_t                   difference_12;
  qf_time_t                   difference_02;
  qf_time_t                   difference_pair;

  // Order the times by the sign of their 64-bit differences, which holds across the wrap
  assign difference_01   = time_i[0] - time_i[1];
  assign difference_12   = time_i[1] - time_i[2];
  assign difference_02   = time_i[0] - time_i[2];
  assign difference_pair = pair_first - pair_second;

  // Pick the median of three from the comparisons
  always_comb begin
    if (below_01_q == below_12_q) begin
      median = time_q[1];
    end else if (below_01_q) begin
      median = below_02_q ? time_q[2] : time_q[0];
    end else begin
      median = below_02_q ? time_q[0] : time_q[2];
    end
  end

  // Pick the pair and the single value
  always_comb begin
    single = '0;
    pair_first = '0;
    pair_second = '0;
    case (mask_i)
      3'b001:  single = time_i[0];
      3'b010:  single = time_i[1];
      3'b100:  single = time_i[2];
      3'b011: begin
        pair_first  = time_i[0];
        pair_second = time_i[1];
      end
      3'b101: begin
        pair_first  = time_i[0];
        pair_second = time_i[2];
      end
      3'b110: begin
        pair_first  = time_i[1];
        pair_second = time_i[2];
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      pair_first_q <= '0;
      pair_second_q <= '0;
      single_pick_q <= '0;
      time_q <= '0;
      below_01_q <= 1'b0;
      below_12_q <= 1'b0;
      below_02_q <= 1'b0;
      present_q <= '0;
      pair_wrap_q <= 1'b0;
      median_q <= '0;
      single_q <= '0;
      pair_low_q <= '0;
      pair_first_high_q <= '0;
      pair_second_high_q <= '0;
      pair_high_q <= '0;
      median_hold_q <= '0;
      single_hold_q <= '0;
      result_q <= '0;
    end else begin
      step_q <= {step_q[Latency-2:0], start_i};

      // Compare every pair
      if (start_i) begin
        pair_first_q <= pair_first;
        pair_second_q <= pair_second;
        single_pick_q <= single;
        time_q <= time_i;
        below_01_q <= difference_01[TimeWidth-1];
        below_12_q <= difference_12[TimeWidth-1];
        below_02_q <= difference_02[TimeWidth-1];
        present_q <= 2'(mask_i[0]) + 2'(mask_i[1]) + 2'(mask_i[2]);

        // Mark a pair whose unsigned order differs from its order across the wrap
        pair_wrap_q <= (pair_first < pair_second) != difference_pair[TimeWidth-1];
      end

      // Select the median and add the low halves of the pair
      if (step_q[0]) begin
        median_q <= median;
        single_q <= single_pick_q;
        pair_low_q <= {1'b0, pair_first_q[HalfWidth-1:0]} + {1'b0, pair_second_q[HalfWidth-1:0]};
        pair_first_high_q <= pair_first_q[TimeWidth-1:HalfWidth];
        pair_second_high_q <= pair_second_q[TimeWidth-1:HalfWidth];
      end

      // Add the high halves with the carry
      if (step_q[1]) begin
        pair_high_q <= {1'b0, pair_first_high_q} + {1'b0, pair_second_high_q} +
            (HalfWidth + 1)'(pair_low_q[HalfWidth]);
        median_hold_q <= median_q;
        single_hold_q <= single_q;
      end

      // Choose by the number of channels present, halving the pair sum
      // A pair on both sides of the wrap has an unsigned mean half a turn of the time base away
      // from its mean across the wrap, so its top bit is inverted.
      if (step_q[2]) begin
        unique case (present_q)
          2'd3: result_q <= median_hold_q;
          2'd2:
          result_q <= {
            pair_high_q[HalfWidth] ^ pair_wrap_q,
            pair_high_q[HalfWidth-1:0],
            pair_low_q[HalfWidth-1:1]
          };
          2'd1: result_q <= single_hold_q;
          2'd0: result_q <= '0;
        endcase
      end
    end
  end

  assign done_o = step_q[Latency-1];
  assign time_o = result_q;

  a_no_overlap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> step_q == '0);

endmodule
