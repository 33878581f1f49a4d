// Shared sizes, formats, registers and packet fields of the Lintel-BF binaural beamformer.
package lntl_bf_pkg;

  // SIZES
  localparam int unsigned BeamTaps = 16;
  localparam int unsigned BeamTapW = 4;
  localparam int unsigned Taps = 64;  // adaptive filter
  localparam int unsigned TapW = 6;
  localparam int unsigned RsPhases = 64;
  localparam int unsigned RsPhaseW = 6;
  localparam int unsigned RsTaps = 8;
  localparam int unsigned RsTapW = 3;
  localparam int unsigned RsLead = 3;  // slots before I in the resampler window
  localparam int unsigned FrameTicks = 32;
  localparam int unsigned FrameTickW = 5;
  localparam int unsigned FrameWords = 16;  // payload words of one frame
  localparam int unsigned StoreDepth = 256;  // delay store, y and x_f
  localparam int unsigned StorePtrW = 8;
  localparam int unsigned Slots = 256;  // jitter buffer
  localparam int unsigned SlotW = 8;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned StampDepth = 8;  // TX and RX timestamp tables
  localparam int unsigned StampIndexW = 3;
  localparam int unsigned PassBound = 256;  // cycles from a microphone transfer to its output beat
  localparam int unsigned ClearCycles = 256;  // clear walk of the delay store after reset

  // NUMBER FORMATS
  localparam int unsigned SampleW = 16;  // Q1.15
  localparam int unsigned BeamCoefW = 16;  // Q2.14
  localparam int unsigned BeamAccW = 40;
  localparam int unsigned BeamShift = 14;
  localparam int unsigned RsCoefW = 16;  // Q1.15
  localparam int unsigned RsAccW = 36;
  localparam int unsigned RsShift = 15;
  localparam int unsigned CoefW = 32;  // Q2.30
  localparam int unsigned FilterCoefW = 18;  // Q2.16
  localparam int unsigned FilterCoefShift = CoefW - FilterCoefW;
  localparam int unsigned AccW = 40;  // filter sum, Q3.31
  localparam int unsigned AccShift = 16;
  localparam int unsigned PowerW = 38;  // P_b
  localparam int unsigned DenW = PowerW + 1;
  localparam int unsigned LeadW = 6;
  localparam int unsigned RecipIndexW = 6;
  localparam int unsigned RecipW = 16;
  localparam int unsigned StepScale = 16;
  localparam int unsigned StepBias = 30;
  localparam int unsigned StepW = 16;
  localparam int unsigned StepShiftW = 7;  // signed, -30 to 32
  localparam int signed StepShiftMax = 32;
  localparam int unsigned EtaW = 8;  // Q0.8
  localparam int unsigned FadeTicks = 32;
  localparam int unsigned FadeW = 6;  // 0 to 32
  localparam int unsigned FadeShift = 5;

  // TIME BASE AND LOOP
  localparam int unsigned TickW = 24;  // tick index
  localparam int unsigned FracW = 8;
  localparam int unsigned TimeW = TickW + FracW;  // local time and timestamps
  localparam int unsigned CycleCountW = 16;  // cycles since the last transfer, saturating
  localparam int unsigned RecipTickW = 16;  // TICK_RECIP
  localparam int unsigned FrameNumW = TickW - FrameTickW;  // 19-bit frame number
  localparam int unsigned SeqW = 16;
  localparam int unsigned ThetaW = 48;  // 24.24
  localparam int unsigned ThetaFracW = 24;
  localparam int unsigned EpsW = 24;  // units of 2^-32 tick per tick
  localparam int unsigned EpsStepShift = 8;  // epsilon to theta units
  localparam int unsigned GainW = 5;
  localparam int unsigned GearW = 2;  // 0 acquisition to 3 tracking
  localparam int unsigned GearFirstShift = 3;  // gear 1 above ACQ_COUNT / 8
  localparam int unsigned GearSecondShift = 2;  // gear 2 above ACQ_COUNT / 4
  localparam int unsigned GearTrackShift = 1;  // tracking gains above ACQ_COUNT / 2
  localparam int unsigned KpGearStep = 1;  // KP_ACQ step per gear, capped at KP
  localparam int unsigned KiGearStep = 2;  // KI_ACQ step per gear, capped at KI
  localparam int unsigned TolW = 16;  // units of 2^-8 tick
  localparam int unsigned MeasCountW = 8;
  localparam int unsigned RunW = 5;
  localparam int unsigned LockRun = 16;
  localparam int unsigned OutlierLimit = 4;
  localparam int unsigned LatencyW = 32;
  localparam int unsigned RestartSpan = 8;  // frames from the expected frame
  localparam logic signed [ThetaW-1:0] CorrLimit = ThetaW'(1 << 22);  // a quarter tick
  localparam logic signed [EpsW-1:0] EpsLimit = EpsW'(1 << 22);  // 2^-10 tick per tick

  typedef logic [TickW-1:0] tick_t;
  typedef logic [TimeW-1:0] time_t;
  typedef logic [SeqW-1:0] seq_t;
  typedef logic signed [SampleW-1:0] sample_t;
  typedef logic signed [BeamCoefW-1:0] beam_coef_t;
  typedef logic signed [CoefW-1:0] coef_t;
  typedef logic signed [FilterCoefW-1:0] fcoef_t;
  typedef logic signed [AccW-1:0] acc_t;
  typedef logic [PowerW-1:0] power_t;
  typedef logic signed [StepW-1:0] step_t;
  typedef logic signed [StepShiftW-1:0] step_shift_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [ThetaW-1:0] theta_t;
  typedef logic signed [EpsW-1:0] eps_t;

  // SETTINGS WORD
  localparam int unsigned MuShiftW = 4;
  localparam int unsigned LeakShiftW = 5;
  localparam int unsigned SettingsW = 24;

  typedef enum logic [1:0] {
    ModeLocal    = 2'd0,
    ModeBinaural = 2'd1,
    ModeBypass   = 2'd2,
    ModeReserved = 2'd3
  } mode_e;

  // bits 23:16 eta, 12:8 leak shift, 7:4 mu shift, 2 adapt, 1:0 mode
  typedef struct packed {
    logic [EtaW-1:0] eta;
    logic [2:0] reserved_hi;
    logic [LeakShiftW-1:0] leak_shift;
    logic [MuShiftW-1:0] mu_shift;
    logic reserved_lo;
    logic adapt;
    mode_e mode;
  } settings_t;

  localparam settings_t SettingsReset = '{
      eta: '0,
      reserved_hi: '0,
      leak_shift: '0,
      mu_shift: MuShiftW'(4),
      reserved_lo: 1'b0,
      adapt: 1'b0,
      mode: ModeLocal
  };

  // EPOCHS: a 15-bit counter in bits 15:1, the owner's side in bit 0
  localparam int unsigned EpochW = 16;
  localparam int unsigned EpochCountW = 15;
  typedef logic [EpochW-1:0] epoch_t;

  localparam logic SideLeft = 1'b1;
  localparam logic SideRight = 1'b0;

  // GEARS OF THE LOOP
  typedef enum logic [GearW-1:0] {
    GearAcquire = 2'd0,
    GearFirst   = 2'd1,
    GearSecond  = 2'd2,
    GearTrack   = 2'd3
  } gear_e;

  // LINK STATES
  typedef enum logic [1:0] {
    LinkOff     = 2'd0,
    LinkAcquire = 2'd1,
    LinkLocked  = 2'd2,
    LinkLost    = 2'd3
  } link_state_e;

  // PACKETS
  localparam int unsigned WordW = 32;
  localparam int unsigned HeaderWords = 8;
  localparam int unsigned PacketWords = HeaderWords + FrameWords + 1;  // 25
  localparam int unsigned RedundantWords = PacketWords + FrameWords;  // 41
  localparam int unsigned PacketWordW = 6;
  localparam int unsigned Version = 1;
  localparam int unsigned VersionW = 4;

  // header as sent and parsed; the payload follows it
  typedef struct packed {
    seq_t seq;
    logic [3:0] reserved0;
    logic pending_valid;
    logic echo_valid;
    logic prev_valid;
    link_state_e link_state;
    logic redundant;
    logic fresh;
    logic side;
    logic [VersionW-1:0] version;
  } format_word_t;

  typedef struct packed {
    format_word_t format;
    logic [7:0] delay;
    seq_t pending_frame;
    time_t prev_tx_time;
    seq_t prev_seq;
    seq_t echo_seq;
    time_t echo_rx_time;
    settings_t active;
    epoch_t active_epoch;
    epoch_t pending_epoch;
    settings_t pending;
  } header_t;

  // agreement fields of one side
  typedef struct packed {
    logic fresh;
    logic side;
    settings_t active;
    epoch_t active_epoch;
    logic pending_valid;
    epoch_t pending_epoch;
    settings_t pending;
    seq_t pending_frame;
  } agree_fields_t;

  // APB4
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned ApbStrbW = 4;
  localparam int unsigned ApbProtW = 3;
  localparam int unsigned CounterW = 32;
  localparam int unsigned CoefAddrW = 8;

  // REGISTER OFFSETS
  localparam logic [ApbAddrW-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrW-1:0] AddrCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] AddrIrqStatus = 12'h00C;
  localparam logic [ApbAddrW-1:0] AddrIrqEnable = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrDelay = 12'h014;
  localparam logic [ApbAddrW-1:0] AddrTickRecip = 12'h018;
  localparam logic [ApbAddrW-1:0] AddrTickCount = 12'h01C;
  localparam logic [ApbAddrW-1:0] AddrLead = 12'h020;
  localparam logic [ApbAddrW-1:0] AddrLoopGains = 12'h024;
  localparam logic [ApbAddrW-1:0] AddrAcqCount = 12'h028;
  localparam logic [ApbAddrW-1:0] AddrLinkTimeout = 12'h02C;
  localparam logic [ApbAddrW-1:0] AddrTolerance = 12'h030;
  localparam logic [ApbAddrW-1:0] AddrSettings = 12'h034;
  localparam logic [ApbAddrW-1:0] AddrPropose = 12'h038;
  localparam logic [ApbAddrW-1:0] AddrActive = 12'h03C;
  localparam logic [ApbAddrW-1:0] AddrEpochs = 12'h040;
  localparam logic [ApbAddrW-1:0] AddrPending = 12'h044;
  localparam logic [ApbAddrW-1:0] AddrPendingFrame = 12'h048;
  localparam logic [ApbAddrW-1:0] AddrPeer = 12'h04C;
  localparam logic [ApbAddrW-1:0] AddrThetaInt = 12'h050;
  localparam logic [ApbAddrW-1:0] AddrThetaFrac = 12'h054;
  localparam logic [ApbAddrW-1:0] AddrEpsilon = 12'h058;
  localparam logic [ApbAddrW-1:0] AddrLatency = 12'h05C;
  localparam logic [ApbAddrW-1:0] AddrCoefAddr = 12'h060;
  localparam logic [ApbAddrW-1:0] AddrCoefData = 12'h064;
  localparam logic [ApbAddrW-1:0] AddrDelta = 12'h068;
  localparam logic [ApbAddrW-1:0] AddrCounterBase = 12'h080;  // counters, one word each

  localparam logic [ApbDataW-1:0] IdValue = 32'h4246_0001;

  // counters in address order from AddrCounterBase
  typedef enum logic [4:0] {
    CntTicks          = 5'd0,
    CntTxPackets      = 5'd1,
    CntTxReplaced     = 5'd2,
    CntRxPackets      = 5'd3,
    CntRxBadCrc       = 5'd4,
    CntRxBadLength    = 5'd5,
    CntRxBadVersion   = 5'd6,
    CntRxDuplicate    = 5'd7,
    CntRxLate         = 5'd8,
    CntRxReordered    = 5'd9,
    CntRxLostFrames   = 5'd10,
    CntRxRefilled     = 5'd11,
    CntRestarts       = 5'd12,
    CntLinkLosses     = 5'd13,
    CntOutliers       = 5'd14,
    CntConcealed      = 5'd15,
    CntEpochConflicts = 5'd16,
    CntLateApplies    = 5'd17,
    CntSatUpdate      = 5'd18,
    CntSatOutput      = 5'd19
  } counter_e;
  localparam int unsigned Counters = 20;

  // CTRL, STATUS AND IRQ FIELDS
  localparam int unsigned CtrlLinkEn = 0;
  localparam int unsigned CtrlSide = 1;
  localparam int unsigned CtrlRedundant = 2;

  typedef enum logic [2:0] {
    IrqLinkLost     = 3'd0,
    IrqPeerRestart  = 3'd1,
    IrqDMismatch    = 3'd2,
    IrqProposalLost = 3'd3,
    IrqApplied      = 3'd4
  } irq_e;
  localparam int unsigned IrqW = 5;

  // COEFFICIENT WINDOW
  localparam logic [CoefAddrW-1:0] CoefAddrBeamFront = 8'h00;
  localparam logic [CoefAddrW-1:0] CoefAddrBeamRear = 8'h10;
  localparam logic [CoefAddrW-1:0] CoefAddrAdaptive = 8'h40;

  // RESET VALUES
  localparam int unsigned DelayW = 8;
  localparam int unsigned LeadFramesW = 8;
  localparam int unsigned AcqCountW = 8;
  localparam int unsigned TimeoutW = 8;
  localparam int unsigned DeltaW = 32;
  localparam int unsigned DelayMin = 64;
  localparam int unsigned DelayMax = 255;
  localparam logic [DelayW-1:0] DelayReset = 8'd128;
  localparam logic [RecipTickW-1:0] TickRecipReset = 16'd504;  // 16 kHz at 533 MHz
  localparam logic [LeadFramesW-1:0] LeadReset = 8'd8;
  localparam logic [GainW-1:0] KpAcqReset = 5'd3;
  localparam logic [GainW-1:0] KiAcqReset = 5'd11;
  localparam logic [GainW-1:0] KpReset = 5'd5;
  localparam logic [GainW-1:0] KiReset = 5'd16;
  localparam logic [AcqCountW-1:0] AcqCountReset = 8'd160;
  localparam logic [TimeoutW-1:0] LinkTimeoutReset = 8'd32;
  localparam logic [TolW-1:0] LockTolReset = 16'd384;  // 1.5 ticks
  localparam logic [TolW-1:0] UnlockTolReset = 16'd1024;  // 4 ticks
  localparam logic [DeltaW-1:0] DeltaReset = 32'h0001_0000;

  // registers as the units see them
  typedef struct packed {
    logic link_en;
    logic side;
    logic redundant;
    logic [DelayW-1:0] delay;
    logic [RecipTickW-1:0] tick_recip;
    logic [LeadFramesW-1:0] lead;
    logic [GainW-1:0] kp_acq;
    logic [GainW-1:0] ki_acq;
    logic [GainW-1:0] kp;
    logic [GainW-1:0] ki;
    logic [AcqCountW-1:0] acq_count;
    logic [TimeoutW-1:0] link_timeout;
    logic [TolW-1:0] lock_tol;
    logic [TolW-1:0] unlock_tol;
    settings_t settings;
    logic [DeltaW-1:0] delta;
  } cfg_t;

  localparam cfg_t CfgReset = '{
      link_en: 1'b0,
      side: SideRight,
      redundant: 1'b0,
      delay: DelayReset,
      tick_recip: TickRecipReset,
      lead: LeadReset,
      kp_acq: KpAcqReset,
      ki_acq: KiAcqReset,
      kp: KpReset,
      ki: KiReset,
      acq_count: AcqCountReset,
      link_timeout: LinkTimeoutReset,
      lock_tol: LockTolReset,
      unlock_tol: UnlockTolReset,
      settings: SettingsReset,
      delta: DeltaReset
  };

  // SERIAL COMPARISON
  function automatic logic seq_newer(input seq_t a, input seq_t b);
    seq_t diff;
    diff = a - b;
    return (diff != '0) && !diff[SeqW-1];
  endfunction

  function automatic logic epoch_newer(input epoch_t a, input epoch_t b);
    epoch_t diff;
    diff = a - b;
    return (diff != '0) && !diff[EpochW-1];
  endfunction

  // SATURATION
  function automatic sample_t sat_sample(input logic signed [SampleW+1:0] value);
    if (value > $signed((SampleW + 2)'(2 ** (SampleW - 1) - 1))) begin
      return sample_t'(2 ** (SampleW - 1) - 1);
    end
    if (value < -$signed((SampleW + 2)'(2 ** (SampleW - 1)))) begin
      return sample_t'(-(2 ** (SampleW - 1)));
    end
    return value[SampleW-1:0];
  endfunction

endpackage
