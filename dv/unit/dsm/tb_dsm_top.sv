// Modulator under test

module tb_dsm_top (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               run_i,
    input  logic signed [15:0] x_i,
    input  logic               ramp_i,
    input  logic        [ 2:0] ramp_level_i,
    output logic               enable_o,
    output logic        [14:0] units_o
);

  qf_selftest_efm u_efm (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .run_i       (run_i),
      .x_i         (x_i),
      .ramp_i      (ramp_i),
      .ramp_level_i(ramp_level_i),
      .enable_o    (enable_o),
      .units_o     (units_o)
  );

endmodule
