// Eight-slot record buffer

module qf_record_buffer (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Write side from the builder
    input  logic                         word_valid_i,
    input  logic                         word_keep_i,
    input  logic                         word_last_i,
    input  logic [qf_pkg::WordWidth-1:0] word_data_i,
    output logic                         full_o,
    output logic                         ev_record_o,
    // Read side towards the egress
    output logic                         read_ready_o,
    input  logic                         read_i,
    output logic                         read_valid_o,
    output logic                         read_last_o,
    output logic [qf_pkg::WordWidth-1:0] read_data_o,
    input  logic                         release_i,
    // Occupancy
    output logic [                  3:0] slots_used_o
);

  import qf_pkg::*;

  localparam int unsigned SlotWidth = $clog2(RecordSlots);
  localparam int unsigned WordIndexWidth = $clog2(SlotWords);
  localparam int unsigned LengthWidth = WordIndexWidth + 1;
  localparam int unsigned CountWidth = SlotWidth + 1;
  localparam int unsigned RamAddrWidth = SlotWidth + WordIndexWidth;

  logic [SlotWidth-1:0] write_slot_q;
  logic [LengthWidth-1:0] write_count_q;
  logic [SlotWidth-1:0] read_slot_q;
  logic [WordIndexWidth-1:0] read_word_q;
  logic [CountWidth-1:0] used_q;
  logic [CountWidth-1:0] unread_q;
  logic [RecordSlots-1:0][LengthWidth-1:0] length_q;
  logic read_valid_q;
  logic read_last_q;

  logic write;
  logic commit;
  logic [RamAddrWidth-1:0] write_addr;
  logic [RamAddrWidth-1:0] read_addr;
  logic [LengthWidth-1:0] commit_length;
  logic read_last;
  logic read_done;

  // Write kept words into the open slot, dropping any beyond its size
  assign write = word_valid_i && word_keep_i && (write_count_q < LengthWidth'(SlotWords));
  assign commit = word_valid_i && word_keep_i && word_last_i;
  assign write_addr = {write_slot_q, write_count_q[WordIndexWidth-1:0]};
  assign commit_length = write ? write_count_q + 1'b1 : write_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q  <= '0;
      write_count_q <= '0;
    end else if (commit) begin
      write_slot_q  <= write_slot_q + 1'b1;
      write_count_q <= '0;
    end else if (write) begin
      write_count_q <= write_count_q + 1'b1;
    end
  end

  // Record each slot's length at commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      length_q <= '0;
    end else if (commit) begin
      length_q[write_slot_q] <= commit_length;
    end
  end

  // Read the oldest unread slot word by word
  assign read_ready_o = (unread_q != '0);
  assign read_addr = {read_slot_q, read_word_q};
  assign read_last = (LengthWidth'(read_word_q) + 1'b1 == length_q[read_slot_q]);
  assign read_done = read_i && read_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q <= '0;
      read_word_q <= '0;
    end else if (read_done) begin
      read_slot_q <= read_slot_q + 1'b1;
      read_word_q <= '0;
    end else if (read_i) begin
      read_word_q <= read_word_q + 1'b1;
    end
  end

  // Count committed slots not yet read and not yet released
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unread_q <= '0;
      used_q   <= '0;
    end else begin
      unread_q <= unread_q + CountWidth'(commit) - CountWidth'(read_done);
      used_q   <= used_q + CountWidth'(commit) - CountWidth'(release_i);
    end
  end

  assign full_o = (used_q == CountWidth'(RecordSlots));
  assign ev_record_o = commit;
  assign slots_used_o = used_q;

  // Mark the word that the RAM returns next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_last_q  <= 1'b0;
    end else begin
      read_valid_q <= read_i;
      read_last_q  <= read_last;
    end
  end

  qf_ram_2p #(
      .Words(RecordRamWords),
      .Width(WordWidth)
  ) u_ram (
      .clk_i       (clk_i),
      .write_i     (write),
      .write_addr_i(write_addr),
      .write_data_i(word_data_i),
      .read_i      (read_i),
      .read_addr_i (read_addr),
      .read_data_o (read_data_o)
  );

  assign read_valid_o = read_valid_q;
  assign read_last_o  = read_last_q;

  // The open slot is never a committed one, so a read never meets a write
  a_no_row_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write && read_i && write_addr == read_addr));

  a_read_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> read_ready_o);

  a_commit_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit |-> !full_o);

  a_release_when_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> used_q != '0);

  a_unread_within_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unread_q <= used_q);

  a_record_fits_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_i && word_keep_i |-> write_count_q < LengthWidth'(SlotWords));

endmodule
