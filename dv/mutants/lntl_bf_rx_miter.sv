// Unmutated and mutated BF link receivers side by side, with the invariant that ties their states.
module lntl_bf_rx_miter
  import lntl_bf_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic        [    WordW-1:0] s_axis_link_rx_tdata,
    input logic                        s_axis_link_rx_tvalid,
    input logic                        s_axis_link_rx_tlast,
    input logic                        tick_tick_i,
    input tick_t                       tick_index_i,
    input time_t                       tick_now_i,
    input tick_t                       tick_next_index_i,
    input logic                        tick_clearing_i,
    input logic        [StorePtrW-1:0] tick_clear_slot_i,
    input cfg_t                        cfg_cfg_i,
    input logic                        cfg_tick_count_write_i,
    input tick_t                       cfg_tick_count_data_i,
    input tick_t                       sync_rho_int_i,
    input logic        [ RsPhaseW-1:0] sync_rho_phase_i,
    input link_state_e                 sync_link_state_i,
    input logic                        sync_snapped_i,
    input logic                        rxproc_req_i,
    input logic                        meas_done_i,
    input logic                        meas_snap_i,
    input logic                        meas_echo_match_i,
    input tick_t                       meas_theta_int_i,
    input tick_t                       meas_latency_int_i,
    input logic                        meas_lost_i,
    input logic                        adopt_done_i,
    input logic        [    Slots-1:0] jbuf_valid_i
);

  // OUTPUTS
  typedef struct packed {
    logic          link_ready;
    logic          rxproc_done;
    logic          meas_valid;
    logic          meas_newer;
    seq_t          meas_seq;
    time_t         meas_rx_time;
    logic          meas_prev_valid;
    seq_t          meas_prev_seq;
    time_t         meas_prev_tx_time;
    logic          meas_echo_valid;
    seq_t          meas_echo_seq;
    time_t         meas_echo_rx_time;
    logic          meas_restart;
    logic          adopt_valid;
    agree_fields_t adopt_peer;
    logic          adopt_confirm;
    logic          jbuf_write;
    slot_t         jbuf_write_slot;
    logic [1:0]    jbuf_write_mask;
    sample_t [1:0] jbuf_write_data;
    logic          rx_packet;
    logic          rx_bad_crc;
    logic          rx_bad_length;
    logic          rx_bad_version;
    logic          rx_duplicate;
    logic          rx_late;
    logic          rx_reordered;
    logic          rx_lost;
    seq_t          lost_frames;
    logic          rx_refilled;
    logic          d_mismatch;
  } rx_out_t;

  rx_out_t gold_out;
  rx_out_t gate_out;

  lntl_bf_rx_flat #(
      .Gold(1'b1)
  ) gold (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .s_axis_link_rx_tdata  (s_axis_link_rx_tdata),
      .s_axis_link_rx_tvalid (s_axis_link_rx_tvalid),
      .s_axis_link_rx_tlast  (s_axis_link_rx_tlast),
      .tick_tick_i           (tick_tick_i),
      .tick_index_i          (tick_index_i),
      .tick_now_i            (tick_now_i),
      .tick_next_index_i     (tick_next_index_i),
      .tick_clearing_i       (tick_clearing_i),
      .tick_clear_slot_i     (tick_clear_slot_i),
      .cfg_cfg_i             (cfg_cfg_i),
      .cfg_tick_count_write_i(cfg_tick_count_write_i),
      .cfg_tick_count_data_i (cfg_tick_count_data_i),
      .sync_rho_int_i        (sync_rho_int_i),
      .sync_rho_phase_i      (sync_rho_phase_i),
      .sync_link_state_i     (sync_link_state_i),
      .sync_snapped_i        (sync_snapped_i),
      .rxproc_req_i          (rxproc_req_i),
      .meas_done_i           (meas_done_i),
      .meas_snap_i           (meas_snap_i),
      .meas_echo_match_i     (meas_echo_match_i),
      .meas_theta_int_i      (meas_theta_int_i),
      .meas_latency_int_i    (meas_latency_int_i),
      .meas_lost_i           (meas_lost_i),
      .adopt_done_i          (adopt_done_i),
      .jbuf_valid_i          (jbuf_valid_i),
      .s_axis_link_rx_tready (gold_out.link_ready),
      .rxproc_done_o         (gold_out.rxproc_done),
      .meas_valid_o          (gold_out.meas_valid),
      .meas_newer_o          (gold_out.meas_newer),
      .meas_seq_o            (gold_out.meas_seq),
      .meas_rx_time_o        (gold_out.meas_rx_time),
      .meas_prev_valid_o     (gold_out.meas_prev_valid),
      .meas_prev_seq_o       (gold_out.meas_prev_seq),
      .meas_prev_tx_time_o   (gold_out.meas_prev_tx_time),
      .meas_echo_valid_o     (gold_out.meas_echo_valid),
      .meas_echo_seq_o       (gold_out.meas_echo_seq),
      .meas_echo_rx_time_o   (gold_out.meas_echo_rx_time),
      .meas_restart_o        (gold_out.meas_restart),
      .adopt_valid_o         (gold_out.adopt_valid),
      .adopt_peer_o          (gold_out.adopt_peer),
      .adopt_confirm_o       (gold_out.adopt_confirm),
      .jbuf_write_o          (gold_out.jbuf_write),
      .jbuf_write_slot_o     (gold_out.jbuf_write_slot),
      .jbuf_write_mask_o     (gold_out.jbuf_write_mask),
      .jbuf_write_data_o     (gold_out.jbuf_write_data),
      .rx_packet_o           (gold_out.rx_packet),
      .rx_bad_crc_o          (gold_out.rx_bad_crc),
      .rx_bad_length_o       (gold_out.rx_bad_length),
      .rx_bad_version_o      (gold_out.rx_bad_version),
      .rx_duplicate_o        (gold_out.rx_duplicate),
      .rx_late_o             (gold_out.rx_late),
      .rx_reordered_o        (gold_out.rx_reordered),
      .rx_lost_o             (gold_out.rx_lost),
      .lost_frames_o         (gold_out.lost_frames),
      .rx_refilled_o         (gold_out.rx_refilled),
      .d_mismatch_o          (gold_out.d_mismatch)
  );

  lntl_bf_rx_flat gate (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .s_axis_link_rx_tdata  (s_axis_link_rx_tdata),
      .s_axis_link_rx_tvalid (s_axis_link_rx_tvalid),
      .s_axis_link_rx_tlast  (s_axis_link_rx_tlast),
      .tick_tick_i           (tick_tick_i),
      .tick_index_i          (tick_index_i),
      .tick_now_i            (tick_now_i),
      .tick_next_index_i     (tick_next_index_i),
      .tick_clearing_i       (tick_clearing_i),
      .tick_clear_slot_i     (tick_clear_slot_i),
      .cfg_cfg_i             (cfg_cfg_i),
      .cfg_tick_count_write_i(cfg_tick_count_write_i),
      .cfg_tick_count_data_i (cfg_tick_count_data_i),
      .sync_rho_int_i        (sync_rho_int_i),
      .sync_rho_phase_i      (sync_rho_phase_i),
      .sync_link_state_i     (sync_link_state_i),
      .sync_snapped_i        (sync_snapped_i),
      .rxproc_req_i          (rxproc_req_i),
      .meas_done_i           (meas_done_i),
      .meas_snap_i           (meas_snap_i),
      .meas_echo_match_i     (meas_echo_match_i),
      .meas_theta_int_i      (meas_theta_int_i),
      .meas_latency_int_i    (meas_latency_int_i),
      .meas_lost_i           (meas_lost_i),
      .adopt_done_i          (adopt_done_i),
      .jbuf_valid_i          (jbuf_valid_i),
      .s_axis_link_rx_tready (gate_out.link_ready),
      .rxproc_done_o         (gate_out.rxproc_done),
      .meas_valid_o          (gate_out.meas_valid),
      .meas_newer_o          (gate_out.meas_newer),
      .meas_seq_o            (gate_out.meas_seq),
      .meas_rx_time_o        (gate_out.meas_rx_time),
      .meas_prev_valid_o     (gate_out.meas_prev_valid),
      .meas_prev_seq_o       (gate_out.meas_prev_seq),
      .meas_prev_tx_time_o   (gate_out.meas_prev_tx_time),
      .meas_echo_valid_o     (gate_out.meas_echo_valid),
      .meas_echo_seq_o       (gate_out.meas_echo_seq),
      .meas_echo_rx_time_o   (gate_out.meas_echo_rx_time),
      .meas_restart_o        (gate_out.meas_restart),
      .adopt_valid_o         (gate_out.adopt_valid),
      .adopt_peer_o          (gate_out.adopt_peer),
      .adopt_confirm_o       (gate_out.adopt_confirm),
      .jbuf_write_o          (gate_out.jbuf_write),
      .jbuf_write_slot_o     (gate_out.jbuf_write_slot),
      .jbuf_write_mask_o     (gate_out.jbuf_write_mask),
      .jbuf_write_data_o     (gate_out.jbuf_write_data),
      .rx_packet_o           (gate_out.rx_packet),
      .rx_bad_crc_o          (gate_out.rx_bad_crc),
      .rx_bad_length_o       (gate_out.rx_bad_length),
      .rx_bad_version_o      (gate_out.rx_bad_version),
      .rx_duplicate_o        (gate_out.rx_duplicate),
      .rx_late_o             (gate_out.rx_late),
      .rx_reordered_o        (gate_out.rx_reordered),
      .rx_lost_o             (gate_out.rx_lost),
      .lost_frames_o         (gate_out.lost_frames),
      .rx_refilled_o         (gate_out.rx_refilled),
      .d_mismatch_o          (gate_out.d_mismatch)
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

endmodule
