// Formal harness of the AFC pass: stream unit, control, lane, histories and banks, with the
// register block, probe and monitor left free.
module lntl_afc_pass_formal
  import lntl_afc_pkg::*;
#(
    parameter int unsigned NumTaps = 4,
    localparam int unsigned HistEntries = 2 * NumTaps,
    localparam int unsigned Pairs = Channels * NumTaps,
    localparam int unsigned PairW = ChannelW + TapW,
    localparam int unsigned PassDone = 20 + Pairs,  // cycles from the transfer to the done
    localparam int unsigned PassLimit = PassBound - Channels * (Taps - NumTaps),
    localparam int unsigned WindowWait = 1,  // cycles a request may wait between passes
    localparam int unsigned AgeW = 9
) (
    input logic clk_i,
    input logic rst_ni,

    // free inputs
    input logic    [Channels*SampleW-1:0] s_axis_mic_tdata,
    input logic                           s_axis_mic_tvalid,
    input logic    [         SampleW-1:0] s_axis_fwd_tdata,
    input logic                           s_axis_fwd_tvalid,
    input logic                           m_axis_err_tready,
    input logic                           m_axis_rcv_tready,
    input cfg_t                           cfg_i,
    input logic    [        Channels-1:0] restore_req_i,
    input logic                           reseed_i,
    input logic                           probe_write_i,
    input sample_t                        probe_w_i,
    input logic                           probe_ready_i,
    input logic    [        Channels-1:0] diverge_i,
    input logic    [        Channels-1:0] snap_i,
    input logic                           win_req_i,
    input logic                           win_write_i,
    input logic    [       CoefAddrW-1:0] win_addr_i,
    input coef_t                          win_wdata_i
);

  // UNIT LINKS
  lntl_afc_reg_if regs ();
  lntl_afc_cfg_if cfg ();
  lntl_afc_mic_if mic ();
  lntl_afc_tick_if tick ();
  lntl_afc_probe_if probe ();
  lntl_afc_pass_if pass ();
  lntl_afc_est_if est ();
  lntl_afc_hist_if hist ();
  lntl_afc_coef_if coef ();
  lntl_afc_win_if win ();
  lntl_afc_mon_if mon ();

  assign regs.cfg = cfg_i;
  assign regs.restore_req = restore_req_i;
  assign regs.reseed = reseed_i;
  assign regs.probe_write = probe_write_i;
  assign probe.w = probe_w_i;
  assign probe.ready = probe_ready_i;
  assign mon.diverge = diverge_i;
  assign mon.snap = snap_i;
  assign mon.py = '0;
  assign mon.pe = '0;
  assign win.req = win_req_i;
  assign win.write = win_write_i;
  assign win.addr = win_addr_i;
  assign win.wdata = win_wdata_i;

  logic                        s_axis_mic_tready;
  logic                        s_axis_fwd_tready;
  logic [Channels*SampleW-1:0] m_axis_err_tdata;
  logic                        m_axis_err_tvalid;
  logic [         SampleW-1:0] m_axis_rcv_tdata;
  logic                        m_axis_rcv_tvalid;

  lntl_afc_io u_io (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s_axis_mic_tdata (s_axis_mic_tdata),
      .s_axis_mic_tvalid(s_axis_mic_tvalid),
      .s_axis_mic_tready(s_axis_mic_tready),
      .s_axis_fwd_tdata (s_axis_fwd_tdata),
      .s_axis_fwd_tvalid(s_axis_fwd_tvalid),
      .s_axis_fwd_tready(s_axis_fwd_tready),
      .m_axis_err_tdata (m_axis_err_tdata),
      .m_axis_err_tvalid(m_axis_err_tvalid),
      .m_axis_err_tready(m_axis_err_tready),
      .m_axis_rcv_tdata (m_axis_rcv_tdata),
      .m_axis_rcv_tvalid(m_axis_rcv_tvalid),
      .m_axis_rcv_tready(m_axis_rcv_tready),
      .regs             (regs),
      .mic              (mic),
      .probe            (probe),
      .est              (est),
      .tick             (tick)
  );

  lntl_afc_ctl #(
      .NumTaps(NumTaps)
  ) u_ctl (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .regs  (regs),
      .cfg   (cfg),
      .mic   (mic),
      .tick  (tick),
      .est   (est),
      .mon   (mon),
      .pass  (pass),
      .hist  (hist),
      .coef  (coef),
      .win   (win)
  );

  lntl_afc_hist #(
      .HistEntries(HistEntries)
  ) u_hist (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tick  (tick),
      .cfg   (cfg),
      .hist  (hist)
  );

  lntl_afc_lane u_lane (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .pass  (pass),
      .hist  (hist),
      .coef  (coef),
      .est   (est)
  );

  lntl_afc_coef #(
      .NumTaps(NumTaps)
  ) u_coef (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .coef  (coef)
  );

  // REGISTER BLOCK
  // A COEF_DATA request is held with its fields until its done and drops in the next cycle, and
  // it is low after a reset.
  logic started_q = 1'b0;
  logic reset_q;
  logic win_held_q;
  logic win_done_q;
  logic win_write_q;
  logic [CoefAddrW-1:0] win_addr_q;
  coef_t win_wdata_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    reset_q <= !rst_ni;
    win_held_q <= win.req && !win.done;
    win_done_q <= win.done;
    win_write_q <= win.write;
    win_addr_q <= win.addr;
    win_wdata_q <= win.wdata;
  end

  always_comb begin
    assume (started_q || !rst_ni);
    assume (!reset_q || !win.req);
    assume (!win_done_q || !win.req);
    assume (!win_held_q || (win.req && win.write == win_write_q && win.addr == win_addr_q &&
            win.wdata == win_wdata_q));
  end

  // PASS TRACKING
  // A pass runs from its transfer to its done, and its pairs from the first issue to the done.
  logic fire;
  logic running_q;
  logic [AgeW-1:0] age_q;
  logic pairs_on_q;
  logic [PairW:0] issued_q;
  logic in_run_q;
  logic [AgeW-1:0] wait_q;

  assign fire = s_axis_mic_tvalid && s_axis_mic_tready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
      age_q <= '0;
      pairs_on_q <= 1'b0;
      issued_q <= '0;
      in_run_q <= 1'b0;
      wait_q <= '0;
    end else begin
      if (fire) begin
        running_q <= 1'b1;
        age_q <= AgeW'(1);
      end else if (pass.done) begin
        running_q <= 1'b0;
      end else if (running_q && age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
      if (pass.issue && pass.first) begin
        pairs_on_q <= 1'b1;
      end else if (pass.done) begin
        pairs_on_q <= 1'b0;
      end
      if (pass.issue) begin
        issued_q <= pass.first ? (PairW + 1)'(1) : issued_q + 1'b1;
      end
      in_run_q <= pass.issue && !pass.last;
      if (win.req && !win.done && !running_q && !mic.clearing) begin
        wait_q <= (wait_q == '1) ? wait_q : wait_q + 1'b1;
      end else if (!win.req || win.done) begin
        wait_q <= '0;
      end
    end
  end

  // PROPERTIES
  logic [PairW-1:0] pair;

  assign pair = {pass.tap, pass.channel};

  always_comb begin
    if (started_q && rst_ni) begin
      // one pass per transfer, no transfer while it runs, done at a fixed cycle within the bound
      assert (!(s_axis_mic_tready && running_q));
      assert (!pass.done || running_q);
      assert (!running_q || age_q <= AgeW'(PassDone));
      assert (!pass.done || age_q == AgeW'(PassDone));
      assert (PassDone <= PassLimit);

      // the pairs of a pass go out back to back, in order, once each, after the previous done
      assert (!in_run_q || pass.issue);
      assert (!pass.issue || pass.first == !in_run_q);
      assert (!pass.issue || !pass.first || !pairs_on_q);
      assert (!pass.issue || pass.first || pair == PairW'(issued_q));
      assert (!(pass.issue && pass.first) || pair == '0);
      assert (!pass.issue || pass.last == (pass.first ? Pairs == 1 :
              issued_q == (PairW + 1)'(Pairs - 1)));
      assert (!pass.issue || running_q);
      assert (!pass.done || (pairs_on_q && !in_run_q && issued_q == (PairW + 1)'(Pairs)));

      // host accesses stay out of passes and are served before the next transfer
      assert (!(coef.host_req && (running_q || fire)));
      assert (!(coef.host_req && (coef.rd || coef.wr)));
      assert (!(fire && win.req));
      assert (!win.done || win.req);
      assert (wait_q <= AgeW'(WindowWait));
    end
  end

  // COVER
  always_comb begin
    if (started_q && rst_ni) begin
      cover (pass.done && win.req);
      cover (win.done && !running_q && issued_q == (PairW + 1)'(Pairs));
      cover (fire && issued_q == (PairW + 1)'(Pairs));
    end
  end

endmodule
