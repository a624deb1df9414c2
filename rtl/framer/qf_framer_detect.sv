// Differential detector and sync correlator

module qf_framer_detect #(
    parameter type bit_t = qf_pkg::qf_bit_t
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    restart_i,
    input  bit_t                    bit_i,
    output logic                    bit_valid_o,
    output logic                    hard_o,
    output logic             [15:0] magnitude_o,
    output logic             [ 5:0] sync_errors_o,
    output logic                    window_full_o,
    output logic             [20:0] window_sum_o,
    output qf_pkg::qf_time_t        first_stamp_o,
    output logic                    first_locked_o,
    output logic                    locked_o,
    output logic             [ 5:0] run_ones_o,
    output logic                    run_whole_o
);

  import qf_pkg::*;

  localparam int unsigned Stages = 5;
  localparam int unsigned RingWords = SyncBits;
  localparam int unsigned RingAddrWidth = $clog2(RingWords);
  localparam int unsigned MagnitudeWidth = 16;
  localparam int unsigned RingWidth = MagnitudeWidth + 1 + TimeWidth;
  localparam int unsigned SumWidth = 21;
  localparam int unsigned Groups = SyncBits / 8;

  logic        [            Stages:1]      stage_q;
  logic        [  MagnitudeWidth-1:0]      current_magnitude_q;
  logic                                    current_sign_q;
  qf_time_t                                current_stamp_q;
  logic                                    current_locked_q;
  logic        [  MagnitudeWidth-1:0]      previous_magnitude_q;
  logic                                    previous_sign_q;
  logic        [2*MagnitudeWidth-1:0]      product_q;
  logic                                    negative_q;
  logic        [  MagnitudeWidth-1:0]      magnitude_q;
  logic                                    hard_q;
  logic        [   RingAddrWidth-1:0]      ring_index_q;
  logic        [     RingAddrWidth:0]      bits_seen_q;
  logic        [        SyncBits-1:0]      window_q;
  logic signed [  MagnitudeWidth+1:0]      delta_q;
  logic        [        SumWidth-1:0]      window_sum_q;
  logic        [  MagnitudeWidth-1:0]      oldest_magnitude_q;
  qf_time_t                                oldest_stamp_q;
  logic                                    oldest_locked_q;
  logic        [          Groups-1:0][3:0] partial_q;
  logic        [                 5:0]      errors_q;
  logic        [        SyncBits-1:0]      locked_window_q;
  logic        [        SyncBits-1:0]      run_hard_q;
  logic                                    run_whole_q;
  logic        [          Groups-1:0][3:0] run_partial_q;
  logic        [                 5:0]      run_ones_q;
  logic                                    window_full_q;
  logic                                    window_full_d;
  logic                                    out_valid_q;

  logic        [       RingWidth-1:0]      ring_read_data;
  logic        [        SyncBits-1:0]      mismatch;
  logic        [  MagnitudeWidth-1:0]      level_magnitude;
  logic        [        SyncBits-1:0]      run_mask;

  // Stage valids
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[Stages-1:1], bit_i.valid};
    end
  end

  // Take the magnitude and sign of the soft bit
  assign level_magnitude = bit_i.level[SoftWidth-1] ? MagnitudeWidth'(-bit_i.level) :
      MagnitudeWidth'(bit_i.level);

  always_ff @(posedge clk_i) begin
    if (bit_i.valid) begin
      current_magnitude_q <= level_magnitude;
      current_sign_q <= bit_i.level[SoftWidth-1];
      current_stamp_q <= bit_i.stamp;
      current_locked_q <= bit_i.locked;
    end
  end

  // Multiply by the previous soft bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_magnitude_q <= '0;
      previous_sign_q <= 1'b0;
    end else if (restart_i) begin
      previous_magnitude_q <= '0;
      previous_sign_q <= 1'b0;
    end else if (stage_q[1]) begin
      previous_magnitude_q <= current_magnitude_q;
      previous_sign_q <= current_sign_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q[1]) begin
      product_q  <= current_magnitude_q * previous_magnitude_q;
      negative_q <= current_sign_q ^ previous_sign_q;
    end
  end

  // Decide the hard bit and scale the magnitude to 16 bits
  always_ff @(posedge clk_i) begin
    if (stage_q[2]) begin
      magnitude_q <= product_q[30:15];
      hard_q <= negative_q && (product_q != '0);
    end
  end

  // Ring of magnitudes, lock flags and stamps, oldest entry read one ahead of the write
  qf_ram_2p #(
      .Words(RingWords),
      .Width(RingWidth)
  ) u_ring (
      .clk_i       (clk_i),
      .write_i     (stage_q[3]),
      .write_addr_i(ring_index_q),
      .write_data_i({magnitude_q, current_locked_q, current_stamp_q}),
      .read_i      (stage_q[3]),
      .read_addr_i (ring_index_q + 1'b1),
      .read_data_o (ring_read_data)
  );

  // Count bits since reset up to one full window
  assign window_full_d = (bits_seen_q == (RingAddrWidth + 1)'(RingWords));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_index_q <= '0;
      bits_seen_q <= '0;
      window_q <= '0;
      locked_window_q <= '0;
      window_full_q <= 1'b0;
    end else if (restart_i) begin
      bits_seen_q   <= '0;
      window_full_q <= 1'b0;
    end else if (stage_q[3]) begin
      ring_index_q <= ring_index_q + 1'b1;
      if (!window_full_d) begin
        bits_seen_q <= bits_seen_q + 1'b1;
      end
      window_q <= {window_q[SyncBits-2:0], hard_q};
      locked_window_q <= {locked_window_q[SyncBits-2:0], current_locked_q};
      window_full_q <= window_full_d;
    end
  end

  // Slide the magnitude sum over the window
  always_ff @(posedge clk_i) begin
    if (stage_q[3]) begin
      delta_q <= $signed({2'b00, magnitude_q}) -
          $signed({2'b00, window_full_d ? oldest_magnitude_q : MagnitudeWidth'(0)});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_sum_q <= '0;
    end else if (restart_i) begin
      window_sum_q <= '0;
    end else if (stage_q[4]) begin
      window_sum_q <= window_sum_q + SumWidth'(delta_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q[4]) begin
      oldest_magnitude_q <= ring_read_data[RingWidth-1-:MagnitudeWidth];
      oldest_locked_q <= ring_read_data[TimeWidth];
      oldest_stamp_q <= ring_read_data[TimeWidth-1:0];
    end
  end

  // Count sync word errors in two steps
  assign mismatch = window_q ^ SyncWord;

  always_ff @(posedge clk_i) begin
    if (stage_q[4]) begin
      for (int g = 0; g < Groups; g++) begin
        partial_q[g] <= 4'($countones(mismatch[g*8+:8]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q[5]) begin
      errors_q <= 6'(partial_q[0]) + 6'(partial_q[1]) + 6'(partial_q[2]) + 6'(partial_q[3]);
    end
  end

  // Mark the window bits before its first unlocked bit, oldest first
  always_comb begin
    run_mask[SyncBits-1] = locked_window_q[SyncBits-1];
    for (int b = SyncBits - 2; b >= 0; b--) begin
      run_mask[b] = run_mask[b+1] && locked_window_q[b];
    end
  end

  // Count the hard 1s of that locked run in three steps
  always_ff @(posedge clk_i) begin
    if (stage_q[4]) begin
      run_hard_q  <= window_q & run_mask;
      run_whole_q <= run_mask[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_q[5]) begin
      for (int g = 0; g < Groups; g++) begin
        run_partial_q[g] <= 4'($countones(run_hard_q[g*8+:8]));
      end
    end
  end

  // Add the groups in the cycle of the bit output, so the sum is ready one cycle after it. The
  // framer reads it only in the cycle after a capture starts.
  always_ff @(posedge clk_i) begin
    if (out_valid_q) begin
      run_ones_q <= 6'(run_partial_q[0]) + 6'(run_partial_q[1]) + 6'(run_partial_q[2]) +
          6'(run_partial_q[3]);
    end
  end

  // Outputs follow the last stage by one cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= stage_q[5];
    end
  end

  assign bit_valid_o = out_valid_q;
  assign hard_o = hard_q;
  assign magnitude_o = magnitude_q;
  assign sync_errors_o = errors_q;
  assign window_full_o = window_full_q;
  assign window_sum_o = window_sum_q;
  assign first_stamp_o = oldest_stamp_q;
  assign first_locked_o = oldest_locked_q;
  assign locked_o = current_locked_q;
  assign run_ones_o = run_ones_q;
  assign run_whole_o = run_whole_q;

  // Bits must leave the pipeline before the next one enters
  a_restart_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restart_i |-> (stage_q == '0));

  a_bit_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bit_i.valid |-> (stage_q == '0));

endmodule
