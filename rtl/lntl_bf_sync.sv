// BF sync unit: link state machine, silence count, and the loop and tables behind them.
module lntl_bf_sync
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    lntl_bf_tick_if.observer tick,
    lntl_bf_cfg_if.unit      cfg,
    lntl_bf_sync_if.sync     sync,
    lntl_bf_meas_if.sync     meas,
    lntl_bf_stamp_if.sync    stamp,
    lntl_bf_jbuf_if.sync     jbuf,
    lntl_bf_event_if.sync    events
);

  localparam logic [TimeoutW-1:0] SilenceMax = '1;

  // LINK STATE
  link_state_e state_q;
  tick_t index_q;
  logic go_off;
  logic go_acquire;
  logic enter_lost;
  logic lost_by_restart;
  logic lost_by_outliers;
  logic lost_by_silence;
  logic lock;

  logic loop_snapped;
  logic loop_done;
  logic loop_snap;
  logic loop_lock;
  logic loop_outlier;
  logic loop_lose;

  // LINK_EN acts at once. LOST turns into ACQUIRE at the transfer of the next tick.
  assign go_off = !cfg.cfg.link_en && state_q != LinkOff;
  assign go_acquire = cfg.cfg.link_en && (state_q == LinkOff || (tick.tick && state_q == LinkLost));

  assign lost_by_restart = meas.restart && (state_q == LinkAcquire || state_q == LinkLocked);
  assign lost_by_outliers = loop_done && loop_lose && state_q == LinkLocked;
  assign enter_lost = lost_by_restart || lost_by_outliers || lost_by_silence;
  assign lock = loop_done && loop_lock && state_q == LinkAcquire;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= LinkOff;
    end else if (go_off) begin
      state_q <= LinkOff;
    end else if (go_acquire) begin
      state_q <= LinkAcquire;
    end else if (enter_lost) begin
      state_q <= LinkLost;
    end else if (lock) begin
      state_q <= LinkLocked;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tick.tick) begin
      index_q <= tick.index;
    end
  end

  // SILENCE COUNT
  logic [TimeoutW-1:0] silence_q;
  logic [TimeoutW-1:0] silence_next;
  logic [TimeoutW-1:0] timeout;
  logic frame_start;

  assign frame_start = index_q[FrameTickW-1:0] == '0;
  assign silence_next = (silence_q == SilenceMax) ? silence_q : silence_q + 1'b1;
  assign timeout = (cfg.cfg.link_timeout == '0) ? TimeoutW'(1) : cfg.cfg.link_timeout;
  assign lost_by_silence = sync.check_req && frame_start && silence_next >= timeout &&
      (state_q == LinkAcquire || state_q == LinkLocked);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || go_acquire || meas.valid) begin
      silence_q <= '0;
    end else if (sync.check_req && frame_start) begin
      silence_q <= silence_next;
    end
  end

  logic check_done_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      check_done_q <= 1'b0;
    end else begin
      check_done_q <= sync.check_req;
    end
  end

  assign sync.check_done = check_done_q;

  // TABLES
  // While the link is off the tables are held clear and take no record.
  logic  tables_clear;
  logic  table_sent;
  logic  rx_hit;
  logic  tx_hit;
  time_t rx_prev_time;
  time_t tx_echo_time;
  logic  newer_q;
  seq_t  seq_q;
  time_t rx_time_q;
  logic  record;

  assign tables_clear = state_q == LinkOff || go_off || enter_lost;
  assign table_sent   = stamp.sent && state_q != LinkOff;

  // The TX table is cleared at reset, so an echo found in it names a packet sent since then.
  logic echo_match_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      newer_q <= 1'b0;
      echo_match_q <= 1'b0;
    end else if (meas.valid) begin
      newer_q <= meas.newer && state_q != LinkOff;
      echo_match_q <= meas.echo_valid && tx_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (meas.valid) begin
      seq_q <= meas.seq;
      rx_time_q <= meas.rx_time;
    end
  end

  // The record of the packet whose outlier made LOST lands after the clear, as the packet's own
  // table entry follows its measurement.
  assign record = loop_done && newer_q && state_q != LinkOff && !go_off;

  lntl_bf_sync_tables u_tables (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (tables_clear),
      .sent_i        (table_sent),
      .sent_seq_i    (stamp.sent_seq),
      .sent_time_i   (stamp.sent_time),
      .record_i      (record),
      .record_seq_i  (seq_q),
      .record_time_i (rx_time_q),
      .prev_seq_i    (meas.prev_seq),
      .echo_seq_i    (meas.echo_seq),
      .rx_hit_o      (rx_hit),
      .rx_time_o     (rx_prev_time),
      .tx_hit_o      (tx_hit),
      .tx_time_o     (tx_echo_time),
      .prev_valid_o  (stamp.prev_valid),
      .prev_seq_o    (stamp.prev_seq),
      .prev_tx_time_o(stamp.prev_tx_time),
      .echo_valid_o  (stamp.echo_valid),
      .echo_seq_o    (stamp.echo_seq),
      .echo_rx_time_o(stamp.echo_rx_time)
  );

  // LOOP
  logic complete;
  theta_t theta;
  logic [LatencyW-1:0] latency;

  assign complete = meas.newer && meas.prev_valid && meas.echo_valid && rx_hit && tx_hit &&
      state_q != LinkOff;

  lntl_bf_sync_loop u_loop (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .delay_i     (cfg.cfg.delay),
      .kp_acq_i    (cfg.cfg.kp_acq),
      .ki_acq_i    (cfg.cfg.ki_acq),
      .kp_i        (cfg.cfg.kp),
      .ki_i        (cfg.cfg.ki),
      .acq_count_i (cfg.cfg.acq_count),
      .lock_tol_i  (cfg.cfg.lock_tol),
      .unlock_tol_i(cfg.cfg.unlock_tol),
      .acquiring_i (state_q == LinkAcquire),
      .locked_i    (state_q == LinkLocked),
      .unsnap_i    (go_off || enter_lost),
      .snapped_o   (loop_snapped),
      .step_i      (sync.step_req),
      .index_i     (index_q),
      .step_done_o (sync.step_done),
      .advance_o   (jbuf.advance),
      .base_o      (jbuf.base),
      .rho_int_o   (sync.rho_int),
      .rho_phase_o (sync.rho_phase),
      .meas_i      (meas.valid),
      .complete_i  (complete),
      .rx_prev_i   (rx_prev_time),
      .prev_tx_i   (meas.prev_tx_time),
      .echo_rx_i   (meas.echo_rx_time),
      .tx_echo_i   (tx_echo_time),
      .meas_done_o (loop_done),
      .snap_o      (loop_snap),
      .lock_o      (loop_lock),
      .outlier_o   (loop_outlier),
      .lose_o      (loop_lose),
      .theta_o     (theta),
      .epsilon_o   (events.epsilon),
      .latency_o   (latency)
  );

  // MEASUREMENT RESULT
  // done follows the loop by a cycle, so that the state, the tables and meas.lost are settled
  // before the RX unit takes its next packet.
  logic done_q;
  logic snap_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      snap_q <= 1'b0;
    end else begin
      done_q <= loop_done;
      snap_q <= loop_done && loop_snap;
    end
  end

  assign meas.done = done_q;
  assign meas.snap = snap_q;
  assign meas.echo_match = echo_match_q;
  assign meas.theta_int = theta[ThetaW-1-:TickW];
  assign meas.latency_int = latency[LatencyW-1-:TickW];

  // EVENTS
  logic lost_q;
  logic off_q;
  logic restart_q;
  logic outlier_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lost_q <= 1'b0;
      off_q <= 1'b0;
      restart_q <= 1'b0;
      outlier_q <= 1'b0;
    end else begin
      lost_q <= enter_lost && !go_off;
      off_q <= go_off;
      restart_q <= lost_by_restart && !go_off;
      outlier_q <= loop_done && loop_outlier;
    end
  end

  assign meas.lost = lost_q || off_q;
  assign jbuf.clear = lost_q || off_q || snap_q;

  assign events.restart = restart_q;
  assign events.peer_restart = restart_q;
  assign events.link_loss = lost_q;
  assign events.link_lost = lost_q;
  assign events.outlier = outlier_q;
  assign events.link_state = state_q;
  assign events.snapped = loop_snapped;
  assign events.theta = theta;
  assign events.latency = latency;

  assign sync.link_state = state_q;
  assign sync.snapped = loop_snapped;

endmodule
