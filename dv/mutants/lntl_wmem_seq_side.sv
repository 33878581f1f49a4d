// One side of the weight store and sequencer miter: both units linked as at the top level.
module lntl_wmem_seq_side
  import lntl_pkg::*;
  import lntl_ctl_pkg::*;
#(
    parameter bit Gold = 1'b0  // take the unmutated weight store
) (
    input logic clk_i,
    input logic rst_ni,

    // FRAME DISPATCH
    input  logic   frame_valid_i,
    input  frame_t frame_desc_i,
    output logic   frame_ready_o,

    // POST CONTROL
    output logic       post_reserve_o,
    output seq_t       post_seq_o,
    input  logic       post_slot_free_i,
    output logic       post_cmd_valid_o,
    input  logic       post_cmd_ready_i,
    output post_cmd_t  post_cmd_o,
    input  post_done_t post_done_i,
    output logic       post_handoff_o,
    output logic       post_frame_abort_o,
    input  logic       post_idle_i,

    // MAC AND KV COMMANDS
    output logic     mac_cmd_valid_o,
    input  logic     mac_cmd_ready_i,
    output mac_cmd_t mac_cmd_o,
    output logic     kv_cmd_valid_o,
    input  logic     kv_cmd_ready_i,
    output kv_cmd_t  kv_cmd_o,
    input  logic     kv_busy_i,
    input  logic     mac_active_i,

    // ABORTS OF THE OTHER UNITS
    output logic abort_mac_o,
    input  logic mac_idle_i,
    output logic abort_smax_o,
    input  logic smax_idle_i,
    output logic abort_kv_o,
    input  logic kv_idle_i,

    // WEIGHT AND GAIN SLICES
    output logic   wgt_valid_o,
    input  logic   wgt_ready_i,
    output slice_t wgt_data_o,
    output logic   wgt_last_o,
    output logic   wgt_fin_o,
    output logic   gain_valid_o,
    input  logic   gain_ready_i,
    output slice_t gain_data_o,
    output logic   gain_last_o,
    output logic   gain_fin_o,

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

    // REGISTER FIELDS
    input  logic                 load_req_i,
    input  logic [DeadlineW-1:0] deadline_i,
    input  logic [         31:0] load_addr_i,
    input  logic [         31:0] crc_expect_i,
    input  logic                 scrub_en_i,
    input  logic [         15:0] scrub_interval_i,
    output logic                 weights_valid_o,
    output logic                 load_busy_o,
    output logic                 load_done_o,
    output logic                 load_ok_o,
    output logic [         31:0] crc_value_o,
    output logic                 bypass_o,
    output logic                 frame_busy_o,
    output logic                 frame_done_o,
    output logic                 frame_fallback_o,
    output logic [DeadlineW-1:0] lat_last_o,
    output logic [DeadlineW-1:0] lat_worst_o,
    output logic [         31:0] mac_busy_cycles_o,
    output logic [         31:0] phase_cycles_o,
    output logic [         31:0] frames_o,
    output seq_t                 frame_seq_o,

    // EVENTS: SEQUENCER, WEIGHT STORE
    output logic     [1:0][  Events-1:0] ev_inc_o,
    output logic     [1:0]               ev_log_valid_o,
    input  logic     [1:0]               ev_log_ready_i,
    output err_rec_t [1:0]               ev_log_rec_o,
    output logic     [1:0][LogDropW-1:0] ev_log_drop_o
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
  lntl_abort_if abort_mac ();
  lntl_abort_if abort_smax ();
  lntl_abort_if abort_kv ();
  lntl_abort_if abort_wmem ();
  lntl_event_if ev_seq ();
  lntl_event_if ev_wmem ();

  // PORTS TO THE REST OF THE BLOCK
  // The features and the flush request are read by neither unit, so they are tied off.
  assign frame.valid = frame_valid_i;
  assign frame.desc = frame_desc_i;
  assign frame.feat = '0;
  assign frame_ready_o = frame.ready;

  assign post_reserve_o = post_ctl.reserve;
  assign post_seq_o = post_ctl.seq;
  assign post_ctl.slot_free = post_slot_free_i;
  assign post_cmd_valid_o = post_ctl.cmd_valid;
  assign post_ctl.cmd_ready = post_cmd_ready_i;
  assign post_cmd_o = post_ctl.cmd;
  assign post_ctl.done = post_done_i;
  assign post_handoff_o = post_ctl.handoff;
  assign post_frame_abort_o = post_ctl.frame_abort;
  assign post_ctl.idle = post_idle_i;

  assign mac_cmd_valid_o = mac_cmd.valid;
  assign mac_cmd.ready = mac_cmd_ready_i;
  assign mac_cmd_o = mac_cmd.cmd;
  assign kv_cmd_valid_o = kv_cmd.valid;
  assign kv_cmd.ready = kv_cmd_ready_i;
  assign kv_cmd_o = kv_cmd.cmd;
  assign kv_cmd.busy = kv_busy_i;

  assign abort_mac_o = abort_mac.abort;
  assign abort_mac.idle = mac_idle_i;
  assign abort_smax_o = abort_smax.abort;
  assign abort_smax.idle = smax_idle_i;
  assign abort_kv_o = abort_kv.abort;
  assign abort_kv.idle = kv_idle_i;

  assign wgt_valid_o = wgt_mac.valid;
  assign wgt_mac.ready = wgt_ready_i;
  assign wgt_data_o = wgt_mac.data;
  assign wgt_last_o = wgt_mac.last;
  assign wgt_fin_o = wgt_mac.fin;
  assign gain_valid_o = wgt_post.valid;
  assign wgt_post.ready = gain_ready_i;
  assign gain_data_o = wgt_post.data;
  assign gain_last_o = wgt_post.last;
  assign gain_fin_o = wgt_post.fin;

  assign regs.flush_req = 1'b0;
  assign regs.load_req = load_req_i;
  assign regs.deadline = deadline_i;
  assign regs.load_addr = load_addr_i;
  assign regs.crc_expect = crc_expect_i;
  assign regs.scrub_en = scrub_en_i;
  assign regs.scrub_interval = scrub_interval_i;
  assign weights_valid_o = regs.weights_valid;
  assign load_busy_o = regs.load_busy;
  assign load_done_o = regs.load_done;
  assign load_ok_o = regs.load_ok;
  assign crc_value_o = regs.crc_value;
  assign bypass_o = regs.bypass;
  assign frame_busy_o = regs.frame_busy;
  assign frame_done_o = regs.frame_done;
  assign frame_fallback_o = regs.frame_fallback;
  assign lat_last_o = regs.lat_last;
  assign lat_worst_o = regs.lat_worst;
  assign mac_busy_cycles_o = regs.mac_busy_cycles;
  assign phase_cycles_o = regs.phase_cycles;
  assign frames_o = regs.frames;
  assign frame_seq_o = regs.frame_seq;

  assign ev_inc_o[0] = ev_seq.inc;
  assign ev_log_valid_o[0] = ev_seq.log_valid;
  assign ev_seq.log_ready = ev_log_ready_i[0];
  assign ev_log_rec_o[0] = ev_seq.log_rec;
  assign ev_log_drop_o[0] = ev_seq.log_drop;
  assign ev_inc_o[1] = ev_wmem.inc;
  assign ev_log_valid_o[1] = ev_wmem.log_valid;
  assign ev_wmem.log_ready = ev_log_ready_i[1];
  assign ev_log_rec_o[1] = ev_wmem.log_rec;
  assign ev_log_drop_o[1] = ev_wmem.log_drop;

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
      .mac_active_i(mac_active_i),
      .regs        (regs),
      .events      (ev_seq)
  );

  // WEIGHT STORE
  // Both branches carry one name, so the miter reaches either store by the same path.
  if (Gold) begin : g_store
    lntl_wmem_gold u_wmem (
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
  end else begin : g_store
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
  end

endmodule
