// Telegram banks and repeat compare

module qf_framer_banks #(
    parameter type read_t = qf_pkg::qf_bank_read_t
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          start_i,
    input  logic                          drop_i,
    input  logic  [ qf_pkg::NumBanks-1:0] hold_i,
    input  logic                          write_i,
    input  logic                          last_i,
    input  logic  [qf_pkg::WordWidth-1:0] single_word_i,
    input  logic  [qf_pkg::WordWidth-1:0] combined_word_i,
    input  logic                          close_i,
    input  logic                          keep_i,
    input  logic                          combined_i,
    input  read_t                         read_i,
    output logic  [qf_pkg::WordWidth-1:0] read_data_o,
    output logic  [qf_pkg::BankWidth-1:0] single_bank_o,
    output logic  [qf_pkg::BankWidth-1:0] combined_bank_o,
    output logic                          stored_o,
    output logic                          single_equal_o,
    output logic                          combined_equal_o
);

  import qf_pkg::*;

  localparam int unsigned RamWords = NumBanks * BankWords;
  localparam int unsigned RamAddrWidth = $clog2(RamWords);

  logic [        BankWidth-1:0] single_bank_q;
  logic [        BankWidth-1:0] combined_bank_q;
  logic [        BankWidth-1:0] ref_bank_q;
  logic                         ref_valid_q;
  logic                         ref_pending_q;
  logic                         ref_inflight_q;
  logic [        WordWidth-1:0] ref_word_q;
  logic [BankWordAddrWidth-1:0] word_index_q;
  logic                         second_q;
  logic                         stored_q;
  logic                         single_equal_q;
  logic                         combined_equal_q;

  logic [         NumBanks-1:0] ref_mask;
  logic [         NumBanks-1:0] free_banks;
  logic [        BankWidth-1:0] single_choice;
  logic [        BankWidth-1:0] combined_choice;
  logic [        WordWidth-1:0] single_data;
  logic [        WordWidth-1:0] combined_data;
  logic                         word_write;
  logic [        BankWidth-1:0] write_bank;
  logic [        WordWidth-1:0] write_data;
  logic                         write_blocked;
  logic                         ram_write;
  logic                         ref_read;
  logic                         ram_read;
  logic [     RamAddrWidth-1:0] ram_read_addr;
  logic [        WordWidth-1:0] ram_read_data;

  // Take the two lowest banks that hold neither the reference nor a voter copy
  assign ref_mask   = ref_valid_q ? NumBanks'(1) << ref_bank_q : '0;
  assign free_banks = ~(hold_i | ref_mask);

  always_comb begin
    single_choice   = '0;
    combined_choice = '0;
    for (int b = NumBanks - 1; b >= 0; b--) begin
      if (free_banks[b]) begin
        combined_choice = single_choice;
        single_choice   = BankWidth'(b);
      end
    end
  end

  // Lay out the CRC word with the received CRC in its high half
  function automatic logic [WordWidth-1:0] bank_word(logic [WordWidth-1:0] word, logic last);
    return last ? {word[CrcBits-1:0], {(WordWidth - CrcBits) {1'b0}}} : word;
  endfunction

  assign single_data = bank_word(single_word_i, last_i);
  assign combined_data = bank_word(combined_word_i, last_i);

  // Write the single word, then the combined word in the next cycle
  assign word_write = write_i || second_q;
  assign write_bank = second_q ? combined_bank_q : single_bank_q;
  assign write_data = second_q ? combined_data : single_data;
  assign write_blocked = word_write && hold_i[write_bank];
  assign ram_write = word_write && stored_q && !hold_i[write_bank];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      single_bank_q <= '0;
      combined_bank_q <= BankWidth'(1);
      ref_bank_q <= '0;
      ref_valid_q <= 1'b0;
      ref_pending_q <= 1'b0;
      ref_inflight_q <= 1'b0;
      word_index_q <= '0;
      second_q <= 1'b0;
      stored_q <= 1'b0;
      single_equal_q <= 1'b0;
      combined_equal_q <= 1'b0;
    end else begin
      second_q <= write_i;
      ref_inflight_q <= 1'b0;

      // Choose the banks, and compare only against a reference kept before the capture
      if (start_i) begin
        single_bank_q <= single_choice;
        combined_bank_q <= combined_choice;
        word_index_q <= '0;
        stored_q <= 1'b1;
        single_equal_q <= ref_valid_q;
        combined_equal_q <= ref_valid_q;
        ref_pending_q <= ref_valid_q;
      end

      // Fetch the reference word when the voter leaves the port free
      if (ref_read) begin
        ref_pending_q  <= 1'b0;
        ref_inflight_q <= 1'b1;
      end

      // Compare both new words with the one reference word
      if (write_i) begin
        if (ref_pending_q || ref_inflight_q || single_data != ref_word_q) begin
          single_equal_q <= 1'b0;
        end
        if (ref_pending_q || ref_inflight_q || combined_data != ref_word_q) begin
          combined_equal_q <= 1'b0;
        end
      end

      // Move on to the next word once both are written
      if (second_q) begin
        word_index_q  <= word_index_q + 1'b1;
        ref_pending_q <= (single_equal_q || combined_equal_q) && !last_i;
      end

      if (write_blocked) begin
        stored_q <= 1'b0;
      end

      // Keep the delivered copy as the reference when it is CRC-valid
      if (close_i && keep_i && stored_o) begin
        ref_bank_q  <= combined_i ? combined_bank_q : single_bank_q;
        ref_valid_q <= 1'b1;
      end

      if (drop_i) begin
        ref_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ref_inflight_q) begin
      ref_word_q <= ram_read_data;
    end
  end

  // Bank memory, the voter has the read port first
  assign ref_read = ref_pending_q && !read_i.enable;
  assign ram_read = read_i.enable || ref_read;
  assign ram_read_addr = read_i.enable ? {read_i.bank, read_i.word} : {ref_bank_q, word_index_q};

  qf_ram_2p #(
      .Words(RamWords),
      .Width(WordWidth)
  ) u_ram (
      .clk_i       (clk_i),
      .write_i     (ram_write),
      .write_addr_i({write_bank, word_index_q}),
      .write_data_i(write_data),
      .read_i      (ram_read),
      .read_addr_i (ram_read_addr),
      .read_data_o (ram_read_data)
  );

  assign read_data_o = ram_read_data;
  assign single_bank_o = single_bank_q;
  assign combined_bank_o = combined_bank_q;
  assign stored_o = stored_q && !write_blocked;
  assign single_equal_o = single_equal_q;
  assign combined_equal_o = combined_equal_q;

  // A held bank is never written
  a_held_bank_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_write && stored_q |-> !hold_i[write_bank]);

  // The voter holds at most one bank of a channel
  a_one_bank_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hold_i));

  // Each reference word is fetched before its words are written
  a_reference_fetched :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_i && (single_equal_q || combined_equal_q) |-> !ref_pending_q && !ref_inflight_q);

  // A capture always finds two free banks
  a_two_free_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> free_banks[single_choice] && free_banks[combined_choice] &&
      single_choice != combined_choice);

  // The two copies go to distinct banks, never the reference nor a held one
  a_write_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_write && stored_q |-> single_bank_q != combined_bank_q &&
      !(ref_valid_q && write_bank == ref_bank_q) && !hold_i[write_bank]);

  // The combined word follows the single word by one cycle
  a_word_pair :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> !second_q ##1 second_q);

  // A time-out never meets a word write
  a_drop_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_i |-> !word_write && !start_i);

endmodule
