// Channel aligner and voter

module qf_voter #(
    parameter type cfg_t = qf_pkg::qf_vote_cfg_t,
    parameter type odo_t = qf_pkg::qf_odo_t,
    parameter type done_t = qf_pkg::qf_frame_done_t,
    parameter type read_t = qf_pkg::qf_bank_read_t,
    parameter type rec_t = qf_pkg::qf_rec_word_t,
    parameter type expect_read_t = qf_pkg::qf_expect_read_t,
    parameter type result_t = qf_pkg::qf_vote_result_t,
    parameter type status_t = qf_pkg::qf_vote_status_t
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input qf_pkg::qf_chan_mask_t chan_enable_i,
    input qf_pkg::qf_chan_mask_t chan_healthy_i,
    input logic selftest_active_i,
    input odo_t odo_i,
    input done_t [qf_pkg::NumChannels-1:0] done_i,
    output logic [qf_pkg::NumChannels-1:0][qf_pkg::NumBanks-1:0] hold_o,
    output read_t [qf_pkg::NumChannels-1:0] read_o,
    input logic [qf_pkg::NumChannels-1:0][qf_pkg::WordWidth-1:0] read_data_i,
    output expect_read_t expect_read_o,
    input logic [qf_pkg::WordWidth-1:0] expect_data_i,
    output rec_t rec_o,
    input logic rec_ready_i,
    output result_t result_o,
    output status_t status_o
);

  import qf_pkg::*;

  typedef enum logic [3:0] {
    VoteIdle,
    VoteCollect,
    VoteCentre,
    VoteSpread,
    VoteTrim,
    VoteRead,
    VoteDrain,
    VoteDecide,
    VoteFuse,
    VoteRecord
  } vote_state_e;

  localparam int unsigned CountWidth = 16;
  localparam int unsigned WindowWidth = $bits(cfg_i.window_cycles);
  localparam int unsigned ToleranceWidth = $bits(cfg_i.join_tolerance);
  localparam int unsigned DisagreeWidth = 11;
  localparam int unsigned VoteCycleLimit = 4500;
  localparam int unsigned HalfWidth = TimeWidth / 2;
  localparam logic [BankWordAddrWidth-1:0] CrcWord = BankWordAddrWidth'(BankWords - 1);

  vote_state_e                                               state_q;
  qf_chan_mask_t                                             member_q;
  qf_chan_mask_t                                             outlier_q;
  qf_chan_mask_t                                             voting_q;
  logic                                                      conflict_q;
  qf_chan_mask_t                                             agree_q;
  qf_chan_mask_t                                             fuse_q;
  qf_chan_mask_t                                             stamp_apart_q;
  logic                                                      stamp_untrusted_q;
  qf_time_t                                                  centre_q;
  qf_time_t      [      NumChannels-1:0]                     above_q;
  qf_time_t      [      NumChannels-1:0]                     below_q;
  logic          [      NumChannels-1:0]                     above_borrow_q;
  logic          [      NumChannels-1:0]                     below_borrow_q;
  logic          [BankWordAddrWidth-1:0]                     read_word_q;
  logic                                                      read_issue_q;
  logic          [BankWordAddrWidth-1:0]                     arrive_word_q;
  logic          [      NumChannels-1:0][    HeaderBits-1:0] header_q;
  logic          [      NumChannels-1:0][       CrcBits-1:0] crc_word_q;
  logic                                                      source_q;
  qf_rec_type_e                                              rec_type_q;
  logic                                                      outside_q;
  qf_time_t                                                  fused_q;
  odo_t                                                      odo_q;
  logic                                                      centre_start_q;
  logic                                                      stamps_start_q;
  logic          [       CountWidth-1:0]                     accepted_count_q;
  logic          [       CountWidth-1:0]                     rejected_count_q;
  logic          [       CountWidth-1:0]                     selftest_count_q;
  logic          [       CountWidth-1:0]                     outlier_count_q;
  logic          [      NumChannels-1:0][    CountWidth-1:0] disagree_count_q;
  logic          [       CountWidth-1:0]                     lost_count_q;
  logic          [       CountWidth-1:0]                     stamp_apart_count_q;
  logic          [       CountWidth-1:0]                     stamp_untrusted_count_q;
  logic                                                      ev_reject_q;
  logic                                                      ev_outside_q;
  result_t                                                   result_q;

  logic                                                      group_collect;
  logic                                                      group_release;
  logic                                                      group_open;
  logic                                                      group_close;
  qf_chan_mask_t                                             lost;
  qf_chan_mask_t                                             joined;
  qf_chan_mask_t                                             eligible_at_open;
  logic                                                      active_at_open;
  logic          [      NumChannels-1:0][     BankWidth-1:0] bank;
  qf_chan_mask_t                                             crc_ok;
  qf_chan_mask_t                                             repeat_match;
  logic          [      NumChannels-1:0][CombDepthWidth-1:0] depth;
  logic          [      NumChannels-1:0][               1:0] sync_errors;
  logic          [      NumChannels-1:0][              15:0] quality;
  qf_time_t      [      NumChannels-1:0]                     stamp;
  qf_chan_mask_t                                             stamp_locked;
  qf_chan_mask_t                                             stamp_held;
  qf_chan_mask_t                                             centre_mask;
  logic                                                      centre_valid;
  qf_time_t                                                  centre;
  qf_time_t      [      NumChannels-1:0]                     centre_stamps;
  qf_chan_mask_t                                             near_centre;
  logic                                                      compare_clear;
  logic                                                      compare_busy;
  logic          [                  2:0]                     equal;
  qf_chan_mask_t                                             expect_equal;
  result_t                                                   decision;
  logic          [      NumChannels-1:0][ DisagreeWidth-1:0] disagree;
  qf_chan_mask_t                                             combined;
  qf_chan_mask_t                                             valid_member;
  qf_chan_mask_t                                             valid_single;
  qf_chan_mask_t                                             valid_combined;
  logic                                                      mixed01;
  logic                                                      mixed02;
  logic                                                      mixed12;
  logic                                                      conflict;
  logic                                                      pair01;
  logic                                                      pair02;
  logic                                                      pair12;
  logic                                                      accept;
  logic                                                      source;
  qf_chan_mask_t                                             agree;
  logic                                                      stamps_valid;
  qf_chan_mask_t                                             stamp_apart;
  logic                                                      stamp_untrusted;
  qf_chan_mask_t                                             stamp_fuse;
  qf_chan_mask_t                                             joined_prelock;
  logic                                                      selftest;
  logic                                                      record_start;
  logic                                                      record_active;
  logic                                                      record_read;
  logic          [BankWordAddrWidth-1:0]                     record_word;
  logic                                                      record_end;

  // Collect the group and hold the banks of its channels
  assign group_collect = (state_q == VoteIdle || state_q == VoteCollect);
  assign group_release = (state_q == VoteDecide && !accept) || record_end;

  qf_voter_group #(
      .done_t     (done_t),
      .WindowWidth(WindowWidth)
  ) u_group (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .window_cycles_i  (cfg_i.window_cycles),
      .chan_enable_i    (chan_enable_i),
      .chan_healthy_i   (chan_healthy_i),
      .selftest_active_i(selftest_active_i),
      .done_i           (done_i),
      .collect_i        (group_collect),
      .release_i        (group_release),
      .open_o           (group_open),
      .close_o          (group_close),
      .lost_o           (lost),
      .joined_o         (joined),
      .eligible_o       (eligible_at_open),
      .active_at_open_o (active_at_open),
      .hold_o           (hold_o),
      .bank_o           (bank),
      .crc_ok_o         (crc_ok),
      .repeat_o         (repeat_match),
      .depth_o          (depth),
      .sync_errors_o    (sync_errors),
      .quality_o        (quality),
      .stamp_o          (stamp),
      .stamp_locked_o   (stamp_locked),
      .stamp_held_o     (stamp_held)
  );

  // Centre of the joined stamps, later of the agreeing ones
  assign centre_mask = (state_q == VoteFuse) ? fuse_q : joined;

  qf_voter_centre u_centre (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (centre_start_q),
      .mask_i  (centre_mask),
      .stamps_i(stamp),
      .valid_o (centre_valid),
      .centre_o(centre),
      .stamps_o(centre_stamps)
  );

  // Members lie within the join tolerance of the centre
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      near_centre[c] = (above_q[c][TimeWidth-1:ToleranceWidth] == '0 &&
          above_q[c][ToleranceWidth-1:0] <= cfg_i.join_tolerance) ||
          (below_q[c][TimeWidth-1:ToleranceWidth] == '0 &&
          below_q[c][ToleranceWidth-1:0] <= cfg_i.join_tolerance);
    end
  end

  // Majority, equality and disagreement of the first pass
  assign compare_clear = (state_q == VoteTrim);

  qf_voter_compare u_compare (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (compare_clear),
      .valid_i       (read_issue_q),
      .member_i      (member_q),
      .data_i        (read_data_i),
      .expect_i      (expect_data_i),
      .busy_o        (compare_busy),
      .equal_o       (equal),
      .expect_equal_o(expect_equal),
      .disagree_o    (disagree)
  );

  // Mark the copies combined from two or more repeats
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      combined[c] = joined[c] && (depth[c] >= CombDepthWidth'(2));
    end
  end

  // Find a CRC-valid single copy that differs from a CRC-valid combined one
  assign valid_member = member_q & crc_ok;
  assign valid_single = valid_member & ~combined;
  assign valid_combined = valid_member & combined;
  assign mixed01 = (valid_single[0] && valid_combined[1]) || (valid_combined[0] && valid_single[1]);
  assign mixed02 = (valid_single[0] && valid_combined[2]) || (valid_combined[0] && valid_single[2]);
  assign mixed12 = (valid_single[1] && valid_combined[2]) || (valid_combined[1] && valid_single[2]);
  assign conflict = (mixed01 && !equal[0]) || (mixed02 && !equal[1]) || (mixed12 && !equal[2]);

  // Accept only two identical copies among those that vote
  assign pair01 = voting_q[0] && voting_q[1] && equal[0];
  assign pair02 = voting_q[0] && voting_q[2] && equal[1];
  assign pair12 = voting_q[1] && voting_q[2] && equal[2];
  assign accept = pair01 || pair02 || pair12;

  always_comb begin
    if (pair01 || pair02) begin
      source = 1'b0;
      agree  = {member_q[2] && equal[1], member_q[1] && equal[0], 1'b1};
    end else begin
      source = 1'b1;
      agree  = {member_q[2] && equal[2], 1'b1, member_q[0] && equal[0]};
    end
  end

  assign selftest = (header_q[source][15:12] == SelfTestHeaderMark);

  // Compare the stamps in pairs, then decide with the agree mask
  // The stamps come from the centre unit's copy one cycle into the vote, because reading the
  // group's stamps here loaded the centre's 64-bit order path past the clock.
  qf_voter_stamps u_stamps (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (stamps_start_q),
      .tolerance_i   (cfg_i.stamp_tolerance),
      .stamps_i      (centre_stamps),
      .agree_i       (agree),
      .stamp_locked_i(stamp_locked),
      .stamp_held_i  (stamp_held),
      .valid_o       (stamps_valid),
      .apart_o       (stamp_apart),
      .untrusted_o   (stamp_untrusted),
      .fuse_o        (stamp_fuse)
  );

  // Flag every joined stamp that is not held locked, outliers included
  assign joined_prelock = joined & ~(stamp_locked & stamp_held);

  // Second pass into the record output
  assign record_start   = (state_q == VoteFuse) && centre_valid;
  assign record_active  = (state_q == VoteRecord);

  qf_voter_record #(
      .odo_t        (odo_t),
      .rec_t        (rec_t),
      .DisagreeWidth(DisagreeWidth)
  ) u_record (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (record_start),
      .active_i         (record_active),
      .rec_type_i       (rec_type_q),
      .outside_i        (outside_q),
      .stamp_untrusted_i(stamp_untrusted_q),
      .joined_i         (joined),
      .member_i         (member_q),
      .outlier_i        (outlier_q),
      .crc_ok_i         (crc_ok),
      .agree_i          (agree_q),
      .repeat_i         (repeat_match),
      .prelock_i        (joined_prelock),
      .stamp_apart_i    (stamp_apart_q),
      .combined_i       (combined),
      .depth_i          (depth),
      .sync_errors_i    (sync_errors),
      .crc_i            (crc_word_q[source_q]),
      .fused_i          (fused_q),
      .stamp_i          (stamp),
      .quality_i        (quality),
      .disagree_i       (disagree),
      .odo_i            (odo_q),
      .payload_i        (read_data_i[source_q]),
      .read_o           (record_read),
      .read_word_o      (record_word),
      .rec_o            (rec_o),
      .rec_ready_i      (rec_ready_i),
      .end_o            (record_end)
  );

  // Read every member in the first pass and the accepted copy in the second
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      read_o[c] = '0;
      read_o[c].bank = bank[c];
      if (state_q == VoteRead) begin
        read_o[c].enable = member_q[c];
        read_o[c].word   = read_word_q;
      end else begin
        read_o[c].enable = record_read && (c == int'(source_q));
        read_o[c].word   = record_word;
      end
    end
  end

  // Outcome of the group in its decision cycle
  always_comb begin
    decision = '0;
    if (state_q == VoteDecide) begin
      decision.valid = 1'b1;
      decision.combined = combined;
      decision.conflict = conflict_q;
      decision.accepted = accept;
      decision.selftest = accept && selftest;
      decision.eligible = eligible_at_open;
      decision.joined = joined;
      decision.member = member_q;
      decision.crc_ok = crc_ok & joined;
      decision.agree = accept ? agree : '0;
      decision.expect_match = member_q & crc_ok & expect_equal;
      decision.stamp_apart = accept ? stamp_apart : '0;
      decision.stamp_untrusted = accept && stamp_untrusted;
    end
  end

  // Read the expected telegram in lockstep with the members
  always_comb begin
    expect_read_o = '0;
    expect_read_o.enable = (state_q == VoteRead);
    expect_read_o.word = read_word_q;
  end

  // Vote sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= VoteIdle;
      member_q <= '0;
      outlier_q <= '0;
      voting_q <= '0;
      conflict_q <= 1'b0;
      agree_q <= '0;
      fuse_q <= '0;
      stamp_apart_q <= '0;
      stamp_untrusted_q <= 1'b0;
      read_word_q <= '0;
      read_issue_q <= 1'b0;
      centre_start_q <= 1'b0;
      stamps_start_q <= 1'b0;
      accepted_count_q <= '0;
      rejected_count_q <= '0;
      selftest_count_q <= '0;
      outlier_count_q <= '0;
      disagree_count_q <= '0;
      lost_count_q <= '0;
      stamp_apart_count_q <= '0;
      stamp_untrusted_count_q <= '0;
      ev_reject_q <= 1'b0;
      ev_outside_q <= 1'b0;
      result_q <= '0;
    end else begin
      centre_start_q <= 1'b0;
      stamps_start_q <= (state_q == VoteCentre) && centre_start_q;
      read_issue_q <= 1'b0;
      ev_reject_q <= 1'b0;
      ev_outside_q <= 1'b0;
      lost_count_q <= saturate_add(lost_count_q, 2'($countones(lost)));
      result_q <= decision;

      unique case (state_q)
        VoteIdle: begin
          if (group_close) begin
            state_q <= VoteCentre;
            centre_start_q <= 1'b1;
          end else if (group_open) begin
            state_q <= VoteCollect;
          end
        end

        VoteCollect: begin
          if (group_close) begin
            state_q <= VoteCentre;
            centre_start_q <= 1'b1;
          end
        end

        VoteCentre: begin
          if (centre_valid) begin
            state_q <= VoteSpread;
          end
        end

        VoteSpread: begin
          state_q <= VoteTrim;
        end

        VoteTrim: begin
          member_q <= joined & near_centre;
          outlier_q <= joined & ~near_centre;
          outlier_count_q <= saturate_add(outlier_count_q, 2'($countones(joined & ~near_centre)));
          read_word_q <= '0;
          state_q <= VoteRead;
        end

        VoteRead: begin
          read_issue_q <= 1'b1;
          read_word_q  <= read_word_q + 1'b1;
          if (read_word_q == CrcWord) begin
            state_q <= VoteDrain;
          end
        end

        // Keep only the single copies in a conflict, taken from the drained equality flags
        VoteDrain: begin
          voting_q   <= conflict ? valid_single : valid_member;
          conflict_q <= conflict;
          if (!compare_busy) begin
            state_q <= VoteDecide;
          end
        end

        VoteDecide: begin
          agree_q <= accept ? agree : '0;
          fuse_q <= stamp_fuse;
          stamp_apart_q <= accept ? stamp_apart : '0;
          stamp_untrusted_q <= accept && stamp_untrusted;
          if (accept) begin
            centre_start_q <= 1'b1;
            state_q <= VoteFuse;
            accepted_count_q <= saturate_add(accepted_count_q, 2'd1);
            stamp_apart_count_q <= saturate_add(stamp_apart_count_q, 2'($countones(stamp_apart)));
            stamp_untrusted_count_q <= saturate_add(stamp_untrusted_count_q, 2'(stamp_untrusted));
            if (selftest) begin
              selftest_count_q <= saturate_add(selftest_count_q, 2'd1);
              ev_outside_q <= !active_at_open;
            end
            for (int c = 0; c < NumChannels; c++) begin
              if (member_q[c] && !agree[c]) begin
                disagree_count_q[c] <= saturate_add(disagree_count_q[c], 2'd1);
              end
            end
          end else begin
            rejected_count_q <= saturate_add(rejected_count_q, 2'd1);
            ev_reject_q <= 1'b1;
            state_q <= VoteIdle;
          end
        end

        VoteFuse: begin
          if (centre_valid) begin
            state_q <= VoteRecord;
          end
        end

        VoteRecord: begin
          if (record_end) begin
            state_q <= VoteIdle;
          end
        end

        default: state_q <= VoteIdle;
      endcase
    end
  end

  // Distances from the group centre
  // The low halves are taken from the centre as it arrives and the high halves one cycle later
  // with the registered borrows, because a 64-bit subtract does not fit in one cycle.
  always_ff @(posedge clk_i) begin
    if (state_q == VoteCentre && centre_valid) begin
      centre_q <= centre;
      for (int unsigned c = 0; c < NumChannels; c++) begin
        {above_borrow_q[c], above_q[c][HalfWidth-1:0]} <=
            {1'b0, stamp[c][HalfWidth-1:0]} - {1'b0, centre[HalfWidth-1:0]};
        {below_borrow_q[c], below_q[c][HalfWidth-1:0]} <=
            {1'b0, centre[HalfWidth-1:0]} - {1'b0, stamp[c][HalfWidth-1:0]};
      end
    end
    if (state_q == VoteSpread) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        above_q[c][TimeWidth-1:HalfWidth] <= stamp[c][TimeWidth-1:HalfWidth] -
            centre_q[TimeWidth-1:HalfWidth] - HalfWidth'(above_borrow_q[c]);
        below_q[c][TimeWidth-1:HalfWidth] <= centre_q[TimeWidth-1:HalfWidth] -
            stamp[c][TimeWidth-1:HalfWidth] - HalfWidth'(below_borrow_q[c]);
      end
    end
  end

  // Header and CRC words of every member from the first pass
  always_ff @(posedge clk_i) begin
    if (state_q == VoteRead) begin
      arrive_word_q <= read_word_q;
    end
    if (read_issue_q && arrive_word_q == '0) begin
      for (int c = 0; c < NumChannels; c++) begin
        header_q[c] <= read_data_i[c][WordWidth-1-:HeaderBits];
      end
    end
    if (read_issue_q && arrive_word_q == CrcWord) begin
      for (int c = 0; c < NumChannels; c++) begin
        crc_word_q[c] <= read_data_i[c][WordWidth-1-:CrcBits];
      end
    end
  end

  // Classification, fused stamp and odometer
  always_ff @(posedge clk_i) begin
    if (state_q == VoteCentre && centre_start_q) begin
      odo_q <= odo_i;
    end
    if (state_q == VoteDecide) begin
      source_q   <= source;
      rec_type_q <= selftest ? RecSelfTest : RecTelegram;
      outside_q  <= selftest && !active_at_open;
    end
    if (state_q == VoteFuse && centre_valid) begin
      fused_q <= centre;
    end
  end

  assign result_o = result_q;

  always_comb begin
    status_o = '0;
    status_o.accepted_count = accepted_count_q;
    status_o.rejected_count = rejected_count_q;
    status_o.selftest_count = selftest_count_q;
    status_o.outlier_count = outlier_count_q;
    status_o.disagree_count = disagree_count_q;
    status_o.lost_count = lost_count_q;
    status_o.stamp_apart_count = stamp_apart_count_q;
    status_o.stamp_untrusted_count = stamp_untrusted_count_q;
    status_o.ev_reject = ev_reject_q;
    status_o.ev_selftest_outside = ev_outside_q;
  end

  function automatic logic [CountWidth-1:0] saturate_add(logic [CountWidth-1:0] count,
                                                         logic [1:0] step);
    logic [CountWidth:0] sum;
    sum = {1'b0, count} + (CountWidth + 1)'(step);
    return sum[CountWidth] ? '1 : sum[CountWidth-1:0];
  endfunction

  // No record leaves without two agreeing CRC-valid members
  a_two_valid_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_o.valid |-> $countones(
      agree_q & crc_ok & member_q
  ) >= 2);

  // A conflict has a CRC-valid single and a CRC-valid combined member, and is accepted only on
  // two agreeing CRC-valid single copies, one of which the record carries
  a_conflict_members :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_o.valid && result_o.conflict |->
      (result_o.member & result_o.crc_ok & result_o.combined) != '0 &&
      (result_o.member & result_o.crc_ok & ~result_o.combined) != '0);

  a_conflict_singles :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_o.valid && result_o.accepted && result_o.conflict |-> $countones(
      result_o.agree & result_o.crc_ok & ~result_o.combined
  ) >= 2);

  a_conflict_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_o.valid && conflict_q |-> (crc_ok & ~combined & (qf_chan_mask_t'(1) << source_q)) != '0);

  // Only held banks are read
  for (genvar c = 0; c < NumChannels; c++) begin : g_hold_check
    a_read_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        read_o[c].enable |-> hold_o[c][read_o[c].bank]);
  end

  // The split distances equal the full 64-bit differences
  for (genvar c = 0; c < NumChannels; c++) begin : g_distance_check
    a_distance_split :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_q == VoteTrim && joined[c] |-> above_q[c] == stamp[c] - centre_q &&
        below_q[c] == centre_q - stamp[c]);
  end

  // The fused stamp leaves out members that are not held locked whenever the record is trusted
  a_fuse_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == VoteFuse |-> fuse_q != '0 && (fuse_q & ~agree_q) == '0 &&
      (stamp_untrusted_q || (fuse_q & ~(stamp_locked & stamp_held)) == '0));

  // One result per decided group
  a_result_per_decision :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_o.valid == $past(
      state_q == VoteDecide
  ));

  // The pair comparison has finished when the copies are decided
  a_stamps_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == VoteDecide |-> stamps_valid);

  // Apart members are locked agreeing members, and a rejected group marks none
  a_apart_within_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_o.valid |-> (result_o.stamp_apart & ~(result_o.agree & stamp_locked)) == '0 &&
      (result_o.accepted || !result_o.stamp_untrusted));

  // Only a record carries the stamp marks of the decision
  a_record_marks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_o.valid && result_o.accepted |-> stamp_apart_q == result_o.stamp_apart &&
      stamp_untrusted_q == result_o.stamp_untrusted);

`ifndef SYNTHESIS
  // Cycles of a vote, leaving out those where the record builder holds ready low
  logic [12:0] vote_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vote_cycles_q <= '0;
    end else if (state_q == VoteIdle || state_q == VoteCollect) begin
      vote_cycles_q <= '0;
    end else if (!(rec_o.valid && !rec_ready_i) && vote_cycles_q != '1) begin
      vote_cycles_q <= vote_cycles_q + 1'b1;
    end
  end

  // Centre of the stamps of a mask on full 64-bit arithmetic
  function automatic qf_time_t reference_centre(qf_chan_mask_t mask,
                                                qf_time_t [NumChannels-1:0] stamps);
    qf_time_t [NumChannels-1:0] chosen;
    int unsigned count;
    int unsigned lower;
    int unsigned higher;
    qf_time_t offset;
    chosen = '0;
    count  = 0;
    for (int unsigned c = 0; c < NumChannels; c++) begin
      if (mask[c]) begin
        chosen[count] = stamps[c];
        count++;
      end
    end
    if (count == 3) begin
      for (int unsigned i = 0; i < 3; i++) begin
        lower  = 0;
        higher = 0;
        for (int unsigned j = 0; j < 3; j++) begin
          if (j != i && signed'(chosen[j] - chosen[i]) < 0) begin
            lower++;
          end
          if (j != i && signed'(chosen[i] - chosen[j]) < 0) begin
            higher++;
          end
        end
        if (lower <= 1 && higher <= 1) begin
          return chosen[i];
        end
      end
    end
    if (count == 2) begin
      offset = chosen[1] - chosen[0];
      return chosen[0] + {offset[TimeWidth-1], offset[TimeWidth-1:1]};
    end
    return chosen[0];
  endfunction

  // Held locked members of the fused stamp
  qf_chan_mask_t kept;
  qf_time_t      kept_centre;

  assign kept = agree_q & stamp_locked & stamp_held & ~stamp_apart_q;
  assign kept_centre = reference_centre(kept, stamp);

  // Counters, in the order of the status struct, and their values one cycle back
  localparam int unsigned StatusCounters = 7 + NumChannels;

  logic [StatusCounters-1:0][CountWidth-1:0] status_counts;
  logic [StatusCounters-1:0][CountWidth-1:0] previous_counts_q;

  assign status_counts = {
    accepted_count_q,
    rejected_count_q,
    selftest_count_q,
    outlier_count_q,
    disagree_count_q,
    lost_count_q,
    stamp_apart_count_q,
    stamp_untrusted_count_q
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_counts_q <= '0;
    end else begin
      previous_counts_q <= status_counts;
    end
  end

  // A vote ends within its cycle budget
  a_vote_duration :
  assert property (@(posedge clk_i) disable iff (!rst_ni) vote_cycles_q < 13'(VoteCycleLimit));

  // Untrusted exactly when no held locked member is kept
  a_untrusted_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_o.valid && result_o.accepted |-> result_o.stamp_untrusted == (
      (result_o.agree & stamp_locked & stamp_held & ~result_o.stamp_apart) == '0));

  // With a held locked member that is not apart, the fused stamp is the centre of those members
  a_fused_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == VoteFuse && centre_valid && kept != '0 |-> centre == kept_centre);

  // Counters saturate and never step back outside reset
  for (genvar i = 0; i < StatusCounters; i++) begin : g_count_check
    a_count_saturates :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        status_counts[i] == '1 |=> status_counts[i] == '1);

    a_count_rises :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        status_counts[i] >= previous_counts_q[i]);
  end
`endif

endmodule
