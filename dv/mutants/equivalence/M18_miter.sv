// Front-end FIR against its planted copy

`define FIR_STATE(top) { \
    top.line_i_q, top.line_q_q, top.active_q, top.phase_q, top.tick_q, top.slot_q, \
    top.read_kind_q, top.read_finish_q, top.newer_i_q, top.older_i_q, top.newer_q_q, \
    top.older_q_q, top.coef_q, top.operand_kind_q, top.operand_finish_q, top.operand_i_q, \
    top.operand_q_q, top.factor_q, top.product_kind_q, top.product_finish_q, top.product_i_q, \
    top.product_q_q, top.acc_i_q, top.acc_q_q, top.summed_q, top.word_i_q, top.word_q_q, \
    top.word_fresh_q, top.scaled_q, top.round_i_q, top.round_q_q, top.out_valid_q, \
    top.out_i_q, top.out_q_q, top.sat_count_o, top.product_count_q, top.counted_q}

module M18_miter
  import qf_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic               [15:0] gain_i,
    input logic                      in_valid_i,
    input logic signed [IqWidth-1:0] in_i_i,
    input logic signed [IqWidth-1:0] in_q_i,
    input logic               [ 1:0] in_phase_i
);

  // Encoding of an idle slot in the FIR schedule
  localparam logic [1:0] KindIdle = 2'd0;

  logic          past_valid_q = 1'b0;
  qf_iq_t        original_iq;
  qf_iq_t        mutant_iq;
  logic   [15:0] original_sat_count;
  logic   [15:0] mutant_sat_count;

  qf_fe_fir u_original (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .gain_i     (gain_i),
      .in_valid_i (in_valid_i),
      .in_i_i     (in_i_i),
      .in_q_i     (in_q_i),
      .in_phase_i (in_phase_i),
      .iq_o       (original_iq),
      .sat_count_o(original_sat_count)
  );

  qf_fe_fir_mutant u_mutant (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .gain_i     (gain_i),
      .in_valid_i (in_valid_i),
      .in_i_i     (in_i_i),
      .in_q_i     (in_q_i),
      .in_phase_i (in_phase_i),
      .iq_o       (mutant_iq),
      .sat_count_o(mutant_sat_count)
  );

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
  end

  // Start from reset with the same power-up values in both copies
  // The data registers without reset stand for the same flops in both copies, so their unknown
  // power-up values are free but shared.
  always_comb begin
    if (!past_valid_q) begin
      assume (!rst_ni);
      assume (`FIR_STATE(u_original) == `FIR_STATE(u_mutant));
    end
  end

  // Compare the outputs
  always_comb begin
    a_outputs : assert (original_iq == mutant_iq && original_sat_count == mutant_sat_count);
  end

`ifndef OUTPUTS_ONLY
  // Hold every other register equal, and the first flags equal wherever a slot is not idle
  always_comb begin
    a_state : assert (`FIR_STATE(u_original) == `FIR_STATE(u_mutant));
    a_read_first :
    assert (u_original.read_kind_q == KindIdle
        || u_original.read_first_q == u_mutant.read_first_q);
    a_operand_first :
    assert (u_original.operand_kind_q == KindIdle
        || u_original.operand_first_q == u_mutant.operand_first_q);
    a_product_first :
    assert (u_original.product_kind_q == KindIdle
        || u_original.product_first_q == u_mutant.product_first_q);
  end
`endif

endmodule
