// Symbol timing

module qf_symbol_timing #(
    parameter type ref_t = qf_pkg::qf_ref_iq_t,
    parameter type bit_t = qf_pkg::qf_bit_t
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  restart_i,
    input  logic                  carrier_lock_i,
    input  qf_pkg::qf_st_cfg_t    cfg_i,
    input  qf_pkg::qf_chan_cfg_t  chan_cfg_i,
    input  qf_pkg::qf_time_t      time_i,
    input  ref_t                  ref_i,
    output bit_t                  bit_o,
    output qf_pkg::qf_st_status_t status_o
);

  import qf_pkg::*;

  // Bit phase in 1/16-sample units with a fraction
  localparam int unsigned UnitsPerSample = 16;
  localparam int unsigned UnitWidth = 8;
  localparam int unsigned PhaseFrac = 24;
  localparam int unsigned PhaseWidth = UnitWidth + PhaseFrac;
  localparam int unsigned CoarseWidth = 5;
  localparam int unsigned SampleFracWidth = PhaseFrac + $clog2(UnitsPerSample);
  localparam int unsigned StepWidth = 5;
  localparam logic [PhaseWidth-1:0] PhaseOne = PhaseWidth'(UnitsPerSample) << PhaseFrac;

  // Loop corrections and their limits
  localparam int unsigned CorrWidth = PhaseWidth + 4;
  localparam int unsigned FreqWidth = 32;
  localparam logic signed [CorrWidth-1:0] CorrLimit = CorrWidth'(UnitsPerSample - 1) << PhaseFrac;

  // Crossing datapath widths
  localparam int unsigned ErrorWidth = 10;
  localparam int unsigned AbsErrorWidth = 8;
  localparam int unsigned SampleWidth = IqWidth + 1;
  localparam int unsigned DivisorWidth = IqWidth + 2;
  localparam int unsigned RemainderWidth = IqWidth + 3;
  localparam int unsigned QuotientWidth = 6;
  localparam int unsigned AmpFrac = 4;
  localparam int unsigned AmpShift = 4;
  localparam int unsigned AmpWidth = SampleWidth + AmpFrac;
  localparam int unsigned AccWidth = IqWidth + 6;
  localparam int unsigned LevelShift = 4;
  localparam int unsigned LevelWideWidth = AccWidth - LevelShift;
  localparam logic signed [SoftWidth-1:0] LevelMax = {1'b0, {(SoftWidth - 1) {1'b1}}};

  // Sample schedule, in cycles after the sample arrives
  localparam logic [StepWidth-1:0] StepSample = 5'd1;
  localparam logic [StepWidth-1:0] StepThreshold = 5'd2;
  localparam logic [StepWidth-1:0] StepDivideFirst = 5'd3;
  localparam logic [StepWidth-1:0] StepDivideLast = 5'd8;
  localparam logic [StepWidth-1:0] StepError = 5'd9;
  localparam logic [StepWidth-1:0] StepWindow = 5'd10;
  localparam logic [StepWidth-1:0] StepGain = 5'd11;
  localparam logic [StepWidth-1:0] StepCorr = 5'd14;
  localparam logic [StepWidth-1:0] StepClamp = 5'd15;
  localparam logic [StepWidth-1:0] StepAdvance = 5'd16;
  localparam logic [StepWidth-1:0] StepPhase = 5'd17;
  localparam int unsigned StepCount = 17;

  logic [StepWidth-1:0] step_q;
  logic have_prev_q;
  logic signed [IqWidth-1:0] real_q;
  logic signed [IqWidth-1:0] prev_real_q;
  qf_time_t sample_time_q;

  logic [PhaseWidth-1:0] phase_q;
  logic strobe_q;
  logic acquire_mode_q;
  logic reacquire_pending_q;

  logic sign_change_q;
  logic signed [SampleWidth-1:0] diff_q;
  logic [SampleWidth-1:0] abs_prev_q;
  logic [SampleWidth-1:0] abs_real_q;
  logic [SampleWidth-1:0] abs_diff_q;
  logic [SampleWidth-1:0] threshold_q;
  logic [AmpWidth-1:0] amp_q;
  logic signed [AmpWidth:0] amp_delta_q;
  logic [DivisorWidth-1:0] divisor_q;
  logic [RemainderWidth-1:0] remainder_q;
  logic [QuotientWidth-1:0] quotient_q;
  logic crossing_q;
  logic signed [ErrorWidth-1:0] early_error_q;
  logic signed [ErrorWidth-1:0] error_q;
  logic [AbsErrorWidth-1:0] abs_error_q;
  logic counted_q;
  logic measured_q;

  logic signed [CorrWidth-1:0] prop_q;
  logic signed [CorrWidth-1:0] corr_q;
  logic [PhaseWidth-1:0] corr_clamped_q;
  logic [PhaseWidth-1:0] advance_q;
  logic phase_jump_q;
  logic jump_back_q;
  logic handover_q;
  logic shift_small;

  logic acquire_skip;
  logic acquire_ready;
  logic acquire_agree;
  logic [UnitWidth-1:0] acquire_position;
  logic acquire_take;
  logic acquire_handover;

  logic signed [AccWidth-1:0] acc_q;
  logic start_valid_q;
  qf_time_t start_stamp_q;
  logic bit_valid_q;
  logic signed [SoftWidth-1:0] bit_level_q;
  qf_time_t bit_stamp_q;

  logic refine_start;
  logic phase_done;
  logic [14:0] phase_estimate;
  logic [CoarseWidth-1:0] coarse_hold_q;
  logic [3:0] sample_count_q;
  logic [3:0] index_hold_q;
  qf_time_t anchor_hold_q;
  logic refine_busy_q;
  logic refine_cancel_q;
  logic refine_done;
  qf_time_t refine_stamp;
  logic quality_clear;
  logic acquired_q;
  logic refine_acquired_q;
  logic quality_strobe;
  logic reacquire;
  logic signed [LevelWideWidth-1:0] level_wide;
  logic signed [CorrWidth-1:0] error_wide;
  logic [4:0] kp_shift;
  logic [PhaseWidth:0] phase_sum;

  logic slaved;
  logic confirmed;
  logic strobe_watch;
  logic [PhaseWidth-1:0] slaved_advance;
  logic slaved_back;
  logic advance_back_q;
  logic strobe_release;
  logic signed [FreqWidth-1:0] carrier_rate;
  logic [14:0] grid_base;
  logic config_change;
  logic refine_restart;
  logic own_hold_q;
  logic slaved_hold_q;
  logic locked_hold_q;
  logic start_locked_q;
  logic bit_locked_q;

  // Take each derotated sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
      have_prev_q <= 1'b0;
    end else if (ref_i.valid) begin
      step_q <= StepSample;
      have_prev_q <= 1'b1;
    end else if (step_q != '0) begin
      step_q <= (step_q == StepPhase) ? '0 : step_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ref_i.valid) begin
      real_q <= ref_i.i;
      prev_real_q <= real_q;
      sample_time_q <= time_i;
    end
  end

  // Measure the step between samples
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sign_change_q <= 1'b0;
      crossing_q <= 1'b0;
      amp_q <= '0;
    end else begin
      if (step_q == StepSample) begin
        sign_change_q <= have_prev_q && (real_q[IqWidth-1] != prev_real_q[IqWidth-1]);
      end
      if (step_q == StepDivideFirst) begin
        crossing_q <= sign_change_q && (abs_diff_q > threshold_q);
        amp_q <= AmpWidth'($signed({1'b0, amp_q}) + (amp_delta_q >>> AmpShift));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_q == StepSample) begin
      diff_q <= SampleWidth'(real_q) - SampleWidth'(prev_real_q);
      abs_prev_q <= prev_real_q[IqWidth-1] ? -SampleWidth'(prev_real_q) : SampleWidth'(prev_real_q);
      abs_real_q <= real_q[IqWidth-1] ? -SampleWidth'(real_q) : SampleWidth'(real_q);
      early_error_q <= ErrorWidth'($signed(
          phase_q[PhaseWidth-1-:UnitWidth]
      )) - ErrorWidth'(UnitsPerSample);
    end
    if (step_q == StepThreshold) begin
      abs_diff_q  <= diff_q[SampleWidth-1] ? SampleWidth'(-diff_q) : SampleWidth'(diff_q);
      threshold_q <= amp_q[AmpWidth-1:AmpFrac] >> cfg_i.step_shift;
      amp_delta_q <= $signed({1'b0, abs_real_q, AmpFrac'(0)}) - $signed({1'b0, amp_q});
    end
  end

  // Place the crossing between its samples by shift-subtract division
  always_ff @(posedge clk_i) begin
    if (step_q == StepThreshold) begin
      divisor_q   <= DivisorWidth'(abs_prev_q) + DivisorWidth'(abs_real_q);
      remainder_q <= RemainderWidth'(abs_prev_q);
    end else if (step_q >= StepDivideFirst && step_q <= StepDivideLast) begin
      if (remainder_q >= RemainderWidth'(divisor_q)) begin
        remainder_q <= (remainder_q - RemainderWidth'(divisor_q)) << 1;
        quotient_q  <= {quotient_q[QuotientWidth-2:0], 1'b1};
      end else begin
        remainder_q <= remainder_q << 1;
        quotient_q  <= {quotient_q[QuotientWidth-2:0], 1'b0};
      end
    end
  end

  // Compare the crossing with the expected boundary
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q  <= 1'b0;
      measured_q <= 1'b0;
    end else if (step_q == StepWindow) begin
      counted_q <= crossing_q && !acquire_mode_q && (error_magnitude(
          error_q
      ) <= AbsErrorWidth'(cfg_i.window_half));
      measured_q <= crossing_q && !acquire_mode_q && ({1'b0, error_magnitude(
          error_q
      )} <= {cfg_i.window_half, 1'b0});
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_q == StepError) begin
      error_q <= early_error_q + ((ErrorWidth'(quotient_q) + 1'b1) >> 1);
    end
    if (step_q == StepWindow) begin
      abs_error_q <= error_magnitude(error_q);
    end
  end

  function automatic logic [AbsErrorWidth-1:0] error_magnitude(logic signed [ErrorWidth-1:0] value);
    logic [ErrorWidth-1:0] magnitude;
    magnitude = value[ErrorWidth-1] ? ErrorWidth'(-value) : ErrorWidth'(value);
    return (magnitude > ErrorWidth'({AbsErrorWidth{1'b1}})) ? '1 : magnitude[AbsErrorWidth-1:0];
  endfunction

  // Form the loop correction
  // The bit rate is the carrier loop's, averaged from its reference steps, because a bit is eight
  // carrier cycles. An integrator of the crossing error walks off at 6.2 dB before carrier lock.
  assign kp_shift   = status_o.tracking ? cfg_i.kp_trk_shift : cfg_i.kp_acq_shift;
  assign error_wide = CorrWidth'(error_q) <<< PhaseFrac;

  always_ff @(posedge clk_i) begin
    // Keep the shift out of a conditional, which would make it unsigned
    if (step_q == StepGain) begin
      prop_q <= '0;
      if (counted_q) begin
        prop_q <= error_wide >>> kp_shift;
      end
    end
    if (step_q == StepCorr) begin
      corr_q <= prop_q - CorrWidth'(carrier_rate);
    end
    if (step_q == StepClamp) begin
      if (corr_q > CorrLimit) begin
        corr_clamped_q <= PhaseWidth'(CorrLimit);
      end else if (corr_q < -CorrLimit) begin
        corr_clamped_q <= PhaseWidth'(-CorrLimit);
      end else begin
        corr_clamped_q <= PhaseWidth'(corr_q);
      end
    end
  end

  // Estimate the bit phase from reversals
  // The estimate runs from the first sample on, so a reacquisition takes it at once when it is
  // strong enough.
  assign acquire_skip = cfg_i.hist_crossings == '0;
  assign acquire_take = acquire_mode_q && (acquire_skip || acquire_ready);
  assign acquire_handover = step_q == StepPhase && handover_q;

  qf_st_acquire #(
      .UnitWidth(UnitWidth)
  ) u_acquire (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .restart_i     (restart_i),
      .sample_valid_i(ref_i.valid),
      .sample_i_i    (ref_i.i),
      .sample_q_i    (ref_i.q),
      .bit_phase_i   (phase_q[PhaseWidth-1-:UnitWidth]),
      .handover_i    (acquire_handover),
      .ready_o       (acquire_ready),
      .agree_o       (acquire_agree),
      .position_o    (acquire_position)
  );

  // Slave the strobe to the carrier reference
  qf_st_strobe #(
      .StepWidth (StepWidth),
      .PhaseWidth(PhaseWidth),
      .PhaseFrac (PhaseFrac),
      .FreqWidth (FreqWidth),
      .ErrorWidth(ErrorWidth),
      .AmpWidth  (SampleWidth)
  ) u_strobe (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .restart_i          (restart_i),
      .cfg_i              (cfg_i),
      .step_i             (step_q),
      .sample_valid_i     (ref_i.valid),
      .sample_real_i      (real_q),
      .sample_phase_i     (ref_i.phase),
      .carrier_lock_i     (carrier_lock_i),
      .tracking_i         (status_o.tracking),
      .acquire_mode_i     (acquire_mode_q),
      .reacquire_i        (reacquire_pending_q),
      .bit_phase_i        (phase_q),
      .strobe_i           (strobe_q),
      .level_negative_i   (acc_q[AccWidth-1]),
      .amplitude_i        (amp_q[AmpWidth-1:AmpFrac]),
      .counted_i          (counted_q),
      .error_i            (error_q),
      .reversal_position_i(acquire_position),
      .grid_base_i        (grid_base),
      .config_change_i    (config_change),
      .slaved_o           (slaved),
      .confirmed_o        (confirmed),
      .advance_o          (slaved_advance),
      .advance_back_o     (slaved_back),
      .release_o          (strobe_release),
      .watch_o            (strobe_watch),
      .rate_o             (carrier_rate)
  );

  // Advance the bit phase, skipping or repeating a sample as it crosses one
  // A slaved strobe moved later can step back by a fraction of a unit in the second half of a bit,
  // where the carry of the sum then marks no boundary.
  assign phase_sum = {1'b0, phase_q} + {1'b0, advance_q};

  // Jump the bit phase on a handover shift of a sample or more
  assign shift_small = acquire_position < UnitWidth'(UnitsPerSample)
      || acquire_position > UnitWidth'(-UnitsPerSample);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      advance_q <= PhaseOne;
      advance_back_q <= 1'b0;
      phase_jump_q <= 1'b0;
      jump_back_q <= 1'b0;
      handover_q <= 1'b0;
    end else if (step_q == StepAdvance) begin
      handover_q <= acquire_take && !acquire_skip;
      phase_jump_q <= acquire_take && !acquire_skip && !shift_small;
      jump_back_q <= !acquire_position[UnitWidth-1] && acquire_position > UnitWidth'(UnitsPerSample);
      advance_back_q <= 1'b0;
      if (acquire_mode_q) begin
        advance_q <= (acquire_take && !acquire_skip)
            ? PhaseOne - ({acquire_position, PhaseFrac'(0)}) : PhaseOne;
      end else if (slaved) begin
        advance_q <= slaved_advance;
        advance_back_q <= slaved_back;
      end else begin
        advance_q <= PhaseOne - corr_clamped_q;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
      strobe_q <= 1'b0;
      acquire_mode_q <= 1'b1;
      reacquire_pending_q <= 1'b0;
    end else begin
      if (reacquire || restart_i) begin
        reacquire_pending_q <= 1'b1;
      end
      if (step_q == StepPhase) begin
        phase_q <= phase_sum[PhaseWidth-1:0];
        if (phase_jump_q && !jump_back_q && phase_sum[PhaseWidth]) begin
          phase_q <= PhaseWidth'(phase_sum[SampleFracWidth-1:0]);
        end
        if (phase_jump_q) begin
          strobe_q <= phase_sum[PhaseWidth] && !jump_back_q;
        end else begin
          strobe_q <= phase_sum[PhaseWidth] ^ advance_back_q;
        end
        if (reacquire_pending_q) begin
          acquire_mode_q <= 1'b1;
          reacquire_pending_q <= reacquire || restart_i;
        end else if (acquire_take) begin
          acquire_mode_q <= 1'b0;
        end
      end
    end
  end

  // Integrate and dump the real part between strobes
  assign level_wide = LevelWideWidth'(acc_q >>> LevelShift);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
      bit_valid_q <= 1'b0;
    end else begin
      bit_valid_q <= 1'b0;
      if (step_q == StepSample) begin
        if (strobe_q) begin
          acc_q <= AccWidth'(real_q);
          bit_valid_q <= start_valid_q;
        end else begin
          acc_q <= acc_q + AccWidth'(real_q);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_q == StepSample && strobe_q) begin
      if (level_wide > LevelWideWidth'(LevelMax)) begin
        bit_level_q <= LevelMax;
      end else if (level_wide < -LevelWideWidth'(LevelMax)) begin
        bit_level_q <= -LevelMax;
      end else begin
        bit_level_q <= SoftWidth'(level_wide);
      end
      bit_stamp_q  <= start_stamp_q;
      bit_locked_q <= start_locked_q;
    end
  end

  // Stamp the boundary that opens each bit
  assign refine_start = step_q == StepSample && strobe_q;

  qf_st_phase u_phase (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .sample_valid_i(ref_i.valid),
      .sample_i_i    (ref_i.i),
      .sample_q_i    (ref_i.q),
      .sample_phase_i(ref_i.phase[14:0]),
      .restart_i     (quality_clear),
      .start_i       (refine_start),
      .done_o        (phase_done),
      .phase_o       (phase_estimate)
  );

  // Count samples modulo one nominal bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_count_q <= '0;
    end else if (ref_i.valid) begin
      sample_count_q <= sample_count_q + 1'b1;
    end
  end

  // Hold the coarse phase, sample index and anchor time of the stamp
  always_ff @(posedge clk_i) begin
    if (refine_start) begin
      coarse_hold_q <= phase_q[PhaseFrac+:CoarseWidth];
      index_hold_q  <= sample_count_q;
      anchor_hold_q <= sample_time_q;
    end
  end

  // Mark the stamp formed under timing lock on a confirmed candidate, which is also the stamp that
  // takes the strobe's own candidate
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_hold_q    <= 1'b0;
      slaved_hold_q <= 1'b0;
      locked_hold_q <= 1'b0;
    end else if (refine_start) begin
      own_hold_q    <= slaved && confirmed;
      slaved_hold_q <= slaved;
      locked_hold_q <= slaved && confirmed && status_o.lock;
    end
  end

  // Restart the stamp average when the strobe is released
  assign refine_restart = quality_clear || strobe_release;

  qf_st_refine #(
      .CoarseWidth(CoarseWidth)
  ) u_refine (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .analog_delay_i   (chan_cfg_i.analog_delay),
      .phase_delay_i    (chan_cfg_i.phase_delay),
      .crossing_offset_i(chan_cfg_i.crossing_offset),
      .restart_i        (refine_restart),
      .own_i            (own_hold_q),
      .hold_i           (slaved_hold_q),
      .start_i          (phase_done),
      .carrier_phase_i  (phase_estimate),
      .sample_index_i   (index_hold_q),
      .coarse_i         (coarse_hold_q),
      .anchor_time_i    (anchor_hold_q),
      .done_o           (refine_done),
      .stamp_o          (refine_stamp),
      .grid_base_o      (grid_base),
      .config_change_o  (config_change)
  );

  // Hold bits and stamps back until the first handover after reset or a restart
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acquired_q        <= 1'b0;
      refine_acquired_q <= 1'b0;
    end else begin
      if (restart_i) begin
        acquired_q <= 1'b0;
      end else if (step_q == StepPhase && acquire_take && !reacquire_pending_q) begin
        acquired_q <= 1'b1;
      end
      if (refine_start) begin
        refine_acquired_q <= acquired_q && !restart_i;
      end
    end
  end

  // Drop the running bit when the handover moves the bit phase back across its strobe
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_valid_q   <= 1'b0;
      refine_busy_q   <= 1'b0;
      refine_cancel_q <= 1'b0;
    end else begin
      if (refine_start) begin
        refine_busy_q   <= 1'b1;
        refine_cancel_q <= 1'b0;
      end else if (refine_done) begin
        refine_busy_q <= 1'b0;
      end
      if (step_q == StepPhase && phase_jump_q && jump_back_q && !phase_sum[PhaseWidth]) begin
        start_valid_q   <= 1'b0;
        refine_cancel_q <= refine_busy_q || refine_start;
      end else if (refine_done) begin
        start_valid_q <= !refine_cancel_q && refine_acquired_q;
      end
    end
  end

  // Drop the flag when the confirmation is withdrawn before the stamp is complete
  always_ff @(posedge clk_i) begin
    if (refine_done) begin
      start_stamp_q  <= refine_stamp;
      start_locked_q <= locked_hold_q && confirmed;
    end
  end

  // Report quality and lock
  assign quality_clear  = step_q == StepPhase && (handover_q || reacquire_pending_q);
  assign quality_strobe = step_q == StepPhase && strobe_q && !acquire_mode_q;

  qf_st_quality #(
      .ErrorWidth(AbsErrorWidth)
  ) u_quality (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg_i),
      .restart_i  (restart_i),
      .clear_i    (quality_clear),
      .crossing_i (step_q == StepGain && measured_q),
      .abs_error_i(abs_error_q),
      .strobe_i   (quality_strobe),
      .assist_i   (acquire_agree),
      .watch_i    (strobe_watch),
      .reacquire_o(reacquire),
      .status_o   (status_o)
  );

  always_comb begin
    bit_o = '0;
    bit_o.valid = bit_valid_q;
    bit_o.locked = bit_locked_q;
    bit_o.level = bit_level_q;
    bit_o.stamp = bit_stamp_q;
  end

  // Samples arrive no faster than the schedule runs
  a_sample_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ref_i.valid |=> !ref_i.valid [* StepCount]);

  // The stamp is anchored to the time base in the arrival cycle of the bit's first sample
  a_stamp_anchor :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ref_i.valid |=> refine_start == strobe_q);

  a_stamp_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ref_i.valid |=> sample_time_q == $past(
      time_i
  ));

  a_coarse_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      refine_start |-> phase_q[PhaseWidth-1:PhaseFrac+CoarseWidth] == '0);

  a_stamp_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refine_start |-> !refine_busy_q);

  a_bit_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bit_o.valid |=> !bit_o.valid);

  a_advance_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_q == StepPhase && !phase_jump_q && !slaved |-> advance_q != '0
      && advance_q[PhaseWidth-1-:UnitWidth] < UnitWidth'(2 * UnitsPerSample));

  // A slaved advance stays within two samples either way, and a step back comes late in a bit
  a_advance_slaved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_q == StepPhase && slaved && !advance_back_q |-> advance_q[PhaseWidth-1-:UnitWidth] < UnitWidth'(4 * UnitsPerSample));

  a_advance_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_q == StepPhase && advance_back_q |-> phase_q[PhaseWidth-1] && !phase_jump_q);

  // The bit output follows the first sample of the next bit by two cycles
  a_bit_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bit_o.valid |-> $past(ref_i.valid, 2));

endmodule
