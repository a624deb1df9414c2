// Front-end ADC capture

module qf_fe_capture
  import qf_pkg::*;
#(
    localparam int unsigned PhaseWidth = 3,
    localparam int unsigned CountWidth = 16
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         adc_strobe_i,
    input  logic        [  AdcWidth-1:0] adc_data_i,
    output logic                         sample_valid_o,
    output logic signed [  AdcWidth-1:0] sample_o,
    output logic        [PhaseWidth-1:0] sample_phase_o,
    output logic                         early_o,
    output logic        [CountWidth-1:0] early_count_o
);

  localparam int unsigned SpacingWidth = $clog2(CyclesPerAdcSample + 1);
  localparam logic [SpacingWidth-1:0] SpacingReady = SpacingWidth'(CyclesPerAdcSample);

  logic [SpacingWidth-1:0] spacing_q;
  logic [PhaseWidth-1:0] next_phase_q;
  logic accept;
  logic early;

  // Check the spacing to the last accepted strobe
  assign accept = adc_strobe_i && (spacing_q == SpacingReady);
  assign early  = adc_strobe_i && (spacing_q != SpacingReady);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_q <= SpacingReady;
    end else if (accept) begin
      spacing_q <= SpacingWidth'(1);
    end else if (spacing_q != SpacingReady) begin
      spacing_q <= spacing_q + SpacingWidth'(1);
    end
  end

  // Register the accepted sample and its mixer phase
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_valid_o <= 1'b0;
      sample_phase_o <= '0;
      next_phase_q   <= '0;
    end else begin
      sample_valid_o <= accept;
      if (accept) begin
        sample_phase_o <= next_phase_q;
        next_phase_q   <= next_phase_q + PhaseWidth'(1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      sample_o <= adc_data_i;
    end
  end

  // Count dropped strobes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_o <= 1'b0;
      early_count_o <= '0;
    end else begin
      early_o <= early;
      if (early && early_count_o != '1) begin
        early_count_o <= early_count_o + CountWidth'(1);
      end
    end
  end

  a_accept_or_drop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) adc_strobe_i |-> accept ^ early);

`ifndef SYNTHESIS
  // Accepted strobes keep the full multiplier schedule apart. The check keeps its own record of
  // the last accepts, because a repeated sequence costs the simulators more on every cycle.
  logic [CyclesPerAdcSample-2:0] accept_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_history_q <= '0;
    end else begin
      accept_history_q <= {accept_history_q[CyclesPerAdcSample-3:0], accept};
    end
  end

  a_strobe_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !(|accept_history_q));
`endif

endmodule
