// Shared sizes, formats and settings of the Lintel-AFC feedback canceller.
package lntl_afc_pkg;

  // SIZES
  localparam int unsigned Channels = 2;
  localparam int unsigned ChannelW = 1;
  localparam int unsigned Taps = 64;
  localparam int unsigned TapW = 6;
  localparam int unsigned HistDepth = 128;
  localparam int unsigned HistPtrW = 7;
  localparam int unsigned FwdDepth = 64;
  localparam int unsigned FwdCountW = 7;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned PassBound = 256;  // cycles from a microphone transfer to the end of its pass

  // NUMBER FORMATS
  localparam int unsigned SampleW = 16;  // Q1.15
  localparam int unsigned CoefW = 32;  // Q2.30
  localparam int unsigned FilterCoefW = 18;  // Q2.16
  localparam int unsigned FilterCoefShift = CoefW - FilterCoefW;
  localparam int unsigned ProductW = FilterCoefW + SampleW;  // Q3.31
  localparam int unsigned AccW = 40;
  localparam int unsigned AccShift = 16;
  localparam int unsigned SquareW = 2 * SampleW - 1;  // unsigned Q2.30
  localparam int unsigned PowerW = 38;  // P_w
  localparam int unsigned DenW = PowerW + 1;  // P_w + delta
  localparam int unsigned LeadW = 6;  // leading-one position of the denominator
  localparam int unsigned RecipIndexW = 6;
  localparam int unsigned RecipW = 16;
  localparam int unsigned StepScale = 16;
  localparam int unsigned StepBias = 30;
  localparam int unsigned StepW = 16;  // step mantissa
  localparam int unsigned StepShiftW = 7;  // signed right shift of the update, -30 to 32
  localparam int signed StepShiftMax = 32;
  localparam int unsigned UpdateW = StepW + SampleW;  // mantissa times w
  localparam int unsigned EnvW = 24;  // unsigned Q1.23
  localparam int unsigned EnvExtra = 8;
  localparam int unsigned RatioW = 16;  // Q0.16
  localparam int unsigned LevelW = 15;  // Q0.15
  localparam int unsigned ProbeShift = 15;
  localparam int unsigned AvgW = 31;  // unsigned Q2.30
  localparam logic [31:0] SeedZero = 32'h9E37_79B9;  // stands in for a zero seed

  typedef logic signed [SampleW-1:0] sample_t;
  typedef logic signed [CoefW-1:0] coef_t;
  typedef logic signed [FilterCoefW-1:0] fcoef_t;
  typedef logic signed [AccW-1:0] acc_t;
  typedef logic [PowerW-1:0] power_t;
  typedef logic signed [StepW-1:0] step_t;
  typedef logic signed [StepShiftW-1:0] step_shift_t;
  typedef logic [AvgW-1:0] avg_t;
  typedef logic [TapW-1:0] tap_t;

  // REGISTER FIELD WIDTHS
  localparam int unsigned DelayW = 7;
  localparam int unsigned MuShiftW = 5;
  localparam int unsigned DeltaW = 32;
  localparam int unsigned SeedW = 32;
  localparam int unsigned EnvShiftW = 5;
  localparam int unsigned PrefillW = 7;
  localparam int unsigned PowShiftW = 5;
  localparam int unsigned DivShiftW = 3;
  localparam int unsigned DivFloorW = 31;
  localparam int unsigned DivHoldW = 16;
  localparam int unsigned SnapIntervalW = 16;
  localparam int unsigned CoefAddrW = 8;  // bank, channel, tap
  localparam int unsigned CounterW = 32;
  localparam int unsigned IrqW = 3;
  localparam int unsigned DelayMin = 1;
  localparam int unsigned DelayMax = 64;
  localparam int unsigned PrefillMax = FwdDepth;

  // settings as the registers hold them
  typedef struct packed {
    logic en;
    logic probe;
    logic adapt;
    logic [DelayW-1:0] delay;
    logic [MuShiftW-1:0] mu_shift;
    logic [DeltaW-1:0] delta;
    logic [SeedW-1:0] seed;
    logic [RatioW-1:0] ratio;
    logic [LevelW-1:0] level_min;
    logic [LevelW-1:0] level_max;
    logic [EnvShiftW-1:0] attack;
    logic [EnvShiftW-1:0] release_shift;
    logic [PrefillW-1:0] prefill;
    logic [PowShiftW-1:0] pow_shift;
    logic [DivShiftW-1:0] div_shift;
    logic [DivFloorW-1:0] div_floor;
    logic [DivHoldW-1:0] div_hold;
    logic [SnapIntervalW-1:0] snap_interval;
  } cfg_t;

  // APB4
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam int unsigned ApbStrbW = 4;
  localparam int unsigned ApbProtW = 3;

  // REGISTER OFFSETS
  localparam logic [ApbAddrW-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrW-1:0] AddrCtrl = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrStatus = 12'h008;
  localparam logic [ApbAddrW-1:0] AddrDelay = 12'h00C;
  localparam logic [ApbAddrW-1:0] AddrMuShift = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrDelta = 12'h014;
  localparam logic [ApbAddrW-1:0] AddrProbeSeed = 12'h018;
  localparam logic [ApbAddrW-1:0] AddrProbeRatio = 12'h01C;
  localparam logic [ApbAddrW-1:0] AddrProbeMin = 12'h020;
  localparam logic [ApbAddrW-1:0] AddrProbeMax = 12'h024;
  localparam logic [ApbAddrW-1:0] AddrEnvShift = 12'h028;
  localparam logic [ApbAddrW-1:0] AddrPrefill = 12'h02C;
  localparam logic [ApbAddrW-1:0] AddrPowShift = 12'h030;
  localparam logic [ApbAddrW-1:0] AddrDivShift = 12'h034;
  localparam logic [ApbAddrW-1:0] AddrDivFloor = 12'h038;
  localparam logic [ApbAddrW-1:0] AddrDivHold = 12'h03C;
  localparam logic [ApbAddrW-1:0] AddrSnapInterval = 12'h040;
  localparam logic [ApbAddrW-1:0] AddrIrqStatus = 12'h044;
  localparam logic [ApbAddrW-1:0] AddrIrqEnable = 12'h048;
  localparam logic [ApbAddrW-1:0] AddrCoefAddr = 12'h04C;
  localparam logic [ApbAddrW-1:0] AddrCoefData = 12'h050;
  localparam logic [ApbAddrW-1:0] AddrTicks = 12'h060;
  localparam logic [ApbAddrW-1:0] AddrUnderrun = 12'h064;
  localparam logic [ApbAddrW-1:0] AddrDiverge0 = 12'h068;
  localparam logic [ApbAddrW-1:0] AddrDiverge1 = 12'h06C;
  localparam logic [ApbAddrW-1:0] AddrSat = 12'h070;
  localparam logic [ApbAddrW-1:0] AddrClip = 12'h074;
  localparam logic [ApbAddrW-1:0] AddrPy0 = 12'h080;
  localparam logic [ApbAddrW-1:0] AddrPe0 = 12'h084;
  localparam logic [ApbAddrW-1:0] AddrPy1 = 12'h088;
  localparam logic [ApbAddrW-1:0] AddrPe1 = 12'h08C;

  localparam logic [ApbDataW-1:0] IdValue = 32'h4146_0100;

  // CTRL, IRQ AND COEF_ADDR FIELDS
  localparam int unsigned CtrlEn = 0;
  localparam int unsigned CtrlProbe = 1;
  localparam int unsigned CtrlAdapt = 2;
  localparam int unsigned CtrlRestore0 = 4;
  localparam int unsigned IrqUnderrun = 0;
  localparam int unsigned IrqDiverge0 = 1;
  localparam int unsigned CoefAddrChannel = 6;
  localparam int unsigned CoefAddrBank = 7;

  // RESET VALUES
  localparam logic [DelayW-1:0] DelayReset = 7'd8;
  localparam logic [MuShiftW-1:0] MuShiftReset = 5'd10;
  localparam logic [DeltaW-1:0] DeltaReset = 32'h0000_5555;  // 64 * PROBE_MIN^2 / 3
  localparam logic [SeedW-1:0] SeedReset = 32'h0000_0001;
  localparam logic [RatioW-1:0] RatioReset = 16'h3000;
  localparam logic [LevelW-1:0] LevelMinReset = 15'd32;
  localparam logic [LevelW-1:0] LevelMaxReset = 15'h2000;
  localparam logic [EnvShiftW-1:0] AttackReset = 5'd4;
  localparam logic [EnvShiftW-1:0] ReleaseReset = 5'd10;
  localparam logic [PrefillW-1:0] PrefillReset = 7'd32;
  localparam logic [PowShiftW-1:0] PowShiftReset = 5'd7;
  localparam logic [DivShiftW-1:0] DivShiftReset = 3'd2;
  localparam logic [DivFloorW-1:0] DivFloorReset = 31'h0000_4000;
  localparam logic [DivHoldW-1:0] DivHoldReset = 16'd64;
  localparam logic [SnapIntervalW-1:0] SnapIntervalReset = 16'd1600;

  // settings after reset, in the registers and as last sampled
  localparam cfg_t CfgReset = '{
      en: 1'b0,
      probe: 1'b0,
      adapt: 1'b0,
      delay: DelayReset,
      mu_shift: MuShiftReset,
      delta: DeltaReset,
      seed: SeedReset,
      ratio: RatioReset,
      level_min: LevelMinReset,
      level_max: LevelMaxReset,
      attack: AttackReset,
      release_shift: ReleaseReset,
      prefill: PrefillReset,
      pow_shift: PowShiftReset,
      div_shift: DivShiftReset,
      div_floor: DivFloorReset,
      div_hold: DivHoldReset,
      snap_interval: SnapIntervalReset
  };

  // FIXED-POINT HELPERS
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
