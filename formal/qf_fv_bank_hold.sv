// Held telegram banks in the framer

module qf_fv_bank_hold
  import qf_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  qf_comb_cfg_t                   comb_cfg_i,
    input  qf_bit_t                        bit_i,
    input  qf_comb_bit_t                   comb_i,
    input  logic           [ NumBanks-1:0] hold_i,
    input  qf_bank_read_t                  read_i,
    output logic           [WordWidth-1:0] read_data_o,
    output qf_frame_done_t                 done_o,
    output qf_comb_ctl_t                   comb_ctl_o
);

  // Bits arrive at least this many cycles apart, far closer than on air
  localparam int unsigned BitGap = 8;
  localparam int unsigned RamWords = NumBanks * BankWords;
  localparam int unsigned GapWidth = 4;

  qf_fr_status_t                 status;
  logic                          past_valid_q = 1'b0;
  logic          [ GapWidth-1:0] gap_q;
  logic          [ NumBanks-1:0] hold_q;
  logic          [WordWidth-1:0] bank_copy_q         [RamWords];
  logic          [WordWidth-1:0] bank_now            [RamWords];

  // The combiner's bits and state come in freely, with no timing of their own
  qf_framer u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .restart_i   (1'b0),
      .watch_log2_i(4'd4),
      .comb_cfg_i  (comb_cfg_i),
      .bit_i       (bit_i),
      .comb_i      (comb_i),
      .hold_i      (hold_i),
      .read_i      (read_i),
      .read_data_o (read_data_o),
      .done_o      (done_o),
      .comb_ctl_o  (comb_ctl_o),
      .status_o    (status)
  );

  // Look at the stored telegram words directly
  always_comb begin
    for (int a = 0; a < RamWords; a++) begin
      bank_now[a] = u_dut.u_banks.u_ram.g_flops.mem_q[a];
    end
  end

  // Keep last cycle's holds and bank contents
  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
    hold_q <= hold_i;
    for (int a = 0; a < RamWords; a++) begin
      bank_copy_q[a] <= bank_now[a];
    end
  end

  // Count cycles since the last bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_q <= '0;
    end else if (bit_i.valid) begin
      gap_q <= '0;
    end else if (gap_q != '1) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  // Start from reset
  always_comb begin
    if (!past_valid_q) begin
      assume (!rst_ni);
    end
  end

  // Space the bits, and leave the holds free, so any number of banks may be held
  always @(posedge clk_i) begin
    if (rst_ni && bit_i.valid) begin
      assume (gap_q >= GapWidth'(BitGap - 1));
    end
  end

  // A bank held last cycle is unchanged, and the write port never meets a held bank
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!(u_dut.u_banks.ram_write && hold_i[u_dut.u_banks.write_bank]));
    end
    if (past_valid_q && rst_ni) begin
      for (int a = 0; a < RamWords; a++) begin
        if (hold_q[a/BankWords]) begin
          assert (bank_now[a] == bank_copy_q[a]);
        end
      end
    end
  end

`ifndef FORMAL
  // Concurrent forms for simulation
  a_write_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(u_dut.u_banks.ram_write && hold_i[u_dut.u_banks.write_bank]));

  for (genvar a = 0; a < RamWords; a++) begin : g_word
    a_held_word_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        hold_i[a/BankWords] |=> bank_now[a] == bank_copy_q[a]);
  end

  // Mark banks written since their last hold
  logic [NumBanks-1:0] written_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else begin
      for (int b = 0; b < NumBanks; b++) begin
        if (u_dut.u_banks.ram_write && u_dut.u_banks.write_bank == b) begin
          written_q[b] <= 1'b1;
        end else if (hold_i[b]) begin
          written_q[b] <= 1'b0;
        end
      end
    end
  end

  c_written_then_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(written_q & hold_i));
`endif

endmodule
