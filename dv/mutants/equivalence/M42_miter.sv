// Carrier recovery against its planted copy

// Compare one register of the two copies
`define SAME(name) (u_original.name == u_mutant.name)

`define CARRIER_SAME ( \
    `SAME(capture_valid_q) && `SAME(sample_i_q) && `SAME(sample_q_q) && `SAME(ref_phase_q) && \
    `SAME(doubled_phase_q) && `SAME(sum_valid_q) && `SAME(sum_q) && `SAME(factor_re_q) && \
    `SAME(factor_im_q) && `SAME(fold_q) && `SAME(square_valid_q) && `SAME(square_re_q) && \
    `SAME(square_im_q) && `SAME(detect_angle_q) && `SAME(discard_q) && `SAME(product_valid_q) && \
    `SAME(product_i_q) && `SAME(product_q_q) && `SAME(round_valid_q) && `SAME(round_i_q) && \
    `SAME(round_q_q) && `SAME(out_valid_q) && `SAME(out_i_q) && `SAME(out_q_q) && \
    `SAME(out_phase_q) && `SAME(u_detect.busy_q) && `SAME(u_detect.done_q) && \
    `SAME(u_detect.step_q) && `SAME(u_detect.x_q) && `SAME(u_detect.y_q) && \
    `SAME(u_detect.angle_q) && `SAME(u_derotate.busy_q) && `SAME(u_derotate.done_q) && \
    `SAME(u_derotate.step_q) && `SAME(u_derotate.x_q) && `SAME(u_derotate.y_q) && \
    `SAME(u_derotate.angle_q) && `SAME(u_loop.scale_valid_q) && `SAME(u_loop.proportional_q) && \
    `SAME(u_loop.integral_q) && `SAME(u_loop.sum_valid_q) && `SAME(u_loop.freq_sum_q) && \
    `SAME(u_loop.proportional_d_q) && `SAME(u_loop.clamp_valid_q) && `SAME(u_loop.freq_q) && \
    `SAME(u_loop.proportional_dd_q) && `SAME(u_loop.step_valid_q) && `SAME(u_loop.step_q) && \
    `SAME(u_loop.phase_q) && `SAME(u_loop.clamp_high_q) && `SAME(u_loop.clamp_low_q) && \
    `SAME(u_lock.index_valid_q) && `SAME(u_lock.index_q) && `SAME(u_lock.cos_valid_q) && \
    `SAME(u_lock.cos_q) && `SAME(u_lock.lock_count_q) && `SAME(u_lock.cos_sum_q) && \
    `SAME(u_lock.lock_total_valid_q) && `SAME(u_lock.lock_total_q) && \
    `SAME(u_lock.lock_average_valid_q) && `SAME(u_lock.lock_average_q) && `SAME(u_lock.lock_q) && \
    `SAME(u_lock.tracking_q) && `SAME(u_lock.enter_run_q) && `SAME(u_lock.exit_run_q) && \
    `SAME(u_lock.held_windows_q) && `SAME(u_lock.lock_loss_count_q) && \
    `SAME(u_lock.ev_lock_loss_q) && `SAME(u_slip.valid_d1_q) && `SAME(u_slip.valid_d2_q) && \
    `SAME(u_slip.valid_d3_q) && `SAME(u_slip.first_q) && `SAME(u_slip.hold_re_q) && \
    `SAME(u_slip.hold_im_q) && `SAME(u_slip.count_q) && `SAME(u_slip.started_q) && \
    `SAME(u_slip.current_q) && `SAME(u_slip.middle_q) && `SAME(u_slip.oldest_q) && \
    `SAME(u_slip.unit_index_valid_q) && `SAME(u_slip.unit_valid_q) && \
    `SAME(u_slip.unit_cos_index_q) && `SAME(u_slip.unit_sin_index_q) && \
    `SAME(u_slip.unit_sin_negative_q) && `SAME(u_slip.unit_re_q) && `SAME(u_slip.unit_im_q) && \
    `SAME(u_slip.unit_count_q) && `SAME(u_slip.current_unit_re_q) && \
    `SAME(u_slip.current_unit_im_q) && `SAME(u_slip.middle_unit_re_q) && \
    `SAME(u_slip.middle_unit_im_q) && `SAME(u_slip.noise_acc_q) && `SAME(u_slip.level_acc_q) && \
    `SAME(u_slip.noise_mean_q) && `SAME(u_slip.level_mean_q) && `SAME(u_slip.thresh_q) && \
    `SAME(u_slip.snr_floor_q) && `SAME(u_slip.floor_product_q) && `SAME(u_slip.limit_product_q) && \
    `SAME(u_slip.limit_q) && `SAME(u_slip.state_q) && `SAME(u_slip.pair_q) && \
    `SAME(u_slip.turn_start_q) && `SAME(u_slip.turn_re_q) && `SAME(u_slip.turn_im_q) && \
    `SAME(u_slip.test_limit_q) && `SAME(u_slip.cos_index_q) && `SAME(u_slip.sin_index_q) && \
    `SAME(u_slip.sin_negative_q) && `SAME(u_slip.cos_q) && `SAME(u_slip.sin_q) && \
    `SAME(u_slip.product_re_q) && `SAME(u_slip.product_im_q) && `SAME(u_slip.product_valid_q) && \
    `SAME(u_slip.product_pair_q) && `SAME(u_slip.after_q) && `SAME(u_slip.before_q) && \
    `SAME(u_slip.load_q) && `SAME(u_slip.split_q) && `SAME(u_slip.margin_q) && \
    `SAME(u_slip.previous_margin_q) && `SAME(u_slip.margin_valid_q) && `SAME(u_slip.largest_q) && \
    `SAME(u_slip.slip_count_q) && `SAME(u_slip.ev_slip_q) && `SAME(u_slip.u_turn.busy_q) && \
    `SAME(u_slip.u_turn.done_q) && `SAME(u_slip.u_turn.step_q) && `SAME(u_slip.u_turn.x_q) && \
    `SAME(u_slip.u_turn.y_q) && `SAME(u_slip.u_turn.angle_q))

// Pair sums of the slip detector, one entry of each array
`define PAIR_SAME(p) ( \
    `SAME(u_slip.current_re_q[p]) && `SAME(u_slip.current_im_q[p]) && \
    `SAME(u_slip.middle_re_q[p]) && `SAME(u_slip.middle_im_q[p]) && \
    `SAME(u_slip.oldest_re_q[p]) && `SAME(u_slip.oldest_im_q[p]) && \
    `SAME(u_slip.test_re_q[p]) && `SAME(u_slip.test_im_q[p]) && `SAME(u_slip.turned_q[p]))

// Registers that the restart clears, at their reset values in the original copy
`define CLEARED(top) ( \
    !top.u_detect.done_q && !top.u_loop.scale_valid_q && !top.u_loop.sum_valid_q && \
    !top.u_loop.clamp_valid_q && !top.u_loop.step_valid_q && top.u_loop.freq_q == '0 && \
    !top.u_lock.index_valid_q && !top.u_lock.cos_valid_q && !top.u_lock.lock_total_valid_q && \
    !top.u_lock.lock_average_valid_q && top.u_lock.lock_count_q == '0 && \
    top.u_lock.cos_sum_q == '0 && top.u_lock.lock_average_q == '0 && !top.u_lock.lock_q && \
    !top.u_lock.tracking_q && top.u_lock.enter_run_q == '0 && top.u_lock.exit_run_q == '0 && \
    top.u_lock.held_windows_q == '0 && !top.u_lock.ev_lock_loss_q && \
    !top.u_slip.valid_d2_q && !top.u_slip.valid_d3_q && top.u_slip.count_q == '0 && \
    top.u_slip.started_q == '0 && top.u_slip.current_q == '0 && top.u_slip.middle_q == '0 && \
    top.u_slip.oldest_q == '0 && top.u_slip.unit_count_q == '0 && !top.u_slip.unit_valid_q && \
    top.u_slip.current_unit_re_q == '0 && top.u_slip.current_unit_im_q == '0 && \
    top.u_slip.middle_unit_re_q == '0 && top.u_slip.middle_unit_im_q == '0 && \
    top.u_slip.noise_acc_q == '0 && top.u_slip.level_acc_q == '0 && \
    top.u_slip.noise_mean_q == '0 && top.u_slip.level_mean_q == '0 && \
    top.u_slip.floor_product_q == '0 && top.u_slip.limit_product_q == '0 && \
    top.u_slip.limit_q == '0 && top.u_slip.state_q == '0 && !top.u_slip.turn_start_q && \
    !top.u_slip.product_valid_q && !top.u_slip.margin_valid_q && !top.u_slip.ev_slip_q)

module M42_miter
  import qf_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       restart_i,
    input qf_cr_cfg_t cfg_i,
    input qf_iq_t     iq_i,
    input logic       bit_strobe_i,
    input logic       bit_lock_i,
    input logic       held_reset_ni
);

  localparam int unsigned Pairs = 8;

  logic          past_valid_q = 1'b0;
  logic [1:0]    cycle_q = 2'd0;
  logic          block_reset;
  qf_ref_iq_t    original_ref;
  qf_ref_iq_t    mutant_ref;
  qf_cr_status_t original_status;
  qf_cr_status_t mutant_status;
  logic          pairs_equal;

  qf_carrier_recovery u_original (
      .clk_i       (clk_i),
      .rst_ni      (block_reset),
      .restart_i   (restart_i),
      .cfg_i       (cfg_i),
      .iq_i        (iq_i),
      .bit_strobe_i(bit_strobe_i),
      .bit_lock_i  (bit_lock_i),
      .ref_o       (original_ref),
      .status_o    (original_status)
  );

  qf_carrier_recovery_mutant u_mutant (
      .clk_i       (clk_i),
      .rst_ni      (block_reset),
      .restart_i   (restart_i),
      .cfg_i       (cfg_i),
      .iq_i        (iq_i),
      .bit_strobe_i(bit_strobe_i),
      .bit_lock_i  (bit_lock_i),
      .ref_o       (mutant_ref),
      .status_o    (mutant_status)
  );

  // Count the first cycles
  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
    if (cycle_q != 2'd3) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  always_comb begin
    pairs_equal = 1'b1;
    for (int p = 0; p < Pairs; p++) begin
      pairs_equal &= `PAIR_SAME(p);
    end
  end

`ifdef OUTPUTS_ONLY
  // Start from one state in both copies and reset them in the next cycle
  assign block_reset = rst_ni;

  always_comb begin
    if (cycle_q == 2'd0) begin
      assume (rst_ni);
      assume (`CARRIER_SAME && pairs_equal && `SAME(restart_q) && `SAME(u_slip.snr_ok_q));
    end
    if (cycle_q == 2'd1) begin
      assume (!rst_ni);
    end
  end
`elsif RESET_STEP
  // Reset both copies from one state and check the first cycle after the reset
  assign block_reset = rst_ni;

  always_comb begin
    if (cycle_q == 2'd0) begin
      assume (rst_ni);
      assume (`CARRIER_SAME && pairs_equal && `SAME(restart_q) && `SAME(u_slip.snr_ok_q));
    end
    if (cycle_q == 2'd1) begin
      assume (!rst_ni);
    end
    if (cycle_q == 2'd2) begin
      assume (rst_ni);
      a_first_cycle : assert (`CARRIER_SAME && pairs_equal && `CLEARED(u_original) &&
                              !u_original.restart_q && u_mutant.restart_q &&
                              !u_original.u_slip.snr_ok_q && !u_mutant.u_slip.snr_ok_q);
    end
  end
`else
  // Start in the first cycle after a reset, as the reset step shows it, and keep reset high. A
  // later reset returns both copies to such a state, because the invariants below keep them equal
  // up to it. Holding reset high keeps the asynchronous reset out of the register values, so that
  // the solver can use the equalities directly. The level comes from an input rather than a
  // constant, because synthesis would otherwise merge the two restart registers.
  assign block_reset = held_reset_ni;

  always_comb begin
    assume (held_reset_ni);
    if (!past_valid_q) begin
      assume (`CARRIER_SAME && pairs_equal && `CLEARED(u_original));
      assume (!u_original.restart_q && u_mutant.restart_q);
      assume (!u_original.u_slip.snr_ok_q && !u_mutant.u_slip.snr_ok_q);
    end
  end
`endif

  // Compare the outputs
  always_comb begin
    a_outputs : assert (original_ref == mutant_ref && original_status == mutant_status);
  end

`ifdef HELD_RESET
  // Hold every other register equal. The registered restart differs only in the first cycle,
  // when every register that it clears holds its reset value, and the slip detector's floor flag
  // differs only in the cycle after that, when no bit can close.
  always_comb begin
    a_state : assert (`CARRIER_SAME && pairs_equal);
    a_restart : assert (u_original.restart_q == u_mutant.restart_q || `CLEARED(u_original));
    a_floor : assert (u_original.u_slip.snr_ok_q == u_mutant.u_slip.snr_ok_q ||
                      !u_original.u_slip.valid_d3_q);
  end
`endif

endmodule
