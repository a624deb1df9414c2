// Shadow configuration registers

module qf_reg_config #(
    parameter type cfg_t = qf_pkg::qf_cfg_t
) (
    input  logic [11:0] addr_i,
    input  cfg_t        shadow_i,
    input  logic        write_i,
    input  logic [31:0] strobe_mask_i,
    input  logic [31:0] write_ones_i,
    output logic        hit_o,
    output logic [31:0] image_o,
    output cfg_t        shadow_o
);

  import qf_pkg::*;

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
  localparam logic [11:0] AddrStAcquire = 12'h16C;
  localparam logic [11:0] AddrStExit = 12'h170;
  localparam logic [11:0] AddrStExitThresh = 12'h174;
  localparam logic [11:0] AddrStMove = 12'h178;
  localparam logic [11:0] AddrVoteCfg = 12'h17C;
  localparam logic [11:0] AddrPassEntryThresh = 12'h180;
  localparam logic [11:0] AddrPassExitThresh = 12'h184;
  localparam logic [11:0] AddrPassHold = 12'h188;
  localparam logic [11:0] AddrPassStoppedLimit = 12'h18C;
  localparam logic [11:0] AddrTbCtrl = 12'h190;
  localparam logic [11:0] AddrTbNominalSecond = 12'h194;
  localparam logic [11:0] AddrVoteStamp = 12'h198;
  localparam logic [11:0] AddrInjInterval = 12'h1A0;
  localparam logic [11:0] AddrInjCtrl = 12'h1A4;
  localparam logic [11:0] AddrInjAmplitude = 12'h1A8;
  localparam logic [11:0] AddrInjFreq = 12'h1AC;
  localparam logic [11:0] AddrInjSeed = 12'h1B0;
  localparam logic [11:0] AddrInjRamp = 12'h1B4;
  localparam logic [11:0] AddrMonLimit = 12'h1C0;
  localparam logic [11:0] AddrMonLeak = 12'h1C4;
  localparam logic [11:0] AddrMonWatchdog = 12'h1C8;
  localparam logic [11:0] AddrMonSpread = 12'h1CC;
  localparam logic [11:0] AddrMonOverdue = 12'h1D0;
  localparam logic [11:0] AddrMonSafeMask = 12'h1D4;
  localparam logic [11:0] AddrMonStamp = 12'h1D8;
  localparam logic [11:0] AddrCombCfg = 12'h1E0;

  logic [31:0] merged;

  // Read image of the shadow
  always_comb begin
    logic [11:0] chan;
    hit_o   = 1'b1;
    image_o = '0;
    case (addr_i)
      AddrChanEnable:       image_o[NumChannels-1:0] = shadow_i.chan_enable;
      AddrFeCfg: begin
        image_o[3:0]   = shadow_i.fe.dc_shift;
        image_o[27:16] = shadow_i.fe.clip_limit;
      end
      AddrCrGain: begin
        image_o[4:0]   = shadow_i.cr.kp_acq_shift;
        image_o[12:8]  = shadow_i.cr.ki_acq_shift;
        image_o[20:16] = shadow_i.cr.kp_trk_shift;
        image_o[28:24] = shadow_i.cr.ki_trk_shift;
      end
      AddrCrWindow: begin
        image_o[3:0]   = shadow_i.cr.lock_window_log2;
        image_o[11:8]  = shadow_i.cr.slip_window_log2;
        image_o[23:16] = shadow_i.cr.slip_thresh;
        image_o[31:24] = shadow_i.cr.slip_snr_floor;
      end
      AddrCrLockThresh: begin
        image_o[15:0]  = shadow_i.cr.lock_enter_thresh;
        image_o[31:16] = shadow_i.cr.lock_exit_thresh;
      end
      AddrCrHold: begin
        image_o[7:0]   = shadow_i.cr.lock_enter_hold;
        image_o[15:8]  = shadow_i.cr.lock_exit_hold;
        image_o[23:16] = shadow_i.cr.gear_hold;
      end
      AddrCrFreqClamp:      image_o = shadow_i.cr.freq_clamp;
      AddrStGain: begin
        image_o[4:0]   = shadow_i.st.kp_acq_shift;
        image_o[12:8]  = shadow_i.st.ki_acq_shift;
        image_o[20:16] = shadow_i.st.kp_trk_shift;
        image_o[28:24] = shadow_i.st.ki_trk_shift;
      end
      AddrStWindow: begin
        image_o[3:0]   = shadow_i.st.step_shift;
        image_o[11:8]  = shadow_i.st.quality_window_log2;
        image_o[23:16] = shadow_i.st.window_half;
        image_o[29:24] = shadow_i.st.hist_crossings;
      end
      AddrStLock: begin
        image_o[15:0]  = shadow_i.st.lock_thresh;
        image_o[23:16] = shadow_i.st.lock_hold;
        image_o[31:24] = shadow_i.st.gear_hold;
      end
      AddrStAcquire: begin
        image_o[7:0]  = shadow_i.st.acquire_thresh;
        image_o[11:8] = shadow_i.st.acquire_shift;
      end
      AddrStExit: begin
        image_o[3:0]   = shadow_i.st.exit_window_log2;
        image_o[15:8]  = shadow_i.st.exit_far;
        image_o[23:16] = shadow_i.st.exit_hold;
      end
      AddrStExitThresh: begin
        image_o[15:0]  = shadow_i.st.exit_thresh;
        image_o[31:16] = shadow_i.st.reacquire_thresh;
      end
      AddrStMove: begin
        image_o[3:0]   = shadow_i.st.confirm_window_log2;
        image_o[7:4]   = shadow_i.st.watch_log2;
        image_o[11:8]  = shadow_i.st.move_window_log2;
        image_o[23:16] = shadow_i.st.move_margin;
        image_o[31:24] = shadow_i.st.watch_margin;
      end
      AddrVoteCfg: begin
        image_o[15:0]  = shadow_i.vote.window_cycles;
        image_o[31:16] = shadow_i.vote.join_tolerance;
      end
      AddrVoteStamp:        image_o[7:0] = shadow_i.vote.stamp_tolerance;
      AddrPassEntryThresh:  image_o = shadow_i.pass.entry_thresh;
      AddrPassExitThresh:   image_o = shadow_i.pass.exit_thresh;
      AddrPassHold: begin
        image_o[7:0]  = shadow_i.pass.entry_hold;
        image_o[15:8] = shadow_i.pass.exit_hold;
      end
      AddrPassStoppedLimit: image_o[23:0] = shadow_i.pass.stopped_limit;
      AddrTbCtrl: begin
        image_o[0]     = shadow_i.tb.pps_enable;
        image_o[12:8]  = shadow_i.tb.kp_shift;
        image_o[20:16] = shadow_i.tb.ki_shift;
      end
      AddrTbNominalSecond:  image_o = shadow_i.tb.nominal_second;
      AddrInjInterval:      image_o = shadow_i.inj.interval;
      AddrInjCtrl: begin
        image_o[15:0]  = shadow_i.inj.quiet_time;
        image_o[19:16] = shadow_i.inj.repeat_count;
        image_o[31:20] = shadow_i.inj.header_low;
      end
      AddrInjAmplitude:     image_o[15:0] = shadow_i.inj.amplitude;
      AddrInjFreq:          image_o = shadow_i.inj.freq_word;
      AddrInjSeed:          image_o[PrbsWidth-1:0] = shadow_i.inj.prbs_seed;
      AddrInjRamp: begin
        image_o[11:0]  = shadow_i.inj.ramp_step;
        image_o[23:16] = shadow_i.inj.abort_hold;
      end
      AddrMonLimit: begin
        image_o[7:0]   = shadow_i.mon.adc_limit;
        image_o[15:8]  = shadow_i.mon.lock_limit;
        image_o[23:16] = shadow_i.mon.crc_limit;
        image_o[31:24] = shadow_i.mon.missing_limit;
      end
      AddrMonLeak: begin
        image_o[15:0]  = shadow_i.mon.leak_period;
        image_o[23:16] = shadow_i.mon.leak_telegrams;
      end
      AddrMonWatchdog:      image_o[23:0] = shadow_i.mon.watchdog_time;
      AddrMonSpread:        image_o = shadow_i.mon.spread_limit;
      AddrMonOverdue:       image_o = shadow_i.mon.overdue_time;
      AddrMonSafeMask:      image_o = shadow_i.mon.safe_mask;
      AddrMonStamp:         image_o[7:0] = shadow_i.mon.stamp_limit;
      AddrCombCfg: begin
        image_o[CombDepthWidth-1:0] = shadow_i.comb.depth;
        image_o[8+:CombDistanceWidth] = shadow_i.comb.distance;
        image_o[20:16] = shadow_i.comb.step_thresh;
      end
      default:              hit_o = 1'b0;
    endcase

    for (int unsigned c = 0; c < NumChannels; c++) begin
      chan = 12'(c);
      if (addr_i == AddrChanGain + chan * ChanCfgStride) begin
        hit_o = 1'b1;
        image_o[15:0] = shadow_i.chan[c].gain;
      end
      if (addr_i == AddrChanDelay + chan * ChanCfgStride) begin
        hit_o = 1'b1;
        image_o[15:0] = shadow_i.chan[c].analog_delay;
        image_o[31:16] = shadow_i.chan[c].phase_delay;
      end
      if (addr_i == AddrChanCrossing + chan * ChanCfgStride) begin
        hit_o = 1'b1;
        image_o[15:0] = shadow_i.chan[c].crossing_offset;
      end
    end
  end

  // Merge the strobed bytes into the image
  assign merged = (image_o & ~strobe_mask_i) | write_ones_i;

  // Write the merged word into the shadow
  always_comb begin
    logic [11:0] chan;
    chan     = '0;
    shadow_o = shadow_i;
    if (write_i && hit_o) begin
      case (addr_i)
        AddrChanEnable:       shadow_o.chan_enable = merged[NumChannels-1:0];
        AddrFeCfg: begin
          shadow_o.fe.dc_shift   = merged[3:0];
          shadow_o.fe.clip_limit = merged[27:16];
        end
        AddrCrGain: begin
          shadow_o.cr.kp_acq_shift = merged[4:0];
          shadow_o.cr.ki_acq_shift = merged[12:8];
          shadow_o.cr.kp_trk_shift = merged[20:16];
          shadow_o.cr.ki_trk_shift = merged[28:24];
        end
        AddrCrWindow: begin
          shadow_o.cr.lock_window_log2 = merged[3:0];
          shadow_o.cr.slip_window_log2 = merged[11:8];
          shadow_o.cr.slip_thresh      = merged[23:16];
          shadow_o.cr.slip_snr_floor   = merged[31:24];
        end
        AddrCrLockThresh: begin
          shadow_o.cr.lock_enter_thresh = merged[15:0];
          shadow_o.cr.lock_exit_thresh  = merged[31:16];
        end
        AddrCrHold: begin
          shadow_o.cr.lock_enter_hold = merged[7:0];
          shadow_o.cr.lock_exit_hold  = merged[15:8];
          shadow_o.cr.gear_hold       = merged[23:16];
        end
        AddrCrFreqClamp:      shadow_o.cr.freq_clamp = merged;
        AddrStGain: begin
          shadow_o.st.kp_acq_shift = merged[4:0];
          shadow_o.st.ki_acq_shift = merged[12:8];
          shadow_o.st.kp_trk_shift = merged[20:16];
          shadow_o.st.ki_trk_shift = merged[28:24];
        end
        AddrStWindow: begin
          shadow_o.st.step_shift          = merged[3:0];
          shadow_o.st.quality_window_log2 = merged[11:8];
          shadow_o.st.window_half         = merged[23:16];
          shadow_o.st.hist_crossings      = merged[29:24];
        end
        AddrStLock: begin
          shadow_o.st.lock_thresh = merged[15:0];
          shadow_o.st.lock_hold   = merged[23:16];
          shadow_o.st.gear_hold   = merged[31:24];
        end
        AddrStAcquire: begin
          shadow_o.st.acquire_thresh = merged[7:0];
          shadow_o.st.acquire_shift  = merged[11:8];
        end
        AddrStExit: begin
          shadow_o.st.exit_window_log2 = merged[3:0];
          shadow_o.st.exit_far         = merged[15:8];
          shadow_o.st.exit_hold        = merged[23:16];
        end
        AddrStExitThresh: begin
          shadow_o.st.exit_thresh      = merged[15:0];
          shadow_o.st.reacquire_thresh = merged[31:16];
        end
        AddrStMove: begin
          shadow_o.st.confirm_window_log2 = merged[3:0];
          shadow_o.st.watch_log2          = merged[7:4];
          shadow_o.st.move_window_log2    = merged[11:8];
          shadow_o.st.move_margin         = merged[23:16];
          shadow_o.st.watch_margin        = merged[31:24];
        end
        AddrVoteCfg: begin
          shadow_o.vote.window_cycles  = merged[15:0];
          shadow_o.vote.join_tolerance = merged[31:16];
        end
        AddrVoteStamp:        shadow_o.vote.stamp_tolerance = merged[7:0];
        AddrPassEntryThresh:  shadow_o.pass.entry_thresh = merged;
        AddrPassExitThresh:   shadow_o.pass.exit_thresh = merged;
        AddrPassHold: begin
          shadow_o.pass.entry_hold = merged[7:0];
          shadow_o.pass.exit_hold  = merged[15:8];
        end
        AddrPassStoppedLimit: shadow_o.pass.stopped_limit = merged[23:0];
        AddrTbCtrl: begin
          shadow_o.tb.pps_enable = merged[0];
          shadow_o.tb.kp_shift   = merged[12:8];
          shadow_o.tb.ki_shift   = merged[20:16];
        end
        AddrTbNominalSecond:  shadow_o.tb.nominal_second = merged;
        AddrInjInterval:      shadow_o.inj.interval = merged;
        AddrInjCtrl: begin
          shadow_o.inj.quiet_time   = merged[15:0];
          shadow_o.inj.repeat_count = merged[19:16];
          shadow_o.inj.header_low   = merged[31:20];
        end
        AddrInjAmplitude:     shadow_o.inj.amplitude = merged[15:0];
        AddrInjFreq:          shadow_o.inj.freq_word = merged;
        AddrInjSeed:          shadow_o.inj.prbs_seed = merged[PrbsWidth-1:0];
        AddrInjRamp: begin
          shadow_o.inj.ramp_step  = merged[11:0];
          shadow_o.inj.abort_hold = merged[23:16];
        end
        AddrMonLimit: begin
          shadow_o.mon.adc_limit     = merged[7:0];
          shadow_o.mon.lock_limit    = merged[15:8];
          shadow_o.mon.crc_limit     = merged[23:16];
          shadow_o.mon.missing_limit = merged[31:24];
        end
        AddrMonLeak: begin
          shadow_o.mon.leak_period    = merged[15:0];
          shadow_o.mon.leak_telegrams = merged[23:16];
        end
        AddrMonWatchdog:      shadow_o.mon.watchdog_time = merged[23:0];
        AddrMonSpread:        shadow_o.mon.spread_limit = merged;
        AddrMonOverdue:       shadow_o.mon.overdue_time = merged;
        AddrMonSafeMask:      shadow_o.mon.safe_mask = merged;
        AddrMonStamp:         shadow_o.mon.stamp_limit = merged[7:0];
        AddrCombCfg: begin
          shadow_o.comb.depth       = merged[CombDepthWidth-1:0];
          shadow_o.comb.distance    = merged[8+:CombDistanceWidth];
          shadow_o.comb.step_thresh = merged[20:16];
        end
        default:              ;
      endcase

      for (int unsigned c = 0; c < NumChannels; c++) begin
        chan = 12'(c);
        if (addr_i == AddrChanGain + chan * ChanCfgStride) begin
          shadow_o.chan[c].gain = merged[15:0];
        end
        if (addr_i == AddrChanDelay + chan * ChanCfgStride) begin
          shadow_o.chan[c].analog_delay = merged[15:0];
          shadow_o.chan[c].phase_delay  = merged[31:16];
        end
        if (addr_i == AddrChanCrossing + chan * ChanCfgStride) begin
          shadow_o.chan[c].crossing_offset = merged[15:0];
        end
      end
    end
  end

  // Leave the shadow alone unless a write hits it
  // The case equality also holds on unknown bits, so that a start from X before reset passes.
  always_comb begin
    if (!(write_i && hit_o)) begin
      a_shadow_unchanged : assert final (shadow_o === shadow_i);
    end
  end

endmodule
