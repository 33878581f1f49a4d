// Assertions bound into the AFC probe generator.
module lntl_afc_probe_chk
  import lntl_afc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic take,
    input logic probe_write,
    input logic ready
);

  localparam int unsigned WaitW = 4;
  localparam int unsigned WriteHold = 8;  // cycles after a probe setting write until w is formed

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

  a_known_ready :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(ready))
  else $error("unknown probe ready");

  a_not_ready_after_take :
  assert property (@(posedge clk_i) disable iff (!checks_on) take |=> !ready)
  else $error("probe ready in the cycle after a tick took the settings");

  // Cycles since the last probe setting write, while the sample is not formed.
  logic [WaitW-1:0] wait_q;
  logic             waiting_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wait_q    <= '0;
      waiting_q <= 1'b0;
    end else if (probe_write) begin
      wait_q    <= '0;
      waiting_q <= 1'b1;
    end else if (waiting_q && !ready) begin
      wait_q <= wait_q == '1 ? wait_q : wait_q + 1'b1;
    end else if (ready) begin
      waiting_q <= 1'b0;
      wait_q    <= '0;
    end
  end

  a_formed_after_write :
  assert property (@(posedge clk_i) disable iff (!checks_on) wait_q <= WaitW'(WriteHold))
  else $error("probe sample not formed within 8 cycles of a probe setting write");

  // COVER
  c_write_wait :
  cover property (@(posedge clk_i) disable iff (!checks_on) waiting_q && !ready);

endmodule

bind lntl_afc_probe lntl_afc_probe_chk u_probe_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .take       (regs.take),
    .probe_write(regs.probe_write),
    .ready      (probe.ready)
);
