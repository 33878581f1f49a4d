// Lintel-AFC adaptive feedback canceller with probe-noise decorrelation, top level.
module lntl_afc
  import lntl_afc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // MICROPHONE STREAM
    input  logic [Channels*SampleW-1:0] s_axis_mic_tdata,
    input  logic                        s_axis_mic_tvalid,
    output logic                        s_axis_mic_tready,

    // FORWARD STREAM
    input  logic [SampleW-1:0] s_axis_fwd_tdata,
    input  logic               s_axis_fwd_tvalid,
    output logic               s_axis_fwd_tready,

    // ERROR STREAM
    output logic [Channels*SampleW-1:0] m_axis_err_tdata,
    output logic                        m_axis_err_tvalid,
    input  logic                        m_axis_err_tready,

    // RECEIVER STREAM
    output logic [SampleW-1:0] m_axis_rcv_tdata,
    output logic               m_axis_rcv_tvalid,
    input  logic               m_axis_rcv_tready,

    // CONTROL, APB4
    input  logic                s_apb_psel,
    input  logic                s_apb_penable,
    input  logic                s_apb_pwrite,
    input  logic [ApbAddrW-1:0] s_apb_paddr,
    input  logic [ApbDataW-1:0] s_apb_pwdata,
    input  logic [ApbStrbW-1:0] s_apb_pstrb,
    input  logic [ApbProtW-1:0] s_apb_pprot,
    output logic [ApbDataW-1:0] s_apb_prdata,
    output logic                s_apb_pready,
    output logic                s_apb_pslverr,
    output logic                irq_o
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

  // STREAMS
  lntl_afc_io u_io (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s_axis_mic_tdata  (s_axis_mic_tdata),
      .s_axis_mic_tvalid (s_axis_mic_tvalid),
      .s_axis_mic_tready (s_axis_mic_tready),
      .s_axis_fwd_tdata  (s_axis_fwd_tdata),
      .s_axis_fwd_tvalid (s_axis_fwd_tvalid),
      .s_axis_fwd_tready (s_axis_fwd_tready),
      .m_axis_err_tdata  (m_axis_err_tdata),
      .m_axis_err_tvalid (m_axis_err_tvalid),
      .m_axis_err_tready (m_axis_err_tready),
      .m_axis_rcv_tdata  (m_axis_rcv_tdata),
      .m_axis_rcv_tvalid (m_axis_rcv_tvalid),
      .m_axis_rcv_tready (m_axis_rcv_tready),
      .regs              (regs),
      .mic               (mic),
      .probe             (probe),
      .est               (est),
      .tick              (tick)
  );

  // CONTROL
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

  // PROBE
  lntl_afc_probe u_probe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .regs  (regs),
      .cfg   (cfg),
      .tick  (tick),
      .probe (probe)
  );

  // HISTORIES
  lntl_afc_hist u_hist (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tick  (tick),
      .cfg   (cfg),
      .hist  (hist)
  );

  // LANE
  lntl_afc_lane u_lane (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .pass  (pass),
      .hist  (hist),
      .coef  (coef),
      .est   (est)
  );

  // COEFFICIENTS
  lntl_afc_coef u_coef (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .coef  (coef)
  );

  // MONITOR
  lntl_afc_mon u_mon (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tick  (tick),
      .cfg   (cfg),
      .mon   (mon)
  );

  // REGISTERS
  lntl_afc_csr u_csr (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .psel   (s_apb_psel),
      .penable(s_apb_penable),
      .pwrite (s_apb_pwrite),
      .paddr  (s_apb_paddr),
      .pwdata (s_apb_pwdata),
      .pstrb  (s_apb_pstrb),
      .pprot  (s_apb_pprot),
      .prdata (s_apb_prdata),
      .pready (s_apb_pready),
      .pslverr(s_apb_pslverr),
      .regs   (regs),
      .win    (win),
      .tick   (tick),
      .est    (est),
      .mon    (mon),
      .irq_o  (irq_o)
  );

endmodule
