// APB4 register block

module qf_apb_regs #(
    parameter type cfg_t = qf_pkg::qf_cfg_t,
    parameter type status_t = qf_pkg::qf_status_t
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // APB4 target
    input  logic                    psel_i,
    input  logic                    penable_i,
    input  logic                    pwrite_i,
    input  logic             [11:0] paddr_i,
    input  logic             [31:0] pwdata_i,
    input  logic             [ 3:0] pstrb_i,
    input  logic             [ 2:0] pprot_i,
    output logic                    pready_o,
    output logic             [31:0] prdata_o,
    output logic                    pslverr_o,
    // Apply gate
    input  logic                    passage_active_i,
    input  logic                    selftest_active_i,
    // Observed state
    input  qf_pkg::qf_time_t        time_i,
    input  status_t                 status_i,
    input  logic             [ 3:0] slots_used_i,
    input  logic             [15:0] seq_next_i,
    input  logic                    ev_record_i,
    input  logic                    ev_drop_i,
    // Results
    output logic                    irq_o,
    output cfg_t                    cfg_o
);

  import qf_pkg::*;

  localparam logic [31:0] IdValue = 32'h5146_4254;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // Host registers
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrVersion = 12'h004;
  localparam logic [11:0] AddrCtrl = 12'h008;
  localparam logic [11:0] AddrCfgStatus = 12'h00C;
  localparam logic [11:0] AddrIrqStatus = 12'h010;
  localparam logic [11:0] AddrIrqEnable = 12'h014;
  localparam logic [11:0] AddrBufStatus = 12'h020;
  localparam logic [11:0] AddrRecSeq = 12'h024;
  localparam logic [11:0] AddrTimeLo = 12'h030;
  localparam logic [11:0] AddrTimeHi = 12'h034;

  // Configuration registers
  localparam logic [11:0] AddrChanEnable = 12'h100;
  localparam logic [11:0] AddrFeCfg = 12'h104;
  localparam logic [11:0] AddrChanGain = 12'h110;
  localparam logic [11:0] AddrChanDelay = 12'h114;
  localparam logic [11:0] AddrChanCrossing = 12'h118;
  localparam logic [11:0] ChanCfgStride = 12'h010;
  localparam logic [11:0] AddrCrGain = 12'h140;
  localparam logic [11:0] AddrCrWindow = 12'h144;
  localparam logic [11:0] AddrCrLockThresh = 12'h148;
  localparam logic [11:0] AddrCrHold = 12'h14C;
  localparam logic [11:0] AddrCrFreqClamp = 12'h150;
  localparam logic [11:0] AddrStGain = 12'h160;
  localparam logic [11:0] AddrStWindow = 12'h164;
  localparam logic [11:0] AddrStLock = 12'h168;
  localparam logic [11:0] AddrVoteCfg = 12'h170;
  localparam logic [11:0] AddrPassEntryThresh = 12'h180;
  localparam logic [11:0] AddrPassExitThresh = 12'h184;
  localparam logic [11:0] AddrPassHold = 12'h188;
  localparam logic [11:0] AddrPassStoppedLimit = 12'h18C;
  localparam logic [11:0] AddrTbCtrl = 12'h190;
  localparam logic [11:0] AddrTbNominalSecond = 12'h194;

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
  localparam logic [11:0] AddrPassStatus = 12'h520;
  localparam logic [11:0] AddrPassDrop = 12'h524;
  localparam logic [11:0] AddrTbStatus = 12'h540;
  localparam logic [11:0] AddrTbIncrement = 12'h544;
  localparam logic [11:0] AddrTbPpsCount = 12'h548;
  localparam logic [11:0] AddrTbReseed = 12'h54C;

  localparam int unsigned BufOverflowBit = 8;

  cfg_t shadow_q;
  cfg_t shadow_d;
  cfg_t active_q;
  logic pending_q;
  logic pready_q;
  logic [31:0] prdata_q;
  logic pslverr_q;
  logic [31:0] time_high_q;
  logic [IrqCauses-1:0] irq_status_q;
  logic [IrqCauses-1:0] irq_enable_q;
  logic irq_q;
  logic overflow_q;
  logic [15:0] lost_q;

  logic [11:0] addr;
  logic capture;
  logic access;
  logic write;
  logic [31:0] strobe_mask;
  logic [31:0] write_ones;

  logic cfg_hit;
  logic [31:0] cfg_image;
  logic [31:0] cfg_merged;
  logic status_hit;
  logic [31:0] status_image;
  logic host_hit;
  logic host_writable;
  logic [31:0] host_image;
  logic mapped;
  logic writable;
  logic error;

  logic apply_write;
  logic apply_take;
  logic cfg_match;
  logic [IrqCauses-1:0] irq_set;
  logic [IrqCauses-1:0] irq_clear;
  logic irq_enable_write;
  logic overflow_clear;

  assign addr = paddr_i;

  // Protection attributes carry no meaning here
  logic unused_prot;
  assign unused_prot = ^pprot_i;

  // Capture read data in the setup phase, and again in a wait state after reset
  assign capture = psel_i && !(penable_i && pready_q);
  assign access = psel_i && penable_i && pready_q;
  assign write = access && pwrite_i && !pslverr_q;

  assign strobe_mask = {{8{pstrb_i[3]}}, {8{pstrb_i[2]}}, {8{pstrb_i[1]}}, {8{pstrb_i[0]}}};
  assign write_ones = pwdata_i & strobe_mask;

  // Read image of the shadow configuration
  always_comb begin
    logic [11:0] chan;
    cfg_hit   = 1'b1;
    cfg_image = '0;
    case (addr)
      AddrChanEnable:       cfg_image[NumChannels-1:0] = shadow_q.chan_enable;
      AddrFeCfg: begin
        cfg_image[3:0]   = shadow_q.fe.dc_shift;
        cfg_image[27:16] = shadow_q.fe.clip_limit;
      end
      AddrCrGain: begin
        cfg_image[4:0]   = shadow_q.cr.kp_acq_shift;
        cfg_image[12:8]  = shadow_q.cr.ki_acq_shift;
        cfg_image[20:16] = shadow_q.cr.kp_trk_shift;
        cfg_image[28:24] = shadow_q.cr.ki_trk_shift;
      end
      AddrCrWindow: begin
        cfg_image[3:0]  = shadow_q.cr.lock_window_log2;
        cfg_image[11:8] = shadow_q.cr.slip_window_log2;
      end
      AddrCrLockThresh: begin
        cfg_image[15:0]  = shadow_q.cr.lock_enter_thresh;
        cfg_image[31:16] = shadow_q.cr.lock_exit_thresh;
      end
      AddrCrHold: begin
        cfg_image[7:0]   = shadow_q.cr.lock_enter_hold;
        cfg_image[15:8]  = shadow_q.cr.lock_exit_hold;
        cfg_image[23:16] = shadow_q.cr.gear_hold;
      end
      AddrCrFreqClamp:      cfg_image = shadow_q.cr.freq_clamp;
      AddrStGain: begin
        cfg_image[4:0]   = shadow_q.st.kp_acq_shift;
        cfg_image[12:8]  = shadow_q.st.ki_acq_shift;
        cfg_image[20:16] = shadow_q.st.kp_trk_shift;
        cfg_image[28:24] = shadow_q.st.ki_trk_shift;
      end
      AddrStWindow: begin
        cfg_image[3:0]   = shadow_q.st.step_shift;
        cfg_image[11:8]  = shadow_q.st.quality_window_log2;
        cfg_image[23:16] = shadow_q.st.window_half;
        cfg_image[29:24] = shadow_q.st.hist_crossings;
      end
      AddrStLock: begin
        cfg_image[15:0]  = shadow_q.st.lock_thresh;
        cfg_image[23:16] = shadow_q.st.lock_hold;
        cfg_image[31:24] = shadow_q.st.gear_hold;
      end
      AddrVoteCfg: begin
        cfg_image[15:0]  = shadow_q.vote.window_cycles;
        cfg_image[31:16] = shadow_q.vote.join_tolerance;
      end
      AddrPassEntryThresh:  cfg_image = shadow_q.pass.entry_thresh;
      AddrPassExitThresh:   cfg_image = shadow_q.pass.exit_thresh;
      AddrPassHold: begin
        cfg_image[7:0]  = shadow_q.pass.entry_hold;
        cfg_image[15:8] = shadow_q.pass.exit_hold;
      end
      AddrPassStoppedLimit: cfg_image[23:0] = shadow_q.pass.stopped_limit;
      AddrTbCtrl: begin
        cfg_image[0]     = shadow_q.tb.pps_enable;
        cfg_image[12:8]  = shadow_q.tb.kp_shift;
        cfg_image[20:16] = shadow_q.tb.ki_shift;
      end
      AddrTbNominalSecond:  cfg_image = shadow_q.tb.nominal_second;
      default:              cfg_hit = 1'b0;
    endcase

    for (int unsigned c = 0; c < NumChannels; c++) begin
      chan = 12'(c);
      if (addr == AddrChanGain + chan * ChanCfgStride) begin
        cfg_hit = 1'b1;
        cfg_image[15:0] = shadow_q.chan[c].gain;
      end
      if (addr == AddrChanDelay + chan * ChanCfgStride) begin
        cfg_hit = 1'b1;
        cfg_image[15:0] = shadow_q.chan[c].analog_delay;
        cfg_image[31:16] = shadow_q.chan[c].phase_delay;
      end
      if (addr == AddrChanCrossing + chan * ChanCfgStride) begin
        cfg_hit = 1'b1;
        cfg_image[15:0] = shadow_q.chan[c].crossing_offset;
      end
    end
  end

  // Write the strobed bytes into the shadow
  assign cfg_merged = (cfg_image & ~strobe_mask) | write_ones;

  always_comb begin
    logic [11:0] chan;
    chan     = '0;
    shadow_d = shadow_q;
    if (write && cfg_hit) begin
      case (addr)
        AddrChanEnable:       shadow_d.chan_enable = cfg_merged[NumChannels-1:0];
        AddrFeCfg: begin
          shadow_d.fe.dc_shift   = cfg_merged[3:0];
          shadow_d.fe.clip_limit = cfg_merged[27:16];
        end
        AddrCrGain: begin
          shadow_d.cr.kp_acq_shift = cfg_merged[4:0];
          shadow_d.cr.ki_acq_shift = cfg_merged[12:8];
          shadow_d.cr.kp_trk_shift = cfg_merged[20:16];
          shadow_d.cr.ki_trk_shift = cfg_merged[28:24];
        end
        AddrCrWindow: begin
          shadow_d.cr.lock_window_log2 = cfg_merged[3:0];
          shadow_d.cr.slip_window_log2 = cfg_merged[11:8];
        end
        AddrCrLockThresh: begin
          shadow_d.cr.lock_enter_thresh = cfg_merged[15:0];
          shadow_d.cr.lock_exit_thresh  = cfg_merged[31:16];
        end
        AddrCrHold: begin
          shadow_d.cr.lock_enter_hold = cfg_merged[7:0];
          shadow_d.cr.lock_exit_hold  = cfg_merged[15:8];
          shadow_d.cr.gear_hold       = cfg_merged[23:16];
        end
        AddrCrFreqClamp:      shadow_d.cr.freq_clamp = cfg_merged;
        AddrStGain: begin
          shadow_d.st.kp_acq_shift = cfg_merged[4:0];
          shadow_d.st.ki_acq_shift = cfg_merged[12:8];
          shadow_d.st.kp_trk_shift = cfg_merged[20:16];
          shadow_d.st.ki_trk_shift = cfg_merged[28:24];
        end
        AddrStWindow: begin
          shadow_d.st.step_shift          = cfg_merged[3:0];
          shadow_d.st.quality_window_log2 = cfg_merged[11:8];
          shadow_d.st.window_half         = cfg_merged[23:16];
          shadow_d.st.hist_crossings      = cfg_merged[29:24];
        end
        AddrStLock: begin
          shadow_d.st.lock_thresh = cfg_merged[15:0];
          shadow_d.st.lock_hold   = cfg_merged[23:16];
          shadow_d.st.gear_hold   = cfg_merged[31:24];
        end
        AddrVoteCfg: begin
          shadow_d.vote.window_cycles  = cfg_merged[15:0];
          shadow_d.vote.join_tolerance = cfg_merged[31:16];
        end
        AddrPassEntryThresh:  shadow_d.pass.entry_thresh = cfg_merged;
        AddrPassExitThresh:   shadow_d.pass.exit_thresh = cfg_merged;
        AddrPassHold: begin
          shadow_d.pass.entry_hold = cfg_merged[7:0];
          shadow_d.pass.exit_hold  = cfg_merged[15:8];
        end
        AddrPassStoppedLimit: shadow_d.pass.stopped_limit = cfg_merged[23:0];
        AddrTbCtrl: begin
          shadow_d.tb.pps_enable = cfg_merged[0];
          shadow_d.tb.kp_shift   = cfg_merged[12:8];
          shadow_d.tb.ki_shift   = cfg_merged[20:16];
        end
        AddrTbNominalSecond:  shadow_d.tb.nominal_second = cfg_merged;
        default:              ;
      endcase

      for (int unsigned c = 0; c < NumChannels; c++) begin
        chan = 12'(c);
        if (addr == AddrChanGain + chan * ChanCfgStride) begin
          shadow_d.chan[c].gain = cfg_merged[15:0];
        end
        if (addr == AddrChanDelay + chan * ChanCfgStride) begin
          shadow_d.chan[c].analog_delay = cfg_merged[15:0];
          shadow_d.chan[c].phase_delay  = cfg_merged[31:16];
        end
        if (addr == AddrChanCrossing + chan * ChanCfgStride) begin
          shadow_d.chan[c].crossing_offset = cfg_merged[15:0];
        end
      end
    end
  end

  // Read image of the unit status
  always_comb begin
    logic [11:0] chan;
    status_hit   = 1'b1;
    status_image = '0;
    case (addr)
      AddrVoteCount: begin
        status_image[15:0]  = status_i.vote.accepted_count;
        status_image[31:16] = status_i.vote.rejected_count;
      end
      AddrVoteClass: begin
        status_image[15:0]  = status_i.vote.selftest_count;
        status_image[31:16] = status_i.vote.outlier_count;
      end
      AddrVoteEvents: begin
        status_image[0] = status_i.vote.ev_reject;
        status_image[1] = status_i.vote.ev_selftest_outside;
      end
      AddrVoteLost:    status_image[15:0] = status_i.vote.lost_count;
      AddrPassStatus: begin
        status_image[0]     = status_i.pass.active;
        status_image[1]     = status_i.pass.stopped;
        status_image[2]     = status_i.pass.ev_passage;
        status_image[6:4]   = status_i.pass.chan_open;
        status_image[31:16] = status_i.pass.passage_count;
      end
      AddrPassDrop:    status_image[15:0] = status_i.pass.drop_count;
      AddrTbStatus: begin
        status_image[0] = status_i.tb.holdover;
        status_image[1] = status_i.tb.pps_valid;
        status_image[2] = status_i.tb.ev_pps_fault;
      end
      AddrTbIncrement: status_image = status_i.tb.increment;
      AddrTbPpsCount: begin
        status_image[15:0]  = status_i.tb.outlier_count;
        status_image[31:16] = status_i.tb.missing_count;
      end
      AddrTbReseed:    status_image[15:0] = status_i.tb.reseed_count;
      default:         status_hit = 1'b0;
    endcase

    for (int unsigned c = 0; c < NumChannels; c++) begin
      chan = 12'(c);
      if (addr == AddrVoteDisagree + chan * VoteDisagreeStride) begin
        status_hit = 1'b1;
        status_image[15:0] = status_i.vote.disagree_count[c];
      end
      if (addr == AddrFeStatus + chan * ChanStatusStride) begin
        status_hit = 1'b1;
        status_image[AdcWidth-1:0] = status_i.fe[c].stuck_mask;
        status_image[16] = status_i.fe[c].frozen;
        status_image[17] = status_i.fe[c].clip_fault;
        status_image[18] = status_i.fe[c].ev_fault;
      end
      if (addr == AddrFeStrobeEarly + chan * ChanStatusStride) begin
        status_hit = 1'b1;
        status_image[15:0] = status_i.fe[c].strobe_early_count;
      end
      if (addr == AddrFeCount + chan * ChanStatusStride) begin
        status_hit = 1'b1;
        status_image[15:0] = status_i.fe[c].clip_count;
        status_image[31:16] = status_i.fe[c].sat_count;
      end
      if (addr == AddrCrStatus + chan * ChanStatusStride) begin
        status_hit = 1'b1;
        status_image[0] = status_i.cr[c].lock;
        status_image[1] = status_i.cr[c].tracking;
        status_image[2] = status_i.cr[c].ev_lock_loss;
        status_image[3] = status_i.cr[c].ev_slip;
        status_image[31:16] = status_i.cr[c].lock_metric;
      end
      if (addr == AddrCrFreq + chan * ChanStatusStride) begin
        status_hit   = 1'b1;
        status_image = status_i.cr[c].freq_estimate;
      end
      if (addr == AddrCrCount + chan * ChanStatusStride) begin
        status_hit = 1'b1;
        status_image[15:0] = status_i.cr[c].lock_loss_count;
        status_image[31:16] = status_i.cr[c].slip_count;
      end
      if (addr == AddrStStatus + chan * ChanStatusStride) begin
        status_hit = 1'b1;
        status_image[0] = status_i.st[c].lock;
        status_image[1] = status_i.st[c].tracking;
        status_image[2] = status_i.st[c].ev_lock_loss;
        status_image[31:16] = status_i.st[c].quality;
      end
      if (addr == AddrStCount + chan * ChanStatusStride) begin
        status_hit = 1'b1;
        status_image[15:0] = status_i.st[c].lock_loss_count;
      end
      if (addr == AddrFrStatus + chan * ChanStatusStride) begin
        status_hit = 1'b1;
        status_image[1:0] = status_i.fr[c].state;
        status_image[2] = status_i.fr[c].ev_crc_fail;
        status_image[31:16] = status_i.fr[c].sync_count;
      end
      if (addr == AddrFrCrc + chan * ChanStatusStride) begin
        status_hit = 1'b1;
        status_image[15:0] = status_i.fr[c].crc_ok_count;
        status_image[31:16] = status_i.fr[c].crc_fail_count;
      end
      if (addr == AddrFrRepeat + chan * ChanStatusStride) begin
        status_hit = 1'b1;
        status_image[15:0] = status_i.fr[c].repeat_count;
      end
    end
  end

  // Read image of the host registers
  assign cfg_match = (shadow_q == active_q);

  always_comb begin
    host_hit      = 1'b1;
    host_writable = 1'b0;
    host_image    = '0;
    case (addr)
      AddrId: host_image = IdValue;
      AddrVersion: host_image = VersionValue;
      AddrCtrl: begin
        host_writable = 1'b1;
        host_image[0] = pending_q;
      end
      AddrCfgStatus: begin
        host_image[0] = pending_q;
        host_image[1] = cfg_match;
      end
      AddrIrqStatus: begin
        host_writable = 1'b1;
        host_image[IrqCauses-1:0] = irq_status_q;
      end
      AddrIrqEnable: begin
        host_writable = 1'b1;
        host_image[IrqCauses-1:0] = irq_enable_q;
      end
      AddrBufStatus: begin
        host_writable = 1'b1;
        host_image[3:0] = slots_used_i;
        host_image[BufOverflowBit] = overflow_q;
        host_image[31:16] = lost_q;
      end
      AddrRecSeq: host_image[15:0] = seq_next_i;
      AddrTimeLo: host_image = time_i[31:0];
      AddrTimeHi: host_image = time_high_q;
      default: host_hit = 1'b0;
    endcase
  end

  // Decode errors in the setup phase
  assign mapped = (cfg_hit || status_hit || host_hit) && (paddr_i[1:0] == 2'b00);
  assign writable = cfg_hit || host_writable;
  assign error = !mapped || (pwrite_i && !writable);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q <= 1'b1;
      if (capture) begin
        prdata_q  <= (pwrite_i || error) ? '0 : (cfg_image | status_image | host_image);
        pslverr_q <= error;
      end else if (access) begin
        prdata_q  <= '0;
        pslverr_q <= 1'b0;
      end
    end
  end

  assign pready_o  = pready_q;
  assign prdata_o  = prdata_q;
  assign pslverr_o = pslverr_q;

  // Latch the high word of the time on a read of the low word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_high_q <= '0;
    end else if (capture && !pwrite_i && addr == AddrTimeLo) begin
      time_high_q <= time_i[63:32];
    end
  end

  // Hold the apply request until no passage or self-test runs
  assign apply_write = write && addr == AddrCtrl && write_ones[0];
  assign apply_take  = pending_q && !passage_active_i && !selftest_active_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q  <= CfgReset;
      active_q  <= CfgReset;
      pending_q <= 1'b0;
    end else begin
      shadow_q <= shadow_d;
      if (apply_take) begin
        active_q <= shadow_q;
      end
      if (apply_write) begin
        pending_q <= 1'b1;
      end else if (apply_take) begin
        pending_q <= 1'b0;
      end
    end
  end

  assign cfg_o = active_q;

  // Latch interrupt causes, a new event wins over a clear
  always_comb begin
    irq_set = '0;
    irq_set[IrqRecord] = ev_record_i;
    irq_set[IrqOverflow] = ev_drop_i;
    irq_set[IrqReject] = status_i.vote.ev_reject;
    irq_set[IrqPps] = status_i.tb.ev_pps_fault;
    irq_set[IrqSelfTestOutside] = status_i.vote.ev_selftest_outside;
    irq_set[IrqPassage] = status_i.pass.ev_passage;
    for (int unsigned c = 0; c < NumChannels; c++) begin
      irq_set[IrqAdcFault] |= status_i.fe[c].ev_fault;
      irq_set[IrqLockLoss] |= status_i.cr[c].ev_lock_loss | status_i.st[c].ev_lock_loss;
    end
  end

  assign irq_clear = (write && addr == AddrIrqStatus) ? write_ones[IrqCauses-1:0] : '0;
  assign overflow_clear = write && addr == AddrBufStatus && write_ones[BufOverflowBit];

  // Keep the interrupt mask outside the shadow, so a write acts at once even while a long
  // passage holds the apply back
  assign irq_enable_write = write && addr == AddrIrqEnable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
      overflow_q   <= 1'b0;
      lost_q       <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (irq_enable_write) begin
        irq_enable_q <= (irq_enable_q & ~strobe_mask[IrqCauses-1:0]) | write_ones[IrqCauses-1:0];
      end
      irq_q      <= |(irq_status_q & irq_enable_q);
      overflow_q <= (overflow_q && !overflow_clear) || ev_drop_i;
      if (ev_drop_i && lost_q != '1) begin
        lost_q <= lost_q + 1'b1;
      end
    end
  end

  assign irq_o = irq_q;

  // APB4 protocol
  a_penable_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && !penable_i |=> psel_i && penable_i);

  a_addr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && !(penable_i && pready_q) |=> $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ));

  a_no_error_without_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> psel_i && penable_i);

  // Configuration changes only outside a passage or self-test
  a_active_gated :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      passage_active_i || selftest_active_i |=> $stable(
      active_q
  ));

endmodule
