// Repeat combiner

module qf_combiner #(
    parameter type cfg_t = qf_pkg::qf_comb_cfg_t,
    parameter type bit_t = qf_pkg::qf_bit_t,
    parameter type ctl_t = qf_pkg::qf_comb_ctl_t,
    parameter type comb_t = qf_pkg::qf_comb_bit_t,
    parameter type status_t = qf_pkg::qf_comb_status_t
) (
    input  logic    clk_i,
    input  logic    rst_ni,
    input  cfg_t    cfg_i,
    input  logic    restart_i,
    input  logic    apply_i,
    input  logic    carrier_lock_i,
    input  logic    timing_lock_i,
    input  logic    open_i,
    input  bit_t    bit_i,
    input  ctl_t    ctl_i,
    output comb_t   comb_o,
    output status_t status_o
);

  import qf_pkg::*;

  localparam int unsigned PositionWidth = CombPositionWidth;
  localparam int unsigned Stages = CombLatency;
  localparam int unsigned AmplitudeWidth = SoftWidth + CombAmplitudeShift;
  localparam int unsigned WeightWidth = SoftWidth;
  localparam int unsigned PolarWidth = SoftWidth + 1;
  localparam int unsigned ProductWidth = SoftWidth + WeightWidth;
  localparam int unsigned SumWidth = CombAccWidth + 1;
  localparam int unsigned ThreshWidth = $clog2(CombWindow + 1);
  localparam int unsigned CounterWidth = 16;
  localparam int unsigned CauseWidth = $clog2(CombCauses);
  localparam int unsigned MismatchWidth = $clog2(SyncBits + 1);
  localparam logic [PositionWidth-1:0] LastPosition = PositionWidth'(CombPositions - 1);
  localparam logic [CombDepthWidth-1:0] DepthOne = CombDepthWidth'(1);
  localparam logic [CombDepthWidth-1:0] DepthMax = CombDepthWidth'(CombMaxDepth);
  localparam logic [ThreshWidth-1:0] ThreshMin = ThreshWidth'(CombStepMin);
  localparam logic [ThreshWidth-1:0] ThreshMax = ThreshWidth'(CombWindow);
  localparam logic signed [SumWidth-1:0] AccMin = -(SumWidth'(1) <<< (CombAccWidth - 1));
  localparam logic signed [SumWidth-1:0] AccMax = (SumWidth'(1) <<< (CombAccWidth - 1)) - 1;

  // The term keeps the bits of the product above the weight shift, one more than CombTermWidth:
  // an inverted level of -32768 at full weight gives +2^20, which the symbol timing never sends
  // because it saturates its levels at +-32,767.
  localparam int unsigned TermWidth = ProductWidth - CombWeightShift;

  // Bit pipeline
  logic        [          Stages:1]                   stage_q;
  logic                                               take_q;
  logic        [ PositionWidth-1:0]                   position_q;
  logic                                               last_q;
  logic signed [     SoftWidth-1:0]                   level_q;
  logic        [   WeightWidth-1:0]                   weight_q;
  logic signed [    PolarWidth-1:0]                   polar_q;
  logic        [     SoftWidth-1:0]                   magnitude_q;
  logic signed [     TermWidth-1:0]                   term_q;
  logic                                               negated_q;
  logic                                               flag_q;
  logic signed [  CombAccWidth-1:0]                   effective_q;
  logic signed [      SumWidth-1:0]                   sum_q;
  logic                                               decision_q;
  logic                                               bit_value_q;
  logic signed [  CombAccWidth-1:0]                   store_value_q;

  // Repeat and accumulation state
  logic                                               active_q;
  logic                                               in_progress_q;
  logic        [ PositionWidth-1:0]                   next_position_q;
  logic        [      SyncBits-1:0]                   signs_q;
  logic        [AmplitudeWidth-1:0]                   amplitude_q;
  logic                                               sigma_negative_q;
  logic                                               written_q;
  logic        [CombDepthWidth-1:0]                   depth_q;
  logic                                               voided_q;
  logic                                               flip_q;
  logic        [ PositionWidth-1:0]                   flip_position_q;
  logic                                               step_valid_q;
  logic        [ PositionWidth-1:0]                   step_position_q;
  logic                                               previous_valid_q;
  logic        [ PositionWidth-1:0]                   previous_position_q;
  logic                                               pending_q;
  logic        [    CauseWidth-1:0]                   pending_cause_q;
  logic                                               fetch_start_q;
  logic                                               fetch_q;
  logic signed [  CombAccWidth-1:0]                   stored_q;
  logic        [  CounterWidth-1:0]                   combined_count_q;
  logic        [  CounterWidth-1:0]                   step_count_q;
  logic        [  CounterWidth-1:0]                   correct_count_q;
  logic        [    CombCauses-1:0][CounterWidth-1:0] restart_count_q;

  logic        [CombDepthWidth-1:0]                   depth_effective;
  logic        [   ThreshWidth-1:0]                   thresh_effective;
  logic        [   WeightWidth-1:0]                   weight;
  logic        [ MismatchWidth-1:0]                   sync_mismatch;
  logic signed [    PolarWidth-1:0]                   level_wide;
  logic signed [  ProductWidth-1:0]                   product;
  logic signed [      SumWidth-1:0]                   sum;
  logic                                               negated;
  logic                                               stored_negative;
  logic                                               decision;
  logic        [  AmplitudeWidth:0]                   amplitude_next;
  logic        [    CombCauses-1:0]                   causes;
  logic        [    CauseWidth-1:0]                   first_cause;
  logic                                               restart;
  logic        [    CauseWidth-1:0]                   restart_cause;
  logic                                               restart_counted;
  logic                                               fetch;
  logic                                               window_write;
  logic        [ PositionWidth-1:0]                   window_write_addr;
  logic        [  CombAccWidth-1:0]                   window_write_data;
  logic                                               split_valid;
  logic        [ PositionWidth-1:0]                   split;
  logic                                               window_busy;
  logic                                               split_same;
  logic                                               step_restart;
  logic                                               ram_read;
  logic                                               ram_write;
  logic        [ PositionWidth-1:0]                   ram_addr;
  logic        [  CombAccWidth-1:0]                   ram_read_data;

  // Count a 16-bit event, saturating
  function automatic logic [CounterWidth-1:0] saturate_inc(logic [CounterWidth-1:0] count);
    return (&count) ? count : count + 1'b1;
  endfunction

  // Clamp the depth and the step threshold
  always_comb begin
    if (cfg_i.depth == '0) begin
      depth_effective = DepthOne;
    end else if (cfg_i.depth > DepthMax) begin
      depth_effective = DepthMax;
    end else begin
      depth_effective = cfg_i.depth;
    end

    if (cfg_i.step_thresh < 5'(ThreshMin)) begin
      thresh_effective = ThreshMin;
    end else if (cfg_i.step_thresh > 5'(ThreshMax)) begin
      thresh_effective = ThreshMax;
    end else begin
      thresh_effective = ThreshWidth'(cfg_i.step_thresh);
    end
  end

  // The framer's delivery threshold and the qualifiers that carry no combining rule
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i.distance, ctl_i.coasted, bit_i.locked, bit_i.stamp};

  // Stage valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[Stages-1:1], bit_i.valid};
    end
  end

  // Track the repeat and count its positions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      in_progress_q <= 1'b0;
      next_position_q <= '0;
      take_q <= 1'b0;
      position_q <= '0;
      last_q <= 1'b0;
    end else begin
      // A drop ends the repeat ahead of a bit in the same cycle
      if (bit_i.valid) begin
        take_q <= active_q && !ctl_i.drop;
        position_q <= next_position_q;
        last_q <= (next_position_q == LastPosition);
        if (active_q) begin
          next_position_q <= next_position_q + 1'b1;
          if (next_position_q == LastPosition) begin
            active_q <= 1'b0;
          end
        end
      end
      if (ctl_i.finish || ctl_i.drop) begin
        in_progress_q <= 1'b0;
      end
      if (ctl_i.drop) begin
        active_q <= 1'b0;
      end
      if (ctl_i.start) begin
        active_q <= 1'b1;
        in_progress_q <= 1'b1;
        next_position_q <= '0;
      end
    end
  end

  // Shift in the sign of every soft bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      signs_q <= '0;
    end else if (bit_i.valid) begin
      signs_q <= {signs_q[SyncBits-2:0], bit_i.level[SoftWidth-1]};
    end
  end

  assign sync_mismatch = MismatchWidth'($countones(signs_q ^ CombSyncPattern));

  // Take the weight before this bit's amplitude update, zero while the channel is closed
  assign weight = open_i ? amplitude_q[AmplitudeWidth-1-:WeightWidth] : '0;

  always_ff @(posedge clk_i) begin
    if (bit_i.valid) begin
      level_q  <= bit_i.level;
      weight_q <= weight;
    end
  end

  // Turn the level to the repeat's polarity
  assign level_wide = PolarWidth'(level_q);

  always_ff @(posedge clk_i) begin
    if (stage_q[1]) begin
      polar_q <= sigma_negative_q ? -level_wide : level_wide;
      magnitude_q <= level_q[SoftWidth-1] ? SoftWidth'(-level_q) : SoftWidth'(level_q);
    end
  end

  // Multiply by the weight, and read the effective stored value
  assign negated = flip_q && (position_q >= flip_position_q);
  assign stored_negative = negated ? (!stored_q[CombAccWidth-1] && stored_q != '0) :
      stored_q[CombAccWidth-1];

  assign product = $signed(ProductWidth'(polar_q)) * $signed(ProductWidth'({1'b0, weight_q}));

  always_ff @(posedge clk_i) begin
    if (stage_q[2]) begin
      term_q <= TermWidth'(product >>> CombWeightShift);
      negated_q <= negated;
      flag_q <= !written_q && (polar_q[PolarWidth-1] != stored_negative);
      if (written_q) begin
        effective_q <= '0;
      end else if (negated) begin
        effective_q <= -stored_q;
      end else begin
        effective_q <= stored_q;
      end
    end
  end

  // Update the amplitude sum with every bit of the channel
  assign amplitude_next = (AmplitudeWidth + 1)'(amplitude_q) -
      (AmplitudeWidth + 1)'(amplitude_q >> CombAmplitudeShift) + (AmplitudeWidth + 1)'(magnitude_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amplitude_q <= '0;
    end else if (stage_q[2]) begin
      amplitude_q <= AmplitudeWidth'(amplitude_next);
    end
  end

  // Add the term to the effective value
  assign sum = SumWidth'(effective_q) + SumWidth'(term_q);

  always_ff @(posedge clk_i) begin
    if (stage_q[3]) begin
      sum_q <= sum;
    end
  end

  // Decide the bit and form the value to store, negated behind a correction
  assign decision = sum_q[SumWidth-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_q  <= 1'b0;
      bit_value_q <= 1'b0;
    end else begin
      if (stage_q[4]) begin
        bit_value_q <= take_q && (decision != decision_q);
      end
      if (ctl_i.start) begin
        decision_q <= 1'b0;
      end else if (stage_q[4] && take_q) begin
        decision_q <= decision;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q[4]) begin
      store_value_q <= negated_q ? -CombAccWidth'(sum_q) : CombAccWidth'(sum_q);
    end
  end

  // Step window and change-point search
  qf_comb_window u_window (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (ctl_i.start),
      .insert_i     (stage_q[3] && take_q),
      .flag_i       (flag_q),
      .position_i   (position_q),
      .thresh_i     (thresh_effective),
      .value_valid_i(stage_q[5] && take_q),
      .value_i      (store_value_q),
      .flush_i      (stage_q[5] && take_q && last_q),
      .write_o      (window_write),
      .write_addr_o (window_write_addr),
      .write_data_o (window_write_data),
      .split_valid_o(split_valid),
      .split_o      (split),
      .busy_o       (window_busy)
  );

  // Decide a declared step against the previous repeat's last one
  assign split_same   = previous_valid_q && (previous_position_q == split);
  assign step_restart = split_valid && split_same && flip_q;

  // Collect the restart causes seen in this cycle
  always_comb begin
    causes = '0;
    causes[CombCauseFrame] = ctl_i.drop || (ctl_i.start && !ctl_i.same_phase);
    causes[CombCauseLoop] = restart_i;
    causes[CombCauseConfig] = apply_i;
    causes[CombCauseLock] = bit_i.valid && !(carrier_lock_i && timing_lock_i);
    causes[CombCausePassage] = bit_i.valid && (!open_i || weight == '0);
    causes[CombCauseContent] = ctl_i.finish && ctl_i.content;
    causes[CombCauseStep] = step_restart;
  end

  always_comb begin
    first_cause = CauseWidth'(CombCauseDepth);
    for (int k = CombCauses - 1; k >= 0; k--) begin
      if (causes[k]) begin
        first_cause = CauseWidth'(k);
      end
    end
  end

  // Restart at a start after a cause, at full depth, or from an empty accumulation
  assign restart = pending_q || (causes != '0) || (depth_q == '0) || (depth_q >= depth_effective);
  assign restart_cause = pending_q ? pending_cause_q : first_cause;
  assign restart_counted = restart && (depth_effective > DepthOne) && (depth_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depth_q <= '0;
      written_q <= 1'b1;
      voided_q <= 1'b0;
      pending_q <= 1'b0;
      pending_cause_q <= '0;
      restart_count_q <= '0;
    end else if (ctl_i.start) begin
      voided_q  <= 1'b0;
      pending_q <= 1'b0;
      written_q <= restart;
      if (restart) begin
        depth_q <= DepthOne;
      end else begin
        depth_q <= depth_q + 1'b1;
      end
      for (int k = 0; k < CombCauses; k++) begin
        if (restart_counted && restart_cause == CauseWidth'(k)) begin
          restart_count_q[k] <= saturate_inc(restart_count_q[k]);
        end
      end
    end else if (causes != '0) begin
      if (in_progress_q) begin
        voided_q <= 1'b1;
      end
      if (!pending_q) begin
        pending_q <= 1'b1;
        pending_cause_q <= first_cause;
      end
    end
  end

  // Keep the polarity, the correction and the step records
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sigma_negative_q <= 1'b0;
      flip_q <= 1'b0;
      flip_position_q <= '0;
      step_valid_q <= 1'b0;
      step_position_q <= '0;
      previous_valid_q <= 1'b0;
      previous_position_q <= '0;
      step_count_q <= '0;
      correct_count_q <= '0;
    end else if (ctl_i.start) begin
      sigma_negative_q <= (sync_mismatch > MismatchWidth'(SyncBits / 2));
      step_valid_q <= 1'b0;
      if (restart) begin
        flip_q <= 1'b0;
        flip_position_q <= '0;
        previous_valid_q <= 1'b0;
      end else begin
        previous_valid_q <= step_valid_q;
        previous_position_q <= step_position_q;
      end
    end else if (split_valid) begin
      step_valid_q <= 1'b1;
      step_position_q <= split;
      step_count_q <= saturate_inc(step_count_q);
      if (!split_same) begin
        sigma_negative_q <= !sigma_negative_q;
      end else if (!flip_q) begin
        flip_q <= 1'b1;
        flip_position_q <= split;
        correct_count_q <= saturate_inc(correct_count_q);
      end
    end
  end

  // Count the delivered combined copies
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      combined_count_q <= '0;
    end else if (ctl_i.finish && ctl_i.combined) begin
      combined_count_q <= saturate_inc(combined_count_q);
    end
  end

  // Read the next position ahead of its bit, from position 0 in the cycle after an added start
  assign fetch = fetch_start_q || (stage_q[4] && take_q && !written_q && !last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_start_q <= 1'b0;
      fetch_q <= 1'b0;
    end else begin
      fetch_start_q <= ctl_i.start && !restart;
      fetch_q <= fetch;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_q) begin
      stored_q <= ram_read_data;
    end
  end

  // Accumulator memory, one access per cycle
  assign ram_read  = fetch;
  assign ram_write = window_write;
  assign ram_addr  = window_write ? window_write_addr : next_position_q;

  qf_ram_1p #(
      .Words(CombPositions),
      .Width(CombAccWidth)
  ) u_accumulator (
      .clk_i       (clk_i),
      .read_i      (ram_read),
      .write_i     (ram_write),
      .addr_i      (ram_addr),
      .write_data_i(window_write_data),
      .read_data_o (ram_read_data)
  );

  // Outputs
  always_comb begin
    comb_o = '0;
    comb_o.valid = stage_q[CombLatency];
    comb_o.bit_value = bit_value_q;
    comb_o.depth = depth_q;
    comb_o.voided = voided_q;
  end

  always_comb begin
    status_o = '0;
    status_o.depth = depth_q;
    status_o.flip = flip_q;
    status_o.combined_count = combined_count_q;
    status_o.step_count = step_count_q;
    status_o.correct_count = correct_count_q;
    status_o.restart_count = restart_count_q;
  end

  // Every bit leaves exactly CombLatency cycles after it enters
  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bit_i.valid |-> ##CombLatency comb_o.valid);

  a_latency_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) comb_o.valid |-> $past(
      bit_i.valid, CombLatency
  ));

  // A bit enters only when the last one has left the pipeline and its step is decided
  a_bit_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bit_i.valid |-> (stage_q == '0) && !split_valid);

  // Starts and finishes never meet a bit at either end
  a_control_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctl_i.start || ctl_i.finish |-> !bit_i.valid && !comb_o.valid);

  // A start comes after the last repeat closed and its bits have left the pipeline
  a_start_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctl_i.start |-> !in_progress_q && !(take_q && stage_q != '0) && !split_valid);

  // A finish closes a repeat whose last bit was taken
  a_finish_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctl_i.finish |-> in_progress_q && !active_q);

  // An added repeat finds the window stored and idle
  a_added_stored :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctl_i.start && !restart |-> !window_busy);

  // One memory access per cycle
  a_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ram_read && ram_write));

  // The accumulation stays within CombAccWidth and off its most negative value, so that a
  // correction can negate every stored value
  a_sum_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_q[4] && take_q |-> sum_q > AccMin && sum_q <= AccMax);

  // The amplitude sum stays within its width
  a_amplitude_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stage_q[2] |-> !amplitude_next[AmplitudeWidth]);

  // A start leaves the depth within the effective depth it saw
  a_depth_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctl_i.start |=> depth_q >= DepthOne && depth_q <= $past(
      depth_effective
  ));

  // A depth lowered by a load stays above the new one only until the restart that the load causes
  a_depth_lowered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      depth_q > depth_effective |-> pending_q || apply_i);

  // Steps and corrections come only from added repeats
  a_step_added :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      split_valid |-> !written_q && depth_q >= CombDepthWidth'(2));

  a_flip_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flip_q |-> depth_q >= CombDepthWidth'(3));

  a_previous_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      previous_valid_q |-> depth_q >= CombDepthWidth'(3));

  // A corrected position is kept only while a correction is stored
  a_flip_position :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flip_q |-> flip_position_q == '0);

  // A written repeat holds no step record
  a_written_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      written_q |-> !step_valid_q && !previous_valid_q && !flip_q);

endmodule
