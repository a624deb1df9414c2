// Voter agreement and bank holds

module qf_fv_vote_agree
  import qf_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  qf_vote_cfg_t                                    cfg_i,
    input  qf_chan_mask_t                                   chan_enable_i,
    input  qf_chan_mask_t                                   chan_healthy_i,
    input  logic                                            selftest_active_i,
    input  qf_odo_t                                         odo_i,
    input  qf_frame_done_t [NumChannels-1:0]                done_i,
    input  logic           [NumChannels-1:0][WordWidth-1:0] read_data_i,
    input  logic                                            rec_ready_i,
    output qf_rec_word_t                                    rec_o,
    output logic                                            conflict_record_o
);

  localparam int unsigned Pairs = 3;

  logic            [NumChannels-1:0][ NumBanks-1:0] hold;
  qf_bank_read_t   [NumChannels-1:0]                read;
  qf_vote_status_t                                  status;

  logic                                             past_valid_q = 1'b0;
  qf_chan_mask_t                                    crc_ok_q;
  qf_chan_mask_t                                    combined_q;
  qf_bank_read_t   [NumChannels-1:0]                read_q;
  logic            [      Pairs-1:0]                pair_equal_q;
  logic            [      Pairs-1:0][BankWords-1:0] pair_words_q;
  logic                                             in_record_q;
  logic            [NumChannels-1:0][ NumBanks-1:0] hold_q;
  qf_chan_mask_t                                    done_valid_q;
  logic            [NumChannels-1:0][BankWidth-1:0] done_bank_q;

  logic            [      Pairs-1:0]                pair_lockstep;
  logic            [      Pairs-1:0]                pair_read;
  logic            [      Pairs-1:0]                pair_valid;
  logic            [      Pairs-1:0]                pair_single;
  logic            [      Pairs-1:0]                pair_mixed;
  logic                                             conflict;
  logic                                             vote_open;
  logic                                             record_start;

  qf_voter u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .chan_enable_i    (chan_enable_i),
      .chan_healthy_i   (chan_healthy_i),
      .selftest_active_i(selftest_active_i),
      .odo_i            (odo_i),
      .done_i           (done_i),
      .hold_o           (hold),
      .read_o           (read),
      .read_data_i      (read_data_i),
      .rec_o            (rec_o),
      .rec_ready_i      (rec_ready_i),
      .status_o         (status)
  );

  // Pair order {1-2, 0-2, 0-1}
  function automatic int unsigned pair_first(int unsigned pair);
    return (pair == 2) ? 1 : 0;
  endfunction

  function automatic int unsigned pair_second(int unsigned pair);
    return (pair == 0) ? 1 : 2;
  endfunction

  assign vote_open = (hold != '0);
  assign record_start = rec_o.valid && !in_record_q;

  // Keep last cycle's holds and completions
  always_ff @(posedge clk_i) begin
    past_valid_q <= 1'b1;
    hold_q <= hold;
    for (int c = 0; c < NumChannels; c++) begin
      done_valid_q[c] <= done_i[c].valid;
      done_bank_q[c]  <= done_i[c].bank;
    end
  end

  // Note the CRC flag and the kind of copy of each channel as the voter takes hold of its bank
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_ok_q <= '0;
      combined_q <= '0;
      read_q <= '0;
      in_record_q <= 1'b0;
    end else begin
      for (int c = 0; c < NumChannels; c++) begin
        if (hold[c] == '0) begin
          crc_ok_q[c]   <= done_i[c].crc_ok;
          combined_q[c] <= done_i[c].depth >= CombDepthWidth'(2);
        end
      end
      read_q <= read;
      if (rec_o.valid && rec_ready_i) begin
        in_record_q <= !rec_o.last;
      end
    end
  end

  // Compare the words that two channels read in the same cycle
  always_comb begin
    for (int p = 0; p < Pairs; p++) begin
      pair_lockstep[p] = read_q[pair_first(p)].enable && read_q[pair_second(p)].enable &&
          read_q[pair_first(p)].word == read_q[pair_second(p)].word;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pair_equal_q <= '1;
      pair_words_q <= '0;
    end else if (!vote_open) begin
      pair_equal_q <= '1;
      pair_words_q <= '0;
    end else begin
      for (int p = 0; p < Pairs; p++) begin
        if (pair_lockstep[p]) begin
          pair_words_q[p][read_q[pair_first(p)].word] <= 1'b1;
          if (read_data_i[pair_first(p)] != read_data_i[pair_second(p)]) begin
            pair_equal_q[p] <= 1'b0;
          end
        end
      end
    end
  end

  // Pairs of CRC-valid copies read in full, equal ones, single ones and single against combined
  always_comb begin
    for (int p = 0; p < Pairs; p++) begin
      pair_read[p] = crc_ok_q[pair_first(p)] && crc_ok_q[pair_second(p)] &&
          hold[pair_first(p)] != '0 && hold[pair_second(p)] != '0 && (&pair_words_q[p]);
      pair_valid[p] = pair_read[p] && pair_equal_q[p];
      pair_single[p] = pair_valid[p] && !combined_q[pair_first(p)] && !combined_q[pair_second(p)];
      pair_mixed[p] = pair_read[p] && (combined_q[pair_first(p)] != combined_q[pair_second(p)]);
    end
  end

  assign conflict = (pair_mixed & ~pair_equal_q) != '0;
  assign conflict_record_o = record_start && conflict;

  // Start from reset
  always_comb begin
    if (!past_valid_q) begin
      assume (!rst_ni);
    end
  end

`ifdef FORMAL
  // Narrow the bank words and stamps for the prover. The voter compares whole words with one
  // equality and orders stamps by signed differences, so the upper bits add nothing.
  always @(posedge clk_i) begin
    for (int c = 0; c < NumChannels; c++) begin
      assume (read_data_i[c][WordWidth-1:8] == '0);
      assume (done_i[c].stamp[TimeWidth-1:16] == '0);
    end
  end
`endif

  // Records start only with two agreeing CRC-valid members, in a conflict two single ones, and
  // reads stay on held banks
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (record_start) begin
        assert (pair_valid != '0);
        assert (!conflict || pair_single != '0);
      end
      for (int c = 0; c < NumChannels; c++) begin
        assert (!read[c].enable || hold[c][read[c].bank]);
        assert ($countones(hold[c]) <= 1);
      end
    end
    if (past_valid_q && rst_ni && $past(rst_ni)) begin
      for (int c = 0; c < NumChannels; c++) begin
        if (hold_q[c] != '0) begin
          assert (hold[c] == '0 || hold[c] == hold_q[c]);
        end else if (hold[c] != '0) begin
          assert (done_valid_q[c] && hold[c][done_bank_q[c]]);
        end
      end
    end
  end

  // Show that a record is reached, also one decided on single copies in a conflict
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cover (record_start);
      cover (record_start && conflict);
    end
  end

`ifndef FORMAL
  // Concurrent forms for simulation
  a_record_agreed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_start |-> pair_valid != '0);

  a_conflict_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_start && conflict |-> pair_single != '0);

  for (genvar c = 0; c < NumChannels; c++) begin : g_channel
    a_read_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) read[c].enable |-> hold[c][read[c].bank]);

    a_one_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(hold[c]) <= 1);

    a_hold_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        hold[c] != '0 |=> hold[c] == '0 || $stable(
        hold[c]
    ));

    a_hold_reported :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        hold[c] == '0 ##1 hold[c] != '0 |-> done_valid_q[c] && hold[c][done_bank_q[c]]);
  end

  c_record :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_start);

  c_record_conflict :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_start && conflict);
`endif

endmodule
