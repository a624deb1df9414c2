// Front-end DC removal

module qf_fe_dc_remove
  import qf_pkg::*;
#(
    localparam int unsigned PhaseWidth = 3,
    localparam int unsigned ShiftWidth = 4,
    localparam int unsigned OutWidth   = IqWidth
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic        [ShiftWidth-1:0] dc_shift_i,
    input  logic                         sample_valid_i,
    input  logic signed [  AdcWidth-1:0] sample_i,
    input  logic        [PhaseWidth-1:0] sample_phase_i,
    output logic                         out_valid_o,
    output logic signed [  OutWidth-1:0] out_o,
    output logic        [PhaseWidth-1:0] out_phase_o
);

  // The estimate carries 18 fraction bits so that the longest time constant (shift 15) still
  // settles to within a fraction of the 2^-3 LSB output step.
  localparam int unsigned DcFrac = 18;
  localparam int unsigned EstimateWidth = AdcWidth + DcFrac;
  localparam int unsigned ErrorWidth = EstimateWidth + 1;
  localparam int unsigned OutFrac = OutWidth - AdcWidth - 1;
  localparam int unsigned OutLsb = DcFrac - OutFrac;

  logic signed [EstimateWidth-1:0] estimate_q;
  logic signed [ErrorWidth-1:0] error_q;
  logic signed [ErrorWidth-1:0] leak_q;
  logic leak_valid_q;
  logic signed [ErrorWidth-1:0] estimate_sum;

  // Subtract the running estimate
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
      out_phase_o <= '0;
    end else begin
      out_valid_o <= sample_valid_i;
      if (sample_valid_i) begin
        out_phase_o <= sample_phase_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sample_valid_i) begin
      error_q <= (ErrorWidth'(sample_i) <<< DcFrac) - ErrorWidth'(estimate_q);
    end
  end

  assign out_o = OutWidth'(error_q >>> OutLsb);

  // Leak a shifted share of the error into the estimate
  // The shifted error is registered before the add because the shift amount arrives late from the
  // port. The estimate is then written one cycle later, well before the next sample reads it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leak_valid_q <= 1'b0;
    end else begin
      leak_valid_q <= out_valid_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_valid_o) begin
      leak_q <= error_q >>> dc_shift_i;
    end
  end

  assign estimate_sum = ErrorWidth'(estimate_q) + leak_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      estimate_q <= '0;
    end else if (leak_valid_q) begin
      estimate_q <= EstimateWidth'(estimate_sum);
    end
  end

  // The estimate stays inside the ADC code range
  a_estimate_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      leak_valid_q |-> estimate_sum[ErrorWidth-1] == estimate_sum[ErrorWidth-2]);

  // The estimate is written before the next sample subtracts it
  a_leak_before_sample :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leak_valid_q |-> !sample_valid_i);

endmodule
