// Assertions bound into the AFC histories.
module lntl_afc_hist_chk
  import lntl_afc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // TICK WRITES
    input logic                 tick_valid,
    input sample_t              tick_u,
    input sample_t              tick_w,
    input logic    [DelayW-1:0] delay,

    // PASS READS
    input logic    rd,
    input tap_t    tap,
    input sample_t u,
    input sample_t w_update,
    input sample_t w_power,
    input logic    clearing
);

  localparam int unsigned ClearW = 9;
  localparam int unsigned ClearCycles = HistDepth;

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

  a_known_controls :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(
      {tick_valid, rd, clearing}
  ))
  else $error("unknown history control");

  // CLEAR WALK
  logic [ClearW-1:0] clear_cycles_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      clear_cycles_q <= '0;
    end else if (clearing && clear_cycles_q != '1) begin
      clear_cycles_q <= clear_cycles_q + 1'b1;
    end
  end

  a_clear_after_reset :
  assert property (@(posedge clk_i) reset_seen_q && !rst_ni |=> clearing || !rst_ni)
  else $error("no clear walk after reset");

  a_clear_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on) clear_cycles_q <= ClearW'(ClearCycles))
  else $error("clear walk longer than 128 cycles");

  a_clear_once :
  assert property (@(posedge clk_i) disable iff (!checks_on) !clearing |=> !clearing)
  else $error("clear walk started again without a reset");

  a_no_access_in_clear :
  assert property (@(posedge clk_i) disable iff (!checks_on) clearing |-> !tick_valid && !rd)
  else $error("history written or read during the clear walk");

  // SHADOW HISTORIES
  // Tick n writes position n mod 128. A pass after tick n reads u[n+1-D-k], w[n-D-k] and
  // w[n+1-D-k]; with ticks_q = n + 1 these sit at ticks_q - D - k and one below.
  sample_t                u_shadow_q          [HistDepth];
  sample_t                w_shadow_q          [HistDepth];
  logic    [HistPtrW-1:0] ticks_q;
  logic    [HistPtrW-1:0] new_position;
  logic    [HistPtrW-1:0] old_position;
  logic                   rd_q;
  sample_t                u_expected_q;
  sample_t                w_update_expected_q;
  sample_t                w_power_expected_q;

  assign new_position = ticks_q - HistPtrW'(delay) - HistPtrW'(tap);
  assign old_position = new_position - 1'b1;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < HistDepth; entry++) begin
        u_shadow_q[entry] <= '0;
        w_shadow_q[entry] <= '0;
      end
      ticks_q <= '0;
      rd_q    <= 1'b0;
    end else begin
      if (tick_valid) begin
        u_shadow_q[ticks_q] <= tick_u;
        w_shadow_q[ticks_q] <= tick_w;
        ticks_q <= ticks_q + 1'b1;
      end
      rd_q <= rd;
    end
    u_expected_q        <= u_shadow_q[new_position];
    w_update_expected_q <= w_shadow_q[old_position];
    w_power_expected_q  <= w_shadow_q[new_position];
  end

  a_read_u :
  assert property (@(posedge clk_i) disable iff (!checks_on) rd_q |-> u == u_expected_q)
  else $error("history u read differs from u[n+1-D-k]");

  a_read_w_update :
  assert property (@(posedge clk_i) disable iff (!checks_on) rd_q |-> w_update == w_update_expected_q)
  else $error("history w read differs from w[n-D-k]");

  a_read_w_power :
  assert property (@(posedge clk_i) disable iff (!checks_on) rd_q |-> w_power == w_power_expected_q)
  else $error("history w read differs from w[n+1-D-k]");

  a_delay_range :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      rd |-> delay >= DelayW'(DelayMin) && delay <= DelayW'(DelayMax))
  else $error("pass read with D outside 1 to 64");

  // COVER
  c_wrapped :
  cover property (@(posedge clk_i) disable iff (!checks_on) tick_valid && ticks_q == '1);
  c_oldest_read :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      rd && delay == DelayW'(DelayMax) && tap == '1);

endmodule

bind lntl_afc_hist lntl_afc_hist_chk u_hist_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .tick_valid(tick.valid),
    .tick_u    (tick.u),
    .tick_w    (tick.w),
    .delay     (cfg.cfg.delay),
    .rd        (hist.rd),
    .tap       (hist.tap),
    .u         (hist.u),
    .w_update  (hist.w_update),
    .w_power   (hist.w_power),
    .clearing  (hist.clearing)
);
