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

  a_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(Depth))
  else $error("result queue holds more than its depth");

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i && !flush_i && count_q == CountW'(Depth) |-> pop_i)
  else $error("push into a full result queue");

  a_valid_is_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o == (count_q != '0))
  else $error("queue valid does not follow its count");

  a_flush_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> count_q == '0)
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
