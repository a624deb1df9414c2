// Median or mean of channel stamps

module qf_voter_centre (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            start_i,
    input  qf_pkg::qf_chan_mask_t                           mask_i,
    input  qf_pkg::qf_time_t      [qf_pkg::NumChannels-1:0] stamps_i,
    output logic                                            valid_o,
    output qf_pkg::qf_time_t                                centre_o,
    output qf_pkg::qf_time_t      [qf_pkg::NumChannels-1:0] stamps_o
);

  import qf_pkg::*;

  localparam int unsigned HalfWidth = TimeWidth / 2;

  logic                            stage_q;
  logic                            valid_q;
  qf_chan_mask_t                   mask_q;
  qf_time_t      [NumChannels-1:0] stamps_q;
  logic                            lower01_q;
  logic                            lower02_q;
  logic                            lower12_q;
  qf_time_t                        first_q;
  logic          [    HalfWidth:0] low_sum_q;
  logic          [    HalfWidth:0] high_sum_q;
  logic                            low_borrow_q;
  logic                            wrap_q;
  logic                            wrap_borrow_q;
  qf_time_t                        centre_q;

  qf_time_t                        first;
  qf_time_t                        second;
  logic          [    HalfWidth:0] low_difference;
  logic          [    HalfWidth:0] high_difference;
  logic          [    HalfWidth:0] high_difference_borrow;
  logic          [    HalfWidth:0] high_mean;
  logic                            wrap;
  qf_time_t                        mean;
  qf_time_t                        difference01;
  qf_time_t                        difference02;
  qf_time_t                        difference12;
  qf_time_t                        median;

  // Order the stamps by the sign of their differences, which stays right across a wrap
  assign difference01 = stamps_i[0] - stamps_i[1];
  assign difference02 = stamps_i[0] - stamps_i[2];
  assign difference12 = stamps_i[1] - stamps_i[2];

  // Take the two lowest members for the mean
  always_comb begin
    if (mask_i[0]) begin
      first  = stamps_i[0];
      second = mask_i[1] ? stamps_i[1] : stamps_i[2];
    end else if (mask_i[1]) begin
      first  = stamps_i[1];
      second = stamps_i[2];
    end else begin
      first  = stamps_i[2];
      second = stamps_i[2];
    end
  end

  // Split the sum and difference of the pair into 32-bit halves
  // The mean is taken as the halved 65-bit sum first + second, finished in the next cycle with
  // the registered carry. When second - first does not fit 64 signed bits, the signed mean lies
  // half the time range away and its top bit is flipped. That wrap is found from the top of the
  // 65-bit difference, prepared here for both values of the low borrow.
  assign low_difference = {1'b0, second[HalfWidth-1:0]} - {1'b0, first[HalfWidth-1:0]};
  assign high_difference = {1'b0, second[TimeWidth-1:HalfWidth]} -
      {1'b0, first[TimeWidth-1:HalfWidth]};
  assign high_difference_borrow = {1'b0, second[TimeWidth-1:HalfWidth]} +
      ~{1'b0, first[TimeWidth-1:HalfWidth]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= 1'b0;
      valid_q <= 1'b0;
    end else begin
      stage_q <= start_i;
      valid_q <= stage_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      mask_q <= mask_i;
      stamps_q <= stamps_i;
      lower01_q <= difference01[TimeWidth-1];
      lower02_q <= difference02[TimeWidth-1];
      lower12_q <= difference12[TimeWidth-1];
      first_q <= first;
      low_sum_q <= {1'b0, first[HalfWidth-1:0]} + {1'b0, second[HalfWidth-1:0]};
      high_sum_q <= {1'b0, first[TimeWidth-1:HalfWidth]} + {1'b0, second[TimeWidth-1:HalfWidth]};
      low_borrow_q <= low_difference[HalfWidth];
      wrap_q <= high_difference[HalfWidth] ^ high_difference[HalfWidth-1];
      wrap_borrow_q <= high_difference_borrow[HalfWidth] ^ high_difference_borrow[HalfWidth-1];
    end
  end

  // Pick the middle stamp of three
  always_comb begin
    if (lower01_q == lower12_q) begin
      median = stamps_q[1];
    end else if (lower01_q) begin
      median = lower02_q ? stamps_q[2] : stamps_q[0];
    end else begin
      median = lower02_q ? stamps_q[0] : stamps_q[2];
    end
  end

  // Finish the mean with the low carry and borrow
  assign high_mean = high_sum_q + (HalfWidth + 1)'(low_sum_q[HalfWidth]);
  assign wrap = low_borrow_q ? wrap_borrow_q : wrap_q;
  assign mean = {high_mean[HalfWidth] ^ wrap, high_mean[HalfWidth-1:0], low_sum_q[HalfWidth-1:1]};

  // Take the centre for the number of stamps
  always_ff @(posedge clk_i) begin
    if (stage_q) begin
      unique case ($countones(
          mask_q
      ))
        3: centre_q <= median;
        2: centre_q <= mean;
        default: centre_q <= first_q;
      endcase
    end
  end

  assign valid_o  = valid_q;
  assign centre_o = centre_q;
  assign stamps_o = stamps_q;

  function automatic qf_time_t signed_mean(qf_time_t base, qf_time_t other);
    qf_time_t offset;
    offset = other - base;
    return base + {offset[TimeWidth-1], offset[TimeWidth-1:1]};
  endfunction

  // The split mean equals the first stamp plus half the signed difference
  a_mean_of_two :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |=> mean == signed_mean(
      $past(first), $past(second)
  ));

endmodule
