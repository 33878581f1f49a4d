// Lintel-ATTN causal-attention speech-enhancement engine, top level.
module lntl_attn
  import lntl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // FEATURE STREAM
    input  logic [SliceW-1:0] s_axis_feat_tdata,
    input  logic [  SeqW-1:0] s_axis_feat_tuser,
    input  logic              s_axis_feat_tlast,
    input  logic              s_axis_feat_tvalid,
    output logic              s_axis_feat_tready,

    // MASK STREAM
    output logic [SliceW-1:0] m_axis_mask_tdata,
    output logic [    SeqW:0] m_axis_mask_tuser,
    output logic              m_axis_mask_tlast,
    output logic              m_axis_mask_tvalid,
    input  logic              m_axis_mask_tready,

    // WEIGHT LOAD, AXI4 READ
    output logic [   AxiIdW-1:0] m_axi_arid,
    output logic [ AxiAddrW-1:0] m_axi_araddr,
    output logic [  AxiLenW-1:0] m_axi_arlen,
    output logic [ AxiSizeW-1:0] m_axi_arsize,
    output logic [AxiBurstW-1:0] m_axi_arburst,
    output logic [AxiCacheW-1:0] m_axi_arcache,
    output logic [ AxiProtW-1:0] m_axi_arprot,
    output logic                 m_axi_arvalid,
    input  logic                 m_axi_arready,
    input  logic [   AxiIdW-1:0] m_axi_rid,
    input  logic [ AxiDataW-1:0] m_axi_rdata,
    input  logic [ AxiRespW-1:0] m_axi_rresp,
    input  logic                 m_axi_rlast,
    input  logic                 m_axi_rvalid,
    output logic                 m_axi_rready,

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
  lntl_frame_if frame ();
  lntl_post_if post_ctl ();
  lntl_maccmd_if mac_cmd ();
  lntl_wcmd_if wgt_cmd ();
  lntl_kvcmd_if kv_cmd ();
  lntl_wctl_if wgt_ctl ();
  lntl_reg_if regs ();

  lntl_slice_if wgt_mac ();
  lntl_slice_if wgt_post ();
  lntl_slice_if act ();
  lntl_kv_if key ();
  lntl_kv_if value ();
  lntl_sum_if proj ();
  lntl_sum_if score ();
  lntl_ovec_if ovec ();
  lntl_kvwr_if kvwr ();

  lntl_abort_if abort_mac ();
  lntl_abort_if abort_smax ();
  lntl_abort_if abort_kv ();
  lntl_abort_if abort_wmem ();

  lntl_event_if ev_ingress ();
  lntl_event_if ev_seq ();
  lntl_event_if ev_kv ();
  lntl_event_if ev_wmem ();

  vec_t q_vec;
  logic mac_active;

  // INTAKE
  lntl_ingress u_ingress (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .s_axis_tdata (s_axis_feat_tdata),
      .s_axis_tuser (s_axis_feat_tuser),
      .s_axis_tlast (s_axis_feat_tlast),
      .s_axis_tvalid(s_axis_feat_tvalid),
      .s_axis_tready(s_axis_feat_tready),
      .frame        (frame),
      .regs         (regs),
      .events       (ev_ingress)
  );

  // SEQUENCER
  lntl_seq u_seq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .frame       (frame),
      .post_ctl    (post_ctl),
      .mac_cmd     (mac_cmd),
      .wgt_cmd     (wgt_cmd),
      .kv_cmd      (kv_cmd),
      .wgt_ctl     (wgt_ctl),
      .abort_mac   (abort_mac),
      .abort_smax  (abort_smax),
      .abort_kv    (abort_kv),
      .abort_wmem  (abort_wmem),
      .mac_active_i(mac_active),
      .regs        (regs),
      .events      (ev_seq)
  );

  // DATAPATH
  lntl_mac u_mac (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .cmd     (mac_cmd),
      .wgt     (wgt_mac),
      .act     (act),
      .key     (key),
      .q_vec_i (q_vec),
      .proj    (proj),
      .score   (score),
      .abort   (abort_mac),
      .active_o(mac_active)
  );

  lntl_smax u_smax (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .score (score),
      .value (value),
      .ovec  (ovec),
      .abort (abort_smax)
  );

  lntl_post u_post (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctl          (post_ctl),
      .feat         (frame),
      .act          (act),
      .q_vec_o      (q_vec),
      .proj         (proj),
      .gain         (wgt_post),
      .ovec         (ovec),
      .kvwr         (kvwr),
      .m_axis_tdata (m_axis_mask_tdata),
      .m_axis_tuser (m_axis_mask_tuser),
      .m_axis_tlast (m_axis_mask_tlast),
      .m_axis_tvalid(m_axis_mask_tvalid),
      .m_axis_tready(m_axis_mask_tready)
  );

  // MEMORIES
  lntl_kvpage u_kvpage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .cmd   (kv_cmd),
      .kvwr  (kvwr),
      .key   (key),
      .value (value),
      .abort (abort_kv),
      .events(ev_kv)
  );

  lntl_wmem u_wmem (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd          (wgt_cmd),
      .wgt          (wgt_mac),
      .gain         (wgt_post),
      .ctl          (wgt_ctl),
      .regs         (regs),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .abort        (abort_wmem),
      .events       (ev_wmem)
  );

  // REGISTERS
  lntl_csr u_csr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .psel      (s_apb_psel),
      .penable   (s_apb_penable),
      .pwrite    (s_apb_pwrite),
      .paddr     (s_apb_paddr),
      .pwdata    (s_apb_pwdata),
      .pstrb     (s_apb_pstrb),
      .pprot     (s_apb_pprot),
      .prdata    (s_apb_prdata),
      .pready    (s_apb_pready),
      .pslverr   (s_apb_pslverr),
      .regs      (regs),
      .ev_ingress(ev_ingress),
      .ev_seq    (ev_seq),
      .ev_kv     (ev_kv),
      .ev_wmem   (ev_wmem),
      .irq_o     (irq_o)
  );

endmodule
