// 1PPS discipline loop against its planted copy

`define DISCIPLINE_STATE(top) { \
    top.nominal_q, top.double_q, top.window_q, top.quiet_limit_q, top.valid_limit_q, \
    top.norm_shift_q, top.stage_q, top.stamp_q, top.interval_low_q, top.chain_low_q, \
    top.interval_high_q, top.chain_high_q, top.interval_q, top.chain_interval_q, \
    top.good_delta_q, top.missing_delta_q, top.chain_delta_q, top.is_good_q, top.is_missing_q, \
    top.is_chain_q, top.delta_q, top.phase_sum_q, top.zero_phase_q, top.accepted_q, \
    top.scaled_q, top.proportional_q, top.integral_step_q, top.integral_sum_q, \
    top.increment_sum_q, top.seeded_q, top.last_good_q, top.last_outlier_q, \
    top.outlier_run_q, top.phase_q, top.integral_q, top.increment_q, top.quiet_q, \
    top.holdover_q, top.pps_valid_q, top.valid_run_q, top.outlier_count_q, \
    top.missing_count_q, top.reseed_count_q, top.fault_q}

module M14_miter
  import qf_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input qf_tb_cfg_t  cfg_i,
    input logic        pulse_valid_i,
    input qf_time_t    pulse_stamp_i
);

  // Integral clamp of the loop, 1000 ppm in units of 2^-32 tick
  localparam logic signed [55:0] IncrementLimit = 56'sd4_294_967;

  typedef struct packed {
    logic [31:0] increment;
    logic        holdover;
    logic        pps_valid;
    logic [15:0] outlier_count;
    logic [15:0] missing_count;
    logic [15:0] reseed_count;
    logic        fault;
  } outputs_t;

  logic     past_valid_q = 1'b0;
  outputs_t original;
  outputs_t mutant;

  qf_pps_discipline u_original (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .pulse_valid_i  (pulse_valid_i),
      .pulse_stamp_i  (pulse_stamp_i),
      .increment_o    (original.increment),
      .holdover_o     (original.holdover),
      .pps_valid_o    (original.pps_valid),
      .outlier_count_o(original.outlier_count),
      .missing_count_o(original.missing_count),
      .reseed_count_o (original.reseed_count),
      .fault_o        (original.fault)
  );

  qf_pps_discipline_mutant u_mutant (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .pulse_valid_i  (pulse_valid_i),
      .pulse_stamp_i  (pulse_stamp_i),
      .increment_o    (mutant.increment),
      .holdover_o     (mutant.holdover),
      .pps_valid_o    (mutant.pps_valid),
      .outlier_count_o(mutant.outlier_count),
      .missing_count_o(mutant.missing_count),
      .reseed_count_o (mutant.reseed_count),
      .fault_o        (mutant.fault)
  );

  function automatic logic signed [55:0] clamp(input logic signed [32:0] sum);
    if (sum > 33'(IncrementLimit)) begin
      return IncrementLimit;
    end
    if (sum < -33'(IncrementLimit)) begin
      return -IncrementLimit;
    end
    return 56'(sum);
  endfunction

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
    a_outputs : assert (original == mutant);
  end

`ifndef OUTPUTS_ONLY
  // Hold every register equal, and the integral at the clamped sum outside its own write cycle
  always_comb begin
    a_state : assert (`DISCIPLINE_STATE(u_original) == `DISCIPLINE_STATE(u_mutant));
    a_integral_settled :
    assert ((u_original.stage_q[11] && (u_original.accepted_q || u_original.zero_phase_q))
        || u_original.integral_q == clamp(u_original.integral_sum_q));
  end
`endif

endmodule
