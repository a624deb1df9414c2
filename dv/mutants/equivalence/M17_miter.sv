// Passage channel against its planted copy

`define PASSAGE_STATE(top) { \
    top.cfg_q, top.sample_valid_q, top.above_entry_q, top.below_exit_q, top.weight_q, \
    top.sample_stamp_q, top.open_q, top.entry_run_q, top.exit_run_q, top.quiet_run_q, top.window_q, top.index_q, \
    top.entry_stamp_q, top.exit_stamp_q, top.exit_index_q, top.close_pending_q, \
    top.close_stopped_q, top.sum_step_q, top.sum_enable_q, top.sum_clear_q, top.weight_low_q, \
    top.weight_high_q, top.weight_carry_q, top.moment_low_q, top.moment_mid_q, \
    top.moment_high_q, top.moment_carry_low_q, top.moment_carry_mid_q, top.count_q, \
    top.finish_step_q, top.span_q, top.units_q, top.before_q, top.event_q, \
    top.u_envelope.index_q, top.u_envelope.sample_valid_q, top.u_envelope.sample_first_q, \
    top.u_envelope.sample_last_q, top.u_envelope.sample_i_q, top.u_envelope.sample_q_q, \
    top.u_envelope.square_valid_q, top.u_envelope.square_first_q, \
    top.u_envelope.square_last_q, top.u_envelope.square_i_q, top.u_envelope.square_q_q, \
    top.u_envelope.power_valid_q, top.u_envelope.power_first_q, top.u_envelope.power_last_q, \
    top.u_envelope.power_q, top.u_envelope.sum_q, top.u_envelope.done_q, \
    top.u_envelope.group_stamp_q, top.u_envelope.stamp_q, \
    top.u_divider.busy_q, top.u_divider.done_q, top.u_divider.count_q, \
    top.u_divider.divisor_q, top.u_divider.high_q, top.u_divider.carry_q, top.u_divider.low_q, \
    top.u_divider.tail_q, top.u_divider.quotient_q}

module M17_miter
  import qf_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input qf_pass_cfg_t   cfg_i,
    input qf_time_t       time_i,
    input qf_iq_t         iq_i,
    input logic           selftest_i
);

  logic            past_valid_q = 1'b0;
  logic            original_open;
  logic            mutant_open;
  qf_pass_event_t  original_event;
  qf_pass_event_t  mutant_event;
  qf_env_level_t   original_level;
  qf_env_level_t   mutant_level;

  qf_passage_chan u_original (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cfg_i  (cfg_i),
      .time_i (time_i),
      .iq_i      (iq_i),
      .selftest_i(selftest_i),
      .open_o    (original_open),
      .event_o   (original_event),
      .level_o   (original_level)
  );

  qf_passage_chan_mutant u_mutant (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cfg_i  (cfg_i),
      .time_i (time_i),
      .iq_i      (iq_i),
      .selftest_i(selftest_i),
      .open_o    (mutant_open),
      .event_o   (mutant_event),
      .level_o   (mutant_level)
  );

  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
  end

  // Start from reset
  always_comb begin
    if (!past_valid_q) begin
      assume (!rst_ni);
    end
  end

  // Compare the outputs
  always_comb begin
    a_outputs : assert (original_open == mutant_open && original_event == mutant_event &&
                        original_level == mutant_level);
  end

`ifndef OUTPUTS_ONLY
  // Hold every other register equal, and the stop flag equal whenever the channel is open
  always_comb begin
    a_state : assert (`PASSAGE_STATE(u_original) == `PASSAGE_STATE(u_mutant));
    a_stopped : assert (!u_original.open_q || u_original.stopped_q == u_mutant.stopped_q);
  end
`endif

endmodule
