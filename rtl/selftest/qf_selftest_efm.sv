// Split-output error-feedback modulator

module qf_selftest_efm
  import qf_pkg::*;
#(
    localparam int unsigned InputWidth = 16,
    localparam int unsigned RampWidth  = 3
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         run_i,
    input  logic signed [InputWidth-1:0] x_i,
    input  logic                         ramp_i,
    input  logic        [ RampWidth-1:0] ramp_level_i,
    output logic                         enable_o,
    output logic        [  DacUnits-1:0] units_o
);

  localparam int unsigned SplitBits = 12;
  localparam int unsigned MsbWidth = InputWidth - SplitBits;
  localparam int unsigned MsbUnits = 12;
  localparam int unsigned CarryUnit = MsbUnits;
  localparam int unsigned DoubleUnit = MsbUnits + 1;
  localparam int unsigned DelayedUnit = MsbUnits + 2;
  localparam int signed MsbOffset = 7;
  localparam int signed OutputOffset = 8;
  localparam int signed InputMin = -28672;
  localparam int signed InputMax = 24575;
  localparam int unsigned RampUnits = MsbOffset;

  typedef logic [SplitBits-1:0] residual_t;

  residual_t                   error_q;
  residual_t                   error_delayed_q;
  logic                        enable_q;
  logic        [ DacUnits-1:0] units_q;

  logic signed [ MsbWidth-1:0] msb;
  logic        [SplitBits-1:0] lsb;
  logic        [  SplitBits:0] doubled;
  logic                        filter_high;
  logic                        filter_low;
  logic        [SplitBits-1:0] filter_fraction;
  logic        [  SplitBits:0] lsb_sum;
  logic signed [   MsbWidth:0] msb_level;
  logic        [ DacUnits-1:0] units_next;
  logic        [ DacUnits-1:0] ramp_units;

  // Split the input
  assign msb = x_i[InputWidth-1-:MsbWidth];
  assign lsb = x_i[SplitBits-1:0];

  // Form the loop filter terms
  assign doubled = {error_q, 1'b0};
  assign filter_high = doubled[SplitBits];
  assign filter_low = {1'b0, doubled[SplitBits-1:0]} >= {1'b0, error_delayed_q};
  assign filter_fraction = doubled[SplitBits-1:0] - error_delayed_q;

  // Add the fractions, carry out
  assign lsb_sum = {1'b0, lsb} + {1'b0, filter_fraction};

  // Decode the bypassed MSBs
  assign msb_level = {msb[MsbWidth-1], msb} + (MsbWidth + 1)'(MsbOffset);
  always_comb begin
    units_next = '0;
    for (int i = 0; i < MsbUnits; i++) begin
      units_next[i] = int'(msb_level) > i;
    end
    units_next[CarryUnit]   = lsb_sum[SplitBits];
    units_next[DoubleUnit]  = filter_high;
    units_next[DelayedUnit] = filter_low;
  end

  // Set the ramp's share of the offset elements
  // The ramp uses the bypassed-MSB elements that carry the offset at rest, so its top level
  // joins the first modulated cycle (X in 0 to 4,095, zero state) with one element switching.
  always_comb begin
    ramp_units = '0;
    for (int i = 0; i < RampUnits; i++) begin
      ramp_units[i] = int'(ramp_level_i) > i;
    end
  end

  // Update the residuals and outputs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q <= '0;
      error_delayed_q <= '0;
      enable_q <= 1'b0;
      units_q <= '0;
    end else begin
      enable_q <= run_i || ramp_i;
      if (run_i) begin
        error_q <= lsb_sum[SplitBits-1:0];
        error_delayed_q <= error_q;
        units_q <= units_next;
      end else begin
        error_q <= '0;
        error_delayed_q <= '0;
        units_q <= ramp_i ? ramp_units : '0;
      end
    end
  end

  assign enable_o = enable_q;
  assign units_o  = units_q;

  // Track the conventional modulator for the assertions
  logic signed [InputWidth+1:0] shadow_sum;
  logic signed [  MsbWidth+1:0] shadow_level;
  residual_t                    shadow_error_q;
  residual_t                    shadow_delayed_q;
  logic signed [  MsbWidth+1:0] shadow_level_q;
  logic        [           3:0] shadow_offset_q;
  logic                         ramp_q;
  logic                         run_q;

  assign shadow_sum = (InputWidth + 2)'(x_i) + (InputWidth + 2)'({shadow_error_q, 1'b0})
      - (InputWidth + 2)'(shadow_delayed_q);
  assign shadow_level = shadow_sum[InputWidth+1:SplitBits];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_error_q   <= '0;
      shadow_delayed_q <= '0;
      shadow_level_q   <= '0;
      shadow_offset_q  <= '0;
      ramp_q           <= 1'b0;
      run_q            <= 1'b0;
    end else begin
      run_q  <= run_i;
      ramp_q <= ramp_i && !run_i;
      if (run_i) begin
        shadow_error_q   <= shadow_sum[SplitBits-1:0];
        shadow_delayed_q <= shadow_error_q;
        shadow_level_q   <= shadow_level;
        shadow_offset_q  <= 4'(OutputOffset);
      end else begin
        // A modulator at rest answers Y = 0, so a ramp cycle carries its level alone
        shadow_error_q   <= '0;
        shadow_delayed_q <= '0;
        shadow_level_q   <= '0;
        shadow_offset_q  <= ramp_i ? 4'(ramp_level_i) : '0;
      end
    end
  end

  if (RampUnits != (1 << RampWidth) - 1) begin : g_bad_ramp
    $error("qf_selftest_efm: the ramp level must reach %0d elements", RampUnits);
  end

  if (DacUnits != MsbUnits + 3) begin : g_bad_units
    $error("qf_selftest_efm: %0d DAC units, the split needs %0d", DacUnits, MsbUnits + 3);
  end

  a_input_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run_i |-> int'(x_i) >= InputMin && int'(x_i) <= InputMax);

  a_ramp_input :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ramp_i && !run_i |-> ramp_level_i != '0);

  a_output_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enable_o |-> int'(shadow_level_q) >= -OutputOffset && int'(shadow_level_q) < OutputOffset
      && int'(shadow_level_q) + int'(shadow_offset_q) >= 0
      && int'(shadow_level_q) + int'(shadow_offset_q) <= int'(DacUnits));

  // Element count is Y plus the offset in force: 8 while modulating, the ramp level on a ramp
  a_unit_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enable_o |-> 32'($countones(
      units_o
  )) == 32'(shadow_level_q + $signed(
      {1'b0, shadow_offset_q}
  )));

  a_offset_in_force :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enable_o |-> (run_q && shadow_offset_q == 4'(OutputOffset)) || (ramp_q && shadow_level_q == '0));

  // On a ramp at most one element switches per cycle, from idle or from the last ramp cycle
  a_ramp_one_element :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ramp_q && !$past(
      run_q
  ) |-> $countones(
      units_o ^ $past(units_o)
  ) <= 1);

  // The top ramp level meets a first sample in 0 to 4,095 with its eighth element
  a_ramp_join :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run_i && ramp_q && shadow_offset_q == 4'(RampUnits)
      && x_i >= 0 && x_i < (1 << SplitBits) |=> $countones(
      units_o ^ $past(units_o)
  ) == 1);

  a_residual :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run_i |-> lsb_sum[SplitBits-1:0] == shadow_sum[SplitBits-1:0]);

  a_idle_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !enable_o |-> units_o == '0);

endmodule
