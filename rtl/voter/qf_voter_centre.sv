// Median or mean of channel stamps

module qf_voter_centre (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            start_i,
    input  qf_pkg::qf_chan_mask_t                           mask_i,
    input  qf_pkg::qf_time_t      [qf_pkg::NumChannels-1:0] stamps_i,
    output logic                                            valid_o,
    output qf_pkg::qf_time_t                                centre_o
);

  import qf_pkg::*;

  logic                            stage_q;
  logic                            valid_q;
  qf_chan_mask_t                   mask_q;
  qf_time_t      [NumChannels-1:0] stamps_q;
  logic                            lower01_q;
  logic                            lower02_q;
  logic                            lower12_q;
  qf_time_t                        first_q;
  qf_time_t                        half_q;
  qf_time_t                        centre_q;

  qf_time_t                        first;
  qf_time_t                        second;
  qf_time_t                        difference;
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

  assign difference = second - first;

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
      half_q <= {difference[TimeWidth-1], difference[TimeWidth-1:1]};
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

  // Mean of two is the first plus half the signed difference
  always_ff @(posedge clk_i) begin
    if (stage_q) begin
      unique case ($countones(
          mask_q
      ))
        3: centre_q <= median;
        2: centre_q <= first_q + half_q;
        default: centre_q <= first_q;
      endcase
    end
  end

  assign valid_o  = valid_q;
  assign centre_o = centre_q;

endmodule
