// AFC control: tick admission, sampled settings, the pass issue and the host coefficient window.
module lntl_afc_ctl
  import lntl_afc_pkg::*;
#(
    parameter int unsigned NumTaps = Taps  // fewer in the formal harnesses
) (
    input logic clk_i,
    input logic rst_ni,

    lntl_afc_reg_if.ctl   regs,
    lntl_afc_cfg_if.ctl   cfg,
    lntl_afc_mic_if.ctl   mic,
    lntl_afc_tick_if.user tick,
    lntl_afc_est_if.user  est,
    lntl_afc_mon_if.user  mon,
    lntl_afc_pass_if.ctl  pass,
    lntl_afc_hist_if.ctl  hist,
    lntl_afc_coef_if.host coef,
    lntl_afc_win_if.ctl   win
);

  localparam int unsigned PairW = ChannelW + TapW;
  localparam logic [PairW-1:0] LastPair = PairW'(Channels * NumTaps - 1);

  // CLEARING
  logic clearing;

  assign clearing = hist.clearing || coef.clearing;
  assign mic.clearing = clearing;
  assign win.clearing = clearing;

  // ADMISSION
  logic busy_q;

  assign mic.accept = rst_ni && !clearing && !busy_q && !win.req;
  assign win.busy   = busy_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (mic.fire) begin
      busy_q <= 1'b1;
    end else if (pass.done) begin
      busy_q <= 1'b0;
    end
  end

  // SETTINGS
  cfg_t cfg_q;

  assign regs.take = mic.fire;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_q <= CfgReset;
    end else if (mic.fire) begin
      cfg_q <= regs.cfg;
    end
  end

  assign cfg.cfg = cfg_q;

  // RESTORES AND SNAPSHOTS
  // A monitor pulse belongs to the pass after the tick it judged, so one that meets a transfer
  // goes into that transfer's pass. A snapshot is dropped for a channel in restore, because the
  // snapshot bank keeps its value.
  logic [Channels-1:0] restore_pending_q;
  logic [Channels-1:0] snap_pending_q;
  logic [Channels-1:0] restore;
  logic [Channels-1:0] snap;
  logic [Channels-1:0] restore_q;
  logic [Channels-1:0] snap_q;

  assign restore = restore_pending_q | mon.diverge | regs.restore_req;
  assign snap = snap_pending_q | mon.snap;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      restore_pending_q <= '0;
      snap_pending_q <= '0;
      restore_q <= '0;
      snap_q <= '0;
    end else if (mic.fire) begin
      restore_pending_q <= '0;
      snap_pending_q <= '0;
      restore_q <= restore;
      snap_q <= snap & ~restore;
    end else begin
      restore_pending_q <= restore_pending_q | mon.diverge;
      snap_pending_q <= snap_pending_q | mon.snap;
    end
  end

  assign pass.restore = restore_q;
  assign pass.snap = snap_q;

  // STEP
  logic [Channels-1:0] update;
  logic step_done;

  assign update = {Channels{cfg_q.en && cfg_q.probe && cfg_q.adapt}} & ~restore_q;

  lntl_afc_ctl_step u_step (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .start_i   (tick.valid),
      .e_i       (tick.e),
      .pw_i      (est.pw),
      .delta_i   (cfg_q.delta),
      .mu_shift_i(cfg_q.mu_shift),
      .update_i  (update),
      .step_o    (pass.step),
      .shift_o   (pass.shift),
      .done_o    (step_done)
  );

  // ISSUE
  // Pairs go out tap-major, channel 0 then channel 1, one a cycle from the cycle after the step
  // is formed.
  logic issuing_q;
  logic [PairW-1:0] pair_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issuing_q <= 1'b0;
      pair_q <= '0;
    end else if (step_done) begin
      issuing_q <= 1'b1;
      pair_q <= '0;
    end else if (issuing_q) begin
      pair_q <= pair_q + 1'b1;
      if (pair_q == LastPair) begin
        issuing_q <= 1'b0;
      end
    end
  end

  assign pass.issue = issuing_q;
  assign pass.channel = pair_q[ChannelW-1:0];
  assign pass.tap = pair_q[PairW-1:ChannelW];
  assign pass.first = issuing_q && pair_q == '0;
  assign pass.last = issuing_q && pair_q == LastPair;
  assign hist.rd = issuing_q;
  assign hist.tap = pair_q[PairW-1:ChannelW];

  // HOST WINDOW
  // An access is served in one cycle between passes, and the result is returned in the next.
  // The request stays up in the cycle of done, so that cycle is kept from serving it again.
  logic serve;
  logic served_q;

  // A waiting request keeps mic.accept low, so no transfer can meet a serve.
  assign serve = win.req && !busy_q && !clearing && !served_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      served_q <= 1'b0;
    end else begin
      served_q <= serve;
    end
  end

  assign coef.host_req = serve;
  assign coef.host_write = win.write;
  assign coef.host_addr = win.addr;
  assign coef.host_wdata = win.wdata;
  assign win.done = served_q;
  assign win.rdata = coef.host_rdata;

endmodule
