// Strobe slaved to the carrier

module qf_st_strobe
  import qf_pkg::*;
#(
    parameter int unsigned StepWidth  = 5,
    parameter int unsigned PhaseWidth = 32,
    parameter int unsigned PhaseFrac  = 24,
    parameter int unsigned FreqWidth  = 32,
    parameter int unsigned ErrorWidth = 10,
    parameter int unsigned AmpWidth   = 17
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         restart_i,
    input  qf_st_cfg_t                   cfg_i,
    input  logic        [ StepWidth-1:0] step_i,
    input  logic                         sample_valid_i,
    input  logic signed [   IqWidth-1:0] sample_real_i,
    input  logic        [          15:0] sample_phase_i,
    input  logic                         carrier_lock_i,
    input  logic                         tracking_i,
    input  logic                         acquire_mode_i,
    input  logic                         reacquire_i,
    input  logic        [PhaseWidth-1:0] bit_phase_i,
    input  logic                         strobe_i,
    input  logic                         level_negative_i,
    input  logic        [  AmpWidth-1:0] amplitude_i,
    input  logic                         counted_i,
    input  logic signed [ErrorWidth-1:0] error_i,
    input  logic        [           7:0] reversal_position_i,
    input  logic        [          14:0] grid_base_i,
    input  logic                         config_change_i,
    output logic                         slaved_o,
    output logic                         confirmed_o,
    output logic        [PhaseWidth-1:0] advance_o,
    output logic                         advance_back_o,
    output logic                         release_o,
    output logic                         watch_o,
    output logic signed [ FreqWidth-1:0] rate_o
);

  localparam int unsigned UnitsPerSample = 16;
  localparam int unsigned GridWidth = 15;
  localparam int unsigned DeltaWidth = 16;
  localparam int unsigned DeltaShift = PhaseFrac - 11;
  localparam int unsigned StepSumWidth = DeltaWidth + 1;
  localparam logic [PhaseWidth-1:0] PhaseOne = PhaseWidth'(UnitsPerSample) << PhaseFrac;
  localparam logic [PhaseWidth-1:0] PhaseTwo = PhaseWidth'(2 * UnitsPerSample) << PhaseFrac;
  localparam int unsigned RateShift = 8;
  localparam logic [7:0] ReversalNear = 8'(2 * UnitsPerSample);
  localparam int unsigned GateAmplitudesLog2 = 3;

  // A departure of the reference from its mean rate by a quarter sample within two bits withdraws
  // the confirmation
  localparam int unsigned DepartureWidth = FreqWidth + 6;
  localparam logic signed [DepartureWidth-1:0] DepartureLimit = DepartureWidth'(UnitsPerSample / 4) <<< PhaseFrac;

  // The stamp's candidate grid relative to the bit phase. It is the grid offset of the
  // refinement, which places the boundary stamp reference of LatBoundary.
  localparam int GridOffsetRaw = 16384 + (7 - int'(FirTaps)) * 4096;
  localparam int GridOffsetInt = ((GridOffsetRaw % 32768) + 32768) % 32768;
  localparam logic [GridWidth-1:0] GridOffset = GridWidth'(GridOffsetInt);

  // Gate values are kept at 256 times the sample scale
  localparam int unsigned WeightWidth = 8;
  localparam int unsigned DiffWidth = IqWidth + 1;
  localparam int unsigned GateWidth = IqWidth + WeightWidth + 1;
  localparam int unsigned MaxWindowLog2 = 15;
  localparam int unsigned WindowCountWidth = MaxWindowLog2 + 1;
  localparam int unsigned GateSumWidth = GateWidth + MaxWindowLog2 + 1;
  localparam int unsigned AmpSumWidth = AmpWidth + MaxWindowLog2;
  localparam int unsigned ThreshWidth = AmpSumWidth + 8 + 2;
  localparam int unsigned PartialWidth = AmpSumWidth + 4;
  localparam int unsigned CompareWidth = (ThreshWidth > GateSumWidth ? ThreshWidth : GateSumWidth) + 2;
  localparam int unsigned CrossSumWidth = ErrorWidth + MaxWindowLog2 + 6;
  localparam int unsigned CrossCountWidth = MaxWindowLog2 + 6;

  // Watch sums share the gate scale. The limit of 2^n quarter amplitudes is the amplitude shifted
  // by n + 6, and the margin of m/64 amplitudes is m times four amplitudes.
  localparam int unsigned WatchWidth = GateSumWidth;
  localparam int unsigned TermWidth = GateWidth + 1;
  localparam int unsigned MarginPartWidth = AmpWidth + 4;
  localparam int unsigned WatchMarginWidth = AmpWidth + 8 + 2;
  localparam int unsigned WatchLimitShift = WeightWidth - 2;

  // Steps after the sample arrives
  localparam logic [StepWidth-1:0] StepDecide = 5'd1;
  localparam logic [StepWidth-1:0] StepGrid = 5'd2;
  localparam logic [StepWidth-1:0] StepReference = 5'd3;
  localparam logic [StepWidth-1:0] StepSnap = 5'd4;
  localparam logic [StepWidth-1:0] StepSum = 5'd5;
  localparam logic [StepWidth-1:0] StepShift = 5'd6;
  localparam logic [StepWidth-1:0] StepMove = 5'd7;
  localparam logic [StepWidth-1:0] StepCrossing = 5'd11;
  localparam logic [StepWidth-1:0] StepLast = 5'd17;

  logic [DeltaWidth-1:0] phase_now_q;
  logic [DeltaWidth-1:0] phase_prev_q;
  logic phase_started_q;
  logic carrier_lock_q;
  logic signed [IqWidth-1:0] real_q[3];

  logic slaved_q;
  logic confirmed_q;
  logic snap_q;
  logic release_q;
  logic resnap_pending_q;
  logic signed [DeltaWidth-1:0] delta_q;
  logic [GridWidth-1:0] grid_q;
  logic [GridWidth-1:0] grid_ref_q;
  logic signed [GridWidth-1:0] snap_shift_q;
  logic signed [StepSumWidth-1:0] step_sum_q;
  logic [PhaseWidth-1:0] step_phase_q;
  logic [PhaseWidth-1:0] base_q;
  logic [PhaseWidth-1:0] advance_q;
  logic signed [FreqWidth-1:0] rate_q;
  logic signed [FreqWidth-1:0] rate_diff_q;
  logic signed [DepartureWidth-1:0] departure_q;
  logic signed [DepartureWidth-1:0] departure_before_q;
  logic signed [DepartureWidth-1:0] departure_total_q;
  logic departed_q;

  logic [1:0] gate_fill_q;
  logic gate_ready_q;
  logic gate_high_q;
  logic [WeightWidth-1:0] gate_weight_q;
  logic signed [IqWidth-1:0] gate_sample_q[4];
  logic signed [DiffWidth-1:0] diff_new_q;
  logic signed [DiffWidth-1:0] diff_old_q;
  logic signed [IqWidth-1:0] base_new_q;
  logic signed [IqWidth-1:0] base_old_q;
  logic signed [GateWidth-1:0] product_new_q;
  logic signed [GateWidth-1:0] product_old_q;
  logic signed [GateWidth-1:0] gate_new_q;
  logic signed [GateWidth-1:0] gate_old_q;
  logic level_before_q;
  logic [WeightWidth-1:0] fraction;

  logic confirm_window_q;
  logic [3:0] window_log2_q;
  logic [7:0] window_margin_q;
  logic [WindowCountWidth-1:0] window_bits_q;
  logic signed [GateSumWidth-1:0] late_sum_q;
  logic signed [GateSumWidth-1:0] early_sum_q;
  logic [AmpSumWidth-1:0] amp_sum_q;
  logic [WindowCountWidth-1:0] reversal_count_q;
  logic enough_reversals;
  logic signed [CrossSumWidth-1:0] cross_sum_q;
  logic [CrossCountWidth-1:0] cross_count_q;
  logic window_close_q;
  logic window_sum_q;
  logic window_decide_q;
  logic reversal_near;
  logic gate_check_q;
  logic signed [GateSumWidth-1:0] gate_limit_q;
  logic gate_confirm_q;
  logic gate_withdraw_q;
  logic [PartialWidth-1:0] margin_low_q;
  logic [PartialWidth-1:0] margin_high_q;
  logic signed [ThreshWidth:0] thresh_q;
  logic signed [CrossSumWidth-1:0] cross_bound_q;
  logic signed [1:0] move_pending_q;
  logic signed [1:0] move_apply_q;
  logic signed [1:0] move_next;
  logic window_open;
  logic next_confirm;
  logic window_end;
  logic slave_start;
  logic slave_release;
  logic reversal;
  logic signed [GateSumWidth-1:0] late_plus_q;
  logic signed [GateSumWidth-1:0] late_minus_q;
  logic signed [GateSumWidth-1:0] early_plus_q;
  logic signed [GateSumWidth-1:0] early_minus_q;

  logic watch_take_q;
  logic signed [TermWidth-1:0] late_term_q;
  logic signed [TermWidth-1:0] early_term_q;
  logic [AmpWidth-1:0] watch_amp_q;
  logic [MarginPartWidth-1:0] watch_margin_low_q;
  logic [MarginPartWidth-1:0] watch_margin_high_q;
  logic [WatchMarginWidth-1:0] watch_margin_q;
  logic signed [WatchWidth-1:0] watch_limit_q;
  logic signed [WatchWidth-1:0] watch_late_q;
  logic signed [WatchWidth-1:0] watch_early_q;
  logic signed [WatchWidth-1:0] late_partial_q;
  logic signed [WatchWidth-1:0] early_partial_q;
  logic signed [WatchWidth-1:0] late_next_q;
  logic signed [WatchWidth-1:0] early_next_q;
  logic watch_hit_q;
  logic watch_fire;
  logic watched_q;

  // Take the reference phase, the carrier lock and the real part of each sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carrier_lock_q  <= 1'b0;
      phase_started_q <= 1'b0;
    end else if (sample_valid_i) begin
      carrier_lock_q  <= carrier_lock_i;
      phase_started_q <= 1'b1;
    end
  end

  // The first sample after reset is its own previous one, so that its reference step is zero
  always_ff @(posedge clk_i) begin
    if (sample_valid_i) begin
      phase_now_q  <= sample_phase_i;
      phase_prev_q <= phase_started_q ? phase_now_q : sample_phase_i;
    end
    if (step_i == StepDecide) begin
      real_q[0] <= sample_real_i;
      real_q[1] <= real_q[0];
      real_q[2] <= real_q[1];
    end
  end

  // Slave at carrier lock and timing lock in tracking, release at the loss of carrier lock
  // A change of the delays or the crossing offset while slaved snaps the strobe onto the new grid
  // at the next sample and opens a confirmation window. A departure of the reference opens one in
  // the same way, without the snap.
  assign slave_start = !slaved_q && carrier_lock_q && tracking_i && !acquire_mode_i && !reacquire_i;
  assign slave_release = slaved_q && !carrier_lock_q;
  assign window_open = slave_start
      || (slaved_q && !slave_release && (resnap_pending_q || departed_q || watched_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slaved_q <= 1'b0;
      confirmed_q <= 1'b0;
      snap_q <= 1'b0;
      release_q <= 1'b0;
      resnap_pending_q <= 1'b0;
    end else begin
      release_q <= 1'b0;
      if (config_change_i) begin
        resnap_pending_q <= 1'b1;
      end
      if (restart_i) begin
        slaved_q <= 1'b0;
        confirmed_q <= 1'b0;
        snap_q <= 1'b0;
        resnap_pending_q <= 1'b0;
      end else if (step_i == StepDecide) begin
        snap_q <= slave_start || (slaved_q && !slave_release && resnap_pending_q);
        resnap_pending_q <= config_change_i;
        if (slave_start) begin
          slaved_q <= 1'b1;
        end else if (slave_release) begin
          slaved_q <= 1'b0;
          confirmed_q <= 1'b0;
          release_q <= 1'b1;
        end else if (window_open) begin
          confirmed_q <= 1'b0;
        end
      end else if (step_i == StepLast && reacquire_i) begin
        slaved_q <= 1'b0;
        confirmed_q <= 1'b0;
      end else if (departed_q || watch_fire) begin
        confirmed_q <= 1'b0;
      end else if (window_decide_q && move_next != '0) begin
        confirmed_q <= 1'b0;
      end else if (gate_confirm_q && slaved_q) begin
        confirmed_q <= 1'b1;
      end else if (gate_withdraw_q) begin
        confirmed_q <= 1'b0;
      end
    end
  end

  // Form the slaved advance, 16 units plus the reference step over 2048
  always_ff @(posedge clk_i) begin
    if (step_i == StepDecide) begin
      delta_q <= $signed(phase_now_q - phase_prev_q);
      grid_q  <= grid_base_i + GridOffset;
    end
    if (step_i == StepGrid) begin
      grid_ref_q <= grid_q + phase_prev_q[GridWidth-1:0];
    end
    if (step_i == StepReference) begin
      snap_shift_q <= $signed(grid_ref_q - bit_phase_i[PhaseFrac+4-1-:GridWidth]);
    end
    if (step_i == StepSnap) begin
      step_sum_q <= StepSumWidth'(delta_q) + (snap_q ? StepSumWidth'(snap_shift_q) : '0);
    end
    if (step_i == StepSum) begin
      step_phase_q <= (PhaseWidth'(step_sum_q) <<< DeltaShift)
          - (snap_q ? PhaseWidth'(bit_phase_i[DeltaShift-1:0]) : '0);
    end
    if (step_i == StepShift) begin
      if (move_apply_q > 0) begin
        base_q <= '0;
      end else if (move_apply_q < 0) begin
        base_q <= PhaseTwo;
      end else begin
        base_q <= PhaseOne;
      end
    end
    if (step_i == StepMove) begin
      advance_q <= base_q + step_phase_q;
    end
  end

  // Move by one candidate in the middle of a bit, so that the running bit lasts 17 or 15 samples
  // Take the decision as the pending move in the snap step where it lands
  // The function reads the window registers directly, so it is called from always_comb, which
  // follows them, and not from a continuous assignment, which would only follow its arguments.
  always_comb begin
    move_next = move_pending_q;
    if (window_decide_q) begin
      move_next = move_direction();
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_pending_q <= '0;
      move_apply_q   <= '0;
    end else if (restart_i || (step_i == StepDecide && (window_open || slave_release))) begin
      move_pending_q <= '0;
      move_apply_q   <= '0;
    end else if (step_i == StepSnap) begin
      move_apply_q   <= '0;
      move_pending_q <= move_next;
      if (move_next != '0 && bit_phase_i[PhaseWidth-1]) begin
        move_apply_q   <= move_next;
        move_pending_q <= '0;
      end
    end
  end

  // Average the reference step as the bit rate of the crossing loop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_q <= '0;
    end else if (step_i == StepSnap) begin
      rate_q <= rate_q + (rate_diff_q >>> RateShift);
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i == StepReference) begin
      rate_diff_q <= (FreqWidth'(delta_q) <<< DeltaShift) - rate_q;
    end
  end

  // Sum the departure from the mean rate over the running bit and the bit before it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      departure_q <= '0;
      departure_before_q <= '0;
      departure_total_q <= '0;
      departed_q <= 1'b0;
    end else if (restart_i || (step_i == StepDecide && (slave_start || slave_release))) begin
      departure_q <= '0;
      departure_before_q <= '0;
      departure_total_q <= '0;
      departed_q <= 1'b0;
    end else begin
      if (step_i == StepSnap && slaved_q) begin
        if (strobe_i) begin
          departure_before_q <= departure_q;
          departure_q <= DepartureWidth'(rate_diff_q);
        end else begin
          departure_q <= departure_q + DepartureWidth'(rate_diff_q);
        end
      end
      if (step_i == StepSum) begin
        departure_total_q <= departure_q + departure_before_q;
      end
      if (step_i == StepShift) begin
        departed_q <= slaved_q
            && (departure_total_q >= DepartureLimit || departure_total_q <= -DepartureLimit);
      end
      if (step_i == StepDecide) begin
        departed_q <= 1'b0;
      end
    end
  end

  // Interpolate the real part half a sample after and before each boundary
  // With f the bit phase at the strobe over 16, the later point lies between the strobed sample
  // and the next one when f <= 0.5, else between the sample before and the strobed one. The
  // earlier point lies one sample before it with the same weight, 0.5 - f or 1.5 - f, which is
  // 128 - 256 f modulo 256 either way.
  assign fraction = bit_phase_i[PhaseFrac+4-1-:WeightWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_fill_q  <= '0;
      gate_ready_q <= 1'b0;
    end else if (restart_i) begin
      gate_fill_q  <= '0;
      gate_ready_q <= 1'b0;
    end else if (step_i == StepDecide) begin
      if (strobe_i) begin
        gate_fill_q  <= 2'd1;
        gate_ready_q <= 1'b0;
      end else if (gate_fill_q == 2'd1) begin
        gate_fill_q <= 2'd2;
      end
    end else if (step_i == StepMove && gate_fill_q == 2'd2) begin
      gate_fill_q  <= '0;
      gate_ready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i == StepDecide && strobe_i) begin
      gate_sample_q[0] <= real_q[1];
      gate_sample_q[1] <= real_q[0];
      gate_sample_q[2] <= sample_real_i;
      gate_high_q <= fraction <= WeightWidth'(128);
      gate_weight_q <= WeightWidth'(128) - fraction;
    end
    if (step_i == StepDecide && !strobe_i && gate_fill_q == 2'd1) begin
      gate_sample_q[3] <= sample_real_i;
    end
    if (step_i == StepSnap && gate_fill_q == 2'd2) begin
      diff_new_q <= gate_high_q ? DiffWidth'(gate_sample_q[3]) - DiffWidth'(gate_sample_q[2])
                                : DiffWidth'(gate_sample_q[2]) - DiffWidth'(gate_sample_q[1]);
      diff_old_q <= gate_high_q ? DiffWidth'(gate_sample_q[2]) - DiffWidth'(gate_sample_q[1])
                                : DiffWidth'(gate_sample_q[1]) - DiffWidth'(gate_sample_q[0]);
      base_new_q <= gate_high_q ? gate_sample_q[2] : gate_sample_q[1];
      base_old_q <= gate_high_q ? gate_sample_q[1] : gate_sample_q[0];
    end
    if (step_i == StepSum && gate_fill_q == 2'd2) begin
      product_new_q <= GateWidth'(diff_new_q * $signed({1'b0, gate_weight_q}));
      product_old_q <= GateWidth'(diff_old_q * $signed({1'b0, gate_weight_q}));
    end
    if (step_i == StepShift && gate_fill_q == 2'd2) begin
      gate_new_q <= (GateWidth'(base_new_q) <<< WeightWidth) + product_new_q;
      gate_old_q <= (GateWidth'(base_old_q) <<< WeightWidth) + product_old_q;
    end
  end

  // Sum the gate over the boundaries whose two bits have soft values of opposite sign
  assign reversal = level_negative_i != level_before_q;
  assign window_end = slaved_q && strobe_i && (window_bits_q + 1'b1 >= (WindowCountWidth'(1) << window_log2_q));

  always_ff @(posedge clk_i) begin
    if (step_i == StepDecide && strobe_i) begin
      level_before_q <= level_negative_i;
    end
  end

  // Form both signs of each gate sum a cycle ahead, so that the bit's sign, which arrives at the
  // strobe with a fanout of both whole sums, only selects between registers. The sums and the gate
  // values do not change in the cycle before a strobe, except at a restart, which also ends the
  // slaving that the sums need.
  always_ff @(posedge clk_i) begin
    late_plus_q   <= late_sum_q + GateSumWidth'(gate_new_q);
    late_minus_q  <= late_sum_q - GateSumWidth'(gate_new_q);
    early_plus_q  <= early_sum_q + GateSumWidth'(gate_old_q);
    early_minus_q <= early_sum_q - GateSumWidth'(gate_old_q);
  end

  // A window that opens at slaving, and one that follows a confirmation window without a counted
  // crossing, confirms the candidate. The move fields are taken when a window opens.
  assign next_confirm = restart_i || (step_i == StepDecide && window_open) || (confirm_window_q && cross_count_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_bits_q <= '0;
      late_sum_q <= '0;
      early_sum_q <= '0;
      amp_sum_q <= '0;
      reversal_count_q <= '0;
      cross_sum_q <= '0;
      cross_count_q <= '0;
      confirm_window_q <= 1'b1;
      window_log2_q <= '0;
      window_margin_q <= '0;
      window_close_q <= 1'b0;
      window_sum_q <= 1'b0;
      window_decide_q <= 1'b0;
    end else begin
      window_decide_q <= window_sum_q;
      window_sum_q <= window_close_q;
      window_close_q <= 1'b0;
      if (restart_i || (step_i == StepDecide && window_open) || window_decide_q) begin
        window_bits_q <= '0;
        late_sum_q <= '0;
        early_sum_q <= '0;
        amp_sum_q <= '0;
        reversal_count_q <= '0;
        cross_sum_q <= '0;
        cross_count_q <= '0;
        confirm_window_q <= next_confirm;
        window_log2_q <= next_confirm ? cfg_i.confirm_window_log2 : cfg_i.move_window_log2;
        window_margin_q <= cfg_i.move_margin;
      end else if (slaved_q) begin
        if (step_i == StepDecide && strobe_i) begin
          window_bits_q  <= window_bits_q + 1'b1;
          window_close_q <= window_end;
          if (gate_ready_q && reversal) begin
            late_sum_q <= level_negative_i ? late_plus_q : late_minus_q;
            early_sum_q <= level_negative_i ? early_minus_q : early_plus_q;
            amp_sum_q <= amp_sum_q + AmpSumWidth'(amplitude_i);
            reversal_count_q <= reversal_count_q + 1'b1;
          end
        end
        if (step_i == StepCrossing && counted_i && confirm_window_q && !(&cross_count_q)) begin
          cross_sum_q   <= cross_sum_q + CrossSumWidth'(error_i);
          cross_count_q <= cross_count_q + 1'b1;
        end
      end
    end
  end

  // Take the margin and the half-sample bound of the closing window
  // The margin product is formed from the two nibbles of the margin over two steps, because one
  // 8 by 32 bit product does not fit in a cycle.
  always_ff @(posedge clk_i) begin
    if (window_close_q) begin
      margin_low_q  <= PartialWidth'(window_margin_q[3:0] * amp_sum_q);
      margin_high_q <= PartialWidth'(window_margin_q[7:4] * amp_sum_q);
      cross_bound_q <= CrossSumWidth'(cross_count_q) <<< 3;
    end
    if (window_sum_q) begin
      thresh_q <= {1'b0, ((ThreshWidth'(margin_high_q) << 4) + ThreshWidth'(margin_low_q)) << 2};
    end
  end

  // Confirm the candidate once both gate sums of a move window lie at or below eight running
  // amplitudes under zero, and withdraw it once either lies that far above
  // The gate sums of a strobe near half a bit off are both close to zero, so the reversal estimate
  // must also lie within two samples of the bit phase to confirm.
  assign reversal_near = reversal_position_i < ReversalNear || reversal_position_i > -ReversalNear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_check_q <= 1'b0;
      gate_confirm_q <= 1'b0;
      gate_withdraw_q <= 1'b0;
    end else begin
      gate_check_q <= step_i == StepDecide && strobe_i && slaved_q && !confirm_window_q && gate_ready_q
          && reversal && !window_open && !restart_i;
      gate_confirm_q <= gate_check_q && !confirmed_q && late_sum_q <= -gate_limit_q
          && early_sum_q <= -gate_limit_q && reversal_near && enough_reversals;
      gate_withdraw_q <= gate_check_q && confirmed_q
          && (late_sum_q >= gate_limit_q || early_sum_q >= gate_limit_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i == StepDecide) begin
      gate_limit_q <= GateSumWidth'(amplitude_i) <<< (WeightWidth + GateAmplitudesLog2);
    end
  end

  // Move or confirm only once a quarter of the window's bits or more are counted reversals
  // A window without reversals has both sums and the margin at zero, which would move it earlier.
  assign enough_reversals = reversal_count_q >= ((WindowCountWidth'(1) << window_log2_q) >> 2);

  // Decide the move of the closing window
  // A confirmation window moves to the candidate nearest the mean crossing, and a later window
  // moves when a gate sum reaches its margin.
  function automatic logic signed [1:0] move_direction();
    if (confirm_window_q) begin
      if (cross_count_q == '0) return 2'sd0;
      if (cross_sum_q >= cross_bound_q) return 2'sd1;
      if (cross_sum_q <= -cross_bound_q) return -2'sd1;
      return 2'sd0;
    end
    if (!enough_reversals) return 2'sd0;
    if (CompareWidth'(late_sum_q) >= CompareWidth'(thresh_q) && late_sum_q > early_sum_q)
      return 2'sd1;
    if (CompareWidth'(early_sum_q) >= CompareWidth'(thresh_q)) return -2'sd1;
    return 2'sd0;
  endfunction

  // Take the gate terms of each counted reversal on a confirmed candidate
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_take_q <= 1'b0;
    end else if (restart_i) begin
      watch_take_q <= 1'b0;
    end else if (step_i == StepDecide) begin
      watch_take_q <= strobe_i && slaved_q && confirmed_q && gate_ready_q && reversal && !window_open
          && !slave_release;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i == StepDecide && strobe_i) begin
      late_term_q  <= level_negative_i ? TermWidth'(gate_new_q) : -TermWidth'(gate_new_q);
      early_term_q <= level_negative_i ? -TermWidth'(gate_old_q) : TermWidth'(gate_old_q);
      watch_amp_q  <= amplitude_i;
    end
  end

  // Add the terms, then subtract the margin, over three steps
  always_ff @(posedge clk_i) begin
    if (step_i == StepGrid) begin
      late_partial_q <= watch_late_q + WatchWidth'(late_term_q);
      early_partial_q <= watch_early_q + WatchWidth'(early_term_q);
      watch_margin_low_q <= MarginPartWidth'(cfg_i.watch_margin[3:0] * watch_amp_q);
      watch_margin_high_q <= MarginPartWidth'(cfg_i.watch_margin[7:4] * watch_amp_q);
      watch_limit_q <= WatchWidth'(watch_amp_q) <<< (WatchLimitShift + 32'(cfg_i.watch_log2));
    end
    if (step_i == StepReference) begin
      watch_margin_q <= ((WatchMarginWidth'(watch_margin_high_q) << 4) + WatchMarginWidth'(watch_margin_low_q)) << 2;
    end
    if (step_i == StepSnap) begin
      late_next_q  <= late_partial_q - WatchWidth'(watch_margin_q);
      early_next_q <= early_partial_q - WatchWidth'(watch_margin_q);
    end
  end

  // Keep each sum at zero or above, and withdraw the confirmation once either reaches its limit
  // The decision waits for the step after the sums, so that a gate rule or a move of the same
  // strobe has already acted on the confirmation.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_late_q  <= '0;
      watch_early_q <= '0;
      watch_hit_q   <= 1'b0;
    end else if (restart_i || !confirmed_q) begin
      watch_late_q  <= '0;
      watch_early_q <= '0;
      watch_hit_q   <= 1'b0;
    end else if (step_i == StepSum && watch_take_q) begin
      watch_late_q  <= late_next_q[WatchWidth-1] ? '0 : late_next_q;
      watch_early_q <= early_next_q[WatchWidth-1] ? '0 : early_next_q;
      watch_hit_q   <= late_next_q >= watch_limit_q || early_next_q >= watch_limit_q;
    end
  end

  assign watch_fire = step_i == StepShift && watch_take_q && watch_hit_q && confirmed_q && !restart_i;

  // Open a confirmation window at the next sample after a withdrawal by the watch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watched_q <= 1'b0;
    end else if (restart_i || step_i == StepDecide) begin
      watched_q <= 1'b0;
    end else if (watch_fire) begin
      watched_q <= 1'b1;
    end
  end

  assign slaved_o = slaved_q;
  assign confirmed_o = confirmed_q;
  assign advance_o = advance_q;
  assign advance_back_o = advance_q[PhaseWidth-1];
  assign release_o = release_q;
  assign watch_o = watch_fire;
  assign rate_o = rate_q;

  // A later move makes the only negative advance, and it comes in the second half of a bit
  a_back_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      slaved_q && step_i == StepLast && advance_q[PhaseWidth-1] |-> move_apply_q > 0);

  a_confirmed_slaved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) confirmed_q |-> slaved_q);

  a_window_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_sum_q |-> step_i == StepReference);

  a_window_decide :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_decide_q |-> step_i == StepSnap);

  // Only the gate confirms a candidate, and never in a confirmation window
  a_confirm_gate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !confirmed_q ##1 confirmed_q |-> $past(
      gate_confirm_q
  ) && !confirm_window_q);

  // A departure and a move withdraw the confirmation in the next cycle
  a_departure_withdraws :
  assert property (@(posedge clk_i) disable iff (!rst_ni) departed_q |=> !confirmed_q);

  a_move_withdraws :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_decide_q && move_next != '0 |=> !confirmed_q);

  a_gate_check_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gate_check_q |-> step_i == StepGrid);

  // The watch acts only on a confirmed candidate of a slaved strobe, and its withdrawal holds
  a_watch_confirmed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_fire |-> confirmed_q && slaved_q);

  a_watch_withdraws :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_fire |=> !confirmed_q && watched_q);

  // The sums never fall below zero and are zero while no candidate is confirmed
  a_watch_floor :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !watch_late_q[WatchWidth-1] && !watch_early_q[WatchWidth-1]);

  a_watch_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !confirmed_q |=> watch_late_q == '0 && watch_early_q == '0 && !watch_hit_q);

  // The gate sums formed ahead are current when a strobe takes them
  a_gate_sums_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_i == StepDecide && strobe_i && slaved_q && !restart_i |->
      late_plus_q == late_sum_q + GateSumWidth'(gate_new_q) && early_minus_q == early_sum_q - GateSumWidth'(gate_old_q));

  // The terms are taken at a strobe
  a_watch_take_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      watch_take_q
  ) |-> step_i == StepGrid);

endmodule
