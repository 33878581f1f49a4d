// Unit bench top for the AFC lane with its coefficient banks and histories.
module tb_afc_lane
  import lntl_afc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // PASS COMMAND
    input  logic [     StepW-1:0] step0,
    input  logic [     StepW-1:0] step1,
    input  logic [StepShiftW-1:0] shift,
    input  logic [  Channels-1:0] restore,
    input  logic [  Channels-1:0] snap,
    input  logic                  issue,
    input  logic [  ChannelW-1:0] channel,
    input  logic [      TapW-1:0] tap,
    input  logic                  first,
    input  logic                  last,
    output logic                  done,

    // TICK WRITES
    input logic               tick_valid,
    input logic [SampleW-1:0] tick_u,
    input logic [SampleW-1:0] tick_w,
    input logic [ DelayW-1:0] delay,

    // HOST PORT
    input  logic                 host_req,
    input  logic                 host_write,
    input  logic [CoefAddrW-1:0] host_addr,
    input  logic [    CoefW-1:0] host_wdata,
    output logic [    CoefW-1:0] host_rdata,

    // RESULTS
    output logic [SampleW-1:0] yhat0,
    output logic [SampleW-1:0] yhat1,
    output logic [ PowerW-1:0] pw,
    output logic               sat,
    output logic               hist_clearing,
    output logic               coef_clearing
);

  lntl_afc_pass_if pass ();
  lntl_afc_hist_if hist ();
  lntl_afc_coef_if coef ();
  lntl_afc_est_if est ();
  lntl_afc_tick_if tick ();
  lntl_afc_cfg_if cfg ();

  // PASS
  assign pass.step[0] = step0;
  assign pass.step[1] = step1;
  assign pass.shift = shift;
  assign pass.restore = restore;
  assign pass.snap = snap;
  assign pass.issue = issue;
  assign pass.channel = channel;
  assign pass.tap = tap;
  assign pass.first = first;
  assign pass.last = last;
  assign done = pass.done;

  // The control unit issues the history read with the pass pair.
  assign hist.rd = issue;
  assign hist.tap = tap;
  assign hist_clearing = hist.clearing;

  // TICK AND SETTINGS
  assign tick.valid = tick_valid;
  assign tick.y = '0;
  assign tick.e = '0;
  assign tick.g = '0;
  assign tick.u = tick_u;
  assign tick.w = tick_w;
  assign tick.underrun = 1'b0;
  assign tick.clip = 1'b0;
  assign tick.prefill = 1'b0;
  assign tick.fwd_level = '0;

  always_comb begin
    cfg.cfg = '0;
    cfg.cfg.delay = delay;
  end

  // HOST PORT
  assign coef.host_req = host_req;
  assign coef.host_write = host_write;
  assign coef.host_addr = host_addr;
  assign coef.host_wdata = host_wdata;
  assign host_rdata = coef.host_rdata;
  assign coef_clearing = coef.clearing;

  // RESULTS
  assign yhat0 = est.yhat[0];
  assign yhat1 = est.yhat[1];
  assign pw = est.pw;
  assign sat = est.sat;

  lntl_afc_hist u_hist (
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

  lntl_afc_coef u_coef (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .coef  (coef)
  );

endmodule
