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
  localparam int unsigned RecIndexWidth = 5;
  localparam int unsigned MetaWords = TelegramRecordWords - PayloadWords;
  localparam int unsigned LastRecWord = TelegramRecordWords - 1;
  localparam int unsigned VoteCycleLimit = 4500;
  localparam int unsigned HalfWidth = TimeWidth / 2;
  localparam logic [BankWordAddrWidth-1:0] CrcWord = BankWordAddrWidth'(BankWords - 1);

  // Meta words of the telegram record
  localparam int unsigned WordHeader = 0;
  localparam int unsigned WordCrc = 1;
  localparam int unsigned WordFused = 2;
  localparam int unsigned WordStamp0 = 3;
  localparam int unsigned WordQuality = 6;
  localparam int unsigned WordDisagree = 7;
  localparam int unsigned WordOdoCount = 8;
  localparam int unsigned WordOdoStamp = 9;

  // W1 fields below the received CRC
  localparam int unsigned PrelockLsb = 8;
  localparam int unsigned SyncErrorsWidth = 2;

  vote_state_e                                               state_q;
  logic           [      WindowWidth-1:0]                    elapsed_q;
  qf_chan_mask_t                                             joined_q;
  qf_chan_mask_t                                             eligible_q;
  logic                                                      active_at_open_q;
  qf_chan_mask_t                                             member_q;
  qf_chan_mask_t                                             outlier_q;
  qf_chan_mask_t                                             agree_q;
  qf_chan_mask_t                                             fuse_q;
  qf_chan_mask_t                                             stamp_apart_q;
  logic                                                      stamp_untrusted_q;
  qf_time_t       [      NumChannels-1:0]                    stamp_q;
  qf_chan_mask_t                                             stamp_locked_q;
  qf_chan_mask_t                                             stamp_held_q;
  logic           [      NumChannels-1:0]                    bank_q;
  qf_chan_mask_t                                             crc_ok_q;
  qf_chan_mask_t                                             repeat_q;
  logic           [      NumChannels-1:0][              1:0] sync_errors_q;
  logic           [      NumChannels-1:0][             15:0] quality_q;
  logic           [      NumChannels-1:0][     NumBanks-1:0] hold_q;
  qf_time_t                                                  centre_q;
  qf_time_t       [      NumChannels-1:0]                    above_q;
  qf_time_t       [      NumChannels-1:0]                    below_q;
  logic           [      NumChannels-1:0]                    above_borrow_q;
  logic           [      NumChannels-1:0]                    below_borrow_q;
  logic           [BankWordAddrWidth-1:0]                    read_word_q;
  logic                                                      read_issue_q;
  logic           [BankWordAddrWidth-1:0]                    arrive_word_q;
  logic           [      NumChannels-1:0][             15:0] header_q;
  logic           [      NumChannels-1:0][      CrcBits-1:0] crc_word_q;
  logic                                                      source_q;
  qf_rec_type_e                                              rec_type_q;
  logic                                                      outside_q;
  qf_time_t                                                  fused_q;
  odo_t                                                      odo_q;
  logic                                                      centre_start_q;
  logic                                                      stamps_start_q;
  logic           [    RecIndexWidth-1:0]                    next_index_q;
  logic                                                      next_valid_q;
  logic           [        WordWidth-1:0]                    next_data_q;
  logic                                                      fetch_q;
  rec_t                                                      out_q;
  logic           [       CountWidth-1:0]                    accepted_count_q;
  logic           [       CountWidth-1:0]                    rejected_count_q;
  logic           [       CountWidth-1:0]                    selftest_count_q;
  logic           [       CountWidth-1:0]                    outlier_count_q;
  logic           [      NumChannels-1:0][   CountWidth-1:0] disagree_count_q;
  logic           [       CountWidth-1:0]                    lost_count_q;
  logic           [       CountWidth-1:0]                    stamp_apart_count_q;
  logic           [       CountWidth-1:0]                    stamp_untrusted_count_q;
  logic                                                      ev_reject_q;
  logic                                                      ev_outside_q;
  result_t                                                   result_q;

  qf_chan_mask_t                                             eligible;
  qf_chan_mask_t                                             arrivals;
  qf_chan_mask_t                                             lost;
  logic           [                  1:0]                    lost_step;
  qf_chan_mask_t                                             joined_next;
  logic                                                      window_closed;
  qf_chan_mask_t                                             centre_mask;
  logic                                                      centre_valid;
  qf_time_t                                                  centre;
  qf_time_t       [      NumChannels-1:0]                    centre_stamps;
  qf_chan_mask_t                                             near_centre;
  logic                                                      compare_clear;
  logic                                                      compare_busy;
  logic           [                  2:0]                    equal;
  qf_chan_mask_t                                             expect_equal;
  result_t                                                   decision;
  logic           [      NumChannels-1:0][DisagreeWidth-1:0] disagree;
  qf_chan_mask_t                                             valid_member;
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
  logic                                                      move;
  logic                                                      fetch_ready;
  logic                                                      fetch_read;
  logic           [BankWordAddrWidth-1:0]                    fetch_word;
  logic           [        WordWidth-1:0]                    meta_word;
  qf_rec_header_t                                            header;
  logic                                                      record_end;

  // Join completions from eligible channels that are not yet in the group
  assign eligible = chan_enable_i & chan_healthy_i;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      arrivals[c] = done_i[c].valid && eligible[c] && !joined_q[c] &&
          (state_q == VoteIdle || state_q == VoteCollect);
    end
  end

  // Count eligible completions that find the group closed or their channel already in it
  always_comb begin
    lost_step = '0;
    for (int unsigned c = 0; c < NumChannels; c++) begin
      lost[c] = done_i[c].valid && eligible[c] && !arrivals[c];
      lost_step += 2'(lost[c]);
    end
  end

  assign joined_next = joined_q | arrivals;
  assign window_closed = (state_q == VoteIdle) ? (cfg_i.window_cycles <= WindowWidth'(1)) :
      ({1'b0, elapsed_q} + (WindowWidth + 1)'(1) >= {1'b0, cfg_i.window_cycles});

  // Centre of the joined stamps, later of the agreeing ones
  assign centre_mask = (state_q == VoteFuse) ? fuse_q : joined_q;

  qf_voter_centre u_centre (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .start_i (centre_start_q),
      .mask_i  (centre_mask),
      .stamps_i(stamp_q),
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

  // Accept only two CRC-valid identical copies
  assign valid_member = member_q & crc_ok_q;
  assign pair01 = valid_member[0] && valid_member[1] && equal[0];
  assign pair02 = valid_member[0] && valid_member[2] && equal[1];
  assign pair12 = valid_member[1] && valid_member[2] && equal[2];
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
  // The stamps come from the centre unit's copy one cycle into the vote, because reading stamp_q
  // here loaded the centre's 64-bit order path past the clock.
  qf_voter_stamps u_stamps (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (stamps_start_q),
      .tolerance_i   (cfg_i.stamp_tolerance),
      .stamps_i      (centre_stamps),
      .agree_i       (agree),
      .stamp_locked_i(stamp_locked_q),
      .stamp_held_i  (stamp_held_q),
      .valid_o       (stamps_valid),
      .apart_o       (stamp_apart),
      .untrusted_o   (stamp_untrusted),
      .fuse_o        (stamp_fuse)
  );

  // Flag every joined stamp that is not held locked, outliers included
  assign joined_prelock = joined_q & ~(stamp_locked_q & stamp_held_q);

  // Record words ahead of the payload
  always_comb begin
    header = '0;
    header.rec_type = rec_type_q;
    header.length = 6'(TelegramRecordWords);
    header.flags[FlagSelfTestOutside] = outside_q;
    header.flags[FlagStampUntrusted] = stamp_untrusted_q;
    header.member = member_q;
    header.crc_ok = crc_ok_q & member_q;
    header.agree = agree_q;
    header.repeat_match = repeat_q & member_q;
    header.outlier = outlier_q;
    header.prelock = member_q & joined_prelock;
    header.stamp_apart = stamp_apart_q;
  end

  always_comb begin
    meta_word = '0;
    unique case (next_index_q)
      RecIndexWidth'(WordHeader): meta_word = header;
      RecIndexWidth'(WordCrc): begin
        meta_word[WordWidth-1-:CrcBits] = crc_word_q[source_q];
        meta_word[PrelockLsb+:NumChannels] = joined_prelock;
        for (int c = 0; c < NumChannels; c++) begin
          meta_word[SyncErrorsWidth*c+:SyncErrorsWidth] = joined_q[c] ? sync_errors_q[c] : '0;
        end
      end
      RecIndexWidth'(WordFused): meta_word = fused_q;
      RecIndexWidth'(WordStamp0), RecIndexWidth'(WordStamp0 + 1), RecIndexWidth'(WordStamp0 + 2): begin
        for (int c = 0; c < NumChannels; c++) begin
          if (next_index_q == RecIndexWidth'(WordStamp0 + c) && joined_q[c]) begin
            meta_word = stamp_q[c];
          end
        end
      end
      RecIndexWidth'(WordQuality): begin
        for (int c = 0; c < NumChannels; c++) begin
          meta_word[16*c+:16] = joined_q[c] ? quality_q[c] : 16'd0;
        end
      end
      RecIndexWidth'(WordDisagree): begin
        for (int c = 0; c < NumChannels; c++) begin
          meta_word[16*c+:16] = member_q[c] ? 16'(disagree[c]) : 16'd0;
        end
      end
      RecIndexWidth'(WordOdoCount): meta_word = {32'd0, odo_q.count};
      RecIndexWidth'(WordOdoStamp): meta_word = odo_q.stamp;
      default: meta_word = '0;
    endcase
  end

  // Second pass: read ahead one word while the output waits
  assign move = next_valid_q && (!out_q.valid || rec_ready_i);
  assign fetch_ready = (state_q == VoteRecord) && (!next_valid_q || move) && !fetch_q &&
      (next_index_q <= RecIndexWidth'(LastRecWord));
  assign fetch_read = fetch_ready && (next_index_q >= RecIndexWidth'(MetaWords));
  assign fetch_word = BankWordAddrWidth'(next_index_q - RecIndexWidth'(MetaWords));
  assign record_end = out_q.valid && out_q.last && rec_ready_i;

  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      read_o[c] = '0;
      read_o[c].bank = bank_q[c];
      if (state_q == VoteRead) begin
        read_o[c].enable = member_q[c];
        read_o[c].word   = read_word_q;
      end else begin
        read_o[c].enable = fetch_read && (c == int'(source_q));
        read_o[c].word   = fetch_word;
      end
    end
  end

  // Outcome of the group in its decision cycle
  always_comb begin
    decision = '0;
    if (state_q == VoteDecide) begin
      decision.valid = 1'b1;
      decision.accepted = accept;
      decision.selftest = accept && selftest;
      decision.eligible = eligible_q;
      decision.joined = joined_q;
      decision.member = member_q;
      decision.crc_ok = crc_ok_q & joined_q;
      decision.agree = accept ? agree : '0;
      decision.expect_match = member_q & crc_ok_q & expect_equal;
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
      elapsed_q <= '0;
      joined_q <= '0;
      member_q <= '0;
      outlier_q <= '0;
      agree_q <= '0;
      fuse_q <= '0;
      stamp_apart_q <= '0;
      stamp_untrusted_q <= 1'b0;
      hold_q <= '0;
      read_word_q <= '0;
      read_issue_q <= 1'b0;
      centre_start_q <= 1'b0;
      stamps_start_q <= 1'b0;
      next_index_q <= '0;
      next_valid_q <= 1'b0;
      fetch_q <= 1'b0;
      out_q <= '0;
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
      eligible_q <= '0;
      active_at_open_q <= 1'b0;
      result_q <= '0;
    end else begin
      centre_start_q <= 1'b0;
      stamps_start_q <= (state_q == VoteCentre) && centre_start_q;
      read_issue_q <= 1'b0;
      ev_reject_q <= 1'b0;
      ev_outside_q <= 1'b0;
      lost_count_q <= saturate_add(lost_count_q, lost_step);
      result_q <= decision;

      // Hold the bank of each joining channel
      for (int c = 0; c < NumChannels; c++) begin
        if (arrivals[c]) begin
          hold_q[c] <= NumBanks'(1) << done_i[c].bank;
        end
      end

      unique case (state_q)
        VoteIdle: begin
          if (|arrivals) begin
            joined_q <= arrivals;
            eligible_q <= eligible;
            active_at_open_q <= selftest_active_i;
            elapsed_q <= WindowWidth'(1);
            if ((eligible & ~arrivals) == '0 || window_closed) begin
              state_q <= VoteCentre;
              centre_start_q <= 1'b1;
            end else begin
              state_q <= VoteCollect;
            end
          end
        end

        VoteCollect: begin
          joined_q  <= joined_next;
          elapsed_q <= elapsed_q + WindowWidth'(1);
          if ((eligible & ~joined_next) == '0 || window_closed) begin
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
          member_q <= joined_q & near_centre;
          outlier_q <= joined_q & ~near_centre;
          outlier_count_q <= saturate_add(outlier_count_q, 2'($countones(joined_q & ~near_centre)));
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

        VoteDrain: begin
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
              ev_outside_q <= !active_at_open_q;
            end
            for (int c = 0; c < NumChannels; c++) begin
              if (member_q[c] && !agree[c]) begin
                disagree_count_q[c] <= saturate_add(disagree_count_q[c], 2'd1);
              end
            end
          end else begin
            rejected_count_q <= saturate_add(rejected_count_q, 2'd1);
            ev_reject_q <= 1'b1;
            hold_q <= '0;
            joined_q <= '0;
            state_q <= VoteIdle;
          end
        end

        VoteFuse: begin
          if (centre_valid) begin
            next_index_q <= '0;
            next_valid_q <= 1'b0;
            fetch_q <= 1'b0;
            state_q <= VoteRecord;
          end
        end

        VoteRecord: begin
          if (out_q.valid && rec_ready_i && !move) begin
            out_q.valid <= 1'b0;
          end
          if (move) begin
            out_q.valid  <= 1'b1;
            out_q.data   <= next_data_q;
            out_q.last   <= (next_index_q == RecIndexWidth'(LastRecWord + 1));
            next_valid_q <= 1'b0;
          end
          if (fetch_ready) begin
            if (fetch_read) begin
              fetch_q <= 1'b1;
            end else begin
              next_data_q  <= meta_word;
              next_valid_q <= 1'b1;
              next_index_q <= next_index_q + 1'b1;
            end
          end
          if (fetch_q) begin
            fetch_q <= 1'b0;
            next_data_q <= read_data_i[source_q];
            next_valid_q <= 1'b1;
            next_index_q <= next_index_q + 1'b1;
          end
          if (record_end) begin
            out_q <= '0;
            hold_q <= '0;
            joined_q <= '0;
            state_q <= VoteIdle;
          end
        end

        default: state_q <= VoteIdle;
      endcase
    end
  end

  // Group data captured at each join
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumChannels; c++) begin
      if (arrivals[c]) begin
        stamp_q[c] <= done_i[c].stamp;
        stamp_locked_q[c] <= done_i[c].stamp_locked;
        stamp_held_q[c] <= done_i[c].stamp_held;
        bank_q[c] <= done_i[c].bank;
        crc_ok_q[c] <= done_i[c].crc_ok;
        repeat_q[c] <= done_i[c].repeat_match;
        sync_errors_q[c] <= done_i[c].sync_errors;
        quality_q[c] <= done_i[c].quality;
      end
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
            {1'b0, stamp_q[c][HalfWidth-1:0]} - {1'b0, centre[HalfWidth-1:0]};
        {below_borrow_q[c], below_q[c][HalfWidth-1:0]} <=
            {1'b0, centre[HalfWidth-1:0]} - {1'b0, stamp_q[c][HalfWidth-1:0]};
      end
    end
    if (state_q == VoteSpread) begin
      for (int unsigned c = 0; c < NumChannels; c++) begin
        above_q[c][TimeWidth-1:HalfWidth] <= stamp_q[c][TimeWidth-1:HalfWidth] -
            centre_q[TimeWidth-1:HalfWidth] - HalfWidth'(above_borrow_q[c]);
        below_q[c][TimeWidth-1:HalfWidth] <= centre_q[TimeWidth-1:HalfWidth] -
            stamp_q[c][TimeWidth-1:HalfWidth] - HalfWidth'(below_borrow_q[c]);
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
      outside_q  <= selftest && !active_at_open_q;
    end
    if (state_q == VoteFuse && centre_valid) begin
      fused_q <= centre;
    end
  end

  assign hold_o = hold_q;
  assign rec_o = out_q;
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
      agree_q & crc_ok_q & member_q
  ) >= 2);

  // Only held banks are read, and a channel holds one bank at most
  for (genvar c = 0; c < NumChannels; c++) begin : g_hold_check
    a_read_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        read_o[c].enable |-> hold_o[c][read_o[c].bank]);

    a_one_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(&hold_o[c]));
  end

  // Record words stay put until taken
  a_record_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_o.valid && !rec_ready_i |=> rec_o.valid && $stable(
      rec_o.data
  ) && $stable(
      rec_o.last
  ));

  // The split distances equal the full 64-bit differences
  for (genvar c = 0; c < NumChannels; c++) begin : g_distance_check
    a_distance_split :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_q == VoteTrim && joined_q[c] |-> above_q[c] == stamp_q[c] - centre_q &&
        below_q[c] == centre_q - stamp_q[c]);
  end

  // The fused stamp leaves out members that are not held locked whenever the record is trusted
  a_fuse_locked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == VoteFuse |-> fuse_q != '0 && (fuse_q & ~agree_q) == '0 &&
      (stamp_untrusted_q || (fuse_q & ~(stamp_locked_q & stamp_held_q)) == '0));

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
      result_o.valid |-> (result_o.stamp_apart & ~(result_o.agree & stamp_locked_q)) == '0 &&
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
    end else if (!(out_q.valid && !rec_ready_i) && vote_cycles_q != '1) begin
      vote_cycles_q <= vote_cycles_q + 1'b1;
    end
  end

  // Track the outgoing word and the prelock mask of the header already sent
  localparam int unsigned HeaderApartLsb = $bits(header.reserved);
  localparam int unsigned HeaderPrelockLsb = HeaderApartLsb + $bits(header.stamp_apart);
  localparam int unsigned HeaderFlagsLsb = RecSequenceLsb - $bits(header.flags);

  logic          [RecIndexWidth-1:0] sent_index_q;
  qf_chan_mask_t                     sent_header_prelock_q;
  qf_chan_mask_t                     sent_prelock;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_index_q <= '0;
      sent_header_prelock_q <= '0;
    end else if (rec_o.valid && rec_ready_i) begin
      sent_index_q <= rec_o.last ? '0 : sent_index_q + 1'b1;
      if (sent_index_q == RecIndexWidth'(WordHeader)) begin
        sent_header_prelock_q <= rec_o.data[HeaderPrelockLsb+:NumChannels];
      end
    end
  end

  // Pick the prelock bits of the outgoing W1
  assign sent_prelock = rec_o.data[PrelockLsb+:NumChannels];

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

  assign kept = agree_q & stamp_locked_q & stamp_held_q & ~stamp_apart_q;
  assign kept_centre = reference_centre(kept, stamp_q);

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

  // W1 flags only joined channels, and the header flags exactly the members among them
  a_prelock_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_o.valid && sent_index_q == RecIndexWidth'(WordCrc) |->
      (sent_prelock & ~joined_q) == '0 && sent_header_prelock_q == (sent_prelock & member_q));

  // Untrusted exactly when no held locked member is kept
  a_untrusted_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_o.valid && result_o.accepted |-> result_o.stamp_untrusted == (
      (result_o.agree & stamp_locked_q & stamp_held_q & ~result_o.stamp_apart) == '0));

  // With a held locked member that is not apart, the fused stamp is the centre of those members
  a_fused_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == VoteFuse && centre_valid && kept != '0 |-> centre == kept_centre);

  // The header carries the stamp marks of the decision
  a_header_marks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_o.valid && sent_index_q == RecIndexWidth'(WordHeader) |->
      rec_o.data[HeaderApartLsb+:NumChannels] == stamp_apart_q &&
      rec_o.data[HeaderFlagsLsb+FlagStampUntrusted] == stamp_untrusted_q);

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
