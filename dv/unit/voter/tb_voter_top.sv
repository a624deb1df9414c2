// Voter under test

module tb_voter_top
  import qf_pkg::*;
(
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic          [                             15:0] window_cycles_i,
    input  logic          [                             15:0] join_tolerance_i,
    input  logic          [                              7:0] stamp_tolerance_i,
    input  qf_chan_mask_t                                     chan_enable_i,
    input  qf_chan_mask_t                                     chan_healthy_i,
    input  logic                                              selftest_active_i,
    input  logic          [                             31:0] odo_count_i,
    input  qf_time_t                                          odo_stamp_i,
    input  logic          [                  NumChannels-1:0] done_valid_i,
    input  logic          [        BankWidth*NumChannels-1:0] done_bank_i,
    input  logic          [   CombDepthWidth*NumChannels-1:0] done_depth_i,
    input  logic          [                  NumChannels-1:0] done_crc_ok_i,
    input  logic          [                  NumChannels-1:0] done_repeat_match_i,
    input  logic          [                2*NumChannels-1:0] done_sync_errors_i,
    input  logic          [               16*NumChannels-1:0] done_quality_i,
    input  qf_time_t                                          done_stamp0_i,
    input  qf_time_t                                          done_stamp1_i,
    input  qf_time_t                                          done_stamp2_i,
    input  logic          [                  NumChannels-1:0] done_stamp_locked_i,
    input  logic          [                  NumChannels-1:0] done_stamp_held_i,
    output logic          [         NumBanks*NumChannels-1:0] hold_o,
    output logic          [                  NumChannels-1:0] read_enable_o,
    output logic          [        BankWidth*NumChannels-1:0] read_bank_o,
    output logic          [BankWordAddrWidth*NumChannels-1:0] read_word_o,
    input  logic          [                    WordWidth-1:0] read_data0_i,
    input  logic          [                    WordWidth-1:0] read_data1_i,
    input  logic          [                    WordWidth-1:0] read_data2_i,
    output logic                                              expect_enable_o,
    output logic          [            BankWordAddrWidth-1:0] expect_word_o,
    input  logic          [                    WordWidth-1:0] expect_data_i,
    output logic                                              rec_valid_o,
    output logic                                              rec_last_o,
    output logic          [                    WordWidth-1:0] rec_data_o,
    input  logic                                              rec_ready_i,
    output logic                                              result_valid_o,
    output logic                                              result_accepted_o,
    output logic                                              result_selftest_o,
    output qf_chan_mask_t                                     result_eligible_o,
    output qf_chan_mask_t                                     result_joined_o,
    output qf_chan_mask_t                                     result_member_o,
    output qf_chan_mask_t                                     result_crc_ok_o,
    output qf_chan_mask_t                                     result_agree_o,
    output qf_chan_mask_t                                     result_expect_match_o,
    output qf_chan_mask_t                                     result_stamp_apart_o,
    output logic                                              result_stamp_untrusted_o,
    output qf_chan_mask_t                                     result_combined_o,
    output logic                                              result_conflict_o,
    output logic          [                             15:0] accepted_count_o,
    output logic          [                             15:0] rejected_count_o,
    output logic          [                             15:0] selftest_count_o,
    output logic          [                             15:0] outlier_count_o,
    output logic          [               16*NumChannels-1:0] disagree_count_o,
    output logic          [                             15:0] lost_count_o,
    output logic          [                             15:0] stamp_apart_count_o,
    output logic          [                             15:0] stamp_untrusted_count_o,
    output logic                                              ev_reject_o,
    output logic                                              ev_selftest_outside_o
);

  qf_vote_cfg_t cfg;
  qf_odo_t odo;
  qf_frame_done_t [NumChannels-1:0] done;
  qf_bank_read_t [NumChannels-1:0] read;
  logic [NumChannels-1:0][WordWidth-1:0] read_data;
  logic [NumChannels-1:0][NumBanks-1:0] hold;
  qf_rec_word_t rec;
  qf_expect_read_t expect_read;
  qf_vote_result_t result;
  qf_vote_status_t status;
  qf_time_t [NumChannels-1:0] stamps;

  assign cfg.window_cycles = window_cycles_i;
  assign cfg.join_tolerance = join_tolerance_i;
  assign cfg.stamp_tolerance = stamp_tolerance_i;
  assign odo.count = odo_count_i;
  assign odo.stamp = odo_stamp_i;
  assign stamps = {done_stamp2_i, done_stamp1_i, done_stamp0_i};
  assign read_data = {read_data2_i, read_data1_i, read_data0_i};

  for (genvar c = 0; c < NumChannels; c++) begin : g_chan
    assign done[c].valid = done_valid_i[c];
    assign done[c].bank = done_bank_i[BankWidth*c+:BankWidth];
    assign done[c].depth = done_depth_i[CombDepthWidth*c+:CombDepthWidth];
    assign done[c].crc_ok = done_crc_ok_i[c];
    assign done[c].repeat_match = done_repeat_match_i[c];
    assign done[c].sync_errors = done_sync_errors_i[2*c+:2];
    assign done[c].quality = done_quality_i[16*c+:16];
    assign done[c].stamp = stamps[c];
    assign done[c].stamp_locked = done_stamp_locked_i[c];
    assign done[c].stamp_held = done_stamp_held_i[c];
    assign hold_o[NumBanks*c+:NumBanks] = hold[c];
    assign read_enable_o[c] = read[c].enable;
    assign read_bank_o[BankWidth*c+:BankWidth] = read[c].bank;
    assign read_word_o[BankWordAddrWidth*c+:BankWordAddrWidth] = read[c].word;
    assign disagree_count_o[16*c+:16] = status.disagree_count[c];
  end

  qf_voter u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg),
      .chan_enable_i    (chan_enable_i),
      .chan_healthy_i   (chan_healthy_i),
      .selftest_active_i(selftest_active_i),
      .odo_i            (odo),
      .done_i           (done),
      .hold_o           (hold),
      .read_o           (read),
      .read_data_i      (read_data),
      .expect_read_o    (expect_read),
      .expect_data_i    (expect_data_i),
      .rec_o            (rec),
      .rec_ready_i      (rec_ready_i),
      .result_o         (result),
      .status_o         (status)
  );

  assign expect_enable_o = expect_read.enable;
  assign expect_word_o = expect_read.word;
  assign result_valid_o = result.valid;
  assign result_accepted_o = result.accepted;
  assign result_selftest_o = result.selftest;
  assign result_eligible_o = result.eligible;
  assign result_joined_o = result.joined;
  assign result_member_o = result.member;
  assign result_crc_ok_o = result.crc_ok;
  assign result_agree_o = result.agree;
  assign result_expect_match_o = result.expect_match;
  assign result_stamp_apart_o = result.stamp_apart;
  assign result_stamp_untrusted_o = result.stamp_untrusted;
  assign result_combined_o = result.combined;
  assign result_conflict_o = result.conflict;
  assign rec_valid_o = rec.valid;
  assign rec_last_o = rec.last;
  assign rec_data_o = rec.data;
  assign accepted_count_o = status.accepted_count;
  assign rejected_count_o = status.rejected_count;
  assign selftest_count_o = status.selftest_count;
  assign outlier_count_o = status.outlier_count;
  assign lost_count_o = status.lost_count;
  assign stamp_apart_count_o = status.stamp_apart_count;
  assign stamp_untrusted_count_o = status.stamp_untrusted_count;
  assign ev_reject_o = status.ev_reject;
  assign ev_selftest_outside_o = status.ev_selftest_outside;

endmodule
