// Test plan cover points

module qf_cover_points
  import qf_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input qf_status_t status_i,
    input logic       tvalid_i,
    input logic       tready_i
);

  // Encodings of the unit state enums, which are local to their modules
  localparam logic [3:0] VoteTrim = 4'd4;
  localparam logic [3:0] VoteDecide = 4'd7;
  localparam logic [1:0] GrantNone = 2'd0;
  localparam logic [1:0] PassageOpen = 2'd1;
  localparam logic [1:0] PassageStoppedWait = 2'd2;

  logic [NumChannels-1:0] framer_coast;
  logic [NumChannels-1:0] framer_ignored;
  logic [NumChannels-1:0] framer_two_errors;
  logic [NumChannels-1:0] framer_repeat;
  logic [NumChannels-1:0] carrier_lock_loss;
  logic [NumChannels-1:0] carrier_slip;
  logic [NumChannels-1:0] timing_lock_loss;
  logic [NumChannels-1:0] strobe_early;
  logic [NumChannels-1:0] stuck_bit;
  logic [NumChannels-1:0] frozen;
  logic [NumChannels-1:0] clipping;

  logic vote_decide;
  qf_chan_mask_t vote_valid;
  qf_chan_mask_t vote_invalid;
  logic invalid_pair;
  logic apply_held_q;

  // Collect the channel conditions
  for (genvar c = 0; c < NumChannels; c++) begin : g_chan
    assign framer_coast[c] = qf_top.g_chan[c].u_framer.capture_start &&
        qf_top.g_chan[c].u_framer.coast_start;
    assign framer_ignored[c] = qf_top.g_chan[c].u_framer.det_valid &&
        !qf_top.g_chan[c].u_framer.capture_q &&
        (qf_top.g_chan[c].u_framer.state_q == FrameHunt) && qf_top.g_chan[c].u_framer.sync_found &&
        qf_top.g_chan[c].u_framer.ignore_q && qf_top.g_chan[c].u_framer.at_expected;
    assign framer_two_errors[c] = qf_top.g_chan[c].u_framer.capture_start &&
        !qf_top.g_chan[c].u_framer.coast_start && (qf_top.g_chan[c].u_framer.det_errors == 6'd2);
    assign framer_repeat[c] = qf_top.g_chan[c].u_framer.finish_q &&
        qf_top.g_chan[c].u_framer.repeat_match;
    assign carrier_lock_loss[c] = status_i.cr[c].ev_lock_loss;
    assign carrier_slip[c] = status_i.cr[c].ev_slip;
    assign timing_lock_loss[c] = status_i.st[c].ev_lock_loss;
    assign strobe_early[c] = qf_top.g_chan[c].u_frontend.early;
    assign stuck_bit[c] = |status_i.fe[c].stuck_mask;
    assign frozen[c] = status_i.fe[c].frozen;
    assign clipping[c] = status_i.fe[c].clip_fault;
  end

  // Vote decision
  assign vote_decide = (qf_top.u_voter.state_q == VoteDecide);
  assign vote_valid = qf_top.u_voter.member_q & qf_top.u_voter.crc_ok;
  assign vote_invalid = qf_top.u_voter.member_q & ~qf_top.u_voter.crc_ok;
  assign invalid_pair = (vote_invalid[0] && vote_invalid[1] && qf_top.u_voter.equal[0]) ||
      (vote_invalid[0] && vote_invalid[2] && qf_top.u_voter.equal[1]) ||
      (vote_invalid[1] && vote_invalid[2] && qf_top.u_voter.equal[2]);

  // Remember an apply request that a passage held back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_held_q <= 1'b0;
    end else if (!qf_top.u_host.u_regs.pending_q) begin
      apply_held_q <= 1'b0;
    end else if (qf_top.u_host.u_regs.passage_active_i) begin
      apply_held_q <= 1'b1;
    end
  end

  // Voter
  c_vote_three_agree :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      vote_decide && qf_top.u_voter.accept && (qf_top.u_voter.agree == 3'b111));

  c_vote_two_agree :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      vote_decide && qf_top.u_voter.accept && ($countones(qf_top.u_voter.agree) == 2));

  c_vote_one_valid_rejected :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      vote_decide && !qf_top.u_voter.accept && ($countones(vote_valid) == 1));

  c_vote_invalid_majority_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      vote_decide && !qf_top.u_voter.accept && invalid_pair);

  c_vote_outlier_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (qf_top.u_voter.state_q == VoteTrim) &&
      |(qf_top.u_voter.joined & ~qf_top.u_voter.near_centre) &&
      |(qf_top.u_voter.joined & qf_top.u_voter.near_centre));

  c_vote_selftest_header :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      vote_decide && qf_top.u_voter.accept && qf_top.u_voter.selftest);

  // Framer
  c_framer_coasted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |framer_coast);

  c_framer_ignored_phase :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |framer_ignored);

  c_framer_sync_two_errors :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |framer_two_errors);

  c_framer_repeat_match :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |framer_repeat);

  // Record path and stream
  c_record_dropped_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) qf_top.u_host.u_builder.ev_drop_q);

  c_sources_together :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (qf_top.u_host.u_builder.grant_q == GrantNone) && qf_top.u_host.u_builder.vote_rec_i.valid &&
      qf_top.u_host.u_builder.pass_rec_i.valid);

  c_stream_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tvalid_i && !tready_i);

  // Registers
  c_apply_after_passage :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      qf_top.u_host.u_regs.apply_take && apply_held_q);

  c_pslverr_unmapped :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      qf_top.u_host.u_regs.access && qf_top.u_host.u_regs.pslverr_q &&
      !qf_top.u_host.u_regs.mapped);

  c_pslverr_read_only :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      qf_top.u_host.u_regs.access && qf_top.u_host.u_regs.pslverr_q &&
      qf_top.u_host.u_regs.mapped && qf_top.u_host.u_regs.pwrite_i);

  c_irq_clear_meets_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      |(qf_top.u_host.u_regs.irq_set & qf_top.u_host.u_regs.irq_clear));

  // Time base
  c_pps_missing :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      qf_top.u_timebase.u_discipline.stage_q[5] && qf_top.u_timebase.u_discipline.seeded_q &&
      qf_top.u_timebase.u_discipline.is_missing_q);

  c_pps_outlier :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      qf_top.u_timebase.u_discipline.stage_q[5] && qf_top.u_timebase.u_discipline.outlier);

  c_pps_reseed :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      qf_top.u_timebase.u_discipline.stage_q[5] && qf_top.u_timebase.u_discipline.reseed);

  c_pps_holdover :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      qf_top.u_timebase.u_discipline.holdover_entry);

  // Passage
  c_passage_stopped_exit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      qf_top.u_passage_fusion.request_exit &&
      (qf_top.u_passage_fusion.state_q == PassageStoppedWait));

  c_passage_one_profile :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      qf_top.u_passage_fusion.request_exit && (qf_top.u_passage_fusion.state_q == PassageOpen) &&
      ($countones(qf_top.u_passage_fusion.complete_q & qf_top.u_passage_fusion.entered_q) == 1));

  // Channel loops and ADC monitor
  c_carrier_lock_loss :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |carrier_lock_loss);

  c_carrier_slip :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |carrier_slip);

  c_timing_lock_loss :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |timing_lock_loss);

  c_adc_strobe_early :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |strobe_early);

  c_adc_stuck_bit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(|stuck_bit));

  c_adc_frozen :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(|frozen));

  c_adc_clipping :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(|clipping));

endmodule

bind qf_top qf_cover_points u_cover_points (
    .clk_i   (clk_i),
    .rst_ni  (rst_n),
    .status_i(status),
    .tvalid_i(tvalid_o),
    .tready_i(tready_i)
);
