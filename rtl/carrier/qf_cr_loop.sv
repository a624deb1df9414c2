// Carrier PI loop and doubled-phase NCO

module qf_cr_loop #(
    parameter int unsigned ErrorWidth = 20
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         restart_i,
    input  logic        [           4:0] kp_shift_i,
    input  logic        [           4:0] ki_shift_i,
    input  logic        [          31:0] freq_clamp_i,
    input  logic                         error_valid_i,
    input  logic signed [ErrorWidth-1:0] error_i,
    output logic        [  ErrorWidth:0] phase_o,
    output logic signed [          31:0] freq_o,
    output logic                         busy_o
);

  localparam int unsigned FreqWidth = 32;
  localparam int unsigned PhaseWidth = 33;
  localparam int unsigned SumWidth = FreqWidth + 1;

  logic                         scale_valid_q;
  logic signed [ FreqWidth-1:0] proportional_q;
  logic signed [ FreqWidth-1:0] integral_q;
  logic                         sum_valid_q;
  logic signed [  SumWidth-1:0] freq_sum_q;
  logic signed [ FreqWidth-1:0] proportional_d_q;
  logic                         clamp_valid_q;
  logic signed [ FreqWidth-1:0] freq_q;
  logic signed [ FreqWidth-1:0] proportional_dd_q;
  logic                         step_valid_q;
  logic signed [PhaseWidth-1:0] step_q;
  logic        [PhaseWidth-1:0] phase_q;
  logic signed [  SumWidth-1:0] clamp_high_q;
  logic signed [  SumWidth-1:0] clamp_low_q;

  logic signed [ FreqWidth-1:0] error_wide;
  logic        [          30:0] clamp_limit;

  // Scale the error to the 32-bit doubled-phase word
  assign error_wide  = $signed({error_i, {(FreqWidth - ErrorWidth) {1'b0}}});

  // Keep the clamp within the signed frequency range
  assign clamp_limit = freq_clamp_i[31] ? {31{1'b1}} : freq_clamp_i[30:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clamp_high_q <= '0;
      clamp_low_q  <= '0;
    end else begin
      clamp_high_q <= $signed(SumWidth'(clamp_limit));
      clamp_low_q  <= -$signed(SumWidth'(clamp_limit));
    end
  end

  // Apply the gear's shifts
  // A restart drops the update in flight, because its sum holds the old integrator.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_valid_q <= 1'b0;
      sum_valid_q   <= 1'b0;
      clamp_valid_q <= 1'b0;
      step_valid_q  <= 1'b0;
    end else if (restart_i) begin
      scale_valid_q <= 1'b0;
      sum_valid_q   <= 1'b0;
      clamp_valid_q <= 1'b0;
      step_valid_q  <= 1'b0;
    end else begin
      scale_valid_q <= error_valid_i;
      sum_valid_q   <= scale_valid_q;
      clamp_valid_q <= sum_valid_q;
      step_valid_q  <= clamp_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (error_valid_i) begin
      proportional_q <= error_wide >>> kp_shift_i;
      integral_q <= error_wide >>> ki_shift_i;
    end
  end

  // Integrate the frequency
  always_ff @(posedge clk_i) begin
    if (scale_valid_q) begin
      freq_sum_q <= SumWidth'(freq_q) + SumWidth'(integral_q);
      proportional_d_q <= proportional_q;
    end
  end

  // Clamp the frequency and form the phase step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      freq_q <= '0;
    end else if (restart_i) begin
      freq_q <= '0;
    end else if (sum_valid_q) begin
      if (freq_sum_q > clamp_high_q) begin
        freq_q <= FreqWidth'(clamp_high_q);
      end else if (freq_sum_q < clamp_low_q) begin
        freq_q <= FreqWidth'(clamp_low_q);
      end else begin
        freq_q <= FreqWidth'(freq_sum_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_valid_q) begin
      proportional_dd_q <= proportional_d_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (clamp_valid_q) begin
      step_q <= PhaseWidth'(freq_q) + PhaseWidth'(proportional_dd_q);
    end
  end

  // Advance the NCO with one extra bit above the doubled phase
  // Keep the phase over a restart to avoid a step of the reference under the symbol timing.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else if (step_valid_q && !restart_i) begin
      phase_q <= phase_q + $unsigned(step_q);
    end
  end

  assign phase_o = phase_q[PhaseWidth-1-:ErrorWidth+1];
  assign freq_o  = freq_q;
  assign busy_o  = error_valid_i | scale_valid_q | sum_valid_q | clamp_valid_q | step_valid_q;

  // Frequency stays inside the clamp
  a_freq_clamped :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      clamp_valid_q |-> (SumWidth'(freq_q) <= clamp_high_q) && (SumWidth'(freq_q) >= clamp_low_q));

  // Restart clears the integrator and the update in flight
  a_restart_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restart_i |=> freq_q == '0 && !scale_valid_q && !sum_valid_q && !clamp_valid_q && !step_valid_q);

  a_restart_keeps_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restart_i |=> $stable(phase_q));

endmodule
