// Lintel-BF binaural beamformer synchronized over the ear-to-ear link, top level.
module lntl_bf
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // MICROPHONE STREAM
    input  logic [2*SampleW-1:0] s_axis_mic_tdata,
    input  logic                 s_axis_mic_tvalid,
    output logic                 s_axis_mic_tready,

    // OUTPUT STREAM
    output logic [SampleW-1:0] m_axis_out_tdata,
    output logic               m_axis_out_tvalid,
    input  logic               m_axis_out_tready,

    // LINK, TX
    output logic [WordW-1:0] m_axis_link_tx_tdata,
    output logic             m_axis_link_tx_tvalid,
    input  logic             m_axis_link_tx_tready,
    output logic             m_axis_link_tx_tlast,

    // LINK, RX
    input  logic [WordW-1:0] s_axis_link_rx_tdata,
    input  logic             s_axis_link_rx_tvalid,
    output logic             s_axis_link_rx_tready,
    input  logic             s_axis_link_rx_tlast,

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
  lntl_bf_tick_if tick ();
  lntl_bf_cfg_if cfg ();
  lntl_bf_sync_if sync ();
  lntl_bf_rxproc_if rxproc ();
  lntl_bf_meas_if meas ();
  lntl_bf_stamp_if stamp ();
  lntl_bf_adopt_if adopt ();
  lntl_bf_agree_if agree ();
  lntl_bf_jbuf_if jbuf ();
  lntl_bf_txq_if txq ();
  lntl_bf_win_if win ();
  lntl_bf_coef_host_if coef_host ();
  lntl_bf_event_if events ();
  lntl_bf_lane_if lane ();
  lntl_bf_hist_if hist ();
  lntl_bf_coef_if coef ();

  // MICROPHONE INTAKE, TIME BASE, OUTPUT FIFO
  lntl_bf_io u_io (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s_axis_mic_tdata (s_axis_mic_tdata),
      .s_axis_mic_tvalid(s_axis_mic_tvalid),
      .s_axis_mic_tready(s_axis_mic_tready),
      .m_axis_out_tdata (m_axis_out_tdata),
      .m_axis_out_tvalid(m_axis_out_tvalid),
      .m_axis_out_tready(m_axis_out_tready),
      .cfg              (cfg),
      .win              (win),
      .tick             (tick),
      .events           (events)
  );

  // PASS SEQUENCER
  lntl_bf_pass u_pass (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tick  (tick),
      .cfg   (cfg),
      .sync  (sync),
      .rxproc(rxproc),
      .agree (agree),
      .jbuf  (jbuf),
      .txq   (txq),
      .win   (win),
      .events(events),
      .lane  (lane),
      .hist  (hist)
  );

  // LANE
  lntl_bf_lane u_lane (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .lane  (lane),
      .hist  (hist),
      .coef  (coef)
  );

  // DELAY STORE AND HISTORIES
  lntl_bf_hist u_hist (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tick  (tick),
      .hist  (hist)
  );

  // COEFFICIENTS
  lntl_bf_coef u_coef (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .coef  (coef),
      .host  (coef_host)
  );

  // LINK TX
  lntl_bf_tx u_tx (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .m_axis_link_tx_tdata (m_axis_link_tx_tdata),
      .m_axis_link_tx_tvalid(m_axis_link_tx_tvalid),
      .m_axis_link_tx_tready(m_axis_link_tx_tready),
      .m_axis_link_tx_tlast (m_axis_link_tx_tlast),
      .tick                 (tick),
      .cfg                  (cfg),
      .sync                 (sync),
      .txq                  (txq),
      .stamp                (stamp),
      .agree                (agree),
      .events               (events)
  );

  // LINK RX
  lntl_bf_rx u_rx (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .s_axis_link_rx_tdata (s_axis_link_rx_tdata),
      .s_axis_link_rx_tvalid(s_axis_link_rx_tvalid),
      .s_axis_link_rx_tready(s_axis_link_rx_tready),
      .s_axis_link_rx_tlast (s_axis_link_rx_tlast),
      .tick                 (tick),
      .cfg                  (cfg),
      .sync                 (sync),
      .rxproc               (rxproc),
      .meas                 (meas),
      .adopt                (adopt),
      .jbuf                 (jbuf),
      .events               (events)
  );

  // JITTER BUFFER
  lntl_bf_jbuf u_jbuf (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .jbuf  (jbuf)
  );

  // TIMESTAMPS, LOOP, LINK STATE
  lntl_bf_sync u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tick  (tick),
      .cfg   (cfg),
      .sync  (sync),
      .meas  (meas),
      .stamp (stamp),
      .jbuf  (jbuf),
      .events(events)
  );

  // SETTINGS AGREEMENT
  lntl_bf_agree u_agree (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tick  (tick),
      .cfg   (cfg),
      .sync  (sync),
      .adopt (adopt),
      .agree (agree),
      .events(events)
  );

  // REGISTERS
  lntl_bf_csr u_csr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .psel     (s_apb_psel),
      .penable  (s_apb_penable),
      .pwrite   (s_apb_pwrite),
      .paddr    (s_apb_paddr),
      .pwdata   (s_apb_pwdata),
      .pstrb    (s_apb_pstrb),
      .pprot    (s_apb_pprot),
      .prdata   (s_apb_prdata),
      .pready   (s_apb_pready),
      .pslverr  (s_apb_pslverr),
      .irq_o    (irq_o),
      .tick     (tick),
      .cfg      (cfg),
      .win      (win),
      .coef_host(coef_host),
      .agree    (agree),
      .events   (events)
  );

endmodule
