// Assertions bound into the AFC monitor.
module lntl_afc_mon_chk
  import lntl_afc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // TICK AND SETTINGS
    input logic                        tick_valid,
    input sample_t [     Channels-1:0] tick_y,
    input sample_t [     Channels-1:0] tick_e,
    input logic                        en,
    input logic                        adapt,
    input logic    [    PowShiftW-1:0] pow_shift,
    input logic    [    DivShiftW-1:0] div_shift,
    input logic    [    DivFloorW-1:0] div_floor,
    input logic    [     DivHoldW-1:0] div_hold,
    input logic    [SnapIntervalW-1:0] snap_interval,

    // DECISIONS
    input logic [Channels-1:0] diverge,
    input logic [Channels-1:0] snap,
    input avg_t [Channels-1:0] py,
    input avg_t [Channels-1:0] pe
);

  localparam int unsigned HoldW = DivHoldW + 1;
  localparam int unsigned WideW = 48;

  // The state before the first reset is random, so checks start there. The flag alone is
  // given a start value, because it must not come up set.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic running_q;
  logic checks_on;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end
    running_q <= rst_ni;
  end

  // The checks are gated by a flop, because disable iff sees the values after the clock edge in
  // the simulator. Reset gates them as well, because Verilator takes them from before the edge.
  assign checks_on = running_q && reset_seen_q && rst_ni;

  a_known_decisions :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown({diverge, snap}))
  else $error("unknown monitor decision");

  // REFERENCE MONITOR
  // The averages, hold counts, interval and clean flags are formed again here at every tick.
  // The decisions of a tick must appear as pulses before the next tick.
  typedef logic signed [WideW-1:0] wide_t;

  function automatic avg_t average(input avg_t value, input sample_t x,
                                   input logic [PowShiftW-1:0] shift);
    wide_t square;
    wide_t difference;
    square = wide_t'(x) * wide_t'(x);
    difference = square - wide_t'({1'b0, value});
    return AvgW'(wide_t'({1'b0, value}) + (difference >>> shift));
  endfunction

  avg_t [Channels-1:0] py_q;
  avg_t [Channels-1:0] pe_q;
  logic [Channels-1:0][HoldW-1:0] hold_q;
  logic [Channels-1:0] clean_q;
  logic [SnapIntervalW-1:0] interval_q;
  logic [Channels-1:0] diverge_due_q;
  logic [Channels-1:0] snap_due_q;
  logic [Channels-1:0] diverge_seen_q;
  logic [Channels-1:0] snap_seen_q;
  logic ticked_q;

  avg_t [Channels-1:0] py_next;
  avg_t [Channels-1:0] pe_next;
  avg_t [Channels-1:0] pe_after;
  logic [Channels-1:0][HoldW-1:0] hold_next;
  logic [Channels-1:0] condition;
  logic [Channels-1:0] clean_next;
  logic [Channels-1:0] diverge_next;
  logic [Channels-1:0] snap_next;
  logic [SnapIntervalW-1:0] interval_count;
  logic interval_end;
  logic [HoldW-1:0] hold_limit;

  assign hold_limit = div_hold == '0 ? HoldW'(1) : HoldW'(div_hold);
  assign interval_count = interval_q == '1 ? interval_q : interval_q + 1'b1;
  assign interval_end = snap_interval != '0 && interval_count >= snap_interval;

  for (genvar c = 0; c < Channels; c++) begin : g_channel
    wide_t py_scaled;
    assign py_next[c] = average(py_q[c], tick_y[c], pow_shift);
    assign pe_next[c] = average(pe_q[c], tick_e[c], pow_shift);
    assign py_scaled = wide_t'({1'b0, py_next[c]}) <<< div_shift;
    assign condition[c] = wide_t'({1'b0, pe_next[c]}) > py_scaled && py_next[c] > div_floor;
    assign diverge_next[c] = condition[c] && hold_q[c] + 1'b1 >= hold_limit;
    assign hold_next[c] = condition[c] && !diverge_next[c] ? hold_q[c] + 1'b1 : '0;
    assign pe_after[c] = diverge_next[c] ? py_next[c] : pe_next[c];
    assign clean_next[c] = clean_q[c] && !condition[c];
    assign snap_next[c] = interval_end && clean_next[c] && pe_after[c] <= py_next[c] && en && adapt;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      py_q           <= '0;
      pe_q           <= '0;
      hold_q         <= '0;
      clean_q        <= '1;
      interval_q     <= '0;
      diverge_due_q  <= '0;
      snap_due_q     <= '0;
      diverge_seen_q <= '0;
      snap_seen_q    <= '0;
      ticked_q       <= 1'b0;
    end else if (tick_valid) begin
      py_q           <= py_next;
      pe_q           <= pe_after;
      hold_q         <= hold_next;
      clean_q        <= interval_end ? '1 : clean_next;
      interval_q     <= interval_end ? '0 : interval_count;
      diverge_due_q  <= diverge_next;
      snap_due_q     <= snap_next;
      diverge_seen_q <= '0;
      snap_seen_q    <= '0;
      ticked_q       <= 1'b1;
    end else begin
      diverge_seen_q <= diverge_seen_q | diverge;
      snap_seen_q    <= snap_seen_q | snap;
    end
  end

  a_averages :
  assert property (@(posedge clk_i) disable iff (!checks_on) tick_valid |-> py == py_q && pe == pe_q)
  else $error("power averages differ from the rule at the tick");

  a_diverge_decisions :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      tick_valid && ticked_q |-> diverge_seen_q == diverge_due_q)
  else $error("divergence pulses differ from the rule");

  a_snap_decisions :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      tick_valid && ticked_q |-> snap_seen_q == snap_due_q)
  else $error("snapshot pulses differ from the rule");

  a_diverge_once :
  assert property (@(posedge clk_i) disable iff (!checks_on) (diverge & diverge_seen_q) == '0)
  else $error("divergence pulse twice for one tick");

  a_snap_once :
  assert property (@(posedge clk_i) disable iff (!checks_on) (snap & snap_seen_q) == '0)
  else $error("snapshot pulse twice for one tick");

  a_no_decision_on_tick :
  assert property (@(posedge clk_i) disable iff (!checks_on) tick_valid |-> diverge == '0 && snap == '0)
  else $error("monitor decision in the cycle of a tick");

  a_snap_not_diverged :
  assert property (@(posedge clk_i) disable iff (!checks_on) (snap & diverge) == '0)
  else $error("snapshot and divergence of one channel together");

  // COVER
  c_diverge_both :
  cover property (@(posedge clk_i) disable iff (!checks_on) diverge == '1);
  c_snap_both :
  cover property (@(posedge clk_i) disable iff (!checks_on) snap == '1);
  c_diverge_at_interval_end :
  cover property (@(posedge clk_i) disable iff (!checks_on) tick_valid && interval_end && diverge_next != '0);

endmodule

bind lntl_afc_mon lntl_afc_mon_chk u_mon_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .tick_valid   (tick.valid),
    .tick_y       (tick.y),
    .tick_e       (tick.e),
    .en           (cfg.cfg.en),
    .adapt        (cfg.cfg.adapt),
    .pow_shift    (cfg.cfg.pow_shift),
    .div_shift    (cfg.cfg.div_shift),
    .div_floor    (cfg.cfg.div_floor),
    .div_hold     (cfg.cfg.div_hold),
    .snap_interval(cfg.cfg.snap_interval),
    .diverge      (mon.diverge),
    .snap         (mon.snap),
    .py           (mon.py),
    .pe           (mon.pe)
);
