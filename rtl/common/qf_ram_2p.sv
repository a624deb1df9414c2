// Simple dual-port RAM wrapper

module qf_ram_2p #(
    parameter int unsigned Words = 16,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrWidth = $clog2(Words)
) (
    input  logic                 clk_i,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] write_addr_i,
    input  logic [    Width-1:0] write_data_i,
    input  logic                 read_i,
    input  logic [AddrWidth-1:0] read_addr_i,
    output logic [    Width-1:0] read_data_o
);

  localparam int unsigned MacroWords = 128;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroAddrWidth = $clog2(MacroWords);
  localparam bit UseMacro = (Words * Width > 4096);

  if (UseMacro) begin : g_macro
    localparam int unsigned Macros = Words / MacroWords;
    localparam int unsigned SelectWidth = (Macros > 1) ? $clog2(Macros) : 1;

    logic [Macros-1:0][MacroWidth-1:0] read_data;
    logic [SelectWidth-1:0] read_select_q;

    // Build only the shapes that map onto whole macros
    if (Width != MacroWidth || Words % MacroWords != 0) begin : g_bad_shape
      $error("qf_ram_2p: %0d x %0d does not map onto 128 x 64 macros", Words, Width);
    end

    for (genvar m = 0; m < Macros; m++) begin : g_bank
      logic bank_write;
      logic bank_read;

      if (Macros > 1) begin : g_decode
        assign bank_write = write_i && (write_addr_i[AddrWidth-1:MacroAddrWidth] == m);
        assign bank_read  = read_i && (read_addr_i[AddrWidth-1:MacroAddrWidth] == m);
      end else begin : g_single
        assign bank_write = write_i;
        assign bank_read  = read_i;
      end

      fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .wclk     (clk_i),
          .ren_in   (bank_read),
          .raddr_in (read_addr_i[MacroAddrWidth-1:0]),
          .rdata_out(read_data[m]),
          .wen_in   (bank_write),
          .waddr_in (write_addr_i[MacroAddrWidth-1:0]),
          .wdata_in (write_data_i),
          .wmask_in ({MacroWidth{1'b1}})
      );
    end

    // Select the bank of the last read
    if (Macros > 1) begin : g_select
      always_ff @(posedge clk_i) begin
        if (read_i) begin
          read_select_q <= read_addr_i[AddrWidth-1:MacroAddrWidth];
        end
      end
      assign read_data_o = read_data[read_select_q];
    end else begin : g_no_select
      assign read_select_q = '0;
      assign read_data_o   = read_data[0];
    end
  end else begin : g_flops
    logic [Width-1:0] mem_q[Words];
    logic [Width-1:0] read_data_q;

    always_ff @(posedge clk_i) begin
      if (write_i) begin
        mem_q[write_addr_i] <= write_data_i;
      end
    end

    // Read old data when a write meets the same address
    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_data_q <= mem_q[read_addr_i];
      end
    end

    assign read_data_o = read_data_q;
  end

endmodule
