// Carrier recovery

module qf_carrier_recovery #(
    parameter type cfg_t = qf_pkg::qf_cr_cfg_t,
    parameter type iq_t = qf_pkg::qf_iq_t,
    parameter type ref_t = qf_pkg::qf_ref_iq_t,
    parameter type status_t = qf_pkg::qf_cr_status_t
) (
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    restart_i,
    input  cfg_t    cfg_i,
    input  iq_t     iq_i,
    input  logic    bit_strobe_i,
    input  logic    bit_lock_i,
    output ref_t    ref_o,
    output status_t status_o
);

  import qf_pkg::*;

  localparam int unsigned AngleWidth = 20;
  localparam int unsigned Iterations = 16;
  localparam int unsigned RefWidth = 16;
  localparam int unsigned SumWidth = IqWidth + 1;
  localparam int unsigned SquareWidth = 2 * IqWidth + 1;
  localparam int unsigned DetectWidth = SquareWidth + 1;
  localparam int unsigned FractionBits = 2;
  localparam int unsigned RotateWidth = IqWidth + 2 + FractionBits;
  localparam int unsigned GainWidth = 17;
  localparam int unsigned GainShift = 16 + FractionBits;
  localparam int unsigned ProductWidth = RotateWidth + GainWidth;
  localparam int unsigned RoundWidth = ProductWidth - GainShift;
  localparam logic signed [ProductWidth-1:0] RoundHalf = ProductWidth'(1) <<< (GainShift - 1);
  localparam logic [GainWidth-1:0] InverseGain = 17'd39797;
  localparam logic signed [IqWidth-1:0] IqMax = $signed({1'b0, {(IqWidth - 1) {1'b1}}});
  localparam logic signed [IqWidth-1:0] IqMin = $signed({1'b1, {(IqWidth - 1) {1'b0}}});
  localparam logic signed [AngleWidth-1:0] HalfTurn = $signed({1'b1, {(AngleWidth - 1) {1'b0}}});

  logic                           capture_valid_q;
  logic signed [     IqWidth-1:0] sample_i_q;
  logic signed [     IqWidth-1:0] sample_q_q;
  logic        [    RefWidth-1:0] ref_phase_q;
  logic        [  AngleWidth-1:0] doubled_phase_q;

  logic signed [    SumWidth-1:0] sum;
  logic signed [    SumWidth-1:0] difference;
  logic                           fold;
  logic                           sum_valid_q;
  logic signed [    SumWidth-1:0] sum_q;
  logic signed [    SumWidth-1:0] factor_re_q;
  logic signed [    SumWidth-1:0] factor_im_q;
  logic                           fold_q;
  logic                           square_valid_q;
  logic signed [ SquareWidth-1:0] square_re_q;
  logic signed [ SquareWidth-1:0] square_im_q;
  logic signed [  AngleWidth-1:0] detect_angle_q;

  logic                           detect_done;
  logic signed [  AngleWidth-1:0] doubled_error;
  logic                           restart_q;
  logic                           discard_q;
  logic                           error_valid;
  logic                           rotate_done;
  logic signed [ RotateWidth-1:0] rotate_x;
  logic signed [ RotateWidth-1:0] rotate_y;

  logic                           product_valid_q;
  logic signed [ProductWidth-1:0] product_i_q;
  logic signed [ProductWidth-1:0] product_q_q;
  logic                           round_valid_q;
  // Rounding drops the low product bits.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ProductWidth-1:0] round_sum_i;
  logic signed [ProductWidth-1:0] round_sum_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [  RoundWidth-1:0] round_i_q;
  logic signed [  RoundWidth-1:0] round_q_q;
  logic                           out_valid_q;
  logic signed [     IqWidth-1:0] out_i_q;
  logic signed [     IqWidth-1:0] out_q_q;
  logic        [    RefWidth-1:0] out_phase_q;

  logic        [    AngleWidth:0] nco_phase;
  logic signed [            31:0] nco_freq;
  logic                           loop_busy;
  logic                           lock;
  logic                           tracking;
  logic        [             4:0] kp_shift;
  logic        [             4:0] ki_shift;

  // Capture the sample with the reference phase in force
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q <= 1'b0;
    end else begin
      capture_valid_q <= iq_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (iq_i.valid) begin
      sample_i_q <= iq_i.i;
      sample_q_q <= iq_i.q;
      ref_phase_q <= nco_phase[AngleWidth-:RefWidth];
      doubled_phase_q <= nco_phase[AngleWidth-1:0];
    end
  end

  // Square the sample as (i + q)(i - q) + j 2iq
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_valid_q <= 1'b0;
      square_valid_q <= 1'b0;
    end else begin
      sum_valid_q <= capture_valid_q;
      square_valid_q <= sum_valid_q;
    end
  end

  // Fold z^2 into the right half plane by negating one factor of each product
  // The detector's CORDIC then loads its start vector without a negation, which missed timing
  // behind the wide fan-out of its start. z^2 has a negative real part exactly when the two sums
  // differ in sign and neither is zero.
  assign sum = SumWidth'(sample_i_q) + SumWidth'(sample_q_q);
  assign difference = SumWidth'(sample_i_q) - SumWidth'(sample_q_q);
  assign fold = (sum[SumWidth-1] != difference[SumWidth-1]) && sum != '0 && difference != '0;

  always_ff @(posedge clk_i) begin
    if (capture_valid_q) begin
      sum_q <= sum;
      factor_re_q <= fold ? SumWidth'(sample_q_q) - SumWidth'(sample_i_q) : difference;
      factor_im_q <= fold ? -SumWidth'(sample_q_q) : SumWidth'(sample_q_q);
      fold_q <= fold;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sum_valid_q) begin
      square_re_q <= SquareWidth'(sum_q * factor_re_q);
      square_im_q <= SquareWidth'(sample_i_q * factor_im_q) <<< 1;
      detect_angle_q <= -$signed(doubled_phase_q) + (fold_q ? HalfTurn : '0);
    end
  end

  // Measure the angle of z^2 against the doubled reference
  // The detector needs only the angle and the derotator only the vector, so their other outputs stay open.
  /* verilator lint_off PINCONNECTEMPTY */
  qf_cr_cordic #(
      .Width     (DetectWidth),
      .AngleWidth(AngleWidth),
      .Iterations(Iterations),
      .Vectoring (1'b1),
      .FoldStart (1'b0)
  ) u_detect (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(square_valid_q),
      .x_i    (DetectWidth'(square_re_q)),
      .y_i    (DetectWidth'(square_im_q)),
      .angle_i(detect_angle_q),
      .done_o (detect_done),
      .x_o    (),
      .y_o    (),
      .angle_o(doubled_error)
  );

  // Register the restart, which clears state in all three blocks
  // The clears act one cycle later so that the port drives two flops and not the whole fan-out.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_q <= 1'b0;
    end else begin
      restart_q <= restart_i;
    end
  end

  // Keep errors of samples from before a restart out of the loop and the lock detector
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q <= 1'b0;
    end else if (restart_i) begin
      discard_q <= 1'b1;
    end else if (iq_i.valid) begin
      discard_q <= 1'b0;
    end
  end

  assign error_valid = detect_done && !discard_q;

  // Steer the NCO
  assign kp_shift = tracking ? cfg_i.kp_trk_shift : cfg_i.kp_acq_shift;
  assign ki_shift = tracking ? cfg_i.ki_trk_shift : cfg_i.ki_acq_shift;

  qf_cr_loop #(
      .ErrorWidth(AngleWidth)
  ) u_loop (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .restart_i    (restart_q),
      .kp_shift_i   (kp_shift),
      .ki_shift_i   (ki_shift),
      .freq_clamp_i (cfg_i.freq_clamp),
      .error_valid_i(error_valid),
      .error_i      (doubled_error),
      .phase_o      (nco_phase),
      .freq_o       (nco_freq),
      .busy_o       (loop_busy)
  );

  qf_cr_lock #(
      .ErrorWidth(AngleWidth)
  ) u_lock (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .restart_i          (restart_q),
      .lock_window_log2_i (cfg_i.lock_window_log2),
      .lock_enter_thresh_i(cfg_i.lock_enter_thresh),
      .lock_exit_thresh_i (cfg_i.lock_exit_thresh),
      .lock_enter_hold_i  (cfg_i.lock_enter_hold),
      .lock_exit_hold_i   (cfg_i.lock_exit_hold),
      .gear_hold_i        (cfg_i.gear_hold),
      .error_valid_i      (error_valid),
      .error_i            (doubled_error),
      .lock_o             (lock),
      .tracking_o         (tracking),
      .lock_metric_o      (status_o.lock_metric),
      .lock_loss_count_o  (status_o.lock_loss_count),
      .ev_lock_loss_o     (status_o.ev_lock_loss)
  );

  // Derotate the sample by the halved reference
  qf_cr_cordic #(
      .Width     (RotateWidth),
      .AngleWidth(AngleWidth),
      .Iterations(Iterations),
      .Vectoring (1'b0),
      .FoldStart (1'b1)
  ) u_derotate (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(capture_valid_q),
      .x_i    (RotateWidth'(sample_i_q) <<< FractionBits),
      .y_i    (RotateWidth'(sample_q_q) <<< FractionBits),
      .angle_i(-$signed({ref_phase_q, {(AngleWidth - RefWidth) {1'b0}}})),
      .done_o (rotate_done),
      .x_o    (rotate_x),
      .y_o    (rotate_y),
      .angle_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Remove the CORDIC gain, then round and saturate
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= 1'b0;
      round_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      product_valid_q <= rotate_done;
      round_valid_q <= product_valid_q;
      out_valid_q <= round_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rotate_done) begin
      product_i_q <= rotate_x * $signed({1'b0, InverseGain});
      product_q_q <= rotate_y * $signed({1'b0, InverseGain});
    end
  end

  assign round_sum_i = product_i_q + RoundHalf;
  assign round_sum_q = product_q_q + RoundHalf;

  always_ff @(posedge clk_i) begin
    if (product_valid_q) begin
      round_i_q <= $signed(round_sum_i[ProductWidth-1:GainShift]);
      round_q_q <= $signed(round_sum_q[ProductWidth-1:GainShift]);
    end
  end

  function automatic logic signed [IqWidth-1:0] saturate(input logic signed [RoundWidth-1:0] value);
    if (value > RoundWidth'(IqMax)) begin
      return IqMax;
    end else if (value < RoundWidth'(IqMin)) begin
      return IqMin;
    end
    return IqWidth'(value);
  endfunction

  always_ff @(posedge clk_i) begin
    if (round_valid_q) begin
      out_i_q <= saturate(round_i_q);
      out_q_q <= saturate(round_q_q);
    end
  end

  // Carry the phase used for the sample to the output
  always_ff @(posedge clk_i) begin
    if (rotate_done) begin
      out_phase_q <= ref_phase_q;
    end
  end

  // Look for slips in the derotated output, bit by bit
  qf_cr_slip #(
      .SampleWidth(IqWidth),
      .ErrorWidth (AngleWidth)
  ) u_slip (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .restart_i     (restart_q),
      .window_log2_i (cfg_i.slip_window_log2),
      .thresh_i      (cfg_i.slip_thresh),
      .snr_floor_i   (cfg_i.slip_snr_floor),
      .tracking_i    (tracking),
      .bit_lock_i    (bit_lock_i),
      .bit_strobe_i  (bit_strobe_i),
      .sample_valid_i(out_valid_q),
      .sample_i_i    (out_i_q),
      .sample_q_i    (out_q_q),
      .error_valid_i (detect_done),
      .error_i       (doubled_error),
      .slip_count_o  (status_o.slip_count),
      .ev_slip_o     (status_o.ev_slip)
  );

  assign ref_o.valid = out_valid_q;
  assign ref_o.i = out_i_q;
  assign ref_o.q = out_q_q;
  assign ref_o.phase = out_phase_q;

  assign status_o.lock = lock;
  assign status_o.tracking = tracking;
  assign status_o.freq_estimate = $unsigned(nco_freq);

  // Fixed latency and sample spacing
  if (LatCarrier >= CyclesPerIqSample || LatCarrier != 4 + Iterations + 1) begin : g_bad_latency
    $error("LatCarrier does not match the carrier recovery pipeline");
  end

  // Track the expected outputs and the sample gap
  localparam int unsigned GapLimit = CyclesPerIqSample - 1;
  localparam int unsigned GapWidth = $clog2(GapLimit + 2);

  logic [LatCarrier-1:0] expect_q;
  logic [  GapWidth-1:0] sample_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_q <= '0;
      sample_gap_q <= GapWidth'(GapLimit + 1);
    end else begin
      expect_q <= {expect_q[LatCarrier-2:0], iq_i.valid};
      if (iq_i.valid) begin
        sample_gap_q <= GapWidth'(1);
      end else if (sample_gap_q <= GapWidth'(GapLimit)) begin
        sample_gap_q <= sample_gap_q + 1'b1;
      end
    end
  end

  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) expect_q[LatCarrier-1] |-> ref_o.valid);

  // The long $past costs only simulation speed.
  /* verilator lint_off TICKCOUNT */
  a_no_spurious :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ref_o.valid |-> $past(
      iq_i.valid, LatCarrier
  ));
  /* verilator lint_on TICKCOUNT */

  a_sample_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      iq_i.valid |-> sample_gap_q > GapWidth'(GapLimit));

  // A restart leaves no update of an earlier sample to land after it
  a_restart_drains :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restart_q |=> !loop_busy);

  a_loop_done_before_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) iq_i.valid |-> !loop_busy && !detect_done);

endmodule
