// Channel field profile and passage

module qf_passage_chan
  import qf_pkg::*;
#(
    parameter type cfg_t = qf_pkg::qf_pass_cfg_t,
    parameter type iq_t = qf_pkg::qf_iq_t,
    parameter type event_t = qf_pkg::qf_pass_event_t,
    parameter type level_t = qf_pkg::qf_env_level_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  cfg_t     cfg_i,
    input  qf_time_t time_i,
    input  iq_t      iq_i,
    input  logic     selftest_i,
    output logic     open_o,
    output event_t   event_o,
    output level_t   level_o
);

  localparam int unsigned EnvelopeWidth = 32;
  localparam int unsigned IndexWidth = 24;
  localparam int unsigned CountWidth = IndexWidth + 1;
  localparam int unsigned HoldWidth = 8;
  localparam int unsigned FractionBits = 6;
  localparam int unsigned SectionWidth = 32;
  localparam int unsigned WeightSumWidth = EnvelopeWidth + IndexWidth;
  localparam int unsigned MomentWidth = WeightSumWidth + IndexWidth;
  localparam int unsigned QuotientWidth = CountWidth + FractionBits;
  localparam int unsigned DividendWidth = MomentWidth + FractionBits;
  localparam int unsigned UnitsWidth = QuotientWidth + 2;
  localparam int unsigned BeforeWidth = UnitsWidth + 4;
  localparam int unsigned BeforeOutWidth = 32;
  localparam int unsigned SumSteps = 6;
  localparam int unsigned FinishSteps = 3;
  localparam logic [IndexWidth-1:0] IndexLimit = '1;
  localparam logic [HoldWidth-1:0] HoldLimit = '1;

  // One fraction step of the centre is CyclesPerBit / 64 = 10 ticks
  localparam int unsigned TicksPerUnit = CyclesPerBit >> FractionBits;

  typedef logic signed [UnitsWidth-1:0] units_t;
  typedef logic signed [BeforeWidth-1:0] before_t;

  cfg_t                                       cfg_q;
  logic                                       envelope_valid;
  logic     [              EnvelopeWidth-1:0] envelope;
  qf_time_t                                   envelope_stamp;

  // Sample stage
  logic                                       sample_valid_q;
  logic                                       above_entry_q;
  logic                                       below_exit_q;
  logic     [              EnvelopeWidth-1:0] weight_q;
  qf_time_t                                   sample_stamp_q;

  // Passage state
  logic                                       open_q;
  logic                                       stopped_q;
  logic     [                  HoldWidth-1:0] entry_run_q;
  logic     [                  HoldWidth-1:0] exit_run_q;
  logic     [                  HoldWidth-1:0] quiet_run_q;
  logic                                       window_q;
  logic     [                 IndexWidth-1:0] index_q;
  qf_time_t                                   entry_stamp_q;
  qf_time_t                                   exit_stamp_q;
  logic     [                 IndexWidth-1:0] exit_index_q;
  logic                                       close_pending_q;
  logic                                       close_stopped_q;

  // Profile sums in sections
  logic     [                   SumSteps-1:0] sum_step_q;
  logic                                       sum_enable_q;
  logic                                       sum_clear_q;
  logic     [               SectionWidth-1:0] weight_low_q;
  logic     [WeightSumWidth-SectionWidth-1:0] weight_high_q;
  logic                                       weight_carry_q;
  logic     [               SectionWidth-1:0] moment_low_q;
  logic     [               SectionWidth-1:0] moment_mid_q;
  logic     [ MomentWidth-2*SectionWidth-1:0] moment_high_q;
  logic                                       moment_carry_low_q;
  logic                                       moment_carry_mid_q;
  logic     [                 CountWidth-1:0] count_q;

  // Centre
  logic                                       divide_start;
  logic                                       divide_busy;
  logic                                       divide_done;
  logic     [              QuotientWidth-1:0] quotient;
  logic     [                FinishSteps-1:0] finish_step_q;
  logic     [                 CountWidth-1:0] span_q;
  units_t                                     units_q;
  before_t                                    before_q;
  event_t                                     event_q;

  logic     [                  HoldWidth-1:0] entry_hold;
  logic     [                  HoldWidth-1:0] exit_hold;
  logic                                       run_start;
  logic     [                  HoldWidth-1:0] quiet_next;
  logic                                       window_drop;
  logic                                       window_start;
  logic     [                 IndexWidth-1:0] sample_index;
  logic     [                 IndexWidth-1:0] next_index;
  logic                                       entry_done;
  logic                                       exit_start;
  logic                                       exit_done;
  logic                                       stop_now;
  logic                                       sum_now;
  logic     [                EnvelopeWidth:0] weight_difference;
  logic     [             WeightSumWidth-1:0] weight_sum;
  logic                                       finish;
  logic                                       finish_empty;

  // Register the configuration, which reaches the unit late in the cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      cfg_q <= cfg_i;
    end
  end

  qf_passage_envelope #(
      .iq_t         (iq_t),
      .EnvelopeWidth(EnvelopeWidth)
  ) u_envelope (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .time_i          (time_i),
      .iq_i            (iq_i),
      .envelope_valid_o(envelope_valid),
      .envelope_o      (envelope),
      .envelope_stamp_o(envelope_stamp)
  );

  // Compare with both thresholds and take the weight above the exit threshold
  assign weight_difference = {1'b0, envelope} - {1'b0, cfg_q.exit_thresh};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_valid_q <= 1'b0;
      above_entry_q <= 1'b0;
      below_exit_q <= 1'b0;
      weight_q <= '0;
      sample_stamp_q <= '0;
    end else begin
      sample_valid_q <= envelope_valid;
      if (envelope_valid) begin
        above_entry_q <= envelope > cfg_q.entry_thresh;
        below_exit_q <= weight_difference[EnvelopeWidth];
        weight_q <= weight_difference[EnvelopeWidth] ? '0 : weight_difference[EnvelopeWidth-1:0];
        sample_stamp_q <= envelope_stamp;
      end
    end
  end

  // Decide entry, exit and stop for this sample
  assign entry_hold = (cfg_q.entry_hold == '0) ? HoldWidth'(1) : cfg_q.entry_hold;
  assign exit_hold = (cfg_q.exit_hold == '0) ? HoldWidth'(1) : cfg_q.exit_hold;

  assign run_start = !open_q && above_entry_q && (entry_run_q == '0);

  // Keep the profile window from the first sample above the exit threshold, and drop it after a run
  // of exit_hold samples below, as an open channel closes. Both flanks are then weighted from the
  // same level. A closed window restarts at the stop limit, so that a field held between the
  // thresholds cannot run the index into its limit.
  assign quiet_next = !below_exit_q ? '0 : (quiet_run_q == HoldLimit) ? HoldLimit : quiet_run_q + 1'b1;

  // An injected field may lie between the thresholds for a whole self-test, and a passage that
  // starts meanwhile would weight it far ahead of its own flank. Drop the window during a self-test.
  assign window_drop = !above_entry_q &&
      (selftest_i || ((HoldWidth + 1)'(quiet_next) >= (HoldWidth + 1)'(exit_hold)));
  assign window_start = !open_q && !window_drop && (!window_q || (index_q >= cfg_q.stopped_limit));
  assign sample_index = window_start ? '0 : index_q;
  assign next_index = (sample_index == IndexLimit) ? IndexLimit : sample_index + 1'b1;
  assign entry_done = sample_valid_q && !open_q && above_entry_q &&
      ((HoldWidth + 1)'(entry_run_q) + 1'b1 >= (HoldWidth + 1)'(entry_hold));
  assign exit_start = sample_valid_q && open_q && below_exit_q && (exit_run_q == '0);
  assign exit_done = sample_valid_q && open_q && below_exit_q &&
      ((HoldWidth + 1)'(exit_run_q) + 1'b1 >= (HoldWidth + 1)'(exit_hold));
  assign stop_now = sample_valid_q && open_q && !stopped_q && !exit_done &&
      (sample_index >= cfg_q.stopped_limit);
  assign sum_now = sample_valid_q && ((!open_q && !window_drop) || (open_q && !stopped_q && !stop_now));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      stopped_q <= 1'b0;
      entry_run_q <= '0;
      exit_run_q <= '0;
      quiet_run_q <= HoldLimit;
      window_q <= 1'b0;
      index_q <= '0;
      entry_stamp_q <= '0;
      exit_stamp_q <= '0;
      exit_index_q <= '0;
      close_pending_q <= 1'b0;
      close_stopped_q <= 1'b0;
    end else begin
      // Follow the profile window and the entry run while closed
      if (sample_valid_q && !open_q) begin
        quiet_run_q <= quiet_next;
        window_q <= !window_drop;
        if (!window_drop) begin
          index_q <= next_index;
        end
        if (above_entry_q) begin
          entry_run_q <= (entry_run_q == HoldLimit) ? HoldLimit : entry_run_q + 1'b1;
          if (run_start) begin
            entry_stamp_q <= sample_stamp_q;
          end
        end else begin
          entry_run_q <= '0;
        end
      end

      if (entry_done) begin
        open_q <= 1'b1;
        stopped_q <= 1'b0;
        exit_run_q <= '0;
      end

      if (sample_valid_q && open_q) begin
        index_q <= next_index;
        if (below_exit_q) begin
          exit_run_q <= (exit_run_q == HoldLimit) ? HoldLimit : exit_run_q + 1'b1;
        end else begin
          exit_run_q <= '0;
        end
      end

      if (exit_start) begin
        exit_stamp_q <= sample_stamp_q;
        exit_index_q <= sample_index;
      end

      // Close now and report once the sums have settled
      if (exit_done) begin
        open_q <= 1'b0;
        entry_run_q <= '0;
        quiet_run_q <= HoldLimit;
        window_q <= 1'b0;
        close_pending_q <= 1'b1;
        close_stopped_q <= stopped_q;
      end else if (finish) begin
        close_pending_q <= 1'b0;
      end

      if (stop_now) begin
        stopped_q <= 1'b1;
      end
    end
  end

  // Add the weight and then the running weight sum, one section per cycle
  assign weight_sum = {weight_high_q, weight_low_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_step_q <= '0;
      sum_enable_q <= 1'b0;
      sum_clear_q <= 1'b0;
      weight_low_q <= '0;
      weight_high_q <= '0;
      weight_carry_q <= 1'b0;
      moment_low_q <= '0;
      moment_mid_q <= '0;
      moment_high_q <= '0;
      moment_carry_low_q <= 1'b0;
      moment_carry_mid_q <= 1'b0;
      count_q <= '0;
    end else begin
      sum_step_q <= {sum_step_q[SumSteps-2:0], sample_valid_q};
      if (sample_valid_q) begin
        sum_enable_q <= sum_now;
        sum_clear_q  <= window_start;
      end

      if (sum_step_q[0] && sum_enable_q) begin
        {weight_carry_q, weight_low_q} <= (SectionWidth + 1)'(sum_clear_q ? '0 : weight_low_q) +
            (SectionWidth + 1)'(weight_q);
        if (sum_clear_q) begin
          weight_high_q <= '0;
          moment_low_q <= '0;
          moment_mid_q <= '0;
          moment_high_q <= '0;
          count_q <= CountWidth'(1);
        end else begin
          count_q <= count_q + 1'b1;
        end
      end

      if (sum_step_q[1] && sum_enable_q) begin
        weight_high_q <= weight_high_q + (WeightSumWidth - SectionWidth)'(weight_carry_q);
      end

      if (sum_step_q[2] && sum_enable_q) begin
        {moment_carry_low_q, moment_low_q} <= (SectionWidth + 1)'(moment_low_q) +
            (SectionWidth + 1)'(weight_low_q);
      end

      if (sum_step_q[3] && sum_enable_q) begin
        {moment_carry_mid_q, moment_mid_q} <= (SectionWidth + 1)'(moment_mid_q) +
            (SectionWidth + 1)'(weight_high_q) + (SectionWidth + 1)'(moment_carry_low_q);
      end

      if (sum_step_q[4] && sum_enable_q) begin
        moment_high_q <= moment_high_q + (MomentWidth - 2 * SectionWidth)'(moment_carry_mid_q);
      end
    end
  end

  // Start the centre division once the last section of the closing sample's sums is written
  assign finish = sum_step_q[SumSteps-1] && close_pending_q;
  assign finish_empty = close_stopped_q || (weight_sum == '0);
  assign divide_start = finish && !finish_empty;

  // The centre index is count - moment / weight, since the moment sums the running weight
  qf_divider #(
      .DividendWidth(DividendWidth),
      .DivisorWidth (WeightSumWidth),
      .QuotientWidth(QuotientWidth)
  ) u_divider (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (divide_start),
      .dividend_i({moment_high_q, moment_mid_q, moment_low_q, FractionBits'(0)}),
      .divisor_i (weight_sum),
      .busy_o    (divide_busy),
      .done_o    (divide_done),
      .quotient_o(quotient)
  );

  // Convert the centre to ticks before the exit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_step_q <= '0;
      span_q <= '0;
      units_q <= '0;
      before_q <= '0;
    end else begin
      finish_step_q <= {finish_step_q[FinishSteps-2:0], divide_done};
      if (divide_done) begin
        span_q <= count_q - CountWidth'(exit_index_q);
      end
      if (finish_step_q[0]) begin
        units_q <= units_t'(quotient) - (units_t'(span_q) <<< FractionBits);
      end
      // Ten ticks per step as a shift-add
      if (finish_step_q[1]) begin
        before_q <= (before_t'(units_q) <<< 3) + (before_t'(units_q) <<< 1);
      end
    end
  end

  // Emit one event per decision
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= '0;
      if (entry_done) begin
        event_q.valid <= 1'b1;
        event_q.kind  <= PassEntry;
        event_q.stamp <= run_start ? sample_stamp_q : entry_stamp_q;
      end else if (stop_now) begin
        event_q.valid <= 1'b1;
        event_q.kind  <= PassStopped;
        event_q.stamp <= sample_stamp_q;
      end else if (finish && finish_empty) begin
        event_q.valid <= 1'b1;
        event_q.kind  <= PassExit;
        event_q.stamp <= exit_stamp_q;
      end else if (finish_step_q[FinishSteps-1]) begin
        event_q.valid <= 1'b1;
        event_q.kind  <= PassExit;
        event_q.stamp <= exit_stamp_q;
        if (before_q >= 0 && before_q < (before_t'(1) <<< BeforeOutWidth)) begin
          event_q.centre_valid  <= 1'b1;
          event_q.centre_before <= $unsigned(before_q[BeforeOutWidth-1:0]);
        end
      end
    end
  end

  if (TicksPerUnit != 10) begin : g_bad_step
    $error("qf_passage_chan: the centre step is %0d ticks, not 10", TicksPerUnit);
  end

  assign open_o  = open_q;
  assign event_o = event_q;

  // Show both comparisons to the self-test injector
  always_comb begin
    level_o = '0;
    level_o.valid = sample_valid_q;
    level_o.above_entry = sample_valid_q && above_entry_q;
    level_o.below_exit = sample_valid_q && below_exit_q;
  end

  // Decisions never meet the end of a centre computation
  a_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {entry_done, stop_now, exit_done, finish, finish_step_q[FinishSteps-1]}
  ));

  a_event_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) event_o.valid |=> !event_o.valid);

  // An entry always finds a live profile window
  a_window_at_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_done |-> window_q || window_start);

  a_level_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_o.valid |=> !level_o.valid);

  a_entry_when_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      event_o.valid && event_o.kind == PassEntry |-> open_q);

  a_divider_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) divide_start |-> !divide_busy);

  a_centre_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      finish_step_q[FinishSteps-1] |-> before_q >= 0);

  a_count_matches_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      divide_start |-> count_q > CountWidth'(exit_index_q));

endmodule
