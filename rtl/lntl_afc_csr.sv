// APB4 registers, event counters and interrupt of the feedback canceller.
module lntl_afc_csr
  import lntl_afc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                psel,
    input  logic                penable,
    input  logic                pwrite,
    input  logic [ApbAddrW-1:0] paddr,
    input  logic [ApbDataW-1:0] pwdata,
    input  logic [ApbStrbW-1:0] pstrb,
    input  logic [ApbProtW-1:0] pprot,
    output logic [ApbDataW-1:0] prdata,
    output logic                pready,
    output logic                pslverr,

           lntl_afc_reg_if.csr   regs,
           lntl_afc_win_if.csr   win,
           lntl_afc_tick_if.user tick,
           lntl_afc_est_if.user  est,
           lntl_afc_mon_if.user  mon,
    output logic                 irq_o
);

  // FIELDS
  localparam int unsigned StatusPrefill = 0;
  localparam int unsigned StatusBusy = 1;
  localparam int unsigned StatusFwdLevel = 8;
  localparam int unsigned EnvAttack = 0;
  localparam int unsigned EnvRelease = 8;

  // COUNTERS
  localparam int unsigned CountTicks = 0;
  localparam int unsigned CountUnderrun = 1;
  localparam int unsigned CountDiverge0 = 2;
  localparam int unsigned CountSat = CountDiverge0 + Channels;
  localparam int unsigned CountClip = CountSat + 1;
  localparam int unsigned Counters = CountClip + 1;

  // write targets decoded in the setup phase
  typedef struct packed {
    logic ctrl;
    logic delay;
    logic mu_shift;
    logic delta;
    logic seed;
    logic ratio;
    logic level_min;
    logic level_max;
    logic env_shift;
    logic prefill;
    logic pow_shift;
    logic div_shift;
    logic div_floor;
    logic div_hold;
    logic snap_interval;
    logic irq_status;
    logic irq_enable;
    logic coef_addr;
  } decode_t;

  // APB
  logic capture;
  logic captured_q;
  logic access;
  logic done;
  logic write;
  logic mapped;
  logic writable;
  logic in_range;
  logic error_d;
  logic error_q;
  logic [ApbDataW-1:0] rdata_d;
  logic [ApbDataW-1:0] rdata_q;
  decode_t decode_d;
  decode_t decode_q;
  decode_t strobe;
  logic window_d;

  // COEFFICIENT WINDOW
  logic window_req_q;
  logic window_write_q;
  coef_t window_wdata_q;
  logic [CoefAddrW-1:0] coef_addr_q;

  // SETTINGS AND REQUESTS
  cfg_t cfg_q;
  logic [Channels-1:0] restore_q;
  logic [Channels-1:0] restore_set;
  logic reseed_q;
  logic [ApbDataW-1:0] status;

  // INTERRUPT
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_status_q;
  logic [IrqW-1:0] irq_enable_q;
  logic irq_q;

  // EVENT COUNTERS
  logic [Counters-1:0] count_event;
  logic [CounterW-1:0] count_q[Counters];
  logic [CounterW-1:0] count_sum[Counters];
  logic count_carry[Counters];

  // pstrb and pprot are ignored, and so are the byte address bits
  logic unused_inputs;

  // APB
  // Read data, error and write target are registered in the setup phase, so a
  // plain access completes with no wait state and PRDATA leaves a flop. An
  // access may capture during the clear walk and complete in the first cycle
  // after it, because nothing that it reads can change during the walk.
  assign capture = psel && !captured_q;
  assign access = psel && penable;
  assign pready = rst_ni && !win.clearing && captured_q && (!window_req_q || win.done);
  assign done = access && pready;
  assign write = done && pwrite && !error_q;
  assign strobe = write ? decode_q : '0;

  always_comb begin
    status = '0;
    status[StatusPrefill] = tick.prefill;
    status[StatusBusy] = win.busy;
    status[StatusFwdLevel+:FwdCountW] = tick.fwd_level;
  end

  always_comb begin
    mapped   = 1'b1;
    writable = 1'b1;
    in_range = 1'b1;
    rdata_d  = '0;
    decode_d = '0;
    window_d = 1'b0;
    case ({
      paddr[ApbAddrW-1:2], 2'b00
    })
      AddrId: begin
        writable = 1'b0;
        rdata_d  = IdValue;
      end
      AddrCtrl: begin
        decode_d.ctrl = 1'b1;
        rdata_d[CtrlEn] = cfg_q.en;
        rdata_d[CtrlProbe] = cfg_q.probe;
        rdata_d[CtrlAdapt] = cfg_q.adapt;
        rdata_d[CtrlRestore0+:Channels] = restore_q;
      end
      AddrStatus: begin
        writable = 1'b0;
        rdata_d  = status;
      end
      AddrDelay: begin
        decode_d.delay = 1'b1;
        rdata_d[DelayW-1:0] = cfg_q.delay;
        in_range = pwdata[DelayW-1:0] >= DelayW'(DelayMin) &&
            pwdata[DelayW-1:0] <= DelayW'(DelayMax);
      end
      AddrMuShift: begin
        decode_d.mu_shift = 1'b1;
        rdata_d[MuShiftW-1:0] = cfg_q.mu_shift;
      end
      AddrDelta: begin
        decode_d.delta = 1'b1;
        rdata_d[DeltaW-1:0] = cfg_q.delta;
      end
      AddrProbeSeed: begin
        decode_d.seed = 1'b1;
        rdata_d[SeedW-1:0] = cfg_q.seed;
      end
      AddrProbeRatio: begin
        decode_d.ratio = 1'b1;
        rdata_d[RatioW-1:0] = cfg_q.ratio;
      end
      AddrProbeMin: begin
        decode_d.level_min  = 1'b1;
        rdata_d[LevelW-1:0] = cfg_q.level_min;
      end
      AddrProbeMax: begin
        decode_d.level_max  = 1'b1;
        rdata_d[LevelW-1:0] = cfg_q.level_max;
      end
      AddrEnvShift: begin
        decode_d.env_shift = 1'b1;
        rdata_d[EnvAttack+:EnvShiftW] = cfg_q.attack;
        rdata_d[EnvRelease+:EnvShiftW] = cfg_q.release_shift;
      end
      AddrPrefill: begin
        decode_d.prefill = 1'b1;
        rdata_d[PrefillW-1:0] = cfg_q.prefill;
        in_range = pwdata[PrefillW-1:0] <= PrefillW'(PrefillMax);
      end
      AddrPowShift: begin
        decode_d.pow_shift = 1'b1;
        rdata_d[PowShiftW-1:0] = cfg_q.pow_shift;
      end
      AddrDivShift: begin
        decode_d.div_shift = 1'b1;
        rdata_d[DivShiftW-1:0] = cfg_q.div_shift;
      end
      AddrDivFloor: begin
        decode_d.div_floor = 1'b1;
        rdata_d[DivFloorW-1:0] = cfg_q.div_floor;
      end
      AddrDivHold: begin
        decode_d.div_hold = 1'b1;
        rdata_d[DivHoldW-1:0] = cfg_q.div_hold;
      end
      AddrSnapInterval: begin
        decode_d.snap_interval = 1'b1;
        rdata_d[SnapIntervalW-1:0] = cfg_q.snap_interval;
      end
      AddrIrqStatus: begin
        decode_d.irq_status = 1'b1;
        rdata_d[IrqW-1:0]   = irq_status_q;
      end
      AddrIrqEnable: begin
        decode_d.irq_enable = 1'b1;
        rdata_d[IrqW-1:0]   = irq_enable_q;
      end
      AddrCoefAddr: begin
        decode_d.coef_addr = 1'b1;
        rdata_d[CoefAddrW-1:0] = coef_addr_q;
      end
      AddrCoefData: window_d = 1'b1;
      AddrTicks: begin
        writable = 1'b0;
        rdata_d  = count_q[CountTicks];
      end
      AddrUnderrun: begin
        writable = 1'b0;
        rdata_d  = count_q[CountUnderrun];
      end
      AddrDiverge0: begin
        writable = 1'b0;
        rdata_d  = count_q[CountDiverge0];
      end
      AddrDiverge1: begin
        writable = 1'b0;
        rdata_d  = count_q[CountDiverge0+1];
      end
      AddrSat: begin
        writable = 1'b0;
        rdata_d  = count_q[CountSat];
      end
      AddrClip: begin
        writable = 1'b0;
        rdata_d  = count_q[CountClip];
      end
      AddrPy0: begin
        writable = 1'b0;
        rdata_d[AvgW-1:0] = mon.py[0];
      end
      AddrPe0: begin
        writable = 1'b0;
        rdata_d[AvgW-1:0] = mon.pe[0];
      end
      AddrPy1: begin
        writable = 1'b0;
        rdata_d[AvgW-1:0] = mon.py[1];
      end
      AddrPe1: begin
        writable = 1'b0;
        rdata_d[AvgW-1:0] = mon.pe[1];
      end
      default: begin
        mapped   = 1'b0;
        writable = 1'b0;
      end
    endcase
  end

  assign error_d = !mapped || (pwrite && (!writable || !in_range));

  // A COEF_DATA access raises the window request with its first access cycle
  // and drops it the cycle after the control unit answers.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      captured_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
      decode_q <= '0;
      window_req_q <= 1'b0;
      window_write_q <= 1'b0;
    end else if (capture) begin
      captured_q <= 1'b1;
      error_q <= error_d;
      rdata_q <= pwrite ? '0 : rdata_d;
      decode_q <= decode_d;
      window_req_q <= window_d;
      window_write_q <= pwrite;
    end else if (done) begin
      captured_q   <= 1'b0;
      window_req_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture) begin
      window_wdata_q <= pwdata;
    end
  end

  assign prdata  = window_req_q ? win.rdata : rdata_q;
  assign pslverr = done && error_q;

  // COEFFICIENT WINDOW
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      coef_addr_q <= '0;
    end else if (done && window_req_q) begin
      coef_addr_q <= coef_addr_q + 1'b1;
    end else if (strobe.coef_addr) begin
      coef_addr_q <= pwdata[CoefAddrW-1:0];
    end
  end

  assign win.req   = window_req_q;
  assign win.write = window_write_q;
  assign win.addr  = coef_addr_q;
  assign win.wdata = window_wdata_q;

  // SETTINGS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_q <= CfgReset;
    end else begin
      if (strobe.ctrl) begin
        cfg_q.en <= pwdata[CtrlEn];
        cfg_q.probe <= pwdata[CtrlProbe];
        cfg_q.adapt <= pwdata[CtrlAdapt];
      end
      if (strobe.delay) begin
        cfg_q.delay <= pwdata[DelayW-1:0];
      end
      if (strobe.mu_shift) begin
        cfg_q.mu_shift <= pwdata[MuShiftW-1:0];
      end
      if (strobe.delta) begin
        cfg_q.delta <= pwdata[DeltaW-1:0];
      end
      if (strobe.seed) begin
        cfg_q.seed <= pwdata[SeedW-1:0];
      end
      if (strobe.ratio) begin
        cfg_q.ratio <= pwdata[RatioW-1:0];
      end
      if (strobe.level_min) begin
        cfg_q.level_min <= pwdata[LevelW-1:0];
      end
      if (strobe.level_max) begin
        cfg_q.level_max <= pwdata[LevelW-1:0];
      end
      if (strobe.env_shift) begin
        cfg_q.attack <= pwdata[EnvAttack+:EnvShiftW];
        cfg_q.release_shift <= pwdata[EnvRelease+:EnvShiftW];
      end
      if (strobe.prefill) begin
        cfg_q.prefill <= pwdata[PrefillW-1:0];
      end
      if (strobe.pow_shift) begin
        cfg_q.pow_shift <= pwdata[PowShiftW-1:0];
      end
      if (strobe.div_shift) begin
        cfg_q.div_shift <= pwdata[DivShiftW-1:0];
      end
      if (strobe.div_floor) begin
        cfg_q.div_floor <= pwdata[DivFloorW-1:0];
      end
      if (strobe.div_hold) begin
        cfg_q.div_hold <= pwdata[DivHoldW-1:0];
      end
      if (strobe.snap_interval) begin
        cfg_q.snap_interval <= pwdata[SnapIntervalW-1:0];
      end
    end
  end

  // HOST REQUESTS
  // A request written in the cycle of a tick's take is kept for the next tick.
  assign restore_set = strobe.ctrl ? pwdata[CtrlRestore0+:Channels] : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      restore_q <= '0;
      reseed_q  <= 1'b1;
    end else begin
      restore_q <= (regs.take ? '0 : restore_q) | restore_set;
      reseed_q  <= (reseed_q && !regs.take) || strobe.seed;
    end
  end

  assign regs.cfg = cfg_q;
  assign regs.restore_req = restore_q;
  assign regs.reseed = reseed_q;
  assign regs.probe_write = strobe.seed || strobe.ratio || strobe.level_min || strobe.level_max;

  // INTERRUPT
  always_comb begin
    irq_set = '0;
    irq_set[IrqUnderrun] = tick.valid && tick.underrun;
    irq_set[IrqDiverge0+:Channels] = mon.diverge;
  end

  // an event in the cycle of a write-one-to-clear keeps its bit
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
    end else begin
      if (strobe.irq_status) begin
        irq_status_q <= (irq_status_q & ~pwdata[IrqW-1:0]) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
      if (strobe.irq_enable) begin
        irq_enable_q <= pwdata[IrqW-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = rst_ni && irq_q;

  // EVENT COUNTERS
  always_comb begin
    count_event = '0;
    count_event[CountTicks] = tick.valid;
    count_event[CountUnderrun] = tick.valid && tick.underrun;
    count_event[CountDiverge0+:Channels] = mon.diverge;
    count_event[CountSat] = est.sat;
    count_event[CountClip] = tick.valid && tick.clip;
  end

  // a counter holds at all ones, where its increment carries out
  always_comb begin
    for (int k = 0; k < Counters; k++) begin
      {count_carry[k], count_sum[k]} = {1'b0, count_q[k]} + (CounterW + 1)'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int k = 0; k < Counters; k++) begin
        count_q[k] <= '0;
      end
    end else begin
      for (int k = 0; k < Counters; k++) begin
        if (count_event[k] && !count_carry[k]) begin
          count_q[k] <= count_sum[k];
        end
      end
    end
  end

  assign unused_inputs = ^{pstrb, pprot, paddr[1:0]};

endmodule
