// Flat ports around lntl_afc_csr for the equivalence proofs of its mutants.
module lntl_afc_csr_flat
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
    output logic                irq_o,

    // REGISTERS
    output cfg_t                cfg_o,
    output logic [Channels-1:0] restore_req_o,
    output logic                reseed_o,
    output logic                probe_write_o,
    input  logic                take_i,

    // COEFFICIENT WINDOW
    output logic                 win_req_o,
    output logic                 win_write_o,
    output logic [CoefAddrW-1:0] win_addr_o,
    output coef_t                win_wdata_o,
    input  logic                 win_done_i,
    input  coef_t                win_rdata_i,
    input  logic                 win_busy_i,
    input  logic                 win_clearing_i,

    // TICK
    input logic                           tick_valid_i,
    input sample_t       [Channels-1:0]   tick_y_i,
    input sample_t       [Channels-1:0]   tick_e_i,
    input sample_t                        tick_g_i,
    input sample_t                        tick_u_i,
    input sample_t                        tick_w_i,
    input logic                           tick_underrun_i,
    input logic                           tick_clip_i,
    input logic                           tick_prefill_i,
    input logic          [ FwdCountW-1:0] tick_fwd_level_i,

    // ESTIMATE
    input sample_t [Channels-1:0] est_yhat_i,
    input power_t                 est_pw_i,
    input logic                   est_sat_i,

    // MONITOR
    input logic [Channels-1:0] mon_diverge_i,
    input logic [Channels-1:0] mon_snap_i,
    input avg_t [Channels-1:0] mon_py_i,
    input avg_t [Channels-1:0] mon_pe_i
);

  lntl_afc_reg_if regs ();
  lntl_afc_win_if win ();
  lntl_afc_tick_if tick ();
  lntl_afc_est_if est ();
  lntl_afc_mon_if mon ();

  assign cfg_o = regs.cfg;
  assign restore_req_o = regs.restore_req;
  assign reseed_o = regs.reseed;
  assign probe_write_o = regs.probe_write;
  assign regs.take = take_i;

  assign win_req_o = win.req;
  assign win_write_o = win.write;
  assign win_addr_o = win.addr;
  assign win_wdata_o = win.wdata;
  assign win.done = win_done_i;
  assign win.rdata = win_rdata_i;
  assign win.busy = win_busy_i;
  assign win.clearing = win_clearing_i;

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

  assign mon.diverge = mon_diverge_i;
  assign mon.snap = mon_snap_i;
  assign mon.py = mon_py_i;
  assign mon.pe = mon_pe_i;

  lntl_afc_csr u_csr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .regs   (regs),
      .win    (win),
      .tick   (tick),
      .est    (est),
      .mon    (mon),
      .irq_o  (irq_o)
  );

endmodule
