// Record builder cover points

module qf_cover_record (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        accept_i,
    input logic        first_i,
    input logic [15:0] sequence_i
);

  c_sequence_wrap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      accept_i && first_i && (sequence_i == 16'hFFFF));

endmodule

bind qf_record_builder qf_cover_record u_cover_record (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .accept_i  (accept),
    .first_i   (first_q),
    .sequence_i(seq_q)
);
