// BF link receiver with every unit that reads its packet ports, wired as at the top.
module lntl_bf_rx_cut_flat
  import lntl_bf_pkg::*;
#(
    parameter bit Gold = 1'b0  // the unmutated receiver of a miter, renamed with a _gold suffix
) (
    input logic clk_i,
    input logic rst_ni,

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
    output logic                irq_o,

    // TICK
    input logic                  tick_tick_i,
    input tick_t                 tick_index_i,
    input time_t                 tick_now_i,
    input tick_t                 tick_next_index_i,
    input logic                  tick_clearing_i,
    input logic  [StorePtrW-1:0] tick_clear_slot_i,

    // SETTINGS
    output cfg_t  cfg_cfg_o,
    output logic  cfg_tick_count_write_o,
    output tick_t cfg_tick_count_data_o,

    // SYNC
    input  logic                       sync_step_req_i,
    input  logic                       sync_check_req_i,
    output logic                       sync_step_done_o,
    output logic                       sync_check_done_o,
    output tick_t                      sync_rho_int_o,
    output logic        [RsPhaseW-1:0] sync_rho_phase_o,
    output link_state_e                sync_link_state_o,
    output logic                       sync_snapped_o,

    // PROCESSING STEP
    input  logic rxproc_req_i,
    output logic rxproc_done_o,

    // TIMESTAMPS
    input  logic  stamp_sent_i,
    input  seq_t  stamp_sent_seq_i,
    input  time_t stamp_sent_time_i,
    output logic  stamp_prev_valid_o,
    output seq_t  stamp_prev_seq_o,
    output time_t stamp_prev_tx_time_o,
    output logic  stamp_echo_valid_o,
    output seq_t  stamp_echo_seq_o,
    output time_t stamp_echo_rx_time_o,

    // AGREEMENT
    input  logic          agree_tick_req_i,
    output logic          agree_tick_done_o,
    output agree_fields_t agree_own_o,

    // JITTER BUFFER READ
    input  logic          jbuf_read_i,
    input  slot_t         jbuf_read_slot_i,
    output sample_t [1:0] jbuf_read_data_o,
    output logic    [1:0] jbuf_read_valid_o,

    // WINDOW
    input  logic win_busy_i,
    output logic win_waiting_o,

    // COEFFICIENT HOST PORT
    input  logic                  coef_host_ack_i,
    input  logic                  coef_host_error_i,
    input  coef_t                 coef_host_rdata_i,
    output logic                  coef_host_req_o,
    output logic                  coef_host_write_o,
    output logic  [CoefAddrW-1:0] coef_host_addr_o,
    output coef_t                 coef_host_wdata_o,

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

  lntl_bf_tick_if tick ();
  lntl_bf_cfg_if cfg ();
  lntl_bf_sync_if sync ();
  lntl_bf_rxproc_if rxproc ();
  lntl_bf_meas_if meas ();
  lntl_bf_stamp_if stamp ();
  lntl_bf_adopt_if adopt ();
  lntl_bf_agree_if agree ();
  lntl_bf_jbuf_if jbuf ();
  lntl_bf_win_if win ();
  lntl_bf_coef_host_if coef_host ();
  lntl_bf_event_if events ();

  // INPUTS
  assign tick.tick = tick_tick_i;
  assign tick.index = tick_index_i;
  assign tick.now = tick_now_i;
  assign tick.next_index = tick_next_index_i;
  assign tick.clearing = tick_clearing_i;
  assign tick.clear_slot = tick_clear_slot_i;

  assign sync.step_req = sync_step_req_i;
  assign sync.check_req = sync_check_req_i;

  assign rxproc.req = rxproc_req_i;

  assign stamp.sent = stamp_sent_i;
  assign stamp.sent_seq = stamp_sent_seq_i;
  assign stamp.sent_time = stamp_sent_time_i;

  assign agree.tick_req = agree_tick_req_i;

  assign jbuf.read = jbuf_read_i;
  assign jbuf.read_slot = jbuf_read_slot_i;

  assign win.busy = win_busy_i;

  assign coef_host.ack = coef_host_ack_i;
  assign coef_host.error = coef_host_error_i;
  assign coef_host.rdata = coef_host_rdata_i;

  assign events.tick = events_tick_i;
  assign events.tx_packet = events_tx_packet_i;
  assign events.tx_replaced = events_tx_replaced_i;
  assign events.concealed = events_concealed_i;
  assign events.sat_update = events_sat_update_i;
  assign events.sat_output = events_sat_output_i;
  assign events.effective_mode = events_effective_mode_i;
  assign events.fading = events_fading_i;
  assign events.busy = events_busy_i;

  // LINK RX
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

  // OUTPUTS
  assign cfg_cfg_o = cfg.cfg;
  assign cfg_tick_count_write_o = cfg.tick_count_write;
  assign cfg_tick_count_data_o = cfg.tick_count_data;

  assign sync_step_done_o = sync.step_done;
  assign sync_check_done_o = sync.check_done;
  assign sync_rho_int_o = sync.rho_int;
  assign sync_rho_phase_o = sync.rho_phase;
  assign sync_link_state_o = sync.link_state;
  assign sync_snapped_o = sync.snapped;

  assign rxproc_done_o = rxproc.done;

  assign stamp_prev_valid_o = stamp.prev_valid;
  assign stamp_prev_seq_o = stamp.prev_seq;
  assign stamp_prev_tx_time_o = stamp.prev_tx_time;
  assign stamp_echo_valid_o = stamp.echo_valid;
  assign stamp_echo_seq_o = stamp.echo_seq;
  assign stamp_echo_rx_time_o = stamp.echo_rx_time;

  assign agree_tick_done_o = agree.tick_done;
  assign agree_own_o = agree.own;

  assign jbuf_read_data_o = jbuf.read_data;
  assign jbuf_read_valid_o = jbuf.read_valid;

  assign win_waiting_o = win.waiting;

  assign coef_host_req_o = coef_host.req;
  assign coef_host_write_o = coef_host.write;
  assign coef_host_addr_o = coef_host.addr;
  assign coef_host_wdata_o = coef_host.wdata;

endmodule
