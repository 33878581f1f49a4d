// Assertions bound into the BF sync unit.
module lntl_bf_sync_chk
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // TICK AND SETTINGS
    input logic tick,
    input logic link_en,

    // PASS STEPS
    input logic        step_req,
    input logic        step_done,
    input logic        check_req,
    input logic        check_done,
    input tick_t       rho_int,
    input link_state_e link_state,
    input logic        snapped,

    // MEASUREMENTS
    input logic meas_valid,
    input logic meas_done,
    input logic meas_snap,
    input logic meas_restart,
    input logic meas_lost,

    // HEADER FIELDS
    input logic  prev_valid,
    input logic  echo_valid,
    input seq_t  echo_seq,
    input time_t echo_rx_time,

    // RX RECORD
    input logic  record,
    input logic  record_clear,
    input seq_t  record_seq,
    input time_t record_time,

    // JITTER BUFFER
    input logic  advance,
    input tick_t base,
    input logic  jbuf_clear,

    // EVENTS
    input logic        restart,
    input logic        link_loss,
    input logic        outlier,
    input logic        link_lost,
    input logic        peer_restart,
    input link_state_e event_state,
    input logic        event_snapped,
    input eps_t        epsilon
);

  localparam int unsigned StepLatency = 5;
  localparam int unsigned MeasLatency = 10;
  localparam int unsigned MaxAdvance = 2;
  localparam int unsigned BusyW = 4;

  // The state before the first reset is random, so checks start there. The flag alone is
  // given a start value, because it must not come up set.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic running_q;
  logic checks_on;
  logic past_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end
    running_q <= rst_ni;
    past_valid_q <= checks_on && rst_ni;
  end

  // The checks are gated by a flop, because disable iff sees the values after the clock edge in
  // the simulator. Reset gates them as well, because Verilator takes them from before the edge.
  assign checks_on = running_q && reset_seen_q && rst_ni;

  // PREVIOUS CYCLE
  link_state_e state_q;
  logic snapped_q;
  logic tick_q;
  logic link_en_q;

  always_ff @(posedge clk_i) begin
    state_q <= link_state;
    snapped_q <= snapped;
    tick_q <= tick;
    link_en_q <= link_en;
  end

  // STEP LATENCIES
  // One step of the unit at a time, each done after its fixed latency. The next may start in the
  // cycle of the last one's done.
  logic [BusyW-1:0] step_count_q;
  logic [BusyW-1:0] meas_count_q;
  logic step_busy;
  logic meas_busy;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step_count_q <= '0;
      meas_count_q <= '0;
    end else begin
      if (step_req) begin
        step_count_q <= BusyW'(StepLatency);
      end else if (step_count_q != '0) begin
        step_count_q <= step_count_q - 1'b1;
      end
      if (meas_valid) begin
        meas_count_q <= BusyW'(MeasLatency);
      end else if (meas_count_q != '0) begin
        meas_count_q <= meas_count_q - 1'b1;
      end
    end
  end

  assign step_busy = step_count_q > BusyW'(1);
  assign meas_busy = meas_count_q > BusyW'(1);

  a_step_done :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      step_done == (step_count_q == BusyW'(1)))
  else $error("step_done not 5 cycles after step_req");

  a_meas_done :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      meas_done == (meas_count_q == BusyW'(1)))
  else $error("meas.done not 10 cycles after meas.valid");

  a_check_done :
  assert property (@(posedge clk_i) disable iff (!checks_on) past_valid_q |-> check_done == $past(
      check_req
  ))
  else $error("check_done not the cycle after check_req");

  a_one_step_at_a_time :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      (step_req || meas_valid || check_req || meas_restart) |->
      !step_busy && !meas_busy && $onehot(
      {step_req, meas_valid, check_req, meas_restart}
  ))
  else $error("a step, a measurement, a check or a restart while another runs");

  a_snap_with_done :
  assert property (@(posedge clk_i) disable iff (!checks_on) meas_snap |-> meas_done)
  else $error("meas.snap without meas.done");

  // LINK STATE
  a_known_state :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(
      {link_state, snapped, step_done, meas_done, check_done, advance, jbuf_clear}
  ))
  else $error("unknown link state or step handshake");

  a_events_follow_state :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      event_state == link_state && event_snapped == snapped)
  else $error("events show another link state than the pass");

  a_off_without_link :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && !link_en_q |-> link_state == LinkOff)
  else $error("link not OFF the cycle after LINK_EN was clear");

  a_acquire_with_link :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && link_en_q && state_q == LinkOff |-> link_state == LinkAcquire)
  else $error("link not in ACQUIRE the cycle after LINK_EN was set");

  a_snapped_state :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      snapped |-> link_state == LinkAcquire || link_state == LinkLocked)
  else $error("SNAPPED outside ACQUIRE and LOCKED");

  a_locked_snapped :
  assert property (@(posedge clk_i) disable iff (!checks_on) link_state == LinkLocked |-> snapped)
  else $error("LOCKED without SNAPPED");

  a_locked_from_acquire :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && link_state == LinkLocked && state_q != LinkLocked |->
      state_q == LinkAcquire && meas_done)
  else $error("LOCKED entered other than from ACQUIRE at a measurement");

  a_lost_from_link :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && link_state == LinkLost && state_q != LinkLost |->
      state_q == LinkAcquire || state_q == LinkLocked)
  else $error("LOST entered from OFF");

  a_lost_until_tick :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && state_q == LinkLost && link_en_q |-> link_state == (tick_q ? LinkAcquire : LinkLost))
  else $error("LOST did not last until the next tick");

  a_acquire_entry :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && link_state == LinkAcquire && state_q != LinkAcquire |->
      state_q == LinkOff || (state_q == LinkLost && tick_q))
  else $error("ACQUIRE entered other than from OFF or from LOST at a tick");

  a_snap_only_in_acquire :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && snapped && !snapped_q |-> state_q == LinkAcquire)
  else $error("SNAPPED set outside ACQUIRE");

  // LOST AND OFF ENTRIES
  logic entered_lost;
  logic entered_off;

  assign entered_lost = past_valid_q && link_state == LinkLost && state_q != LinkLost;
  assign entered_off  = past_valid_q && link_state == LinkOff && state_q != LinkOff;

  a_loss_counted :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      link_loss == entered_lost && link_lost == entered_lost)
  else $error("LINK_LOSSES or LINK_LOST differs from the entries into LOST");

  a_restart_is_loss :
  assert property (@(posedge clk_i) disable iff (!checks_on) restart |-> link_loss && peer_restart)
  else $error("restart counted without entering LOST");

  a_peer_restart_with_restart :
  assert property (@(posedge clk_i) disable iff (!checks_on) peer_restart == restart)
  else $error("PEER_RESTART differs from the restart count");

  a_lost_clears :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      entered_lost || entered_off |-> jbuf_clear && meas_lost && !snapped)
  else $error("LOST or OFF entered without clearing the buffer, the RX state and SNAPPED");

  a_lost_clears_only :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      meas_lost |-> entered_lost || entered_off)
  else $error("meas.lost without an entry into LOST or OFF");

  a_clear_cause :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      jbuf_clear |-> entered_lost || entered_off || meas_snap)
  else $error("jitter buffer cleared without a snap, LOST or OFF");

  a_snap_clears :
  assert property (@(posedge clk_i) disable iff (!checks_on) meas_snap |-> jbuf_clear && snapped)
  else $error("snap without clearing the jitter buffer");

  a_outlier_locked :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      outlier |-> state_q == LinkLocked && meas_done)
  else $error("outlier counted outside LOCKED or outside a measurement");

  a_header_clear_off :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && state_q == LinkOff && link_state == LinkOff |-> !prev_valid && !echo_valid)
  else $error("PREV_VALID or ECHO_VALID set while the link is off");

  // ECHO
  // A record in the cycle of a clear becomes the newest, with no echo.
  logic  newest_valid_q;
  seq_t  newest_seq_q;
  time_t newest_time_q;
  logic  echo_valid_q;
  seq_t  echo_seq_q;
  time_t echo_time_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      newest_valid_q <= 1'b0;
      echo_valid_q   <= 1'b0;
    end else if (record) begin
      newest_valid_q <= 1'b1;
      echo_valid_q   <= newest_valid_q && !record_clear;
    end else if (record_clear) begin
      newest_valid_q <= 1'b0;
      echo_valid_q   <= 1'b0;
    end
    if (record) begin
      newest_seq_q <= record_seq;
      newest_time_q <= record_time;
      echo_seq_q <= newest_seq_q;
      echo_time_q <= newest_time_q;
    end
  end

  a_echo_before_newest :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      echo_valid == echo_valid_q &&
      (!echo_valid || (echo_seq == echo_seq_q && echo_rx_time == echo_time_q)))
  else $error("header echo is not the packet that was newest before the newest recorded one");

  // LOOP
  a_epsilon_range :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      epsilon <= EpsLimit && epsilon >= -EpsLimit)
  else $error("epsilon outside +-2^22");

  a_advance_snapped :
  assert property (@(posedge clk_i) disable iff (!checks_on) advance |-> step_done && snapped)
  else $error("jitter buffer advanced outside a step or while not snapped");

  a_base_lead :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      advance |-> base == rho_int - tick_t'(RsLead))
  else $error("window base differs from I - 3");

  // I moves on by 0, 1 or 2 a tick while SNAPPED, so it never moves back.
  logic  last_valid_q;
  tick_t last_rho_q;
  tick_t rho_moved;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !snapped || meas_snap) begin
      last_valid_q <= 1'b0;
    end else if (advance) begin
      last_valid_q <= 1'b1;
    end
    if (advance) begin
      last_rho_q <= rho_int;
    end
  end

  assign rho_moved = rho_int - last_rho_q;

  a_rho_forward :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      advance && last_valid_q |-> rho_moved <= tick_t'(MaxAdvance))
  else $error("I moved back or by more than 2 in one tick while SNAPPED");

  // COVER
  c_lock :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      link_state == LinkLocked && state_q == LinkAcquire);
  c_restart :
  cover property (@(posedge clk_i) disable iff (!checks_on) restart);
  c_outlier_lost :
  cover property (@(posedge clk_i) disable iff (!checks_on) entered_lost && state_q == LinkLocked);
  c_rho_two :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      advance && last_valid_q && rho_moved == tick_t'(MaxAdvance));
  c_rho_still :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      advance && last_valid_q && rho_moved == '0);
  c_echo_not_newest :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      echo_valid && newest_valid_q && echo_seq != newest_seq_q);

