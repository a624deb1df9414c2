// Single-port RAM wrapper

module qf_ram_1p #(
    parameter int unsigned Words = 16,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrWidth = $clog2(Words)
) (
    input  logic                 clk_i,
    input  logic                 read_i,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] write_data_i,
    output logic [    Width-1:0] read_data_o
);

  localparam int unsigned MacroWords = 256;
  localparam int unsigned MacroWidth = 32;
  localparam int unsigned MacroAddrWidth = $clog2(MacroWords);
  localparam bit UseMacro = (Words * Width > 4096);

  if (UseMacro) begin : g_macro
    localparam int unsigned Macros = (Words + MacroWords - 1) / MacroWords;
    localparam int unsigned SelectWidth = (Macros > 1) ? $clog2(Macros) : 1;
    localparam int unsigned Slots = (Macros > 1) ? 2 ** SelectWidth : 1;

    logic [Slots-1:0][MacroWidth-1:0] read_data;
    logic [MacroWidth-1:0] read_word;

    // Build only the shapes that fit the width of one macro
    if (Width > MacroWidth) begin : g_bad_shape
      $error("qf_ram_1p: %0d x %0d is wider than the 256 x 32 macro", Words, Width);
    end

    for (genvar m = 0; m < Slots; m++) begin : g_bank
      if (m < Macros) begin : g_used
        logic bank_enable;

        if (Macros > 1) begin : g_decode
          assign bank_enable = (read_i || write_i) && (addr_i[AddrWidth-1:MacroAddrWidth] == m);
        end else begin : g_single
          assign bank_enable = read_i || write_i;
        end

        fakeram7_256x32 u_macro (
            .clk    (clk_i),
            .ce_in  (bank_enable),
            .we_in  (write_i),
            .addr_in(addr_i[MacroAddrWidth-1:0]),
            .wd_in  (MacroWidth'(write_data_i)),
            .rd_out (read_data[m])
        );
      end else begin : g_empty
        assign read_data[m] = '0;
      end
    end

    // Select the bank of the last read
    if (Macros > 1) begin : g_select
      logic [SelectWidth-1:0] read_select_q;

      always_ff @(posedge clk_i) begin
        if (read_i) begin
          read_select_q <= addr_i[AddrWidth-1:MacroAddrWidth];
        end
      end

      assign read_word = read_data[read_select_q];
    end else begin : g_no_select
      assign read_word = read_data[0];
    end

    assign read_data_o = read_word[Width-1:0];

    // The pad bits above Width are written as zero and never read
    if (Width < MacroWidth) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^read_word[MacroWidth-1:Width];
    end
  end else begin : g_flops
    logic [Width-1:0] mem_q[Words];
    logic [Width-1:0] read_data_q;

    always_ff @(posedge clk_i) begin
      if (write_i) begin
        mem_q[addr_i] <= write_data_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_i) begin
        read_data_q <= mem_q[addr_i];
      end
    end

    assign read_data_o = read_data_q;
  end

endmodule
