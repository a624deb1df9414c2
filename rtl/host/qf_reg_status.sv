// Status register images

module qf_reg_status #(
    parameter type status_t = qf_pkg::qf_status_t
) (
    input  logic    [11:0] addr_i,
    input  status_t        status_i,
    output logic           hit_o,
    output logic    [31:0] image_o
);

  import qf_pkg::*;

  // Per-channel status registers
  localparam logic [11:0] ChanStatusStride = 12'h040;
  localparam logic [11:0] AddrFeStatus = 12'h400;
  localparam logic [11:0] AddrFeStrobeEarly = 12'h404;
  localparam logic [11:0] AddrFeCount = 12'h408;
  localparam logic [11:0] AddrCrStatus = 12'h40C;
  localparam logic [11:0] AddrCrFreq = 12'h410;
  localparam logic [11:0] AddrCrCount = 12'h414;
  localparam logic [11:0] AddrStStatus = 12'h418;
  localparam logic [11:0] AddrStCount = 12'h41C;
  localparam logic [11:0] AddrFrStatus = 12'h420;
  localparam logic [11:0] AddrFrCrc = 12'h424;
  localparam logic [11:0] AddrFrRepeat = 12'h428;

  // Shared status registers
  localparam logic [11:0] AddrVoteCount = 12'h500;
  localparam logic [11:0] AddrVoteClass = 12'h504;
  localparam logic [11:0] AddrVoteEvents = 12'h508;
  localparam logic [11:0] AddrVoteLost = 12'h50C;
  localparam logic [11:0] AddrVoteDisagree = 12'h510;
  localparam logic [11:0] VoteDisagreeStride = 12'h004;
  localparam logic [11:0] AddrVoteStampCount = 12'h51C;
  localparam logic [11:0] AddrPassStatus = 12'h520;
  localparam logic [11:0] AddrPassDrop = 12'h524;
  localparam logic [11:0] AddrTbStatus = 12'h540;
  localparam logic [11:0] AddrTbIncrement = 12'h544;
  localparam logic [11:0] AddrTbPpsCount = 12'h548;
  localparam logic [11:0] AddrTbReseed = 12'h54C;
  localparam logic [11:0] AddrInjStatus = 12'h560;
  localparam logic [11:0] AddrInjCount = 12'h564;
  localparam logic [11:0] AddrInjAbort = 12'h568;
  localparam logic [11:0] AddrMonStatus = 12'h580;
  localparam logic [11:0] AddrMonLevel = 12'h590;
  localparam logic [11:0] MonLevelStride = 12'h004;
  localparam logic [11:0] AddrMonStampLevel = 12'h59C;
  localparam int unsigned LevelWidth = 8;

  // Per-channel combiner status registers
  localparam logic [11:0] CombStatusStride = 12'h020;
  localparam logic [11:0] AddrCombStatus = 12'h600;
  localparam logic [11:0] AddrCombCount = 12'h604;
  localparam logic [11:0] AddrCombCorrect = 12'h608;
  localparam logic [11:0] AddrCombRestart = 12'h60C;
  localparam int unsigned RestartRegs = CombCauses / 2;

  always_comb begin
    logic [11:0] chan;
    hit_o   = 1'b1;
    image_o = '0;
    case (addr_i)
      AddrVoteCount: begin
        image_o[15:0]  = status_i.vote.accepted_count;
        image_o[31:16] = status_i.vote.rejected_count;
      end
      AddrVoteClass: begin
        image_o[15:0]  = status_i.vote.selftest_count;
        image_o[31:16] = status_i.vote.outlier_count;
      end
      AddrVoteEvents: begin
        image_o[0] = status_i.vote.ev_reject;
        image_o[1] = status_i.vote.ev_selftest_outside;
      end
      AddrVoteLost:    image_o[15:0] = status_i.vote.lost_count;
      AddrVoteStampCount: begin
        image_o[15:0]  = status_i.vote.stamp_apart_count;
        image_o[31:16] = status_i.vote.stamp_untrusted_count;
      end
      AddrPassStatus: begin
        image_o[0]     = status_i.pass.active;
        image_o[1]     = status_i.pass.stopped;
        image_o[2]     = status_i.pass.ev_passage;
        image_o[6:4]   = status_i.pass.chan_open;
        image_o[31:16] = status_i.pass.passage_count;
      end
      AddrPassDrop:    image_o[15:0] = status_i.pass.drop_count;
      AddrTbStatus: begin
        image_o[0] = status_i.tb.holdover;
        image_o[1] = status_i.tb.pps_valid;
        image_o[2] = status_i.tb.ev_pps_fault;
      end
      AddrTbIncrement: image_o = status_i.tb.increment;
      AddrTbPpsCount: begin
        image_o[15:0]  = status_i.tb.outlier_count;
        image_o[31:16] = status_i.tb.missing_count;
      end
      AddrTbReseed:    image_o[15:0] = status_i.tb.reseed_count;
      AddrInjStatus: begin
        image_o[2:0]   = status_i.inj.state;
        image_o[4]     = status_i.inj.active;
        image_o[5]     = status_i.inj.pending;
        image_o[6]     = status_i.inj.last_aborted;
        image_o[7]     = status_i.inj.ev_done;
        image_o[8]     = status_i.inj.ev_abort;
        image_o[9]     = status_i.inj.ev_abort_telegram;
        image_o[18:16] = status_i.inj.last_pass;
        image_o[22:20] = status_i.inj.last_fail;
      end
      AddrInjCount: begin
        image_o[15:0]  = status_i.inj.pass_count;
        image_o[31:16] = status_i.inj.fail_count;
      end
      AddrInjAbort:    image_o[15:0] = status_i.inj.abort_count;
      AddrMonStatus: begin
        image_o[NumChannels-1:0] = status_i.mon.healthy;
        image_o[4]               = status_i.mon.safe_state;
        image_o[5]               = status_i.mon.ev_fault;
      end
      AddrMonStampLevel: begin
        for (int unsigned c = 0; c < NumChannels; c++) begin
          image_o[LevelWidth*c+:LevelWidth] = status_i.mon.level[c].stamp;
        end
      end
      default:         hit_o = 1'b0;
    endcase

    for (int unsigned c = 0; c < NumChannels; c++) begin
      chan = 12'(c);
      if (addr_i == AddrVoteDisagree + chan * VoteDisagreeStride) begin
        hit_o = 1'b1;
        image_o[15:0] = status_i.vote.disagree_count[c];
      end
      if (addr_i == AddrMonLevel + chan * MonLevelStride) begin
        hit_o = 1'b1;
        image_o[7:0] = status_i.mon.level[c].adc;
        image_o[15:8] = status_i.mon.level[c].lock;
        image_o[23:16] = status_i.mon.level[c].crc;
        image_o[31:24] = status_i.mon.level[c].missing;
      end
      if (addr_i == AddrFeStatus + chan * ChanStatusStride) begin
        hit_o = 1'b1;
        image_o[AdcWidth-1:0] = status_i.fe[c].stuck_mask;
        image_o[16] = status_i.fe[c].frozen;
        image_o[17] = status_i.fe[c].clip_fault;
        image_o[18] = status_i.fe[c].ev_fault;
      end
      if (addr_i == AddrFeStrobeEarly + chan * ChanStatusStride) begin
        hit_o = 1'b1;
        image_o[15:0] = status_i.fe[c].strobe_early_count;
      end
      if (addr_i == AddrFeCount + chan * ChanStatusStride) begin
        hit_o = 1'b1;
        image_o[15:0] = status_i.fe[c].clip_count;
        image_o[31:16] = status_i.fe[c].sat_count;
      end
      if (addr_i == AddrCrStatus + chan * ChanStatusStride) begin
        hit_o = 1'b1;
        image_o[0] = status_i.cr[c].lock;
        image_o[1] = status_i.cr[c].tracking;
        image_o[2] = status_i.cr[c].ev_lock_loss;
        image_o[3] = status_i.cr[c].ev_slip;
        image_o[31:16] = status_i.cr[c].lock_metric;
      end
      if (addr_i == AddrCrFreq + chan * ChanStatusStride) begin
        hit_o   = 1'b1;
        image_o = status_i.cr[c].freq_estimate;
      end
      if (addr_i == AddrCrCount + chan * ChanStatusStride) begin
        hit_o = 1'b1;
        image_o[15:0] = status_i.cr[c].lock_loss_count;
        image_o[31:16] = status_i.cr[c].slip_count;
      end
      if (addr_i == AddrStStatus + chan * ChanStatusStride) begin
        hit_o = 1'b1;
        image_o[0] = status_i.st[c].lock;
        image_o[1] = status_i.st[c].tracking;
        image_o[2] = status_i.st[c].ev_lock_loss;
        image_o[31:16] = status_i.st[c].quality;
      end
      if (addr_i == AddrStCount + chan * ChanStatusStride) begin
        hit_o = 1'b1;
        image_o[15:0] = status_i.st[c].lock_loss_count;
        image_o[31:16] = status_i.st[c].watch_count;
      end
      if (addr_i == AddrFrStatus + chan * ChanStatusStride) begin
        hit_o = 1'b1;
        image_o[1:0] = status_i.fr[c].state;
        image_o[2] = status_i.fr[c].ev_crc_fail;
        image_o[31:16] = status_i.fr[c].sync_count;
      end
      if (addr_i == AddrFrCrc + chan * ChanStatusStride) begin
        hit_o = 1'b1;
        image_o[15:0] = status_i.fr[c].crc_ok_count;
        image_o[31:16] = status_i.fr[c].crc_fail_count;
      end
      if (addr_i == AddrFrRepeat + chan * ChanStatusStride) begin
        hit_o = 1'b1;
        image_o[15:0] = status_i.fr[c].repeat_count;
        image_o[31:16] = status_i.fr[c].timeout_count;
      end
      if (addr_i == AddrCombStatus + chan * CombStatusStride) begin
        hit_o = 1'b1;
        image_o[CombDepthWidth-1:0] = status_i.comb[c].depth;
        image_o[4] = status_i.comb[c].flip;
      end
      if (addr_i == AddrCombCount + chan * CombStatusStride) begin
        hit_o = 1'b1;
        image_o[15:0] = status_i.comb[c].combined_count;
        image_o[31:16] = status_i.comb[c].step_count;
      end
      if (addr_i == AddrCombCorrect + chan * CombStatusStride) begin
        hit_o = 1'b1;
        image_o[15:0] = status_i.comb[c].correct_count;
      end

      // Pack two restart counts per word, the lower cause in the low half
      for (int unsigned r = 0; r < RestartRegs; r++) begin
        if (addr_i == AddrCombRestart + 12'(4 * r) + chan * CombStatusStride) begin
          hit_o   = 1'b1;
          image_o = {status_i.comb[c].restart_count[2*r+1], status_i.comb[c].restart_count[2*r]};
        end
      end
    end
  end

  // Keep status reads inside the status window
  always_comb begin
    if (hit_o) begin
      a_status_window : assert final (addr_i[11:10] == 2'b01);
    end
  end

endmodule
