// Sectioned time counter

module qf_time_counter
  import qf_pkg::*;
#(
    parameter qf_time_t ResetTicks = '0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic     [TimeFracWidth-1:0] step_fraction_i,
    input  logic                         step_whole_i,
    output qf_time_t                     time_o
);

  localparam int unsigned SectionWidth = TimeWidth / 2;

  logic [TimeFracWidth-1:0] fraction_q;
  logic                     fraction_carry_q;
  logic                     whole_q;
  logic [ SectionWidth-1:0] low_q;
  logic                     low_carry_q;
  logic [ SectionWidth-1:0] low_aligned_q;
  logic [ SectionWidth-1:0] high_q;
  logic                     settled_q;

  logic [  TimeFracWidth:0] fraction_sum;
  logic [   SectionWidth:0] low_sum;

  // Add the step to the fraction
  assign fraction_sum = {1'b0, fraction_q} + {1'b0, step_fraction_i};

  // Each section takes the previous section's carry one cycle late
  assign low_sum = {1'b0, low_q} + (SectionWidth + 1)'(fraction_carry_q) + (SectionWidth + 1)'(whole_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fraction_q <= '0;
      fraction_carry_q <= 1'b0;
      whole_q <= 1'b0;
      low_q <= ResetTicks[SectionWidth-1:0];
      low_carry_q <= 1'b0;
      low_aligned_q <= ResetTicks[SectionWidth-1:0];
      high_q <= ResetTicks[TimeWidth-1:SectionWidth];
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
      fraction_q <= fraction_sum[TimeFracWidth-1:0];
      fraction_carry_q <= fraction_sum[TimeFracWidth];
      whole_q <= step_whole_i;
      low_q <= low_sum[SectionWidth-1:0];
      low_carry_q <= low_sum[SectionWidth];
      low_aligned_q <= low_q;
      high_q <= high_q + SectionWidth'(low_carry_q);
    end
  end

  // Export the low section one cycle late so both halves match
  assign time_o = {high_q, low_aligned_q};

  // Aligned export
  a_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      settled_q |->
      (time_o[SectionWidth-1:0] < $past(
      time_o[SectionWidth-1:0]
  )) ? (time_o[TimeWidth-1:SectionWidth] == $past(
      time_o[TimeWidth-1:SectionWidth]
  ) + 1'b1) : (time_o[TimeWidth-1:SectionWidth] == $past(
      time_o[TimeWidth-1:SectionWidth]
  )));

endmodule
