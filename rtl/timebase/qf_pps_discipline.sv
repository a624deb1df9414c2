// 1PPS discipline loop

module qf_pps_discipline
  import qf_pkg::*;
#(
    parameter type cfg_t = qf_pkg::qf_tb_cfg_t
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  cfg_t            cfg_i,
    input  logic            pulse_valid_i,
    input  qf_time_t        pulse_stamp_i,
    output logic     [31:0] increment_o,
    output logic            holdover_o,
    output logic            pps_valid_o,
    output logic     [15:0] outlier_count_o,
    output logic     [15:0] missing_count_o,
    output logic     [15:0] reseed_count_o,
    output logic            fault_o
);

  localparam int unsigned IntervalWidth = 36;
  localparam int unsigned DeltaWidth = 40;
  localparam int unsigned PhaseWidth = 32;
  localparam int unsigned ScaledWidth = 56;
  localparam int unsigned StepWidth = 32;
  localparam int unsigned SumWidth = StepWidth + 1;
  localparam int unsigned QuietWidth = 34;
  localparam int unsigned ShiftWidth = 5;
  localparam int unsigned MaxNormShift = 20;
  localparam int unsigned WindowShift = 10;
  localparam int unsigned ValidShift = 16;
  localparam int unsigned ValidFloor = 4;
  localparam int unsigned ValidLossShift = 2;
  localparam int unsigned ValidPulses = 4;
  localparam int unsigned ReseedOutliers = 3;
  localparam int unsigned Stages = 14;
  // A pulse enters this stage only with the enable set in the stage before it (cycle j + 16 of an
  // edge sampled in cycle j), and then runs to the end of the pipeline
  localparam int unsigned TakenStage = 11;

  // The clamp is 1000 ppm of one tick per cycle in units of 2^-32 tick
  localparam logic signed [ScaledWidth-1:0] IncrementLimit = ScaledWidth'(4_294_967);

  typedef logic signed [DeltaWidth-1:0] delta_t;
  typedef logic signed [PhaseWidth-1:0] phase_t;
  typedef logic signed [ScaledWidth-1:0] scaled_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  localparam sum_t SumLimit = sum_t'(IncrementLimit);

  // Any sum at least this far out is clamped
  localparam sum_t SumBeyond = sum_t'(1) <<< (StepWidth - 1);

  // Limits derived from the nominal second
  logic     [             31:0] nominal_q;
  logic     [IntervalWidth-1:0] double_q;
  logic     [             31:0] window_q;
  logic     [   QuietWidth-1:0] quiet_limit_q;
  logic     [             31:0] valid_limit_q;
  logic     [   ShiftWidth-1:0] norm_shift_q;

  // Pulse pipeline
  logic     [       Stages-1:0] stage_q;
  qf_time_t                     stamp_q;
  logic     [             32:0] interval_low_q;
  logic     [             32:0] chain_low_q;
  logic     [             31:0] interval_high_q;
  logic     [             31:0] chain_high_q;
  logic     [IntervalWidth-1:0] interval_q;
  logic     [IntervalWidth-1:0] chain_interval_q;
  delta_t                       good_delta_q;
  delta_t                       missing_delta_q;
  delta_t                       chain_delta_q;
  logic                         is_good_q;
  logic                         is_missing_q;
  logic                         is_chain_q;
  delta_t                       delta_q;
  delta_t                       phase_sum_q;
  logic                         zero_phase_q;
  logic                         accepted_q;
  scaled_t                      scaled_q;
  scaled_t                      proportional_q;
  scaled_t                      integral_step_q;
  sum_t                         integral_sum_q;
  sum_t                         increment_sum_q;

  // Discipline state
  logic                         seeded_q;
  qf_time_t                     last_good_q;
  qf_time_t                     last_outlier_q;
  logic     [              1:0] outlier_run_q;
  phase_t                       phase_q;
  scaled_t                      integral_q;
  scaled_t                      increment_q;
  logic     [   QuietWidth-1:0] quiet_q;
  logic                         holdover_q;
  logic                         pps_valid_q;
  logic     [              2:0] valid_run_q;
  logic     [             15:0] outlier_count_q;
  logic     [             15:0] missing_count_q;
  logic     [             15:0] reseed_count_q;
  logic                         fault_q;

  logic                         enable;
  logic     [              5:0] nominal_length;
  logic     [             63:0] interval_full;
  logic     [             63:0] chain_full;
  logic                         outlier;
  logic                         reseed;
  phase_t                       phase_next;
  phase_t                       phase_magnitude;
  logic                         holdover_entry;
  logic                         accept_now;
  logic                         glitch;

  assign enable = cfg_i.pps_enable;

  // Find the bit length of the nominal second
  always_comb begin
    nominal_length = '0;
    for (int unsigned b = 0; b < 32; b++) begin
      if (cfg_i.nominal_second[b]) begin
        nominal_length = 6'(b + 1);
      end
    end
  end

  // Register the limits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nominal_q <= NominalSecondTicks;
      double_q <= IntervalWidth'(NominalSecondTicks) << 1;
      window_q <= NominalSecondTicks >> WindowShift;
      quiet_limit_q <= QuietWidth'(NominalSecondTicks) + QuietWidth'(NominalSecondTicks >> 1);
      valid_limit_q <= NominalSecondTicks >> ValidShift;
      norm_shift_q <= ShiftWidth'(32 - 29);
    end else begin
      nominal_q <= cfg_i.nominal_second;
      double_q <= IntervalWidth'(cfg_i.nominal_second) << 1;
      window_q <= cfg_i.nominal_second >> WindowShift;
      // Take the 1.5 s limit from the registered second, since the add does not fit behind the port
      quiet_limit_q <= QuietWidth'(nominal_q) + QuietWidth'(nominal_q >> 1);
      valid_limit_q <= ((cfg_i.nominal_second >> ValidShift) < ValidFloor) ? ValidFloor :
          (cfg_i.nominal_second >> ValidShift);
      norm_shift_q <= (nominal_length < 6'(32 - MaxNormShift)) ? ShiftWidth'(MaxNormShift) :
          ShiftWidth'(6'd32 - nominal_length);
    end
  end

  // Measure both intervals, saturated
  assign interval_full = {interval_high_q, interval_low_q[31:0]};
  assign chain_full = {chain_high_q, chain_low_q[31:0]};

  // Classify the pulse against the window around one and two seconds
  assign outlier = seeded_q && !is_good_q && !is_missing_q;
  assign reseed = outlier && is_chain_q && (outlier_run_q == 2'(ReseedOutliers - 1));

  // Saturate the phase error
  always_comb begin
    if (phase_sum_q > delta_t'($signed({1'b0, {(PhaseWidth - 1) {1'b1}}}))) begin
      phase_next = {1'b0, {(PhaseWidth - 1) {1'b1}}};
    end else if (phase_sum_q < -delta_t'($signed({1'b0, {(PhaseWidth - 1) {1'b1}}}))) begin
      phase_next = -$signed({1'b0, {(PhaseWidth - 1) {1'b1}}});
    end else begin
      phase_next = phase_t'(phase_sum_q);
    end
  end

  assign phase_magnitude = phase_q[PhaseWidth-1] ? -phase_q : phase_q;

  assign accept_now = stage_q[5] && seeded_q && (is_good_q || is_missing_q || reseed);

  // A pulse that meets a busy pipeline is an outlier too
  assign glitch = pulse_valid_i && enable && (stage_q != '0);

  // Enter holdover after 1.5 seconds without an accepted pulse
  assign holdover_entry = enable && seeded_q && !holdover_q && !accept_now &&
      (quiet_q > quiet_limit_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      stamp_q <= '0;
      interval_low_q <= '0;
      chain_low_q <= '0;
      interval_high_q <= '0;
      chain_high_q <= '0;
      interval_q <= '0;
      chain_interval_q <= '0;
      good_delta_q <= '0;
      missing_delta_q <= '0;
      chain_delta_q <= '0;
      is_good_q <= 1'b0;
      is_missing_q <= 1'b0;
      is_chain_q <= 1'b0;
      delta_q <= '0;
      phase_sum_q <= '0;
      zero_phase_q <= 1'b0;
      accepted_q <= 1'b0;
      scaled_q <= '0;
      proportional_q <= '0;
      integral_step_q <= '0;
      integral_sum_q <= '0;
      increment_sum_q <= '0;
      seeded_q <= 1'b0;
      last_good_q <= '0;
      last_outlier_q <= '0;
      outlier_run_q <= '0;
      phase_q <= '0;
      integral_q <= '0;
      increment_q <= '0;
      quiet_q <= '0;
      holdover_q <= 1'b0;
      pps_valid_q <= 1'b0;
      valid_run_q <= '0;
      missing_count_q <= '0;
      reseed_count_q <= '0;
      fault_q <= 1'b0;
    end else begin
      fault_q <= 1'b0;
      stage_q <= {stage_q[Stages-2:0], pulse_valid_i && enable && (stage_q == '0)};

      // Capture the compensated stamp
      if (pulse_valid_i && enable && (stage_q == '0)) begin
        stamp_q <= pulse_stamp_i;
      end

      // Take the intervals since the last good pulse and the last outlier, in two halves
      if (stage_q[0]) begin
        interval_low_q <= {1'b0, stamp_q[31:0]} - {1'b0, last_good_q[31:0]};
        chain_low_q <= {1'b0, stamp_q[31:0]} - {1'b0, last_outlier_q[31:0]};
      end

      if (stage_q[1]) begin
        interval_high_q <= stamp_q[63:32] - last_good_q[63:32] - 32'(interval_low_q[32]);
        chain_high_q <= stamp_q[63:32] - last_outlier_q[63:32] - 32'(chain_low_q[32]);
      end

      // Saturate them
      if (stage_q[2]) begin
        interval_q <= (|interval_full[63:IntervalWidth]) ? '1 : interval_full[IntervalWidth-1:0];
        chain_interval_q <= (|chain_full[63:IntervalWidth]) ? '1 : chain_full[IntervalWidth-1:0];
      end

      // Subtract one and two seconds
      if (stage_q[3]) begin
        good_delta_q <= delta_t'({1'b0, interval_q}) - delta_t'({1'b0, nominal_q});
        missing_delta_q <= delta_t'({1'b0, interval_q}) - delta_t'({1'b0, double_q});
        chain_delta_q <= delta_t'({1'b0, chain_interval_q}) - delta_t'({1'b0, nominal_q});
      end

      // Compare against the window
      if (stage_q[4]) begin
        is_good_q <= (good_delta_q <= delta_t'({1'b0, window_q})) &&
            (good_delta_q >= -delta_t'({1'b0, window_q}));
        is_missing_q <= (missing_delta_q <= delta_t'({1'b0, window_q})) &&
            (missing_delta_q >= -delta_t'({1'b0, window_q}));
        is_chain_q <= (outlier_run_q != '0) && (chain_delta_q <= delta_t'({1'b0, window_q})) &&
            (chain_delta_q >= -delta_t'({1'b0, window_q}));
      end

      // Seed, accept or reject the pulse
      if (stage_q[5]) begin
        accepted_q <= 1'b0;
        zero_phase_q <= 1'b0;
        delta_q <= is_missing_q ? missing_delta_q : good_delta_q;
        if (!seeded_q) begin
          seeded_q <= 1'b1;
          last_good_q <= stamp_q;
          zero_phase_q <= 1'b1;
          quiet_q <= '0;
          outlier_run_q <= '0;
        end else if (is_good_q || is_missing_q) begin
          last_good_q <= stamp_q;
          accepted_q <= 1'b1;
          quiet_q <= '0;
          holdover_q <= 1'b0;
          outlier_run_q <= '0;
          if (is_missing_q) begin
            missing_count_q <= missing_count_q + 1'b1;
          end
        end else begin
          fault_q <= 1'b1;
          last_outlier_q <= stamp_q;
          if (reseed) begin
            last_good_q <= stamp_q;
            zero_phase_q <= 1'b1;
            quiet_q <= '0;
            holdover_q <= 1'b0;
            pps_valid_q <= 1'b0;
            valid_run_q <= '0;
            outlier_run_q <= '0;
            reseed_count_q <= reseed_count_q + 1'b1;
          end else if (is_chain_q) begin
            outlier_run_q <= outlier_run_q + 1'b1;
          end else begin
            outlier_run_q <= 2'd1;
          end
        end
      end

      // Accumulate the phase error
      if (stage_q[6]) begin
        phase_sum_q <= delta_t'(phase_q) + delta_q;
      end

      // Saturate it, or clear it on a new seed
      if (stage_q[7]) begin
        if (zero_phase_q) begin
          phase_q <= '0;
        end else if (accepted_q) begin
          phase_q <= phase_next;
        end
      end

      // Track the valid state and scale the error to the increment
      if (stage_q[8]) begin
        if (accepted_q) begin
          if (phase_magnitude <= phase_t'(valid_limit_q)) begin
            if (valid_run_q != 3'(ValidPulses)) begin
              valid_run_q <= valid_run_q + 1'b1;
            end
            if (valid_run_q == 3'(ValidPulses - 1)) begin
              pps_valid_q <= 1'b1;
            end
          end else begin
            valid_run_q <= '0;
          end
          if (phase_magnitude > phase_t'(valid_limit_q << ValidLossShift)) begin
            pps_valid_q <= 1'b0;
          end
        end
        scaled_q <= scaled_t'(phase_q) <<< norm_shift_q;
      end

      // Split into proportional and integral terms
      if (stage_q[9]) begin
        proportional_q  <= scaled_q >>> cfg_i.kp_shift;
        integral_step_q <= scaled_q >>> cfg_i.ki_shift;
      end

      // Integrate with the sign that slows a clock that runs ahead
      if (stage_q[10] && (accepted_q || zero_phase_q)) begin
        integral_sum_q <= narrow_difference(sum_t'(integral_q), integral_step_q);
      end

      if (stage_q[11] && (accepted_q || zero_phase_q)) begin
        if (integral_sum_q > SumLimit) begin
          integral_q <= IncrementLimit;
        end else if (integral_sum_q < -SumLimit) begin
          integral_q <= -IncrementLimit;
        end else begin
          integral_q <= scaled_t'(integral_sum_q);
        end
      end

      if (stage_q[12] && (accepted_q || zero_phase_q)) begin
        increment_sum_q <= narrow_difference(sum_t'(integral_q), proportional_q);
      end

      // Clamp the increment
      if (stage_q[13] && (accepted_q || zero_phase_q)) begin
        if (increment_sum_q > SumLimit) begin
          increment_q <= IncrementLimit;
        end else if (increment_sum_q < -SumLimit) begin
          increment_q <= -IncrementLimit;
        end else begin
          increment_q <= scaled_t'(increment_sum_q);
        end
      end

      // Count the quiet time
      if (glitch) begin
        fault_q <= 1'b1;
      end

      if (seeded_q && quiet_q != '1 && !accept_now) begin
        quiet_q <= quiet_q + 1'b1;
      end

      if (holdover_entry) begin
        holdover_q <= 1'b1;
        pps_valid_q <= 1'b0;
        valid_run_q <= '0;
        fault_q <= 1'b1;
      end

      // Ignore the pin when disabled and seed again later
      // The enable in stage 10 decides a pulse: one that has passed it still updates both the
      // integral and the increment, so only the stages up to the decision are emptied.
      if (!enable) begin
        stage_q <= {stage_q[Stages-2:TakenStage], {(TakenStage + 1) {1'b0}}};
        seeded_q <= 1'b0;
        holdover_q <= 1'b0;
        pps_valid_q <= 1'b0;
        valid_run_q <= '0;
        outlier_run_q <= '0;
        quiet_q <= '0;
      end
    end
  end

  // Count outliers from the classifier and the busy check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outlier_count_q <= '0;
    end else begin
      outlier_count_q <= outlier_count_q + 16'(stage_q[5] && outlier) + 16'(glitch);
    end
  end

  // Subtract a step from the integral in 33 bits
  // A 56-bit subtract does not fit in one cycle. The integral never leaves the clamp, far inside
  // 32 bits, so a step that fits 32 bits is subtracted exactly in 33 bits and a larger one is
  // replaced by a sum that the clamp limits on the same side.
  function automatic sum_t narrow_difference(sum_t base, scaled_t step);
    logic [ScaledWidth-StepWidth:0] head;
    head = $unsigned(step[ScaledWidth-1:StepWidth-1]);
    if (head == '0 || head == '1) begin
      return base - sum_t'(step);
    end
    return step[ScaledWidth-1] ? SumBeyond : -SumBeyond;
  endfunction

  assign increment_o = $unsigned(increment_q[31:0]);
  assign holdover_o = holdover_q;
  assign pps_valid_o = pps_valid_q;
  assign outlier_count_o = outlier_count_q;
  assign missing_count_o = missing_count_q;
  assign reseed_count_o = reseed_count_q;
  assign fault_o = fault_q;

  // Increment within the clamp
  a_increment_clamp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (increment_q <= IncrementLimit) && (increment_q >= -IncrementLimit));

  a_integral_clamp :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (integral_q <= IncrementLimit) && (integral_q >= -IncrementLimit));

  // The narrow sums clamp exactly as the full differences do
  function automatic scaled_t clamp_increment(scaled_t value);
    if (value > IncrementLimit) begin
      return IncrementLimit;
    end
    if (value < -IncrementLimit) begin
      return -IncrementLimit;
    end
    return value;
  endfunction

  a_integral_sum_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_q[10] && (accepted_q || zero_phase_q) |=> clamp_increment(
      scaled_t'(integral_sum_q)
  ) == clamp_increment(
      $past(integral_q - integral_step_q)
  ));

  a_increment_sum_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_q[12] && (accepted_q || zero_phase_q) |=> clamp_increment(
      scaled_t'(increment_sum_q)
  ) == clamp_increment(
      $past(integral_q - proportional_q)
  ));

  // A pulse that updates the integral also updates the increment, even if the enable is cleared
  a_integral_with_increment :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_q[TakenStage] && (accepted_q || zero_phase_q) |->
      ##2 stage_q[TakenStage+2] && (accepted_q || zero_phase_q));

  // Only the enable set in the decision stage lets a pulse into the completing stages
  a_taken_when_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_q[TakenStage] |-> $past(stage_q[TakenStage-1] && enable));

  // One pulse in the pipeline at a time
  a_one_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(stage_q));

  a_valid_not_holdover :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pps_valid_q && holdover_q));

endmodule