endmodule

bind lntl_bf_sync lntl_bf_sync_chk u_sync_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .tick         (tick.tick),
    .link_en      (cfg.cfg.link_en),
    .step_req     (sync.step_req),
    .step_done    (sync.step_done),
    .check_req    (sync.check_req),
    .check_done   (sync.check_done),
    .rho_int      (sync.rho_int),
    .link_state   (sync.link_state),
    .snapped      (sync.snapped),
    .meas_valid   (meas.valid),
    .meas_done    (meas.done),
    .meas_snap    (meas.snap),
    .meas_restart (meas.restart),
    .meas_lost    (meas.lost),
    .prev_valid   (stamp.prev_valid),
    .echo_valid   (stamp.echo_valid),
    .echo_seq     (stamp.echo_seq),
    .echo_rx_time (stamp.echo_rx_time),
    .record       (record),
    .record_clear (tables_clear),
    .record_seq   (seq_q),
    .record_time  (rx_time_q),
    .advance      (jbuf.advance),
    .base         (jbuf.base),
    .jbuf_clear   (jbuf.clear),
    .restart      (events.restart),
    .link_loss    (events.link_loss),
    .outlier      (events.outlier),
    .link_lost    (events.link_lost),
    .peer_restart (events.peer_restart),
    .event_state  (events.link_state),
    .event_snapped(events.snapped),
    .epsilon      (events.epsilon)
);
