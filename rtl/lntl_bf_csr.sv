// APB4 registers, event counters, status and interrupt of the binaural beamformer.
module lntl_bf_csr
  import lntl_bf_pkg::*;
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
    output logic                irq_o,

    lntl_bf_tick_if.observer tick,
    lntl_bf_cfg_if.csr       cfg,
    lntl_bf_win_if.csr       win,
    lntl_bf_coef_host_if.csr coef_host,
    lntl_bf_agree_if.csr     agree,
    lntl_bf_event_if.csr     events
);

  // FIELDS
  localparam int unsigned StatusLinkState = 0;
  localparam int unsigned StatusMode = 2;
  localparam int unsigned StatusFading = 4;
  localparam int unsigned StatusFresh = 5;
  localparam int unsigned StatusPending = 6;
  localparam int unsigned StatusPendingOwn = 7;
  localparam int unsigned StatusProposeHeld = 8;
  localparam int unsigned StatusBusy = 9;
  localparam int unsigned StatusSnapped = 10;
  localparam int unsigned GainKpAcq = 0;
  localparam int unsigned GainKiAcq = 8;
  localparam int unsigned GainKp = 16;
  localparam int unsigned GainKi = 24;
  localparam int unsigned TolLock = 0;
  localparam int unsigned TolUnlock = 16;
  localparam int unsigned EpochActive = 0;
  localparam int unsigned EpochPending = 16;
  localparam int unsigned CounterIndexW = 5;
  localparam int unsigned CounterBlockW = ApbAddrW - CounterIndexW - 2;

  typedef logic [ApbDataW-1:0] data_t;

  // write targets decoded in the setup phase
  typedef struct packed {
    logic ctrl;
    logic irq_status;
    logic irq_enable;
    logic delay;
    logic tick_recip;
    logic tick_count;
    logic lead;
    logic loop_gains;
    logic acq_count;
    logic link_timeout;
    logic tolerance;
    logic settings;
    logic coef_addr;
    logic delta;
  } decode_t;

  // accesses that wait for the end of a pass
  typedef enum logic [1:0] {
    HoldNone    = 2'd0,
    HoldCoef    = 2'd1,
    HoldPropose = 2'd2
  } hold_e;

  // APB
  logic capture;
  logic captured_q;
  logic access;
  logic done;
  logic write;
  logic mapped;
  logic writable;
  logic allowed;
  logic error_d;
  logic error_q;
  logic frac_copy;
  data_t rdata_d;
  data_t rdata_q;
  decode_t decode_d;
  decode_t decode_q;
  decode_t strobe;
  hold_e hold_d;
  hold_e hold_q;

  // WAITING ACCESSES
  logic issue;
  logic issued_q;
  logic answered;
  logic refused;
  logic write_q;
  data_t wdata_q;
  logic [CoefAddrW-1:0] coef_addr_q;

  // SETTINGS AND STATUS
  cfg_t cfg_q;
  data_t status;
  logic [ThetaFracW-1:0] theta_frac_q;
  logic [CounterBlockW-1:0] counter_block;
  logic [CounterIndexW-1:0] counter_index;

  // INTERRUPT
  logic [IrqW-1:0] irq_set;
  logic [IrqW-1:0] irq_status_q;
  logic [IrqW-1:0] irq_enable_q;
  logic irq_q;

  // EVENT COUNTERS
  logic [Counters-1:0][CounterW-1:0] count_step;
  logic [Counters-1:0][CounterW-1:0] count_q;
  logic [Counters-1:0][CounterW-1:0] count_sum;
  logic [Counters-1:0] count_carry;

  // pstrb and pprot are ignored, and so are the byte address bits
  logic unused_inputs;

  // APB
  // Read data, error and write target are registered in the setup phase, so a plain access
  // completes with no wait state and PRDATA leaves a flop. An access may be captured during the
  // clear walk and completes in the first cycle after it, because nothing that it reads changes
  // during the walk.
  assign capture = psel && !captured_q;
  assign access = psel && penable;
  assign pready = rst_ni && !tick.clearing && captured_q && (hold_q == HoldNone || answered);
  assign done = access && pready;
  assign write = done && pwrite && !error_q;
  assign strobe = write ? decode_q : '0;

  always_comb begin
    status = '0;
    status[StatusLinkState+:2] = events.link_state;
    status[StatusMode+:2] = events.effective_mode;
    status[StatusFading] = events.fading;
    status[StatusFresh] = agree.own.fresh;
    status[StatusPending] = agree.own.pending_valid;
    status[StatusPendingOwn] = agree.pending_own;
    status[StatusProposeHeld] = agree.propose_held;
    status[StatusBusy] = events.busy;
    status[StatusSnapped] = events.snapped;
  end

  assign counter_block = paddr[ApbAddrW-1-:CounterBlockW];
  assign counter_index = paddr[2+:CounterIndexW];

  always_comb begin
    mapped = 1'b1;
    writable = 1'b1;
    allowed = 1'b1;
    frac_copy = 1'b0;
    rdata_d = '0;
    decode_d = '0;
    hold_d = HoldNone;
    case ({
      paddr[ApbAddrW-1:2], 2'b00
    })
      AddrId: begin
        writable = 1'b0;
        rdata_d  = IdValue;
      end
      AddrCtrl: begin
        decode_d.ctrl = 1'b1;
        rdata_d[CtrlLinkEn] = cfg_q.link_en;
        rdata_d[CtrlSide] = cfg_q.side;
        rdata_d[CtrlRedundant] = cfg_q.redundant;
        allowed = !cfg_q.link_en || pwdata[CtrlSide] == cfg_q.side;
      end
      AddrStatus: begin
        writable = 1'b0;
        rdata_d  = status;
      end
      AddrIrqStatus: begin
        decode_d.irq_status = 1'b1;
        rdata_d[IrqW-1:0]   = irq_status_q;
      end
      AddrIrqEnable: begin
        decode_d.irq_enable = 1'b1;
        rdata_d[IrqW-1:0]   = irq_enable_q;
      end
      AddrDelay: begin
        decode_d.delay = 1'b1;
        rdata_d[DelayW-1:0] = cfg_q.delay;
        allowed = !cfg_q.link_en && pwdata[DelayW-1:0] >= DelayW'(DelayMin);
      end
      AddrTickRecip: begin
        decode_d.tick_recip = 1'b1;
        rdata_d[RecipTickW-1:0] = cfg_q.tick_recip;
      end
      AddrTickCount: begin
        decode_d.tick_count = 1'b1;
        rdata_d[TickW-1:0] = tick.next_index;
        allowed = !cfg_q.link_en;
      end
      AddrLead: begin
        decode_d.lead = 1'b1;
        rdata_d[LeadFramesW-1:0] = cfg_q.lead;
      end
      AddrLoopGains: begin
        decode_d.loop_gains = 1'b1;
        rdata_d[GainKpAcq+:GainW] = cfg_q.kp_acq;
        rdata_d[GainKiAcq+:GainW] = cfg_q.ki_acq;
        rdata_d[GainKp+:GainW] = cfg_q.kp;
        rdata_d[GainKi+:GainW] = cfg_q.ki;
      end
      AddrAcqCount: begin
        decode_d.acq_count = 1'b1;
        rdata_d[AcqCountW-1:0] = cfg_q.acq_count;
      end
      AddrLinkTimeout: begin
        decode_d.link_timeout = 1'b1;
        rdata_d[TimeoutW-1:0] = cfg_q.link_timeout;
      end
      AddrTolerance: begin
        decode_d.tolerance = 1'b1;
        rdata_d[TolLock+:TolW] = cfg_q.lock_tol;
        rdata_d[TolUnlock+:TolW] = cfg_q.unlock_tol;
      end
      AddrSettings: begin
        decode_d.settings = 1'b1;
        rdata_d[SettingsW-1:0] = cfg_q.settings;
        allowed = mode_e'(pwdata[1:0]) != ModeReserved;
      end
      // a read of the write-only PROPOSE returns zero at once
      AddrPropose:  hold_d = pwrite ? HoldPropose : HoldNone;
      AddrActive: begin
        writable = 1'b0;
        rdata_d[SettingsW-1:0] = agree.own.active;
      end
      AddrEpochs: begin
        writable = 1'b0;
        rdata_d[EpochActive+:EpochW] = agree.own.active_epoch;
        if (agree.own.pending_valid) begin
          rdata_d[EpochPending+:EpochW] = agree.own.pending_epoch;
        end
      end
      AddrPending: begin
        writable = 1'b0;
        if (agree.own.pending_valid) begin
          rdata_d[SettingsW-1:0] = agree.own.pending;
        end
      end
      AddrPendingFrame: begin
        writable = 1'b0;
        if (agree.own.pending_valid) begin
          rdata_d[SeqW-1:0] = agree.own.pending_frame;
        end
      end
      AddrPeer: begin
        writable = 1'b0;
        rdata_d[EpochActive+:EpochW] = agree.peer_active_epoch;
        rdata_d[EpochPending+:EpochW] = agree.peer_pending_epoch;
      end
      AddrThetaInt: begin
        writable = 1'b0;
        frac_copy = !pwrite;
        rdata_d[TickW-1:0] = events.theta[ThetaW-1-:TickW];
      end
      AddrThetaFrac: begin
        writable = 1'b0;
        rdata_d[ThetaFracW-1:0] = theta_frac_q;
      end
      AddrEpsilon: begin
        writable = 1'b0;
        rdata_d  = data_t'(events.epsilon);
      end
      AddrLatency: begin
        writable = 1'b0;
        rdata_d  = events.latency;
      end
      AddrCoefAddr: begin
        decode_d.coef_addr = 1'b1;
        rdata_d[CoefAddrW-1:0] = coef_addr_q;
      end
      AddrCoefData: hold_d = HoldCoef;
      AddrDelta: begin
        decode_d.delta = 1'b1;
        rdata_d[DeltaW-1:0] = cfg_q.delta;
      end
      default: begin
        writable = 1'b0;
        if (counter_block == AddrCounterBase[ApbAddrW-1-:CounterBlockW] &&
            counter_index < CounterIndexW'(Counters)) begin
          rdata_d = count_q[counter_index];
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  assign error_d = !mapped || (pwrite && (!writable || !allowed));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      captured_q <= 1'b0;
      error_q <= 1'b0;
      rdata_q <= '0;
      decode_q <= '0;
      hold_q <= HoldNone;
      write_q <= 1'b0;
    end else if (capture) begin
      captured_q <= 1'b1;
      error_q <= error_d;
      rdata_q <= pwrite ? '0 : rdata_d;
      decode_q <= decode_d;
      hold_q <= hold_d;
      write_q <= pwrite;
    end else if (done) begin
      captured_q <= 1'b0;
      hold_q <= HoldNone;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture) begin
      wdata_q <= pwdata;
    end
  end

  // WAITING ACCESSES
  // COEF_DATA and PROPOSE hold off the next tick from their first access cycle and send their
  // request in the first cycle without a pass. A tick in this cycle counts as a pass, because
  // BUSY rises only after the transfer.
  assign win.waiting = captured_q && hold_q != HoldNone;
  assign issue = win.waiting && !issued_q && rst_ni && !tick.clearing && !win.busy && !tick.tick;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issued_q <= 1'b0;
    end else if (done) begin
      issued_q <= 1'b0;
    end else if (issue) begin
      issued_q <= 1'b1;
    end
  end

  always_comb begin
    answered = 1'b0;
    refused  = 1'b0;
    if (issued_q || issue) begin
      if (hold_q == HoldCoef) begin
        answered = coef_host.ack;
        refused  = coef_host.error;
      end else if (hold_q == HoldPropose) begin
        answered = agree.propose_ack || agree.propose_refused;
        refused  = agree.propose_refused;
      end
    end
  end

  assign coef_host.req = issue && hold_q == HoldCoef;
  assign coef_host.write = write_q;
  assign coef_host.addr = coef_addr_q;
  assign coef_host.wdata = wdata_q;
  assign agree.propose_req = issue && hold_q == HoldPropose;

  assign prdata = hold_q == HoldCoef && !write_q ? coef_host.rdata : rdata_q;
  assign pslverr = done && (error_q || (hold_q != HoldNone && refused));

  // COEFFICIENT ADDRESS
  // Every COEF_DATA access moves the address on, one that ends with PSLVERR too.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      coef_addr_q <= '0;
    end else if (done && hold_q == HoldCoef) begin
      coef_addr_q <= coef_addr_q + 1'b1;
    end else if (strobe.coef_addr) begin
      coef_addr_q <= pwdata[CoefAddrW-1:0];
    end
  end

  // SETTINGS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_q <= CfgReset;
    end else begin
      if (strobe.ctrl) begin
        cfg_q.link_en <= pwdata[CtrlLinkEn];
        cfg_q.side <= pwdata[CtrlSide];
        cfg_q.redundant <= pwdata[CtrlRedundant];
      end
      if (strobe.delay) begin
        cfg_q.delay <= pwdata[DelayW-1:0];
      end
      if (strobe.tick_recip) begin
        cfg_q.tick_recip <= pwdata[RecipTickW-1:0];
      end
      if (strobe.lead) begin
        cfg_q.lead <= pwdata[LeadFramesW-1:0];
      end
      if (strobe.loop_gains) begin
        cfg_q.kp_acq <= pwdata[GainKpAcq+:GainW];
        cfg_q.ki_acq <= pwdata[GainKiAcq+:GainW];
        cfg_q.kp <= pwdata[GainKp+:GainW];
        cfg_q.ki <= pwdata[GainKi+:GainW];
      end
      if (strobe.acq_count) begin
        cfg_q.acq_count <= pwdata[AcqCountW-1:0];
      end
      if (strobe.link_timeout) begin
        cfg_q.link_timeout <= pwdata[TimeoutW-1:0];
      end
      if (strobe.tolerance) begin
        cfg_q.lock_tol   <= pwdata[TolLock+:TolW];
        cfg_q.unlock_tol <= pwdata[TolUnlock+:TolW];
      end
      if (strobe.settings) begin
        cfg_q.settings <= settings_t'(pwdata[SettingsW-1:0]);
        cfg_q.settings.reserved_hi <= '0;
        cfg_q.settings.reserved_lo <= 1'b0;
      end
      if (strobe.delta) begin
        cfg_q.delta <= pwdata[DeltaW-1:0];
      end
    end
  end

  assign cfg.cfg = cfg_q;
  assign cfg.tick_count_write = strobe.tick_count;
  assign cfg.tick_count_data = pwdata[TickW-1:0];

  // THETA FRACTION
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      theta_frac_q <= '0;
    end else if (capture && frac_copy) begin
      theta_frac_q <= events.theta[ThetaFracW-1:0];
    end
  end

  // INTERRUPT
  always_comb begin
    irq_set = '0;
    irq_set[IrqLinkLost] = events.link_lost;
    irq_set[IrqPeerRestart] = events.peer_restart;
    irq_set[IrqDMismatch] = events.d_mismatch;
    irq_set[IrqProposalLost] = events.proposal_lost;
    irq_set[IrqApplied] = events.applied;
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

  assign irq_o = irq_q;

  // EVENT COUNTERS
  always_comb begin
    count_step = '0;
    count_step[CntTicks][0] = events.tick;
    count_step[CntTxPackets][0] = events.tx_packet;
    count_step[CntTxReplaced][0] = events.tx_replaced;
    count_step[CntRxPackets][0] = events.rx_packet;
    count_step[CntRxBadCrc][0] = events.rx_bad_crc;
    count_step[CntRxBadLength][0] = events.rx_bad_length;
    count_step[CntRxBadVersion][0] = events.rx_bad_version;
    count_step[CntRxDuplicate][0] = events.rx_duplicate;
    count_step[CntRxLate][0] = events.rx_late;
    count_step[CntRxReordered][0] = events.rx_reordered;
    if (events.rx_lost) begin
      count_step[CntRxLostFrames][SeqW-1:0] = events.lost_frames;
    end
    count_step[CntRxRefilled][0] = events.rx_refilled;
    count_step[CntRestarts][0] = events.restart;
    count_step[CntLinkLosses][0] = events.link_loss;
    count_step[CntOutliers][0] = events.outlier;
    count_step[CntConcealed][0] = events.concealed;
    count_step[CntEpochConflicts][0] = events.epoch_conflict;
    count_step[CntLateApplies][0] = events.late_apply;
    count_step[CntSatUpdate][0] = events.sat_update;
    count_step[CntSatOutput][0] = events.sat_output;
  end

  // a counter holds at all ones where its sum carries out
  always_comb begin
    for (int k = 0; k < Counters; k++) begin
      {count_carry[k], count_sum[k]} = {1'b0, count_q[k]} + {1'b0, count_step[k]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int k = 0; k < Counters; k++) begin
        if (count_step[k] != '0) begin
          count_q[k] <= count_carry[k] ? '1 : count_sum[k];
        end
      end
    end
  end

  assign unused_inputs = ^{pstrb, pprot, paddr[1:0]};

endmodule
