// Single-port SRAM macro simulation model

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  logic [31:0] mem_q[256];
  logic [31:0] rd_q;

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
  end

  // Make the read port unknown after a write cycle, so that nothing can rely on what it held
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        rd_q <= 'x;
      end else begin
        rd_q <= mem_q[addr_in];
      end
    end
  end

  assign rd_out = rd_q;

endmodule
