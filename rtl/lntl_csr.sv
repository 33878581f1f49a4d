// APB4 registers, event counters, error log and interrupt.
module lntl_csr
  import lntl_pkg::*;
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

           lntl_reg_if.csr    regs,
           lntl_event_if.sink ev_ingress,
           lntl_event_if.sink ev_seq,
           lntl_event_if.sink ev_kv,
           lntl_event_if.sink ev_wmem,
    output logic              irq_o
);

  // REGISTER OFFSETS
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrCtrl = 12'h004;
  localparam logic [11:0] AddrStatus = 12'h008;
  localparam logic [11:0] AddrDeadline = 12'h00C;
  localparam logic [11:0] AddrLoadAddr = 12'h010;
  localparam logic [11:0] AddrCrcExpect = 12'h014;
  localparam logic [11:0] AddrCrcValue = 12'h018;
  localparam logic [11:0] AddrScrubInterval = 12'h01C;
  localparam logic [11:0] AddrIrqStatus = 12'h020;
  localparam logic [11:0] AddrIrqEnable = 12'h024;
  localparam logic [11:0] AddrFrameSeq = 12'h028;
  localparam logic [11:0] AddrCountBase = 12'h040;
  localparam logic [11:0] AddrLogCount = 12'h080;
  localparam logic [11:0] AddrLogData0 = 12'h084;
  localparam logic [11:0] AddrLogData1 = 12'h088;
  localparam logic [11:0] AddrLogLost = 12'h08C;
  localparam logic [11:0] AddrLatLast = 12'h0C0;
  localparam logic [11:0] AddrLatWorst = 12'h0C4;
  localparam logic [11:0] AddrMacBusy = 12'h0C8;
  localparam logic [11:0] AddrPhaseCycles = 12'h0CC;
  localparam logic [11:0] AddrFrames = 12'h0D0;

  // FIELDS AND RESET VALUES
  localparam logic [31:0] IdValue = 32'h4C4E_0100;
  localparam logic [DeadlineW-1:0] DeadlineReset = DeadlineW'(17000);
  localparam logic [15:0] ScrubIntervalReset = 16'd256;
  localparam int unsigned LoadAlignW = 5;  // 32-byte lines
  localparam int unsigned CtrlLoad = 0;
  localparam int unsigned CtrlFlush = 1;
  localparam int unsigned CtrlScrubEn = 2;
  localparam int unsigned IrqError = 0;
  localparam int unsigned IrqLoadDone = 1;
  localparam int unsigned IrqLoadFail = 2;
  localparam int unsigned IrqBypass = 3;
  localparam int unsigned IrqFrame = 4;
  localparam int unsigned IrqW = 5;
  localparam int unsigned Units = 4;
  localparam int unsigned IncW = $clog2(Units + 1);
  localparam int unsigned HighW = 32 - IncW;
  localparam int unsigned LogDepth = 16;
  localparam int unsigned LogCountW = $clog2(LogDepth) + 1;

  // REGISTER LAYOUTS
  typedef struct packed {
    logic [25:0] reserved;
    logic load_pending;
    logic frame_busy;
    logic bypass;
    logic load_failed;
    logic load_busy;
    logic weights_valid;
  } status_t;

  typedef struct packed {
    logic valid;
    logic [5:0] reserved_where;
    logic [12:0] where;
    logic [3:0] kind;
    logic [1:0] reserved_word;
    logic [1:0] word;
    logic [1:0] reserved_layer;
    logic [1:0] layer;
  } log_data0_t;

  typedef struct packed {
    logic valid;
    logic [14:0] reserved;
    seq_t seq;
  } log_data1_t;

  // write targets decoded in the setup phase
  typedef struct packed {
    logic ctrl;
    logic deadline;
    logic load_addr;
    logic crc_expect;
    logic scrub_interval;
    logic irq_status;
    logic irq_enable;
    logic count;
    logic log_lost;
    logic log_data1;
    logic [3:0] index;
  } decode_t;

  // APB
  logic capture;
  logic captured_q;
  logic access;
  logic done;
  logic write;
  logic [31:0] strobe_mask;
  logic [31:0] wdata;
  logic [31:0] rdata_d;
  logic [31:0] rdata_q;
  logic mapped;
  logic writable;
  logic error_d;
  logic error_q;
  logic log_seen_q;
  decode_t decode_d;
  decode_t decode_q;

  // WRITE STROBES
  logic ctrl_write;
  logic deadline_write;
  logic load_addr_write;
  logic crc_expect_write;
  logic scrub_interval_write;
  logic irq_status_write;
  logic irq_enable_write;
  logic count_write;
  logic lost_write;
  logic log_pop;

  // CONTROL
  logic scrub_en_q;
  logic [DeadlineW-1:0] deadline_q;
  logic [31:LoadAlignW] load_addr_q;
  logic [31:0] crc_expect_q;
  logic [15:0] scrub_interval_q;
  logic load_req_q;
  logic flush_req_q;
  logic load_pending_q;
  logic load_failed_q;
  status_t status;
  log_data0_t log_data0;
  log_data1_t log_data1;

  // INTERRUPT
  logic [IrqW-1:0] irq_status_q;
  logic [IrqW-1:0] irq_enable_q;
  logic [IrqW-1:0] irq_set;
  logic bypass_q;

  // COUNTERS
  logic [Events-1:0] inc[Units];
  logic [IncW-1:0] count_inc[Events];
  logic [31:0] count_q[Events];
  logic [31:0] count_sum[Events];
  logic count_high_q[Events];  // bits 31:IncW all ones
  logic [IncW:0] count_low[Events];
  logic any_event;

  // pprot and the byte address bits are ignored, frame_fallback has no register
  logic unused_inputs;

  // LOG
  logic [Units-1:0] log_req;
  err_rec_t log_rec[Units];
  logic [LogDropW-1:0] log_drop[Units];
  logic [Units-1:0] log_grant;
  logic log_valid;
  err_rec_t log_head;
  logic [LogCountW-1:0] log_count;
  logic [31:0] log_lost;

  // APB
  // Read data and the error flag are registered in the setup phase, so an
  // access completes with no wait state and PRDATA leaves a flop. A transfer
  // whose setup phase fell in reset captures in its first access cycle and
  // waits one cycle.
  assign capture = psel && !captured_q;
  assign access = psel && penable;
  assign done = access && pready;
  assign write = done && pwrite;

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      strobe_mask[8*b+:8] = {8{pstrb[b]}};
    end
  end

  assign wdata = pwdata & strobe_mask;

  always_comb begin
    mapped   = 1'b1;
    writable = 1'b0;
    rdata_d  = '0;
    if (paddr[11:6] == AddrCountBase[11:6]) begin
      writable = 1'b1;
      rdata_d  = count_q[paddr[5:2]];
    end else begin
      case ({
        paddr[11:2], 2'b00
      })
        AddrId: rdata_d = IdValue;
        AddrCtrl: begin
          writable = 1'b1;
          rdata_d[CtrlScrubEn] = scrub_en_q;
        end
        AddrStatus: rdata_d = status;
        AddrDeadline: begin
          writable = 1'b1;
          rdata_d[DeadlineW-1:0] = deadline_q;
        end
        AddrLoadAddr: begin
          writable = 1'b1;
          rdata_d[31:LoadAlignW] = load_addr_q;
        end
        AddrCrcExpect: begin
          writable = 1'b1;
          rdata_d  = crc_expect_q;
        end
        AddrCrcValue: rdata_d = regs.crc_value;
        AddrScrubInterval: begin
          writable = 1'b1;
          rdata_d[15:0] = scrub_interval_q;
        end
        AddrIrqStatus: begin
          writable = 1'b1;
          rdata_d[IrqW-1:0] = irq_status_q;
        end
        AddrIrqEnable: begin
          writable = 1'b1;
          rdata_d[IrqW-1:0] = irq_enable_q;
        end
        AddrFrameSeq: rdata_d[SeqW-1:0] = regs.frame_seq;
        AddrLogCount: rdata_d[LogCountW-1:0] = log_count;
        AddrLogData0: rdata_d = log_data0;
        AddrLogData1: rdata_d = log_data1;
        AddrLogLost: begin
          writable = 1'b1;
          rdata_d  = log_lost;
        end
        AddrLatLast: rdata_d[DeadlineW-1:0] = regs.lat_last;
        AddrLatWorst: rdata_d[DeadlineW-1:0] = regs.lat_worst;
        AddrMacBusy: rdata_d = regs.mac_busy_cycles;
        AddrPhaseCycles: rdata_d = regs.phase_cycles;
        AddrFrames: rdata_d = regs.frames;
        default: mapped = 1'b0;
      endcase
    end
  end

  assign error_d = !mapped || (pwrite && !writable);

  always_comb begin
    decode_d = '0;
    decode_d.index = paddr[5:2];
    decode_d.count = paddr[11:6] == AddrCountBase[11:6] && pstrb != '0;
    case ({
      paddr[11:2], 2'b00
    })
      AddrCtrl: decode_d.ctrl = 1'b1;
      AddrDeadline: decode_d.deadline = 1'b1;
      AddrLoadAddr: decode_d.load_addr = 1'b1;
      AddrCrcExpect: decode_d.crc_expect = 1'b1;
      AddrScrubInterval: decode_d.scrub_interval = 1'b1;
      AddrIrqStatus: decode_d.irq_status = 1'b1;
      AddrIrqEnable: decode_d.irq_enable = 1'b1;
      AddrLogData1: decode_d.log_data1 = 1'b1;
      AddrLogLost: decode_d.log_lost = pstrb != '0;
      default: ;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      captured_q <= 1'b0;
      rdata_q <= '0;
      error_q <= 1'b0;
      log_seen_q <= 1'b0;
      decode_q <= '0;
    end else if (capture) begin
      captured_q <= 1'b1;
      rdata_q <= pwrite ? '0 : rdata_d;
      error_q <= error_d;
      log_seen_q <= log_valid;
      decode_q <= decode_d;
    end else if (done) begin
      captured_q <= 1'b0;
    end
  end

  assign pready  = rst_ni && captured_q;
  assign prdata  = rdata_q;
  assign pslverr = done && error_q;

  // WRITE STROBES
  // The access phase uses the decode registered in the setup phase, so the
  // late APB address never reaches the counters.
  always_comb begin
    ctrl_write = 1'b0;
    deadline_write = 1'b0;
    load_addr_write = 1'b0;
    crc_expect_write = 1'b0;
    scrub_interval_write = 1'b0;
    irq_status_write = 1'b0;
    irq_enable_write = 1'b0;
    count_write = 1'b0;
    lost_write = 1'b0;
    if (write && !error_q) begin
      ctrl_write = decode_q.ctrl;
      deadline_write = decode_q.deadline;
      load_addr_write = decode_q.load_addr;
      crc_expect_write = decode_q.crc_expect;
      scrub_interval_write = decode_q.scrub_interval;
      irq_status_write = decode_q.irq_status;
      irq_enable_write = decode_q.irq_enable;
      count_write = decode_q.count;
      lost_write = decode_q.log_lost;
    end
  end

  // A read of LOG_DATA1 pops only the record that its setup phase saw, so a
  // record arriving in the access cycle is never popped unread.
  assign log_pop = done && !pwrite && log_seen_q && decode_q.log_data1;

  // CONTROL
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      scrub_en_q <= 1'b0;
      deadline_q <= DeadlineReset;
      load_addr_q <= '0;
      crc_expect_q <= '0;
      scrub_interval_q <= ScrubIntervalReset;
    end else begin
      if (ctrl_write && pstrb[0]) begin
        scrub_en_q <= pwdata[CtrlScrubEn];
      end
      if (deadline_write) begin
        deadline_q <= (deadline_q & ~strobe_mask[DeadlineW-1:0]) | wdata[DeadlineW-1:0];
      end
      if (load_addr_write) begin
        load_addr_q <= (load_addr_q & ~strobe_mask[31:LoadAlignW]) | wdata[31:LoadAlignW];
      end
      if (crc_expect_write) begin
        crc_expect_q <= (crc_expect_q & ~strobe_mask) | wdata;
      end
      if (scrub_interval_write) begin
        scrub_interval_q <= (scrub_interval_q & ~strobe_mask[15:0]) | wdata[15:0];
      end
    end
  end

  // LOAD is ignored while a load is pending or running.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      load_req_q <= 1'b0;
      flush_req_q <= 1'b0;
      load_pending_q <= 1'b0;
      load_failed_q <= 1'b0;
    end else begin
      load_req_q  <= ctrl_write && wdata[CtrlLoad] && !load_pending_q && !regs.load_busy;
      flush_req_q <= ctrl_write && wdata[CtrlFlush];
      if (load_req_q) begin
        load_pending_q <= 1'b1;
      end else if (regs.load_busy || regs.load_done) begin
        load_pending_q <= 1'b0;
      end
      if (regs.load_done) begin
        load_failed_q <= !regs.load_ok;
      end
    end
  end

  assign regs.load_req = load_req_q;
  assign regs.flush_req = flush_req_q;
  assign regs.scrub_en = scrub_en_q;
  assign regs.deadline = deadline_q;
  assign regs.load_addr = {load_addr_q, {LoadAlignW{1'b0}}};
  assign regs.crc_expect = crc_expect_q;
  assign regs.scrub_interval = scrub_interval_q;

  always_comb begin
    status = '0;
    status.weights_valid = regs.weights_valid;
    status.load_busy = regs.load_busy;
    status.load_failed = load_failed_q;
    status.bypass = regs.bypass;
    status.frame_busy = regs.frame_busy;
    status.load_pending = load_pending_q || load_req_q;
  end

  // INTERRUPT
  // The engine starts in bypass, so the edge detector resets to one.
  always_comb begin
    irq_set = '0;
    irq_set[IrqError] = any_event;
    irq_set[IrqLoadDone] = regs.load_done && regs.load_ok;
    irq_set[IrqLoadFail] = regs.load_done && !regs.load_ok;
    irq_set[IrqBypass] = regs.bypass && !bypass_q;
    irq_set[IrqFrame] = regs.frame_done;
  end

  // a source that sets in the cycle of a write-one-to-clear keeps its bit
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      bypass_q <= 1'b1;
    end else begin
      bypass_q <= regs.bypass;
      if (irq_status_write) begin
        irq_status_q <= (irq_status_q & ~wdata[IrqW-1:0]) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
      if (irq_enable_write) begin
        irq_enable_q <= (irq_enable_q & ~strobe_mask[IrqW-1:0]) | wdata[IrqW-1:0];
      end
    end
  end

  assign irq_o = |(irq_status_q & irq_enable_q);

  assign unused_inputs = ^{pprot, paddr[1:0], regs.frame_fallback};

  // COUNTERS
  assign inc[0] = ev_ingress.inc;
  assign inc[1] = ev_seq.inc;
  assign inc[2] = ev_kv.inc;
  assign inc[3] = ev_wmem.inc;

  always_comb begin
    any_event = 1'b0;
    for (int k = 0; k < Events; k++) begin
      count_inc[k] = '0;
      for (int u = 0; u < Units; u++) begin
        count_inc[k] += IncW'(inc[u][k]);
      end
      count_sum[k] = count_q[k] + 32'(count_inc[k]);
      count_low[k] = {1'b0, count_q[k][IncW-1:0]} + (IncW + 1)'(count_inc[k]);
      any_event |= count_inc[k] != '0;
    end
  end

  // A counter whose upper bits are all ones adds in its low bits only and
  // saturates on their carry. Below that the full add cannot overflow, because
  // one cycle adds at most Units. The flag is set from the carry of the low
  // bits, beside the add rather than after it. A clear in the cycle of an
  // event keeps that cycle's events.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int k = 0; k < Events; k++) begin
        count_q[k] <= '0;
        count_high_q[k] <= 1'b0;
      end
    end else begin
      for (int k = 0; k < Events; k++) begin
        if (count_write && decode_q.index == 4'(k)) begin
          count_q[k] <= 32'(count_inc[k]);
          count_high_q[k] <= 1'b0;
        end else if (count_high_q[k]) begin
          if (count_low[k][IncW]) begin
            count_q[k] <= '1;
          end else begin
            count_q[k][IncW-1:0] <= count_low[k][IncW-1:0];
          end
        end else begin
          count_q[k] <= count_sum[k];
          count_high_q[k] <= count_q[k][31:IncW] == {{(HighW - 1) {1'b1}}, 1'b0} &&
              count_low[k][IncW];
        end
      end
    end
  end

  // LOG
  // Both words read as zero while the log is empty.
  always_comb begin
    log_data0 = '0;
    log_data1 = '0;
    if (log_valid) begin
      log_data0.valid = 1'b1;
      log_data0.where = log_head.where;
      log_data0.kind  = log_head.kind;
      log_data0.word  = log_head.word;
      log_data0.layer = log_head.layer;
      log_data1.valid = 1'b1;
      log_data1.seq   = log_head.seq;
    end
  end

  assign log_req = {ev_wmem.log_valid, ev_kv.log_valid, ev_seq.log_valid, ev_ingress.log_valid};
  assign log_rec[0] = ev_ingress.log_rec;
  assign log_rec[1] = ev_seq.log_rec;
  assign log_rec[2] = ev_kv.log_rec;
  assign log_rec[3] = ev_wmem.log_rec;
  assign log_drop[0] = ev_ingress.log_drop;
  assign log_drop[1] = ev_seq.log_drop;
  assign log_drop[2] = ev_kv.log_drop;
  assign log_drop[3] = ev_wmem.log_drop;
  assign ev_ingress.log_ready = log_grant[0];
  assign ev_seq.log_ready = log_grant[1];
  assign ev_kv.log_ready = log_grant[2];
  assign ev_wmem.log_ready = log_grant[3];

  lntl_csr_log #(
      .Sources(Units),
      .Depth  (LogDepth)
  ) u_log (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (log_req),
      .rec_i       (log_rec),
      .drop_i      (log_drop),
      .grant_o     (log_grant),
      .pop_i       (log_pop),
      .lost_clear_i(lost_write),
      .valid_o     (log_valid),
      .head_o      (log_head),
      .count_o     (log_count),
      .lost_o      (log_lost)
  );

endmodule
