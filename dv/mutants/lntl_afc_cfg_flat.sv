// Flat ports around the AFC control unit and every reader of its sampled settings (probe,
// histories, monitor), as the top level connects them, for the proof of mutant 89. The settings
// link stays inside, so a difference on it counts only where a reader passes it on.
module lntl_afc_cfg_flat
  import lntl_afc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // REGISTERS
    input  cfg_t                regs_cfg_i,
    input  logic [Channels-1:0] regs_restore_req_i,
    input  logic                regs_reseed_i,
    input  logic                regs_probe_write_i,
    output logic                regs_take_o,

    // MICROPHONE ADMISSION
    output logic mic_accept_o,
    output logic mic_clearing_o,
    input  logic mic_fire_i,

    // TICK
    input logic                          tick_valid_i,
    input sample_t       [Channels-1:0]  tick_y_i,
    input sample_t       [Channels-1:0]  tick_e_i,
    input sample_t                       tick_g_i,
    input sample_t                       tick_u_i,
    input sample_t                       tick_w_i,
    input logic                          tick_underrun_i,
    input logic                          tick_clip_i,
    input logic                          tick_prefill_i,
    input logic          [FwdCountW-1:0] tick_fwd_level_i,

    // ESTIMATE
    input sample_t [Channels-1:0] est_yhat_i,
    input power_t                 est_pw_i,
    input logic                   est_sat_i,

    // MONITOR
    output logic [Channels-1:0] mon_diverge_o,
    output logic [Channels-1:0] mon_snap_o,
    output avg_t [Channels-1:0] mon_py_o,
    output avg_t [Channels-1:0] mon_pe_o,

    // PASS
    output step_t       [Channels-1:0] pass_step_o,
    output step_shift_t                pass_shift_o,
    output logic        [Channels-1:0] pass_restore_o,
    output logic        [Channels-1:0] pass_snap_o,
    output logic                       pass_issue_o,
    output logic        [ChannelW-1:0] pass_channel_o,
    output tap_t                       pass_tap_o,
    output logic                       pass_first_o,
    output logic                       pass_last_o,
    input  logic                       pass_done_i,

    // HISTORIES
    output logic    hist_rd_o,
    output tap_t    hist_tap_o,
    output sample_t hist_u_o,
    output sample_t hist_w_update_o,
    output sample_t hist_w_power_o,
    output logic    hist_clearing_o,

    // COEFFICIENT HOST PORT
    output logic                 coef_host_req_o,
    output logic                 coef_host_write_o,
    output logic [CoefAddrW-1:0] coef_host_addr_o,
    output coef_t                coef_host_wdata_o,
    input  coef_t                coef_host_rdata_i,
    input  logic                 coef_clearing_i,

    // HOST WINDOW
    input  logic                 win_req_i,
    input  logic                 win_write_i,
    input  logic [CoefAddrW-1:0] win_addr_i,
    input  coef_t                win_wdata_i,
    output logic                 win_done_o,
    output coef_t                win_rdata_o,
    output logic                 win_busy_o,
    output logic                 win_clearing_o,

    // PROBE
    output sample_t probe_w_o,
    output logic    probe_ready_o
);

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

  assign regs.cfg = regs_cfg_i;
  assign regs.restore_req = regs_restore_req_i;
  assign regs.reseed = regs_reseed_i;
  assign regs.probe_write = regs_probe_write_i;
  assign regs_take_o = regs.take;

  assign mic_accept_o = mic.accept;
  assign mic_clearing_o = mic.clearing;
  assign mic.fire = mic_fire_i;

  assign tick.valid = tick_valid_i;
  assign tick.y = tick_y_i;
  assign tick.e = tick_e_i;
  assign tick.g = tick_g_i;
  assign tick.u = tick_u_i;
  assign tick.w = tick_w_i;
  assign tick.underrun = tick_underrun_i;
  assign tick.clip = tick_clip_i;
  assign tick.prefill = tick_prefill_i;
  assign tick.fwd_level = tick_fwd_level_i;

  assign est.yhat = est_yhat_i;
  assign est.pw = est_pw_i;
  assign est.sat = est_sat_i;

  assign mon_diverge_o = mon.diverge;
  assign mon_snap_o = mon.snap;
  assign mon_py_o = mon.py;
  assign mon_pe_o = mon.pe;

  assign pass_step_o = pass.step;
  assign pass_shift_o = pass.shift;
  assign pass_restore_o = pass.restore;
  assign pass_snap_o = pass.snap;
  assign pass_issue_o = pass.issue;
  assign pass_channel_o = pass.channel;
  assign pass_tap_o = pass.tap;
  assign pass_first_o = pass.first;
  assign pass_last_o = pass.last;
  assign pass.done = pass_done_i;

  assign hist_rd_o = hist.rd;
  assign hist_tap_o = hist.tap;
  assign hist_u_o = hist.u;
  assign hist_w_update_o = hist.w_update;
  assign hist_w_power_o = hist.w_power;
  assign hist_clearing_o = hist.clearing;

  assign coef_host_req_o = coef.host_req;
  assign coef_host_write_o = coef.host_write;
  assign coef_host_addr_o = coef.host_addr;
  assign coef_host_wdata_o = coef.host_wdata;
  assign coef.host_rdata = coef_host_rdata_i;
  assign coef.clearing = coef_clearing_i;

  assign win.req = win_req_i;
  assign win.write = win_write_i;
  assign win.addr = win_addr_i;
  assign win.wdata = win_wdata_i;
  assign win_done_o = win.done;
  assign win_rdata_o = win.rdata;
  assign win_busy_o = win.busy;
  assign win_clearing_o = win.clearing;

  assign probe_w_o = probe.w;
  assign probe_ready_o = probe.ready;

  lntl_afc_ctl u_ctl (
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

  lntl_afc_probe u_probe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .regs  (regs),
      .cfg   (cfg),
      .tick  (tick),
      .probe (probe)
  );

  lntl_afc_hist u_hist (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tick  (tick),
      .cfg   (cfg),
      .hist  (hist)
  );

  lntl_afc_mon u_mon (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tick  (tick),
      .cfg   (cfg),
      .mon   (mon)
  );

endmodule
