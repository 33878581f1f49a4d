// Unmutated and mutated BF link receivers with their readers, and the invariant that ties them.
module lntl_bf_rx_cut_miter
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // LINK, RX
    input logic [WordW-1:0] s_axis_link_rx_tdata,
    input logic             s_axis_link_rx_tvalid,
    input logic             s_axis_link_rx_tlast,

    // CONTROL, APB4
    input logic                s_apb_psel,
    input logic                s_apb_penable,
    input logic                s_apb_pwrite,
    input logic [ApbAddrW-1:0] s_apb_paddr,
    input logic [ApbDataW-1:0] s_apb_pwdata,
    input logic [ApbStrbW-1:0] s_apb_pstrb,
    input logic [ApbProtW-1:0] s_apb_pprot,

    // TICK
    input logic                  tick_tick_i,
    input tick_t                 tick_index_i,
    input time_t                 tick_now_i,
    input tick_t                 tick_next_index_i,
    input logic                  tick_clearing_i,
    input logic  [StorePtrW-1:0] tick_clear_slot_i,

    // REQUESTS OF THE PASS SEQUENCER
    input logic sync_step_req_i,
    input logic sync_check_req_i,
    input logic rxproc_req_i,
    input logic agree_tick_req_i,

    // TIMESTAMPS
    input logic  stamp_sent_i,
    input seq_t  stamp_sent_seq_i,
    input time_t stamp_sent_time_i,

    // JITTER BUFFER READ
    input logic  jbuf_read_i,
    input slot_t jbuf_read_slot_i,

    // WINDOW AND COEFFICIENT HOST PORT
    input logic  win_busy_i,
    input logic  coef_host_ack_i,
    input logic  coef_host_error_i,
    input coef_t coef_host_rdata_i,

    // EVENTS OF OTHER UNITS
    input logic  events_tick_i,
    input logic  events_tx_packet_i,
    input logic  events_tx_replaced_i,
    input logic  events_concealed_i,
    input logic  events_sat_update_i,
    input logic  events_sat_output_i,
    input mode_e events_effective_mode_i,
    input logic  events_fading_i,
    input logic  events_busy_i
);

  // OUTPUTS
  typedef struct packed {
    logic                 link_ready;
    logic [ApbDataW-1:0]  apb_prdata;
    logic                 apb_pready;
    logic                 apb_pslverr;
    logic                 irq;
    cfg_t                 cfg_cfg;
    logic                 cfg_tick_count_write;
    tick_t                cfg_tick_count_data;
    logic                 sync_step_done;
    logic                 sync_check_done;
    tick_t                sync_rho_int;
    logic [RsPhaseW-1:0]  sync_rho_phase;
    link_state_e          sync_link_state;
    logic                 sync_snapped;
    logic                 rxproc_done;
    logic                 stamp_prev_valid;
    seq_t                 stamp_prev_seq;
    time_t                stamp_prev_tx_time;
    logic                 stamp_echo_valid;
    seq_t                 stamp_echo_seq;
    time_t                stamp_echo_rx_time;
    logic                 agree_tick_done;
    agree_fields_t        agree_own;
    sample_t [1:0]        jbuf_read_data;
    logic [1:0]           jbuf_read_valid;
    logic                 win_waiting;
    logic                 coef_host_req;
    logic                 coef_host_write;
    logic [CoefAddrW-1:0] coef_host_addr;
    coef_t                coef_host_wdata;
  } cut_out_t;

  cut_out_t gold_out;
  cut_out_t gate_out;

  lntl_bf_rx_cut_flat #(
      .Gold(1'b1)
  ) gold (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .s_axis_link_rx_tdata   (s_axis_link_rx_tdata),
      .s_axis_link_rx_tvalid  (s_axis_link_rx_tvalid),
      .s_axis_link_rx_tlast   (s_axis_link_rx_tlast),
      .s_apb_psel             (s_apb_psel),
      .s_apb_penable          (s_apb_penable),
      .s_apb_pwrite           (s_apb_pwrite),
      .s_apb_paddr            (s_apb_paddr),
      .s_apb_pwdata           (s_apb_pwdata),
      .s_apb_pstrb            (s_apb_pstrb),
      .s_apb_pprot            (s_apb_pprot),
      .tick_tick_i            (tick_tick_i),
      .tick_index_i           (tick_index_i),
      .tick_now_i             (tick_now_i),
      .tick_next_index_i      (tick_next_index_i),
      .tick_clearing_i        (tick_clearing_i),
      .tick_clear_slot_i      (tick_clear_slot_i),
      .sync_step_req_i        (sync_step_req_i),
      .sync_check_req_i       (sync_check_req_i),
      .rxproc_req_i           (rxproc_req_i),
      .stamp_sent_i           (stamp_sent_i),
      .stamp_sent_seq_i       (stamp_sent_seq_i),
      .stamp_sent_time_i      (stamp_sent_time_i),
      .agree_tick_req_i       (agree_tick_req_i),
      .jbuf_read_i            (jbuf_read_i),
      .jbuf_read_slot_i       (jbuf_read_slot_i),
      .win_busy_i             (win_busy_i),
      .coef_host_ack_i        (coef_host_ack_i),
      .coef_host_error_i      (coef_host_error_i),
      .coef_host_rdata_i      (coef_host_rdata_i),
      .events_tick_i          (events_tick_i),
      .events_tx_packet_i     (events_tx_packet_i),
      .events_tx_replaced_i   (events_tx_replaced_i),
      .events_concealed_i     (events_concealed_i),
      .events_sat_update_i    (events_sat_update_i),
      .events_sat_output_i    (events_sat_output_i),
      .events_effective_mode_i(events_effective_mode_i),
      .events_fading_i        (events_fading_i),
      .events_busy_i          (events_busy_i),
      .s_axis_link_rx_tready  (gold_out.link_ready),
      .s_apb_prdata           (gold_out.apb_prdata),
      .s_apb_pready           (gold_out.apb_pready),
      .s_apb_pslverr          (gold_out.apb_pslverr),
      .irq_o                  (gold_out.irq),
      .cfg_cfg_o              (gold_out.cfg_cfg),
      .cfg_tick_count_write_o (gold_out.cfg_tick_count_write),
      .cfg_tick_count_data_o  (gold_out.cfg_tick_count_data),
      .sync_step_done_o       (gold_out.sync_step_done),
      .sync_check_done_o      (gold_out.sync_check_done),
      .sync_rho_int_o         (gold_out.sync_rho_int),
      .sync_rho_phase_o       (gold_out.sync_rho_phase),
      .sync_link_state_o      (gold_out.sync_link_state),
      .sync_snapped_o         (gold_out.sync_snapped),
      .rxproc_done_o          (gold_out.rxproc_done),
      .stamp_prev_valid_o     (gold_out.stamp_prev_valid),
      .stamp_prev_seq_o       (gold_out.stamp_prev_seq),
      .stamp_prev_tx_time_o   (gold_out.stamp_prev_tx_time),
      .stamp_echo_valid_o     (gold_out.stamp_echo_valid),
      .stamp_echo_seq_o       (gold_out.stamp_echo_seq),
      .stamp_echo_rx_time_o   (gold_out.stamp_echo_rx_time),
      .agree_tick_done_o      (gold_out.agree_tick_done),
      .agree_own_o            (gold_out.agree_own),
      .jbuf_read_data_o       (gold_out.jbuf_read_data),
      .jbuf_read_valid_o      (gold_out.jbuf_read_valid),
      .win_waiting_o          (gold_out.win_waiting),
      .coef_host_req_o        (gold_out.coef_host_req),
      .coef_host_write_o      (gold_out.coef_host_write),
      .coef_host_addr_o       (gold_out.coef_host_addr),
      .coef_host_wdata_o      (gold_out.coef_host_wdata)
  );

  lntl_bf_rx_cut_flat gate (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .s_axis_link_rx_tdata   (s_axis_link_rx_tdata),
      .s_axis_link_rx_tvalid  (s_axis_link_rx_tvalid),
      .s_axis_link_rx_tlast   (s_axis_link_rx_tlast),
      .s_apb_psel             (s_apb_psel),
      .s_apb_penable          (s_apb_penable),
      .s_apb_pwrite           (s_apb_pwrite),
      .s_apb_paddr            (s_apb_paddr),
      .s_apb_pwdata           (s_apb_pwdata),
      .s_apb_pstrb            (s_apb_pstrb),
      .s_apb_pprot            (s_apb_pprot),
      .tick_tick_i            (tick_tick_i),
      .tick_index_i           (tick_index_i),
      .tick_now_i             (tick_now_i),
      .tick_next_index_i      (tick_next_index_i),
      .tick_clearing_i        (tick_clearing_i),
      .tick_clear_slot_i      (tick_clear_slot_i),
      .sync_step_req_i        (sync_step_req_i),
      .sync_check_req_i       (sync_check_req_i),
      .rxproc_req_i           (rxproc_req_i),
      .stamp_sent_i           (stamp_sent_i),
      .stamp_sent_seq_i       (stamp_sent_seq_i),
      .stamp_sent_time_i      (stamp_sent_time_i),
      .agree_tick_req_i       (agree_tick_req_i),
      .jbuf_read_i            (jbuf_read_i),
      .jbuf_read_slot_i       (jbuf_read_slot_i),
      .win_busy_i             (win_busy_i),
      .coef_host_ack_i        (coef_host_ack_i),
      .coef_host_error_i      (coef_host_error_i),
      .coef_host_rdata_i      (coef_host_rdata_i),
      .events_tick_i          (events_tick_i),
      .events_tx_packet_i     (events_tx_packet_i),
      .events_tx_replaced_i   (events_tx_replaced_i),
      .events_concealed_i     (events_concealed_i),
      .events_sat_update_i    (events_sat_update_i),
      .events_sat_output_i    (events_sat_output_i),
      .events_effective_mode_i(events_effective_mode_i),
      .events_fading_i        (events_fading_i),
      .events_busy_i          (events_busy_i),
      .s_axis_link_rx_tready  (gate_out.link_ready),
      .s_apb_prdata           (gate_out.apb_prdata),
      .s_apb_pready           (gate_out.apb_pready),
      .s_apb_pslverr          (gate_out.apb_pslverr),
      .irq_o                  (gate_out.irq),
      .cfg_cfg_o              (gate_out.cfg_cfg),
      .cfg_tick_count_write_o (gate_out.cfg_tick_count_write),
      .cfg_tick_count_data_o  (gate_out.cfg_tick_count_data),
      .sync_step_done_o       (gate_out.sync_step_done),
      .sync_check_done_o      (gate_out.sync_check_done),
      .sync_rho_int_o         (gate_out.sync_rho_int),
      .sync_rho_phase_o       (gate_out.sync_rho_phase),
      .sync_link_state_o      (gate_out.sync_link_state),
      .sync_snapped_o         (gate_out.sync_snapped),
      .rxproc_done_o          (gate_out.rxproc_done),
      .stamp_prev_valid_o     (gate_out.stamp_prev_valid),
      .stamp_prev_seq_o       (gate_out.stamp_prev_seq),
      .stamp_prev_tx_time_o   (gate_out.stamp_prev_tx_time),
      .stamp_echo_valid_o     (gate_out.stamp_echo_valid),
      .stamp_echo_seq_o       (gate_out.stamp_echo_seq),
      .stamp_echo_rx_time_o   (gate_out.stamp_echo_rx_time),
      .agree_tick_done_o      (gate_out.agree_tick_done),
      .agree_own_o            (gate_out.agree_own),
      .jbuf_read_data_o       (gate_out.jbuf_read_data),
      .jbuf_read_valid_o      (gate_out.jbuf_read_valid),
      .win_waiting_o          (gate_out.win_waiting),
      .coef_host_req_o        (gate_out.coef_host_req),
      .coef_host_write_o      (gate_out.coef_host_write),
      .coef_host_addr_o       (gate_out.coef_host_addr),
      .coef_host_wdata_o      (gate_out.coef_host_wdata)
  );

  // EQUAL OUTPUTS
  always_comb begin
    assert (gold_out == gate_out);
  end

  // STATES
  // The states are given by their codes, because the frontend takes no enum member through a
  // hierarchical name.
  localparam logic [2:0] ProcIdle = 3'd0;
  localparam logic [2:0] ProcPick = 3'd1;
  localparam logic [2:0] ProcMeas = 3'd3;
  localparam logic [2:0] ProcAdopt = 3'd4;
  localparam logic [2:0] ProcWait = 3'd5;
  localparam logic [1:0] CommitIdle = 2'd0;

  // STRENGTHENING INVARIANT
  // The flag for the older buffer may differ only while both buffers are empty, and an eligible
  // buffer is always full, so the two units pick the same buffer whenever one is eligible. A pick
  // with none eligible loads the pick stage from either buffer, so those registers may differ
  // only until the next pick, in ProcIdle and ProcPick. The lost frame count taken from such a
  // pick comes without its strobe, and the commit data read through it comes without a write,
  // because the commit runs only while a packet is measured, adopted or waited for. Every other
  // register of the two units is equal.
  logic gold_picking;
  logic gold_processing;

  assign gold_picking = gold.g_gold.u_rx.proc_q inside {ProcIdle, ProcPick};
  assign gold_processing = gold.g_gold.u_rx.proc_q inside {ProcMeas, ProcAdopt, ProcWait};

  always_comb begin
    assert (gold.g_gold.u_rx.stage_q[0] == gate.g_gate.u_rx.stage_q[0]);
    assert (gold.g_gold.u_rx.stage_q[1] == gate.g_gate.u_rx.stage_q[1]);
    assert (gold.g_gold.u_rx.rx_time_q[0] == gate.g_gate.u_rx.rx_time_q[0]);
    assert (gold.g_gold.u_rx.rx_time_q[1] == gate.g_gate.u_rx.rx_time_q[1]);
    assert (gold.g_gold.u_rx.in_packet_q == gate.g_gate.u_rx.in_packet_q);
    assert (gold.g_gold.u_rx.write_buffer_q == gate.g_gate.u_rx.write_buffer_q);
    assert (gold.g_gold.u_rx.count_q == gate.g_gate.u_rx.count_q);
    assert (gold.g_gold.u_rx.redundant_q == gate.g_gate.u_rx.redundant_q);
    assert (gold.g_gold.u_rx.version_q == gate.g_gate.u_rx.version_q);
    assert (gold.g_gold.u_rx.bad_length_q == gate.g_gate.u_rx.bad_length_q);
    assert (gold.g_gold.u_rx.bad_crc_q == gate.g_gate.u_rx.bad_crc_q);
    assert (gold.g_gold.u_rx.bad_version_q == gate.g_gate.u_rx.bad_version_q);
    assert (gold.g_gold.u_rx.full_q == gate.g_gate.u_rx.full_q);
    assert (gold.g_gold.u_rx.eligible_q == gate.g_gate.u_rx.eligible_q);
    assert (gold.g_gold.u_rx.proc_q == gate.g_gate.u_rx.proc_q);
    assert (gold.g_gold.u_rx.last_valid_q == gate.g_gate.u_rx.last_valid_q);
    assert (gold.g_gold.u_rx.last_seq_q == gate.g_gate.u_rx.last_seq_q);
    assert (gold.g_gold.u_rx.nonfresh_q == gate.g_gate.u_rx.nonfresh_q);
    assert (gold.g_gold.u_rx.suspect_q == gate.g_gate.u_rx.suspect_q);
    assert (gold.g_gold.u_rx.made_snap_q == gate.g_gate.u_rx.made_snap_q);
    assert (gold.g_gold.u_rx.newer_q == gate.g_gate.u_rx.newer_q);
    assert (gold.g_gold.u_rx.commit_q == gate.g_gate.u_rx.commit_q);
    assert (gold.g_gold.u_rx.abort_q == gate.g_gate.u_rx.abort_q);
    assert (gold.g_gold.u_rx.own_late_q == gate.g_gate.u_rx.own_late_q);
    assert (gold.g_gold.u_rx.echo_match_q == gate.g_gate.u_rx.echo_match_q);
    assert (gold.g_gold.u_rx.meas_valid_q == gate.g_gate.u_rx.meas_valid_q);
    assert (gold.g_gold.u_rx.restart_q == gate.g_gate.u_rx.restart_q);
    assert (gold.g_gold.u_rx.adopt_valid_q == gate.g_gate.u_rx.adopt_valid_q);
    assert (gold.g_gold.u_rx.rx_packet_q == gate.g_gate.u_rx.rx_packet_q);
    assert (gold.g_gold.u_rx.duplicate_q == gate.g_gate.u_rx.duplicate_q);
    assert (gold.g_gold.u_rx.late_q == gate.g_gate.u_rx.late_q);
    assert (gold.g_gold.u_rx.reordered_q == gate.g_gate.u_rx.reordered_q);
    assert (gold.g_gold.u_rx.lost_q == gate.g_gate.u_rx.lost_q);
    assert (gold.g_gold.u_rx.refilled_q == gate.g_gate.u_rx.refilled_q);
    assert (gold.g_gold.u_rx.d_mismatch_q == gate.g_gate.u_rx.d_mismatch_q);
    assert (gold.g_gold.u_rx.u_crc.state_q == gate.g_gate.u_rx.u_crc.state_q);
    assert (gold.g_gold.u_rx.u_commit.state_q == gate.g_gate.u_rx.u_commit.state_q);
    assert (gold.g_gold.u_rx.u_commit.pair_q == gate.g_gate.u_rx.u_commit.pair_q);
    assert (gold.g_gold.u_rx.u_commit.own_frame_q == gate.g_gate.u_rx.u_commit.own_frame_q);
    assert (gold.g_gold.u_rx.u_commit.copy_frame_q == gate.g_gate.u_rx.u_commit.copy_frame_q);
    assert (gold.g_gold.u_rx.u_commit.copy_any_q == gate.g_gate.u_rx.u_commit.copy_any_q);
    assert (gold.g_gold.u_rx.u_commit.copy_low_q == gate.g_gate.u_rx.u_commit.copy_low_q);
    assert (gold.g_gold.u_rx.u_commit.copy_high_q == gate.g_gate.u_rx.u_commit.copy_high_q);
    assert (gold.g_gold.u_rx.u_commit.write_o == gate.g_gate.u_rx.u_commit.write_o);
    assert (gold.g_gold.u_rx.u_commit.refilled_q == gate.g_gate.u_rx.u_commit.refilled_q);
    assert (gold.g_gold.u_rx.u_commit.slot_o == gate.g_gate.u_rx.u_commit.slot_o);
    assert (gold.g_gold.u_rx.u_commit.mask_o == gate.g_gate.u_rx.u_commit.mask_o);
    assert (gold.g_gold.u_rx.older_q == gate.g_gate.u_rx.older_q || gold.g_gold.u_rx.full_q == '0);
    assert ((gold.g_gold.u_rx.eligible_q & ~gold.g_gold.u_rx.full_q) == '0);
    assert (gold.g_gold.u_rx.proc_buffer_q == gate.g_gate.u_rx.proc_buffer_q || gold_picking);
    assert (gold.g_gold.u_rx.header_q == gate.g_gate.u_rx.header_q || gold_picking);
    assert (gold.g_gold.u_rx.time_q == gate.g_gate.u_rx.time_q || gold_picking);
    assert (gold.g_gold.u_rx.expected_q == gate.g_gate.u_rx.expected_q || gold_picking);
    assert (gold.g_gold.u_rx.distance_q == gate.g_gate.u_rx.distance_q || gold_picking);
    assert (gold.g_gold.u_rx.delta_q == gate.g_gate.u_rx.delta_q || gold_picking);
    assert (gold.g_gold.u_rx.delta_less_q == gate.g_gate.u_rx.delta_less_q || gold_picking);
    assert (gold.g_gold.u_rx.lost_frames_q == gate.g_gate.u_rx.lost_frames_q || !gold.g_gold.u_rx.lost_q);
    assert (gold.g_gold.u_rx.u_commit.data_o == gate.g_gate.u_rx.u_commit.data_o || !gold.g_gold.u_rx.u_commit.write_o);
    assert (gold.g_gold.u_rx.u_commit.state_q == CommitIdle || gold_processing);
  end

  // READERS
  // Every register of the units that read the receiver is equal in the two designs.
  always_comb begin
    // JITTER BUFFER
    assert (gold.u_jbuf.valid_q == gate.u_jbuf.valid_q);
    assert (gold.u_jbuf.base_known_q == gate.u_jbuf.base_known_q);
    assert (gold.u_jbuf.base_q == gate.u_jbuf.base_q);
    assert (gold.u_jbuf.odd_first_q == gate.u_jbuf.odd_first_q);
    assert (gold.u_jbuf.read_valid_q == gate.u_jbuf.read_valid_q);

    // SYNC
    assert (gold.u_sync.state_q == gate.u_sync.state_q);
    assert (gold.u_sync.index_q == gate.u_sync.index_q);
    assert (gold.u_sync.silence_q == gate.u_sync.silence_q);
    assert (gold.u_sync.check_done_q == gate.u_sync.check_done_q);
    assert (gold.u_sync.newer_q == gate.u_sync.newer_q);
    assert (gold.u_sync.echo_match_q == gate.u_sync.echo_match_q);
    assert (gold.u_sync.seq_q == gate.u_sync.seq_q);
    assert (gold.u_sync.rx_time_q == gate.u_sync.rx_time_q);
    assert (gold.u_sync.done_q == gate.u_sync.done_q);
    assert (gold.u_sync.snap_q == gate.u_sync.snap_q);
    assert (gold.u_sync.lost_q == gate.u_sync.lost_q);
    assert (gold.u_sync.off_q == gate.u_sync.off_q);
    assert (gold.u_sync.restart_q == gate.u_sync.restart_q);
    assert (gold.u_sync.outlier_q == gate.u_sync.outlier_q);

    // TIMESTAMP TABLES
    assert (gold.u_sync.u_tables.tx_valid_q == gate.u_sync.u_tables.tx_valid_q);
    assert (gold.u_sync.u_tables.rx_valid_q == gate.u_sync.u_tables.rx_valid_q);
    assert (gold.u_sync.u_tables.prev_valid_o == gate.u_sync.u_tables.prev_valid_o);
    assert (gold.u_sync.u_tables.prev_seq_o == gate.u_sync.u_tables.prev_seq_o);
    assert (gold.u_sync.u_tables.prev_tx_time_o == gate.u_sync.u_tables.prev_tx_time_o);
    assert (gold.u_sync.u_tables.newest_valid_q == gate.u_sync.u_tables.newest_valid_q);
    assert (gold.u_sync.u_tables.newest_seq_q == gate.u_sync.u_tables.newest_seq_q);
    assert (gold.u_sync.u_tables.newest_time_q == gate.u_sync.u_tables.newest_time_q);
    assert (gold.u_sync.u_tables.echo_valid_o == gate.u_sync.u_tables.echo_valid_o);
    assert (gold.u_sync.u_tables.echo_seq_o == gate.u_sync.u_tables.echo_seq_o);
    assert (gold.u_sync.u_tables.echo_rx_time_o == gate.u_sync.u_tables.echo_rx_time_o);
    for (int i = 0; i < StampDepth; i++) begin
      assert (gold.u_sync.u_tables.tx_seq_q[i] == gate.u_sync.u_tables.tx_seq_q[i]);
      assert (gold.u_sync.u_tables.tx_time_q[i] == gate.u_sync.u_tables.tx_time_q[i]);
      assert (gold.u_sync.u_tables.rx_seq_q[i] == gate.u_sync.u_tables.rx_seq_q[i]);
      assert (gold.u_sync.u_tables.rx_time_q[i] == gate.u_sync.u_tables.rx_time_q[i]);
    end

    // LOOP
    assert (gold.u_sync.u_loop.meas_q == gate.u_sync.u_loop.meas_q);
    assert (gold.u_sync.u_loop.step_q == gate.u_sync.u_loop.step_q);
    assert (gold.u_sync.u_loop.step_on_q == gate.u_sync.u_loop.step_on_q);
    assert (gold.u_sync.u_loop.eps_round_q == gate.u_sync.u_loop.eps_round_q);
    assert (gold.u_sync.u_loop.delayed_q == gate.u_sync.u_loop.delayed_q);
    assert (gold.u_sync.u_loop.delayed_base_q == gate.u_sync.u_loop.delayed_base_q);
    assert (gold.u_sync.u_loop.step_low_q == gate.u_sync.u_loop.step_low_q);
    assert (gold.u_sync.u_loop.step_carry_q == gate.u_sync.u_loop.step_carry_q);
    assert (gold.u_sync.u_loop.rho_frac_phase_q == gate.u_sync.u_loop.rho_frac_phase_q);
    assert (gold.u_sync.u_loop.rho_borrow_q == gate.u_sync.u_loop.rho_borrow_q);
    assert (gold.u_sync.u_loop.rho_int_q == gate.u_sync.u_loop.rho_int_q);
    assert (gold.u_sync.u_loop.rho_phase_q == gate.u_sync.u_loop.rho_phase_q);
    assert (gold.u_sync.u_loop.base_q == gate.u_sync.u_loop.base_q);
    assert (gold.u_sync.u_loop.snap_q == gate.u_sync.u_loop.snap_q);
    assert (gold.u_sync.u_loop.feed_q == gate.u_sync.u_loop.feed_q);
    assert (gold.u_sync.u_loop.rx_prev_q == gate.u_sync.u_loop.rx_prev_q);
    assert (gold.u_sync.u_loop.prev_tx_q == gate.u_sync.u_loop.prev_tx_q);
    assert (gold.u_sync.u_loop.echo_rx_q == gate.u_sync.u_loop.echo_rx_q);
    assert (gold.u_sync.u_loop.tx_echo_q == gate.u_sync.u_loop.tx_echo_q);
    assert (gold.u_sync.u_loop.a_q == gate.u_sync.u_loop.a_q);
    assert (gold.u_sync.u_loop.b_q == gate.u_sync.u_loop.b_q);
    assert (gold.u_sync.u_loop.diff_q == gate.u_sync.u_loop.diff_q);
    assert (gold.u_sync.u_loop.half_sum_q == gate.u_sync.u_loop.half_sum_q);
    assert (gold.u_sync.u_loop.error_low_q == gate.u_sync.u_loop.error_low_q);
    assert (gold.u_sync.u_loop.error_borrow_q == gate.u_sync.u_loop.error_borrow_q);
    assert (gold.u_sync.u_loop.count_next_q == gate.u_sync.u_loop.count_next_q);
    assert (gold.u_sync.u_loop.error_q == gate.u_sync.u_loop.error_q);
    assert (gold.u_sync.u_loop.kp_used_q == gate.u_sync.u_loop.kp_used_q);
    assert (gold.u_sync.u_loop.ki_used_q == gate.u_sync.u_loop.ki_used_q);
    assert (gold.u_sync.u_loop.acq_done_q == gate.u_sync.u_loop.acq_done_q);
    assert (gold.u_sync.u_loop.beyond_unlock_q == gate.u_sync.u_loop.beyond_unlock_q);
    assert (gold.u_sync.u_loop.beyond_lock_q == gate.u_sync.u_loop.beyond_lock_q);
    assert (gold.u_sync.u_loop.corr_raw_q == gate.u_sync.u_loop.corr_raw_q);
    assert (gold.u_sync.u_loop.inc_raw_q == gate.u_sync.u_loop.inc_raw_q);
    assert (gold.u_sync.u_loop.corr_low_sum_q == gate.u_sync.u_loop.corr_low_sum_q);
    assert (gold.u_sync.u_loop.corr_carry_q == gate.u_sync.u_loop.corr_carry_q);
    assert (gold.u_sync.u_loop.corr_q == gate.u_sync.u_loop.corr_q);
    assert (gold.u_sync.u_loop.inc_q == gate.u_sync.u_loop.inc_q);
    assert (gold.u_sync.u_loop.fed_q == gate.u_sync.u_loop.fed_q);
    assert (gold.u_sync.u_loop.eps_sum_q == gate.u_sync.u_loop.eps_sum_q);
    assert (gold.u_sync.u_loop.eps_q == gate.u_sync.u_loop.eps_q);
    assert (gold.u_sync.u_loop.theta_q == gate.u_sync.u_loop.theta_q);
    assert (gold.u_sync.u_loop.latency_q == gate.u_sync.u_loop.latency_q);
    assert (gold.u_sync.u_loop.snapped_q == gate.u_sync.u_loop.snapped_q);
    assert (gold.u_sync.u_loop.count_q == gate.u_sync.u_loop.count_q);
    assert (gold.u_sync.u_loop.run_q == gate.u_sync.u_loop.run_q);
    assert (gold.u_sync.u_loop.outliers_q == gate.u_sync.u_loop.outliers_q);
    assert (gold.u_sync.u_loop.snap_done_q == gate.u_sync.u_loop.snap_done_q);
    assert (gold.u_sync.u_loop.lock_q == gate.u_sync.u_loop.lock_q);
    assert (gold.u_sync.u_loop.lose_q == gate.u_sync.u_loop.lose_q);
    assert (gold.u_sync.u_loop.outlier_q == gate.u_sync.u_loop.outlier_q);

    // AGREEMENT
    assert (gold.u_agree.op_q == gate.u_agree.op_q);
    assert (gold.u_agree.tick_wait_q == gate.u_agree.tick_wait_q);
    assert (gold.u_agree.adopt_wait_q == gate.u_agree.adopt_wait_q);
    assert (gold.u_agree.propose_wait_q == gate.u_agree.propose_wait_q);
    assert (gold.u_agree.peer_q == gate.u_agree.peer_q);
    assert (gold.u_agree.confirm_q == gate.u_agree.confirm_q);
    assert (gold.u_agree.active_epoch_q == gate.u_agree.active_epoch_q);
    assert (gold.u_agree.active_q == gate.u_agree.active_q);
    assert (gold.u_agree.fresh_q == gate.u_agree.fresh_q);
    assert (gold.u_agree.pending_valid_q == gate.u_agree.pending_valid_q);
    assert (gold.u_agree.pending_epoch_q == gate.u_agree.pending_epoch_q);
    assert (gold.u_agree.pending_q == gate.u_agree.pending_q);
    assert (gold.u_agree.pending_frame_q == gate.u_agree.pending_frame_q);
    assert (gold.u_agree.pending_own_q == gate.u_agree.pending_own_q);
    assert (gold.u_agree.confirmed_q == gate.u_agree.confirmed_q);
    assert (gold.u_agree.held_q == gate.u_agree.held_q);
    assert (gold.u_agree.held_settings_q == gate.u_agree.held_settings_q);
    assert (gold.u_agree.held_wait_q == gate.u_agree.held_wait_q);
    assert (gold.u_agree.peer_counter_q == gate.u_agree.peer_counter_q);
    assert (gold.u_agree.peer_active_epoch_q == gate.u_agree.peer_active_epoch_q);
    assert (gold.u_agree.peer_pending_epoch_q == gate.u_agree.peer_pending_epoch_q);
    assert (gold.u_agree.index_q == gate.u_agree.index_q);
    assert (gold.u_agree.delayed_frame_q == gate.u_agree.delayed_frame_q);
    assert (gold.u_agree.ack_q == gate.u_agree.ack_q);
    assert (gold.u_agree.refused_q == gate.u_agree.refused_q);
    assert (gold.u_agree.tick_done_q == gate.u_agree.tick_done_q);
    assert (gold.u_agree.adopt_done_q == gate.u_agree.adopt_done_q);
    assert (gold.u_agree.applied_q == gate.u_agree.applied_q);
    assert (gold.u_agree.late_apply_q == gate.u_agree.late_apply_q);
    assert (gold.u_agree.epoch_conflict_q == gate.u_agree.epoch_conflict_q);
    assert (gold.u_agree.proposal_lost_q == gate.u_agree.proposal_lost_q);

    // REGISTERS
    assert (gold.u_csr.decode_q == gate.u_csr.decode_q);
    assert (gold.u_csr.write_q == gate.u_csr.write_q);
    assert (gold.u_csr.wdata_q == gate.u_csr.wdata_q);
    assert (gold.u_csr.hold_q == gate.u_csr.hold_q);
    assert (gold.u_csr.captured_q == gate.u_csr.captured_q);
    assert (gold.u_csr.issued_q == gate.u_csr.issued_q);
    assert (gold.u_csr.coef_addr_q == gate.u_csr.coef_addr_q);
    assert (gold.u_csr.error_q == gate.u_csr.error_q);
    assert (gold.u_csr.rdata_q == gate.u_csr.rdata_q);
    assert (gold.u_csr.cfg_q == gate.u_csr.cfg_q);
    assert (gold.u_csr.theta_frac_q == gate.u_csr.theta_frac_q);
    assert (gold.u_csr.irq_status_q == gate.u_csr.irq_status_q);
    assert (gold.u_csr.irq_enable_q == gate.u_csr.irq_enable_q);
    assert (gold.u_csr.irq_q == gate.u_csr.irq_q);
    assert (gold.u_csr.count_q == gate.u_csr.count_q);
  end

  // BANK PORTS
  // The banks are stand-ins, so the miter proves the ports that set their contents and read data
  // equal. Write address and data are compared only with the write enable and the read address
  // only with the read enable, because the wrapper ignores them otherwise.
  always_comb begin
    assert (gold.u_jbuf.u_even.we_i == gate.u_jbuf.u_even.we_i);
    assert (gold.u_jbuf.u_odd.we_i == gate.u_jbuf.u_odd.we_i);
    assert (gold.u_jbuf.u_even.re_i == gate.u_jbuf.u_even.re_i);
    assert (gold.u_jbuf.u_odd.re_i == gate.u_jbuf.u_odd.re_i);
    if (gold.u_jbuf.u_even.we_i) begin
      assert (gold.u_jbuf.u_even.waddr_i == gate.u_jbuf.u_even.waddr_i);
      assert (gold.u_jbuf.u_even.wdata_i == gate.u_jbuf.u_even.wdata_i);
    end
    if (gold.u_jbuf.u_odd.we_i) begin
      assert (gold.u_jbuf.u_odd.waddr_i == gate.u_jbuf.u_odd.waddr_i);
      assert (gold.u_jbuf.u_odd.wdata_i == gate.u_jbuf.u_odd.wdata_i);
    end
    if (gold.u_jbuf.u_even.re_i) begin
      assert (gold.u_jbuf.u_even.raddr_i == gate.u_jbuf.u_even.raddr_i);
    end
    if (gold.u_jbuf.u_odd.re_i) begin
      assert (gold.u_jbuf.u_odd.raddr_i == gate.u_jbuf.u_odd.raddr_i);
    end
  end

  // BANK READ DATA
  // Equal bank ports give equal read data, so both designs read one free value.
  always_comb begin
    assume (gold.u_jbuf.u_even.rdata_o == gate.u_jbuf.u_even.rdata_o);
    assume (gold.u_jbuf.u_odd.rdata_o == gate.u_jbuf.u_odd.rdata_o);
  end

endmodule
