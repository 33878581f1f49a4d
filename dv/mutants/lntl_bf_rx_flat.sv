// Flat ports around the BF link receiver for the equivalence proofs of its mutants.
module lntl_bf_rx_flat
  import lntl_bf_pkg::*;
#(
    parameter bit Gold = 1'b0  // the unmutated unit of a miter, renamed with a _gold suffix
) (
    input logic clk_i,
    input logic rst_ni,

    // LINK, RX
    input  logic [WordW-1:0] s_axis_link_rx_tdata,
    input  logic             s_axis_link_rx_tvalid,
    output logic             s_axis_link_rx_tready,
    input  logic             s_axis_link_rx_tlast,

    // TICK
    input logic                  tick_tick_i,
    input tick_t                 tick_index_i,
    input time_t                 tick_now_i,
    input tick_t                 tick_next_index_i,
    input logic                  tick_clearing_i,
    input logic  [StorePtrW-1:0] tick_clear_slot_i,

    // SETTINGS
    input cfg_t  cfg_cfg_i,
    input logic  cfg_tick_count_write_i,
    input tick_t cfg_tick_count_data_i,

    // SYNC
    input tick_t                      sync_rho_int_i,
    input logic        [RsPhaseW-1:0] sync_rho_phase_i,
    input link_state_e                sync_link_state_i,
    input logic                       sync_snapped_i,

    // PROCESSING STEP
    input  logic rxproc_req_i,
    output logic rxproc_done_o,

    // MEASUREMENT
    output logic  meas_valid_o,
    output logic  meas_newer_o,
    output seq_t  meas_seq_o,           // zero unless meas_valid_o
    output time_t meas_rx_time_o,       // zero unless meas_valid_o
    output logic  meas_prev_valid_o,    // zero unless meas_valid_o
    output seq_t  meas_prev_seq_o,      // zero unless meas_valid_o
    output time_t meas_prev_tx_time_o,  // zero unless meas_valid_o
    output logic  meas_echo_valid_o,    // zero unless meas_valid_o
    output seq_t  meas_echo_seq_o,      // zero unless meas_valid_o
    output time_t meas_echo_rx_time_o,  // zero unless meas_valid_o
    output logic  meas_restart_o,
    input  logic  meas_done_i,
    input  logic  meas_snap_i,
    input  logic  meas_echo_match_i,
    input  tick_t meas_theta_int_i,
    input  tick_t meas_latency_int_i,
    input  logic  meas_lost_i,

    // AGREEMENT
    output logic          adopt_valid_o,
    output agree_fields_t adopt_peer_o,     // zero unless adopt_valid_o
    output logic          adopt_confirm_o,
    input  logic          adopt_done_i,

    // JITTER BUFFER
    output logic                jbuf_write_o,
    output slot_t               jbuf_write_slot_o,
    output logic    [      1:0] jbuf_write_mask_o,
    output sample_t [      1:0] jbuf_write_data_o,  // zero unless jbuf_write_o
    input  logic    [Slots-1:0] jbuf_valid_i,

    // EVENTS
    output logic rx_packet_o,
    output logic rx_bad_crc_o,
    output logic rx_bad_length_o,
    output logic rx_bad_version_o,
    output logic rx_duplicate_o,
    output logic rx_late_o,
    output logic rx_reordered_o,
    output logic rx_lost_o,
    output seq_t lost_frames_o,     // zero unless rx_lost_o
    output logic rx_refilled_o,
    output logic d_mismatch_o
);

  lntl_bf_tick_if tick ();
  lntl_bf_cfg_if cfg ();
  lntl_bf_sync_if sync ();
  lntl_bf_rxproc_if rxproc ();
  lntl_bf_meas_if meas ();
  lntl_bf_adopt_if adopt ();
  lntl_bf_jbuf_if jbuf ();
  lntl_bf_event_if events ();

  // INPUTS
  assign tick.tick = tick_tick_i;
  assign tick.index = tick_index_i;
  assign tick.now = tick_now_i;
  assign tick.next_index = tick_next_index_i;
  assign tick.clearing = tick_clearing_i;
  assign tick.clear_slot = tick_clear_slot_i;

  assign cfg.cfg = cfg_cfg_i;
  assign cfg.tick_count_write = cfg_tick_count_write_i;
  assign cfg.tick_count_data = cfg_tick_count_data_i;

  assign sync.rho_int = sync_rho_int_i;
  assign sync.rho_phase = sync_rho_phase_i;
  assign sync.link_state = sync_link_state_i;
  assign sync.snapped = sync_snapped_i;

  assign rxproc.req = rxproc_req_i;

  assign meas.done = meas_done_i;
  assign meas.snap = meas_snap_i;
  assign meas.echo_match = meas_echo_match_i;
  assign meas.theta_int = meas_theta_int_i;
  assign meas.latency_int = meas_latency_int_i;
  assign meas.lost = meas_lost_i;

  assign adopt.done = adopt_done_i;

  assign jbuf.valid = jbuf_valid_i;

  // UNIT
  if (Gold) begin : g_gold
    lntl_bf_rx_gold u_rx (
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
  end else begin : g_gate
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
  end

  // OUTPUTS
  // The packet fields, the lost frame count and the write data are compared only with their
  // strobes, because the sync unit, the agreement unit, the register block and the jitter buffer
  // sample them only then. Between packets they hold whatever the last pick read.
  assign rxproc_done_o = rxproc.done;

  assign meas_valid_o = meas.valid;
  assign meas_newer_o = meas.newer;
  assign meas_seq_o = meas.valid ? meas.seq : '0;
  assign meas_rx_time_o = meas.valid ? meas.rx_time : '0;
  assign meas_prev_valid_o = meas.valid ? meas.prev_valid : 1'b0;
  assign meas_prev_seq_o = meas.valid ? meas.prev_seq : '0;
  assign meas_prev_tx_time_o = meas.valid ? meas.prev_tx_time : '0;
  assign meas_echo_valid_o = meas.valid ? meas.echo_valid : 1'b0;
  assign meas_echo_seq_o = meas.valid ? meas.echo_seq : '0;
  assign meas_echo_rx_time_o = meas.valid ? meas.echo_rx_time : '0;
  assign meas_restart_o = meas.restart;

  assign adopt_valid_o = adopt.valid;
  assign adopt_peer_o = adopt.valid ? adopt.peer : '0;
  assign adopt_confirm_o = adopt.confirm;

  assign jbuf_write_o = jbuf.write;
  assign jbuf_write_slot_o = jbuf.write_slot;
  assign jbuf_write_mask_o = jbuf.write_mask;
  assign jbuf_write_data_o = jbuf.write ? jbuf.write_data : '0;

  assign rx_packet_o = events.rx_packet;
  assign rx_bad_crc_o = events.rx_bad_crc;
  assign rx_bad_length_o = events.rx_bad_length;
  assign rx_bad_version_o = events.rx_bad_version;
  assign rx_duplicate_o = events.rx_duplicate;
  assign rx_late_o = events.rx_late;
  assign rx_reordered_o = events.rx_reordered;
  assign rx_lost_o = events.rx_lost;
  assign lost_frames_o = events.rx_lost ? events.lost_frames : '0;
  assign rx_refilled_o = events.rx_refilled;
  assign d_mismatch_o = events.d_mismatch;

endmodule
