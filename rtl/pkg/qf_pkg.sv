// Qufu-BTM shared definitions

package qf_pkg;

  // Channels and sample formats
  localparam int unsigned NumChannels = 3;
  localparam int unsigned AdcWidth = 12;
  localparam int unsigned IqWidth = 16;
  localparam int unsigned SoftWidth = 16;

  // Clock schedule in 320 MHz cycles
  localparam int unsigned CyclesPerAdcSample = 10;
  localparam int unsigned DecimationFactor = 4;
  localparam int unsigned CyclesPerIqSample = CyclesPerAdcSample * DecimationFactor;
  localparam int unsigned SamplesPerBit = 16;
  localparam int unsigned CyclesPerBit = CyclesPerIqSample * SamplesPerBit;
  localparam int unsigned TicksPerCarrierPeriod = 80;

  // Decimation filter
  localparam int unsigned FirTaps = 76;

  // Time base
  localparam int unsigned TimeWidth = 64;
  localparam int unsigned TimeFracWidth = 32;
  localparam logic [31:0] NominalSecondTicks = 32'd320_000_000;

  // Telegram layout on air
  localparam int unsigned SyncBits = 32;
  localparam int unsigned HeaderBits = 16;
  localparam int unsigned DataBits = 944;
  localparam int unsigned CrcBits = 32;
  localparam int unsigned PayloadBits = HeaderBits + DataBits;
  localparam int unsigned TelegramBits = SyncBits + PayloadBits + CrcBits;
  localparam int unsigned PreambleBits = 56;
  localparam logic [SyncBits-1:0] SyncWord = 32'hCF74284F;
  localparam int unsigned SyncMaxErrors = 2;
  localparam int unsigned FramerIdleBits = 4;
  localparam int unsigned FramerIdleCycles = FramerIdleBits * CyclesPerBit;
  localparam int unsigned FramerFadeShift = 4;
  localparam logic [31:0] CrcPolynomial = 32'h04C11DB7;
  localparam logic [31:0] CrcInit = 32'hFFFFFFFF;
  localparam logic [31:0] CrcFinalXor = 32'hFFFFFFFF;
  localparam logic [3:0] SelfTestHeaderMark = 4'hF;

  // Telegram storage in 64-bit words
  localparam int unsigned WordWidth = 64;
  localparam int unsigned PayloadWords = PayloadBits / WordWidth;
  localparam int unsigned BankWords = PayloadWords + 1;
  localparam int unsigned BankWordAddrWidth = $clog2(BankWords);
  localparam int unsigned NumBanks = 4;
  localparam int unsigned BankWidth = $clog2(NumBanks);

  // Repeat combining
  localparam int unsigned CombPositions = PayloadBits + CrcBits;
  localparam int unsigned CombPositionWidth = $clog2(CombPositions);
  localparam int unsigned CombMaxDepth = 8;
  localparam int unsigned CombDepthWidth = 4;
  localparam int unsigned CombAmplitudeShift = 4;
  localparam int unsigned CombWeightShift = 10;
  localparam int unsigned CombTermWidth = 21;
  localparam int unsigned CombAccWidth = 24;
  localparam int unsigned CombWindow = 16;
  localparam int unsigned CombStepMin = 9;
  localparam int unsigned CombDistanceWidth = 8;
  localparam int unsigned CombLatency = 5;
  localparam int unsigned CombCauses = 8;
  localparam int unsigned CombCauseFrame = 0;
  localparam int unsigned CombCauseLoop = 1;
  localparam int unsigned CombCauseConfig = 2;
  localparam int unsigned CombCauseLock = 3;
  localparam int unsigned CombCausePassage = 4;
  localparam int unsigned CombCauseContent = 5;
  localparam int unsigned CombCauseStep = 6;
  localparam int unsigned CombCauseDepth = 7;

  // Coherent signs over the sync word against its last bit, bit i set where the bit i places
  // before the last one is negative
  function automatic logic [SyncBits-1:0] comb_sync_pattern();
    logic [SyncBits-1:0] pattern;
    pattern[0] = 1'b0;
    for (int i = 1; i < SyncBits; i++) begin
      pattern[i] = pattern[i-1] ^ SyncWord[i-1];
    end
    return pattern;
  endfunction

  localparam logic [SyncBits-1:0] CombSyncPattern = comb_sync_pattern();

  // Self-test DAC
  localparam int unsigned DacUnits = 15;
  localparam int unsigned PrbsWidth = 31;

  // Safety monitor fault word, one byte per channel and one for the block
  localparam int unsigned FaultWidth = 32;
  localparam int unsigned FaultChanBits = 8;
  localparam int unsigned FaultAdc = 0;
  localparam int unsigned FaultLock = 1;
  localparam int unsigned FaultCrc = 2;
  localparam int unsigned FaultMissing = 3;
  localparam int unsigned FaultContent = 4;
  localparam int unsigned FaultSelfTest = 5;
  localparam int unsigned FaultPassage = 6;
  localparam int unsigned FaultStamp = 7;
  localparam int unsigned FaultBlockLsb = NumChannels * FaultChanBits;
  localparam int unsigned FaultWatchdog = FaultBlockLsb + 0;
  localparam int unsigned FaultOverflow = FaultBlockLsb + 1;
  localparam int unsigned FaultOverdue = FaultBlockLsb + 2;
  localparam int unsigned FaultSelfTestOutside = FaultBlockLsb + 3;
  localparam int unsigned FaultStrobe = FaultBlockLsb + 4;

  // Record buffer
  localparam int unsigned RecordSlots = 8;
  localparam int unsigned SlotWords = 32;
  localparam int unsigned RecordRamWords = RecordSlots * SlotWords;

  // Fixed path latencies in cycles, see the interface specification
  localparam int unsigned LatFrontEnd = 15;
  localparam int unsigned LatCarrier = 21;
  localparam int unsigned LatBoundary = LatFrontEnd + LatCarrier + CyclesPerAdcSample * (FirTaps - 1) / 2;
  localparam int unsigned LatEnvelope =
      LatFrontEnd + (CyclesPerAdcSample * (FirTaps - 1) - CyclesPerIqSample * (SamplesPerBit - 1)) / 2;
  localparam int unsigned LatPps = 3;
  localparam int unsigned LatOdometer = 3;
  localparam int unsigned LatCompensation = 2;

  typedef logic [TimeWidth-1:0] qf_time_t;
  typedef logic [NumChannels-1:0] qf_chan_mask_t;

  // Configuration

  typedef struct packed {
    logic [15:0] gain;
    logic [15:0] analog_delay;
    logic [15:0] phase_delay;
    logic [15:0] crossing_offset;
  } qf_chan_cfg_t;

  typedef struct packed {
    logic [3:0]  dc_shift;
    logic [11:0] clip_limit;
  } qf_fe_cfg_t;

  typedef struct packed {
    logic [4:0]  kp_acq_shift;
    logic [4:0]  ki_acq_shift;
    logic [4:0]  kp_trk_shift;
    logic [4:0]  ki_trk_shift;
    logic [3:0]  lock_window_log2;
    logic [15:0] lock_enter_thresh;
    logic [15:0] lock_exit_thresh;
    logic [7:0]  lock_enter_hold;
    logic [7:0]  lock_exit_hold;
    logic [7:0]  gear_hold;
    logic [3:0]  slip_window_log2;
    logic [31:0] freq_clamp;
    logic [7:0]  slip_thresh;
    logic [7:0]  slip_snr_floor;
  } qf_cr_cfg_t;

  typedef struct packed {
    logic [4:0]  kp_acq_shift;
    logic [4:0]  ki_acq_shift;
    logic [4:0]  kp_trk_shift;
    logic [4:0]  ki_trk_shift;
    logic [3:0]  step_shift;
    logic [7:0]  window_half;
    logic [5:0]  hist_crossings;
    logic [3:0]  quality_window_log2;
    logic [15:0] lock_thresh;
    logic [7:0]  lock_hold;
    logic [7:0]  gear_hold;
    logic [3:0]  acquire_shift;
    logic [7:0]  acquire_thresh;
    logic [3:0]  exit_window_log2;
    logic [7:0]  exit_far;
    logic [15:0] exit_thresh;
    logic [7:0]  exit_hold;
    logic [15:0] reacquire_thresh;
    logic [3:0]  confirm_window_log2;
    logic [3:0]  move_window_log2;
    logic [7:0]  move_margin;
    logic [3:0]  watch_log2;
    logic [7:0]  watch_margin;
  } qf_st_cfg_t;

  typedef struct packed {
    logic [15:0] window_cycles;
    logic [15:0] join_tolerance;
    logic [7:0]  stamp_tolerance;
  } qf_vote_cfg_t;

  typedef struct packed {
    logic [31:0] entry_thresh;
    logic [31:0] exit_thresh;
    logic [7:0]  entry_hold;
    logic [7:0]  exit_hold;
    logic [23:0] stopped_limit;
  } qf_pass_cfg_t;

  typedef struct packed {
    logic        pps_enable;
    logic [31:0] nominal_second;
    logic [4:0]  kp_shift;
    logic [4:0]  ki_shift;
  } qf_tb_cfg_t;

  typedef struct packed {
    logic [31:0]          interval;
    logic [15:0]          quiet_time;
    logic [3:0]           repeat_count;
    logic [11:0]          header_low;
    logic [15:0]          amplitude;
    logic [31:0]          freq_word;
    logic [PrbsWidth-1:0] prbs_seed;
    logic [11:0]          ramp_step;
    logic [7:0]           abort_hold;
  } qf_inj_cfg_t;

  typedef struct packed {
    logic [7:0]            adc_limit;
    logic [7:0]            lock_limit;
    logic [7:0]            crc_limit;
    logic [7:0]            missing_limit;
    logic [15:0]           leak_period;
    logic [23:0]           watchdog_time;
    logic [31:0]           spread_limit;
    logic [31:0]           overdue_time;
    logic [FaultWidth-1:0] safe_mask;
    logic [7:0]            leak_telegrams;
    logic [7:0]            stamp_limit;
  } qf_mon_cfg_t;

  typedef struct packed {
    logic [CombDepthWidth-1:0]    depth;
    logic [CombDistanceWidth-1:0] distance;
    logic [4:0]                   step_thresh;
  } qf_comb_cfg_t;

  typedef struct packed {
    qf_chan_mask_t                  chan_enable;
    qf_chan_cfg_t [NumChannels-1:0] chan;
    qf_fe_cfg_t                     fe;
    qf_cr_cfg_t                     cr;
    qf_st_cfg_t                     st;
    qf_vote_cfg_t                   vote;
    qf_pass_cfg_t                   pass;
    qf_tb_cfg_t                     tb;
    qf_inj_cfg_t                    inj;
    qf_mon_cfg_t                    mon;
    qf_comb_cfg_t                   comb;
  } qf_cfg_t;

  localparam qf_chan_cfg_t ChanCfgReset = '{
      gain: 16'h0100,
      analog_delay: 16'd0,
      phase_delay: 16'd0,
      crossing_offset: 16'd0
  };

  localparam qf_cfg_t CfgReset = '{
      chan_enable: 3'b111,
      chan: {ChanCfgReset, ChanCfgReset, ChanCfgReset},
      fe: '{dc_shift: 4'd10, clip_limit: 12'd16},
      cr: '{
          kp_acq_shift: 5'd4,
          ki_acq_shift: 5'd9,
          kp_trk_shift: 5'd7,
          ki_trk_shift: 5'd14,
          lock_window_log2: 4'd4,
          lock_enter_thresh: 16'h2000,
          lock_exit_thresh: 16'h0800,
          lock_enter_hold: 8'd2,
          lock_exit_hold: 8'd4,
          gear_hold: 8'd1,
          slip_window_log2: 4'd5,
          freq_clamp: 32'h0062_4DD3,
          slip_thresh: 8'd102,
          slip_snr_floor: 8'd38
      },
      st: '{
          kp_acq_shift: 5'd2,
          ki_acq_shift: 5'd11,
          kp_trk_shift: 5'd4,
          ki_trk_shift: 5'd13,
          step_shift: 4'd1,
          window_half: 8'd24,
          hist_crossings: 6'd16,
          quality_window_log2: 4'd4,
          lock_thresh: 16'h0100,
          lock_hold: 8'd2,
          gear_hold: 8'd16,
          acquire_shift: 4'd8,
          acquire_thresh: 8'd48,
          exit_window_log2: 4'd8,
          exit_far: 8'd16,
          exit_thresh: 16'd180,
          exit_hold: 8'd1,
          reacquire_thresh: 16'h0100,
          confirm_window_log2: 4'd5,
          move_window_log2: 4'd7,
          move_margin: 8'd8,
          watch_log2: 4'd5,
          watch_margin: 8'd0
      },
      vote: '{window_cycles: 16'd3840, join_tolerance: 16'd2880, stamp_tolerance: 8'd16},
      pass: '{
          entry_thresh: 32'h0010_0000,
          exit_thresh: 32'h0008_0000,
          entry_hold: 8'd4,
          exit_hold: 8'd4,
          stopped_limit: 24'd500_000
      },
      tb: '{
          pps_enable: 1'b1,
          nominal_second: NominalSecondTicks,
          kp_shift: 5'd4,
          ki_shift: 5'd10
      },
      inj: '{
          interval: 32'd0,
          quiet_time: 16'd3072,
          repeat_count: 4'd4,
          header_low: 12'h000,
          amplitude: 16'h1000,
          freq_word: 32'd53_687_091,
          prbs_seed: 31'h7FFF_FFFF,
          ramp_step: 12'd80,
          abort_hold: 8'd2
      },
      mon: '{
          adc_limit: 8'd1,
          lock_limit: 8'd4,
          crc_limit: 8'd4,
          missing_limit: 8'd4,
          leak_period: 16'd8192,
          watchdog_time: 24'd3072,
          spread_limit: 32'd3_200_000,
          overdue_time: 32'd0,
          safe_mask: 32'h0900_0000,
          leak_telegrams: 8'd1,
          stamp_limit: 8'd4
      },
      comb: '{depth: 4'd1, distance: 8'd32, step_thresh: 5'd12}
  };

  // Unit data between stages

  typedef struct packed {
    logic                      valid;
    logic signed [IqWidth-1:0] i;
    logic signed [IqWidth-1:0] q;
  } qf_iq_t;

  typedef struct packed {
    logic                      valid;
    logic signed [IqWidth-1:0] i;
    logic signed [IqWidth-1:0] q;
    logic [15:0]               phase;
  } qf_ref_iq_t;

  typedef struct packed {
    logic                        valid;
    logic                        locked;
    logic signed [SoftWidth-1:0] level;
    qf_time_t                    stamp;
  } qf_bit_t;

  typedef struct packed {
    logic [CombDepthWidth-1:0] depth;
    logic                      valid;
    logic [BankWidth-1:0]      bank;
    logic                      crc_ok;
    logic                      repeat_match;
    logic [1:0]                sync_errors;
    logic [15:0]               quality;
    logic                      stamp_locked;
    logic                      stamp_held;
    qf_time_t                  stamp;
  } qf_frame_done_t;

  typedef struct packed {
    logic                         enable;
    logic [BankWidth-1:0]         bank;
    logic [BankWordAddrWidth-1:0] word;
  } qf_bank_read_t;

  // Framer to combiner, one-cycle pulses with their qualifiers
  typedef struct packed {
    logic start;
    logic coasted;
    logic same_phase;
    logic drop;
    logic finish;
    logic combined;
    logic content;
  } qf_comb_ctl_t;

  // Combiner to framer, the bit CombLatency cycles after its bit_i.valid, and the accumulation
  typedef struct packed {
    logic                      valid;
    logic                      bit_value;
    logic [CombDepthWidth-1:0] depth;
    logic                      voided;
  } qf_comb_bit_t;

  typedef enum logic [1:0] {
    PassEntry = 2'd0,
    PassExit = 2'd1,
    PassStopped = 2'd2
  } qf_pass_event_e;

  typedef struct packed {
    logic           valid;
    qf_pass_event_e kind;
    logic           centre_valid;
    qf_time_t       stamp;
    logic [31:0]    centre_before;
  } qf_pass_event_t;

  typedef struct packed {
    logic                 valid;
    logic                 last;
    logic [WordWidth-1:0] data;
  } qf_rec_word_t;

  // Envelope level against the passage thresholds, one valid cycle per envelope sample
  typedef struct packed {
    logic valid;
    logic above_entry;
    logic below_exit;
  } qf_env_level_t;

  // Read of the injected telegram, answered in the next cycle like a bank read
  typedef struct packed {
    logic                         enable;
    logic [BankWordAddrWidth-1:0] word;
  } qf_expect_read_t;

  // Outcome of one vote, one valid cycle per decided group
  typedef struct packed {
    logic          valid;
    qf_chan_mask_t combined;
    logic          conflict;
    logic          accepted;
    logic          selftest;
    qf_chan_mask_t eligible;
    qf_chan_mask_t joined;
    qf_chan_mask_t member;
    qf_chan_mask_t crc_ok;
    qf_chan_mask_t agree;
    qf_chan_mask_t expect_match;
    qf_chan_mask_t stamp_apart;
    logic          stamp_untrusted;
  } qf_vote_result_t;

  // Host requests that act at once, one-cycle pulses
  typedef struct packed {
    logic                  selftest_request;
    logic [FaultWidth-1:0] fault_clear;
  } qf_host_ctrl_t;

  typedef struct packed {
    logic [31:0] count;
    qf_time_t    stamp;
  } qf_odo_t;

  // Records on the stream

  typedef enum logic [3:0] {
    RecTelegram = 4'h1,
    RecSelfTest = 4'h2,
    RecPassEntry = 4'h3,
    RecPassExit = 4'h4,
    RecPassStopped = 4'h5
  } qf_rec_type_e;

  localparam int unsigned TelegramRecordWords = 10 + PayloadWords;
  localparam int unsigned PassageRecordWords = 8;

  typedef struct packed {
    qf_rec_type_e  rec_type;
    logic [5:0]    length;
    logic [15:0]   seq_num;
    logic [5:0]    flags;
    qf_chan_mask_t member;
    qf_chan_mask_t crc_ok;
    qf_chan_mask_t agree;
    qf_chan_mask_t repeat_match;
    qf_chan_mask_t outlier;
    qf_chan_mask_t prelock;
    qf_chan_mask_t stamp_apart;
    qf_chan_mask_t combined;
    logic [7:0]    reserved;
  } qf_rec_header_t;

  localparam int unsigned RecSequenceLsb = 38;

  // Telegram record flags
  localparam int unsigned FlagSelfTestOutside = 0;
  localparam int unsigned FlagStampUntrusted = 1;

  // Passage record flags
  localparam int unsigned FlagCentreValid = 0;

  // Status

  typedef struct packed {
    logic [15:0]         strobe_early_count;
    logic [AdcWidth-1:0] stuck_mask;
    logic                frozen;
    logic                clip_fault;
    logic [15:0]         clip_count;
    logic [15:0]         sat_count;
    logic                ev_fault;
  } qf_fe_status_t;

  typedef struct packed {
    logic        lock;
    logic        tracking;
    logic [15:0] lock_metric;
    logic [31:0] freq_estimate;
    logic [15:0] lock_loss_count;
    logic [15:0] slip_count;
    logic        ev_lock_loss;
    logic        ev_slip;
  } qf_cr_status_t;

  typedef struct packed {
    logic        lock;
    logic        tracking;
    logic [15:0] quality;
    logic [15:0] lock_loss_count;
    logic [15:0] watch_count;
    logic        ev_lock_loss;
  } qf_st_status_t;

  typedef enum logic [1:0] {
    FrameHunt = 2'd0,
    FrameUnconfirmed = 2'd1,
    FrameConfirmed = 2'd2
  } qf_frame_state_e;

  typedef struct packed {
    qf_frame_state_e state;
    logic [15:0]     sync_count;
    logic [15:0]     crc_ok_count;
    logic [15:0]     crc_fail_count;
    logic [15:0]     repeat_count;
    logic            ev_crc_fail;
    logic [15:0]     timeout_count;
  } qf_fr_status_t;

  typedef struct packed {
    logic [15:0]                  accepted_count;
    logic [15:0]                  rejected_count;
    logic [15:0]                  selftest_count;
    logic [15:0]                  outlier_count;
    logic [NumChannels-1:0][15:0] disagree_count;
    logic [15:0]                  lost_count;
    logic [15:0]                  stamp_apart_count;
    logic [15:0]                  stamp_untrusted_count;
    logic                         ev_reject;
    logic                         ev_selftest_outside;
  } qf_vote_status_t;

  typedef struct packed {
    logic [CombDepthWidth-1:0]   depth;
    logic                        flip;
    logic [15:0]                 combined_count;
    logic [15:0]                 step_count;
    logic [15:0]                 correct_count;
    logic [CombCauses-1:0][15:0] restart_count;
  } qf_comb_status_t;

  typedef struct packed {
    logic          active;
    qf_chan_mask_t chan_open;
    logic          stopped;
    logic [15:0]   passage_count;
    logic [15:0]   drop_count;
    logic          ev_passage;
  } qf_pass_status_t;

  typedef struct packed {
    logic        holdover;
    logic        pps_valid;
    logic [31:0] increment;
    logic [15:0] outlier_count;
    logic [15:0] missing_count;
    logic [15:0] reseed_count;
    logic        ev_pps_fault;
  } qf_tb_status_t;

  typedef enum logic [2:0] {
    InjIdle = 3'd0,
    InjQuiet = 3'd1,
    InjPrepare = 3'd2,
    InjSend = 3'd3,
    InjSettle = 3'd4
  } qf_inj_state_e;

  typedef struct packed {
    qf_inj_state_e state;
    logic          active;
    logic          pending;
    qf_chan_mask_t last_pass;
    qf_chan_mask_t last_fail;
    logic          last_aborted;
    logic [15:0]   pass_count;
    logic [15:0]   fail_count;
    logic [15:0]   abort_count;
    logic          ev_done;
    logic          ev_abort;
    logic          ev_abort_telegram;
  } qf_inj_status_t;

  typedef struct packed {
    logic [7:0] adc;
    logic [7:0] lock;
    logic [7:0] crc;
    logic [7:0] missing;
    logic [7:0] stamp;
  } qf_mon_level_t;

  typedef struct packed {
    logic [FaultWidth-1:0]           fault;
    qf_chan_mask_t                   healthy;
    logic                            safe_state;
    qf_mon_level_t [NumChannels-1:0] level;
    logic                            ev_fault;
  } qf_mon_status_t;

  typedef struct packed {
    qf_fe_status_t [NumChannels-1:0]   fe;
    qf_cr_status_t [NumChannels-1:0]   cr;
    qf_st_status_t [NumChannels-1:0]   st;
    qf_fr_status_t [NumChannels-1:0]   fr;
    qf_vote_status_t                   vote;
    qf_pass_status_t                   pass;
    qf_tb_status_t                     tb;
    qf_inj_status_t                    inj;
    qf_mon_status_t                    mon;
    qf_comb_status_t [NumChannels-1:0] comb;
  } qf_status_t;

  // Interrupt causes
  localparam int unsigned IrqRecord = 0;
  localparam int unsigned IrqOverflow = 1;
  localparam int unsigned IrqReject = 2;
  localparam int unsigned IrqAdcFault = 3;
  localparam int unsigned IrqLockLoss = 4;
  localparam int unsigned IrqPps = 5;
  localparam int unsigned IrqSelfTestOutside = 6;
  localparam int unsigned IrqPassage = 7;
  localparam int unsigned IrqFault = 8;
  localparam int unsigned IrqSelfTest = 9;
  localparam int unsigned IrqCauses = 10;

endpackage
