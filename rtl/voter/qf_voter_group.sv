// Vote group collection and bank holds

module qf_voter_group #(
    parameter type done_t = qf_pkg::qf_frame_done_t,
    parameter int unsigned WindowWidth = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [WindowWidth-1:0] window_cycles_i,
    input qf_pkg::qf_chan_mask_t chan_enable_i,
    input qf_pkg::qf_chan_mask_t chan_healthy_i,
    input logic selftest_active_i,
    input done_t [qf_pkg::NumChannels-1:0] done_i,
    input logic collect_i,
    input logic release_i,
    output logic open_o,
    output logic close_o,
    output qf_pkg::qf_chan_mask_t lost_o,
    output qf_pkg::qf_chan_mask_t joined_o,
    output qf_pkg::qf_chan_mask_t eligible_o,
    output logic active_at_open_o,
    output logic [qf_pkg::NumChannels-1:0][qf_pkg::NumBanks-1:0] hold_o,
    output logic [qf_pkg::NumChannels-1:0][qf_pkg::BankWidth-1:0] bank_o,
    output qf_pkg::qf_chan_mask_t crc_ok_o,
    output qf_pkg::qf_chan_mask_t repeat_o,
    output logic [qf_pkg::NumChannels-1:0][qf_pkg::CombDepthWidth-1:0] depth_o,
    output logic [qf_pkg::NumChannels-1:0][1:0] sync_errors_o,
    output logic [qf_pkg::NumChannels-1:0][15:0] quality_o,
    output qf_pkg::qf_time_t [qf_pkg::NumChannels-1:0] stamp_o,
    output qf_pkg::qf_chan_mask_t stamp_locked_o,
    output qf_pkg::qf_chan_mask_t stamp_held_o
);

  import qf_pkg::*;

  logic          [WindowWidth-1:0]                     elapsed_q;
  qf_chan_mask_t                                       joined_q;
  qf_chan_mask_t                                       eligible_q;
  logic                                                active_at_open_q;
  logic          [NumChannels-1:0][      NumBanks-1:0] hold_q;
  logic          [NumChannels-1:0][     BankWidth-1:0] bank_q;
  qf_chan_mask_t                                       crc_ok_q;
  qf_chan_mask_t                                       repeat_q;
  logic          [NumChannels-1:0][CombDepthWidth-1:0] depth_q;
  logic          [NumChannels-1:0][               1:0] sync_errors_q;
  logic          [NumChannels-1:0][              15:0] quality_q;
  qf_time_t      [NumChannels-1:0]                     stamp_q;
  qf_chan_mask_t                                       stamp_locked_q;
  qf_chan_mask_t                                       stamp_held_q;

  qf_chan_mask_t                                       eligible;
  qf_chan_mask_t                                       arrivals;
  qf_chan_mask_t                                       joined_next;
  logic                                                empty;
  logic                                                window_closed;

  // Join completions from eligible channels that are not yet in the group
  assign eligible = chan_enable_i & chan_healthy_i;
  assign empty = (joined_q == '0);

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      arrivals[c] = done_i[c].valid && eligible[c] && !joined_q[c] && collect_i;
      lost_o[c]   = done_i[c].valid && eligible[c] && !arrivals[c];
    end
  end

  // Close when every eligible channel has joined or the window runs out
  assign joined_next = joined_q | arrivals;
  assign window_closed = empty ? (window_cycles_i <= WindowWidth'(1)) :
      ({1'b0, elapsed_q} + (WindowWidth + 1)'(1) >= {1'b0, window_cycles_i});

  assign open_o = empty && (arrivals != '0);
  assign close_o = collect_i && (joined_next != '0) &&
      ((eligible & ~joined_next) == '0 || window_closed);

  // Track the open group and hold the bank of each joining channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_q <= '0;
      joined_q <= '0;
      eligible_q <= '0;
      active_at_open_q <= 1'b0;
      hold_q <= '0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (arrivals[c]) begin
          hold_q[c] <= NumBanks'(1) << done_i[c].bank;
        end
      end
      if (collect_i) begin
        joined_q <= joined_next;
        if (!empty) begin
          elapsed_q <= elapsed_q + WindowWidth'(1);
        end else if (open_o) begin
          eligible_q <= eligible;
          active_at_open_q <= selftest_active_i;
          elapsed_q <= WindowWidth'(1);
        end
      end
      if (release_i) begin
        hold_q   <= '0;
        joined_q <= '0;
      end
    end
  end

  // Capture each completion as it joins
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumChannels; c++) begin
      if (arrivals[c]) begin
        stamp_q[c] <= done_i[c].stamp;
        stamp_locked_q[c] <= done_i[c].stamp_locked;
        stamp_held_q[c] <= done_i[c].stamp_held;
        bank_q[c] <= done_i[c].bank;
        crc_ok_q[c] <= done_i[c].crc_ok;
        repeat_q[c] <= done_i[c].repeat_match;
        depth_q[c] <= done_i[c].depth;
        sync_errors_q[c] <= done_i[c].sync_errors;
        quality_q[c] <= done_i[c].quality;
      end
    end
  end

  assign joined_o = joined_q;
  assign eligible_o = eligible_q;
  assign active_at_open_o = active_at_open_q;
  assign hold_o = hold_q;
  assign bank_o = bank_q;
  assign crc_ok_o = crc_ok_q;
  assign repeat_o = repeat_q;
  assign depth_o = depth_q;
  assign sync_errors_o = sync_errors_q;
  assign quality_o = quality_q;
  assign stamp_o = stamp_q;
  assign stamp_locked_o = stamp_locked_q;
  assign stamp_held_o = stamp_held_q;

  // A channel holds one bank at most, and exactly while it is in the group
  for (genvar c = 0; c < NumChannels; c++) begin : g_hold_check
    a_one_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(hold_o[c]) <= 1);

    a_hold_joined :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (hold_o[c] != '0) == joined_o[c]);
  end

  // A framer delivers a depth of 1 for a single copy and up to the combiner's limit otherwise
  for (genvar c = 0; c < NumChannels; c++) begin : g_depth_check
    a_depth_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        done_i[c].valid |-> done_i[c].depth >= CombDepthWidth'(1) &&
        done_i[c].depth <= CombDepthWidth'(CombMaxDepth));
  end

  // A release comes only once the group has closed
  a_release_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> !collect_i);

endmodule
