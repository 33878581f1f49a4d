// Unmutated and mutated weight store, each with its own sequencer, side by side with the
// invariant that ties their states.
module lntl_wmem_seq_miter
  import lntl_pkg::*;
  import lntl_ctl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // FRAME DISPATCH
    input logic   frame_valid_i,
    input frame_t frame_desc_i,

    // POST CONTROL
    input logic       post_slot_free_i,
    input logic       post_cmd_ready_i,
    input post_done_t post_done_i,
    input logic       post_idle_i,

    // MAC AND KV COMMANDS
    input logic mac_cmd_ready_i,
    input logic kv_cmd_ready_i,
    input logic kv_busy_i,
    input logic mac_active_i,

    // ABORTS OF THE OTHER UNITS
    input logic mac_idle_i,
    input logic smax_idle_i,
    input logic kv_idle_i,

    // WEIGHT AND GAIN SLICES
    input logic wgt_ready_i,
    input logic gain_ready_i,

    // WEIGHT LOAD, AXI4 READ
    input logic                m_axi_arready,
    input logic [  AxiIdW-1:0] m_axi_rid,
    input logic [AxiDataW-1:0] m_axi_rdata,
    input logic [AxiRespW-1:0] m_axi_rresp,
    input logic                m_axi_rlast,
    input logic                m_axi_rvalid,

    // REGISTER FIELDS
    input logic                 load_req_i,
    input logic [DeadlineW-1:0] deadline_i,
    input logic [         31:0] load_addr_i,
    input logic [         31:0] crc_expect_i,
    input logic                 scrub_en_i,
    input logic [         15:0] scrub_interval_i,

    // EVENTS: SEQUENCER, WEIGHT STORE
    input logic [1:0] ev_log_ready_i
);

  // OUTPUTS
  typedef struct packed {
    logic                     frame_ready;
    logic                     post_reserve;
    seq_t                     post_seq;
    logic                     post_cmd_valid;
    post_cmd_t                post_cmd;
    logic                     post_handoff;
    logic                     post_frame_abort;
    logic                     mac_cmd_valid;
    mac_cmd_t                 mac_cmd;
    logic                     kv_cmd_valid;
    kv_cmd_t                  kv_cmd;
    logic                     abort_mac;
    logic                     abort_smax;
    logic                     abort_kv;
    logic                     wgt_valid;
    slice_t                   wgt_data;
    logic                     wgt_last;
    logic                     wgt_fin;
    logic                     gain_valid;
    slice_t                   gain_data;
    logic                     gain_last;
    logic                     gain_fin;
    logic [AxiIdW-1:0]        m_axi_arid;
    logic [AxiAddrW-1:0]      m_axi_araddr;
    logic [AxiLenW-1:0]       m_axi_arlen;
    logic [AxiSizeW-1:0]      m_axi_arsize;
    logic [AxiBurstW-1:0]     m_axi_arburst;
    logic [AxiCacheW-1:0]     m_axi_arcache;
    logic [AxiProtW-1:0]      m_axi_arprot;
    logic                     m_axi_arvalid;
    logic                     m_axi_rready;
    logic                     weights_valid;
    logic                     load_busy;
    logic                     load_done;
    logic                     load_ok;
    logic [31:0]              crc_value;
    logic                     bypass;
    logic                     frame_busy;
    logic                     frame_done;
    logic                     frame_fallback;
    logic [DeadlineW-1:0]     lat_last;
    logic [DeadlineW-1:0]     lat_worst;
    logic [31:0]              mac_busy_cycles;
    logic [31:0]              phase_cycles;
    logic [31:0]              frames;
    seq_t                     frame_seq;
    logic [1:0][Events-1:0]   ev_inc;
    logic [1:0]               ev_log_valid;
    err_rec_t [1:0]           ev_log_rec;
    logic [1:0][LogDropW-1:0] ev_log_drop;
  } side_out_t;

  side_out_t gold_out;
  side_out_t gate_out;

  lntl_wmem_seq_side #(
      .Gold(1'b1)
  ) gold (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .frame_valid_i     (frame_valid_i),
      .frame_desc_i      (frame_desc_i),
      .frame_ready_o     (gold_out.frame_ready),
      .post_reserve_o    (gold_out.post_reserve),
      .post_seq_o        (gold_out.post_seq),
      .post_slot_free_i  (post_slot_free_i),
      .post_cmd_valid_o  (gold_out.post_cmd_valid),
      .post_cmd_ready_i  (post_cmd_ready_i),
      .post_cmd_o        (gold_out.post_cmd),
      .post_done_i       (post_done_i),
      .post_handoff_o    (gold_out.post_handoff),
      .post_frame_abort_o(gold_out.post_frame_abort),
      .post_idle_i       (post_idle_i),
      .mac_cmd_valid_o   (gold_out.mac_cmd_valid),
      .mac_cmd_ready_i   (mac_cmd_ready_i),
      .mac_cmd_o         (gold_out.mac_cmd),
      .kv_cmd_valid_o    (gold_out.kv_cmd_valid),
      .kv_cmd_ready_i    (kv_cmd_ready_i),
      .kv_cmd_o          (gold_out.kv_cmd),
      .kv_busy_i         (kv_busy_i),
      .mac_active_i      (mac_active_i),
      .abort_mac_o       (gold_out.abort_mac),
      .mac_idle_i        (mac_idle_i),
      .abort_smax_o      (gold_out.abort_smax),
      .smax_idle_i       (smax_idle_i),
      .abort_kv_o        (gold_out.abort_kv),
      .kv_idle_i         (kv_idle_i),
      .wgt_valid_o       (gold_out.wgt_valid),
      .wgt_ready_i       (wgt_ready_i),
      .wgt_data_o        (gold_out.wgt_data),
      .wgt_last_o        (gold_out.wgt_last),
      .wgt_fin_o         (gold_out.wgt_fin),
      .gain_valid_o      (gold_out.gain_valid),
      .gain_ready_i      (gain_ready_i),
      .gain_data_o       (gold_out.gain_data),
      .gain_last_o       (gold_out.gain_last),
      .gain_fin_o        (gold_out.gain_fin),
      .m_axi_arid        (gold_out.m_axi_arid),
      .m_axi_araddr      (gold_out.m_axi_araddr),
      .m_axi_arlen       (gold_out.m_axi_arlen),
      .m_axi_arsize      (gold_out.m_axi_arsize),
      .m_axi_arburst     (gold_out.m_axi_arburst),
      .m_axi_arcache     (gold_out.m_axi_arcache),
      .m_axi_arprot      (gold_out.m_axi_arprot),
      .m_axi_arvalid     (gold_out.m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (gold_out.m_axi_rready),
      .load_req_i        (load_req_i),
      .deadline_i        (deadline_i),
      .load_addr_i       (load_addr_i),
      .crc_expect_i      (crc_expect_i),
      .scrub_en_i        (scrub_en_i),
      .scrub_interval_i  (scrub_interval_i),
      .weights_valid_o   (gold_out.weights_valid),
      .load_busy_o       (gold_out.load_busy),
      .load_done_o       (gold_out.load_done),
      .load_ok_o         (gold_out.load_ok),
      .crc_value_o       (gold_out.crc_value),
      .bypass_o          (gold_out.bypass),
      .frame_busy_o      (gold_out.frame_busy),
      .frame_done_o      (gold_out.frame_done),
      .frame_fallback_o  (gold_out.frame_fallback),
      .lat_last_o        (gold_out.lat_last),
      .lat_worst_o       (gold_out.lat_worst),
      .mac_busy_cycles_o (gold_out.mac_busy_cycles),
      .phase_cycles_o    (gold_out.phase_cycles),
      .frames_o          (gold_out.frames),
      .frame_seq_o       (gold_out.frame_seq),
      .ev_inc_o          (gold_out.ev_inc),
      .ev_log_valid_o    (gold_out.ev_log_valid),
      .ev_log_ready_i    (ev_log_ready_i),
      .ev_log_rec_o      (gold_out.ev_log_rec),
      .ev_log_drop_o     (gold_out.ev_log_drop)
  );

  lntl_wmem_seq_side #(
      .Gold(1'b0)
  ) gate (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .frame_valid_i     (frame_valid_i),
      .frame_desc_i      (frame_desc_i),
      .frame_ready_o     (gate_out.frame_ready),
      .post_reserve_o    (gate_out.post_reserve),
      .post_seq_o        (gate_out.post_seq),
      .post_slot_free_i  (post_slot_free_i),
      .post_cmd_valid_o  (gate_out.post_cmd_valid),
      .post_cmd_ready_i  (post_cmd_ready_i),
      .post_cmd_o        (gate_out.post_cmd),
      .post_done_i       (post_done_i),
      .post_handoff_o    (gate_out.post_handoff),
      .post_frame_abort_o(gate_out.post_frame_abort),
      .post_idle_i       (post_idle_i),
      .mac_cmd_valid_o   (gate_out.mac_cmd_valid),
      .mac_cmd_ready_i   (mac_cmd_ready_i),
      .mac_cmd_o         (gate_out.mac_cmd),
      .kv_cmd_valid_o    (gate_out.kv_cmd_valid),
      .kv_cmd_ready_i    (kv_cmd_ready_i),
      .kv_cmd_o          (gate_out.kv_cmd),
      .kv_busy_i         (kv_busy_i),
      .mac_active_i      (mac_active_i),
      .abort_mac_o       (gate_out.abort_mac),
      .mac_idle_i        (mac_idle_i),
      .abort_smax_o      (gate_out.abort_smax),
      .smax_idle_i       (smax_idle_i),
      .abort_kv_o        (gate_out.abort_kv),
      .kv_idle_i         (kv_idle_i),
      .wgt_valid_o       (gate_out.wgt_valid),
      .wgt_ready_i       (wgt_ready_i),
      .wgt_data_o        (gate_out.wgt_data),
      .wgt_last_o        (gate_out.wgt_last),
      .wgt_fin_o         (gate_out.wgt_fin),
      .gain_valid_o      (gate_out.gain_valid),
      .gain_ready_i      (gain_ready_i),
      .gain_data_o       (gate_out.gain_data),
      .gain_last_o       (gate_out.gain_last),
      .gain_fin_o        (gate_out.gain_fin),
      .m_axi_arid        (gate_out.m_axi_arid),
      .m_axi_araddr      (gate_out.m_axi_araddr),
      .m_axi_arlen       (gate_out.m_axi_arlen),
      .m_axi_arsize      (gate_out.m_axi_arsize),
      .m_axi_arburst     (gate_out.m_axi_arburst),
      .m_axi_arcache     (gate_out.m_axi_arcache),
      .m_axi_arprot      (gate_out.m_axi_arprot),
      .m_axi_arvalid     (gate_out.m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (gate_out.m_axi_rready),
      .load_req_i        (load_req_i),
      .deadline_i        (deadline_i),
      .load_addr_i       (load_addr_i),
      .crc_expect_i      (crc_expect_i),
      .scrub_en_i        (scrub_en_i),
      .scrub_interval_i  (scrub_interval_i),
      .weights_valid_o   (gate_out.weights_valid),
      .load_busy_o       (gate_out.load_busy),
      .load_done_o       (gate_out.load_done),
      .load_ok_o         (gate_out.load_ok),
      .crc_value_o       (gate_out.crc_value),
      .bypass_o          (gate_out.bypass),
      .frame_busy_o      (gate_out.frame_busy),
      .frame_done_o      (gate_out.frame_done),
      .frame_fallback_o  (gate_out.frame_fallback),
      .lat_last_o        (gate_out.lat_last),
      .lat_worst_o       (gate_out.lat_worst),
      .mac_busy_cycles_o (gate_out.mac_busy_cycles),
      .phase_cycles_o    (gate_out.phase_cycles),
      .frames_o          (gate_out.frames),
      .frame_seq_o       (gate_out.frame_seq),
      .ev_inc_o          (gate_out.ev_inc),
      .ev_log_valid_o    (gate_out.ev_log_valid),
      .ev_log_ready_i    (ev_log_ready_i),
      .ev_log_rec_o      (gate_out.ev_log_rec),
      .ev_log_drop_o     (gate_out.ev_log_drop)
  );

  // EQUAL OUTPUTS
  always_comb begin
    assert (gold_out == gate_out);
  end

  // DIFFERENCE
  // The scrubber pulse differs only in reset and the cycle after it, and the bypass request only
  // while bypass is set, no load runs and the loader is idle with no result to report. A load
  // start or a dispatch clears the request in both designs before bypass can drop.
  logic gold_store_idle;

  assign gold_store_idle = gold.u_seq.bypass_q && !gold.u_seq.load_active_q &&
      !gold.g_store.u_wmem.u_loader.busy_o && !gold.g_store.u_wmem.u_loader.done_o;

  always_comb begin
    if (gold.wgt_ctl.scrub_ue != gate.wgt_ctl.scrub_ue) begin
      assert (gold_store_idle);
      assert (gold.u_seq.bypass_pending_q == gate.u_seq.bypass_pending_q);
    end
    if (gold.u_seq.bypass_pending_q != gate.u_seq.bypass_pending_q) begin
      assert (gold_store_idle);
    end
  end

  // EQUAL STATE
  // Every other register of the two designs is equal, the bank inputs among them.
  always_comb begin
    assert (gold.wgt_ctl.stream_ue == gate.wgt_ctl.stream_ue);
    assert (gold.ev_wmem.inc == gate.ev_wmem.inc);
    assert (gold.ev_wmem.log_valid == gate.ev_wmem.log_valid);
    assert (gold.ev_wmem.log_drop == gate.ev_wmem.log_drop);
    assert (gold.ev_wmem.log_rec == gate.ev_wmem.log_rec);

    // SEQUENCER
    assert (gold.u_seq.state_q == gate.u_seq.state_q);
    assert (gold.u_seq.pc_q == gate.u_seq.pc_q);
    assert (gold.u_seq.step_q == gate.u_seq.step_q);
    assert (gold.u_seq.layer_q == gate.u_seq.layer_q);
    assert (gold.u_seq.layer_base_q == gate.u_seq.layer_base_q);
    assert (gold.u_seq.network_q == gate.u_seq.network_q);
    assert (gold.u_seq.aborted_q == gate.u_seq.aborted_q);
    assert (gold.u_seq.begun_q == gate.u_seq.begun_q);
    assert (gold.u_seq.ue_seen_q == gate.u_seq.ue_seen_q);
    assert (gold.u_seq.deadline_cause_q == gate.u_seq.deadline_cause_q);
    assert (gold.u_seq.ready_q == gate.u_seq.ready_q);
    assert (gold.u_seq.seq_q == gate.u_seq.seq_q);
    assert (gold.u_seq.flush_q == gate.u_seq.flush_q);
    assert (gold.u_seq.fade_q == gate.u_seq.fade_q);
    assert (gold.u_seq.elapsed_q == gate.u_seq.elapsed_q);
    assert (gold.u_seq.deadline_q == gate.u_seq.deadline_q);
    assert (gold.u_seq.bypass_q == gate.u_seq.bypass_q);
    assert (gold.u_seq.load_pending_q == gate.u_seq.load_pending_q);
    assert (gold.u_seq.load_active_q == gate.u_seq.load_active_q);
    assert (gold.u_seq.fade_count_q == gate.u_seq.fade_count_q);
    assert (gold.u_seq.phase_q == gate.u_seq.phase_q);
    assert (gold.u_seq.frame_done_q == gate.u_seq.frame_done_q);
    assert (gold.u_seq.frame_fallback_q == gate.u_seq.frame_fallback_q);
    assert (gold.u_seq.lat_last_q == gate.u_seq.lat_last_q);
    assert (gold.u_seq.lat_worst_q == gate.u_seq.lat_worst_q);
    assert (gold.u_seq.mac_active_q == gate.u_seq.mac_active_q);
    assert (gold.u_seq.mac_busy_q == gate.u_seq.mac_busy_q);
    assert (gold.u_seq.phase_cycles_q == gate.u_seq.phase_cycles_q);
    assert (gold.u_seq.frames_q == gate.u_seq.frames_q);
    assert (gold.u_seq.log_valid_q == gate.u_seq.log_valid_q);
    assert (gold.u_seq.log_rec_q == gate.u_seq.log_rec_q);

    // WEIGHT STORE
    assert (gold.g_store.u_wmem.word_lost_q == gate.g_store.u_wmem.word_lost_q);
    assert (gold.g_store.u_wmem.store_req == gate.g_store.u_wmem.store_req);
    assert (gold.g_store.u_wmem.store_read == gate.g_store.u_wmem.store_read);
    assert (gold.g_store.u_wmem.store_stream == gate.g_store.u_wmem.store_stream);
    assert (gold.g_store.u_wmem.store_line == gate.g_store.u_wmem.store_line);
    assert (gold.g_store.u_wmem.store_write == gate.g_store.u_wmem.store_write);
    assert (gold.g_store.u_wmem.store_row == gate.g_store.u_wmem.store_row);
    assert (gold.g_store.u_wmem.store_wdata == gate.g_store.u_wmem.store_wdata);
    assert (gold.g_store.u_wmem.read_valid == gate.g_store.u_wmem.read_valid);
    assert (gold.g_store.u_wmem.read_stream == gate.g_store.u_wmem.read_stream);
    assert (gold.g_store.u_wmem.read_line == gate.g_store.u_wmem.read_line);
    assert (gold.g_store.u_wmem.read_banks == gate.g_store.u_wmem.read_banks);

    // LOADER
    assert (gold.g_store.u_wmem.u_loader.state == gate.g_store.u_wmem.u_loader.state);
    assert (gold.g_store.u_wmem.u_loader.restart == gate.g_store.u_wmem.u_loader.restart);
    assert (gold.g_store.u_wmem.u_loader.failed == gate.g_store.u_wmem.u_loader.failed);
    assert (gold.g_store.u_wmem.u_loader.base == gate.g_store.u_wmem.u_loader.base);
    assert (gold.g_store.u_wmem.u_loader.next_addr == gate.g_store.u_wmem.u_loader.next_addr);
    assert (gold.g_store.u_wmem.u_loader.issue_left == gate.g_store.u_wmem.u_loader.issue_left);
    assert (gold.g_store.u_wmem.u_loader.received == gate.g_store.u_wmem.u_loader.received);
    assert (gold.g_store.u_wmem.u_loader.outstanding == gate.g_store.u_wmem.u_loader.outstanding);
    assert (gold.g_store.u_wmem.u_loader.ar_valid == gate.g_store.u_wmem.u_loader.ar_valid);
    assert (gold.g_store.u_wmem.u_loader.ar_addr == gate.g_store.u_wmem.u_loader.ar_addr);
    assert (gold.g_store.u_wmem.u_loader.ar_len == gate.g_store.u_wmem.u_loader.ar_len);
    assert (gold.g_store.u_wmem.u_loader.beat_valid == gate.g_store.u_wmem.u_loader.beat_valid);
    assert (gold.g_store.u_wmem.u_loader.beat_ours == gate.g_store.u_wmem.u_loader.beat_ours);
    assert (gold.g_store.u_wmem.u_loader.beat_data == gate.g_store.u_wmem.u_loader.beat_data);
    assert (gold.g_store.u_wmem.u_loader.beat_error == gate.g_store.u_wmem.u_loader.beat_error);
    assert (gold.g_store.u_wmem.u_loader.beat_last == gate.g_store.u_wmem.u_loader.beat_last);
    assert (gold.g_store.u_wmem.u_loader.line_buffer == gate.g_store.u_wmem.u_loader.line_buffer);
    assert (gold.g_store.u_wmem.u_loader.u_crc.state == gate.g_store.u_wmem.u_loader.u_crc.state);
    assert (gold.g_store.u_wmem.u_loader.done_o == gate.g_store.u_wmem.u_loader.done_o);
    assert (gold.g_store.u_wmem.u_loader.ok_o == gate.g_store.u_wmem.u_loader.ok_o);
    assert (gold.g_store.u_wmem.u_loader.weights_valid_o ==
            gate.g_store.u_wmem.u_loader.weights_valid_o);
    assert (gold.g_store.u_wmem.u_loader.crc_value_o == gate.g_store.u_wmem.u_loader.crc_value_o);
    assert (gold.g_store.u_wmem.u_loader.crc_fail_o == gate.g_store.u_wmem.u_loader.crc_fail_o);
    assert (gold.g_store.u_wmem.u_loader.axi_error_o == gate.g_store.u_wmem.u_loader.axi_error_o);
    assert (gold.g_store.u_wmem.u_loader.stray_o == gate.g_store.u_wmem.u_loader.stray_o);
    assert (gold.g_store.u_wmem.u_loader.error_line_o == gate.g_store.u_wmem.u_loader.error_line_o);
    assert (gold.g_store.u_wmem.u_loader.error_word_o == gate.g_store.u_wmem.u_loader.error_word_o);

    // STREAM
    assert (gold.g_store.u_wmem.u_stream.active == gate.g_store.u_wmem.u_stream.active);
    assert (gold.g_store.u_wmem.u_stream.line == gate.g_store.u_wmem.u_stream.line);
    assert (gold.g_store.u_wmem.u_stream.left == gate.g_store.u_wmem.u_stream.left);
    assert (gold.g_store.u_wmem.u_stream.dest == gate.g_store.u_wmem.u_stream.dest);
    assert (gold.g_store.u_wmem.u_stream.in_flight == gate.g_store.u_wmem.u_stream.in_flight);
    assert (gold.g_store.u_wmem.u_stream.flight_dest == gate.g_store.u_wmem.u_stream.flight_dest);
    assert (gold.g_store.u_wmem.u_stream.flight_fin == gate.g_store.u_wmem.u_stream.flight_fin);
    assert (gold.g_store.u_wmem.u_stream.high_half == gate.g_store.u_wmem.u_stream.high_half);
    assert (gold.g_store.u_wmem.u_stream.u_cmd_queue.slots ==
            gate.g_store.u_wmem.u_stream.u_cmd_queue.slots);
    assert (gold.g_store.u_wmem.u_stream.u_cmd_queue.write_ptr ==
            gate.g_store.u_wmem.u_stream.u_cmd_queue.write_ptr);
    assert (gold.g_store.u_wmem.u_stream.u_cmd_queue.read_ptr ==
            gate.g_store.u_wmem.u_stream.u_cmd_queue.read_ptr);
    assert (gold.g_store.u_wmem.u_stream.u_cmd_queue.count ==
            gate.g_store.u_wmem.u_stream.u_cmd_queue.count);
    assert (gold.g_store.u_wmem.u_stream.u_prefetch.slots ==
            gate.g_store.u_wmem.u_stream.u_prefetch.slots);
    assert (gold.g_store.u_wmem.u_stream.u_prefetch.write_ptr ==
            gate.g_store.u_wmem.u_stream.u_prefetch.write_ptr);
    assert (gold.g_store.u_wmem.u_stream.u_prefetch.read_ptr ==
            gate.g_store.u_wmem.u_stream.u_prefetch.read_ptr);
    assert (gold.g_store.u_wmem.u_stream.u_prefetch.count ==
            gate.g_store.u_wmem.u_stream.u_prefetch.count);

    // WRITE-BACKS AND SCRUBBER
    assert (gold.g_store.u_wmem.u_scrub.scrub_line == gate.g_store.u_wmem.u_scrub.scrub_line);
    assert (gold.g_store.u_wmem.u_scrub.idle_count == gate.g_store.u_wmem.u_scrub.idle_count);
    assert (gold.g_store.u_wmem.u_scrub.scrub_due == gate.g_store.u_wmem.u_scrub.scrub_due);
    assert (gold.g_store.u_wmem.u_scrub.state == gate.g_store.u_wmem.u_scrub.state);
    assert (gold.g_store.u_wmem.u_scrub.target == gate.g_store.u_wmem.u_scrub.target);
    assert (gold.g_store.u_wmem.u_scrub.scrub_op == gate.g_store.u_wmem.u_scrub.scrub_op);
    assert (gold.g_store.u_wmem.u_scrub.data == gate.g_store.u_wmem.u_scrub.data);
    assert (gold.g_store.u_wmem.u_scrub.corrected == gate.g_store.u_wmem.u_scrub.corrected);
    assert (gold.g_store.u_wmem.u_scrub.uncorrectable == gate.g_store.u_wmem.u_scrub.uncorrectable);
    assert (gold.g_store.u_wmem.u_scrub.u_wb_queue.slots ==
            gate.g_store.u_wmem.u_scrub.u_wb_queue.slots);
    assert (gold.g_store.u_wmem.u_scrub.u_wb_queue.write_ptr ==
            gate.g_store.u_wmem.u_scrub.u_wb_queue.write_ptr);
    assert (gold.g_store.u_wmem.u_scrub.u_wb_queue.read_ptr ==
            gate.g_store.u_wmem.u_scrub.u_wb_queue.read_ptr);
    assert (gold.g_store.u_wmem.u_scrub.u_wb_queue.count ==
            gate.g_store.u_wmem.u_scrub.u_wb_queue.count);
  end

  // BANK READ DATA
  // Equal bank inputs give equal read data, so both designs read one free value.
  always_comb begin
    for (int b = 0; b < WgtBanks; b++) begin
      assume (gold.g_store.u_wmem.bank_rdata[b] == gate.g_store.u_wmem.bank_rdata[b]);
    end
  end

endmodule
