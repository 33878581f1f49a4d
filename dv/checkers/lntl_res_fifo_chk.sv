// Assertions bound into every result queue.
module lntl_res_fifo_chk #(
    parameter int unsigned Depth  = 4,
    parameter int unsigned CountW = 3
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              flush_i,
    input logic              push_i,
    input logic              pop_i,
    input logic              valid_o,
    input logic [CountW-1:0] count_q
);

  // The state before the first reset is random, so checks start there. The flag alone is
  // given a start value, because it must not come up set.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic checks_on;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end
  end

  assign checks_on = rst_ni && reset_seen_q;

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on) count_q <= CountW'(Depth))
  else $error("result queue holds more than its depth");

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      push_i && !flush_i && count_q == CountW'(Depth) |-> pop_i)
  else $error("push into a full result queue");

  a_valid_is_count :
  assert property (@(posedge clk_i) disable iff (!checks_on) valid_o == (count_q != '0))
  else $error("queue valid does not follow its count");

  a_flush_empties :
  assert property (@(posedge clk_i) disable iff (!checks_on) flush_i |=> count_q == '0)
  else $error("queue not empty after a flush");

endmodule

bind lntl_res_fifo lntl_res_fifo_chk #(
    .Depth (Depth),
    .CountW(CountW)
) u_res_fifo_chk (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(flush_i),
    .push_i (push_i),
    .pop_i  (pop_i),
    .valid_o(valid_o),
    .count_q(count_q)
);
