// Voter cover points

module qf_cover_voter
  import qf_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input qf_vote_result_t result_i
);

  c_vote_conflict_accepted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      result_i.valid && result_i.conflict && result_i.accepted);

  c_vote_conflict_rejected :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      result_i.valid && result_i.conflict && !result_i.accepted);

endmodule

bind qf_voter qf_cover_voter u_cover_voter (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .result_i(result_o)
);
