// Quotient of the softmax head sums in LNS8, and the output queue.
module lntl_smax_quotient
  import lntl_pkg::*;
  import lntl_smax_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    input logic             sums_done_i,
    input logic [HeadW-1:0] sums_head_i,
    input acc_t             num_i      [Lanes],
    input acc_t             den_i,

    lntl_ovec_if.source ovec
);

  typedef struct packed {
    logic [HeadW-1:0] head;
    slice_t data;
  } out_t;

  // NORMALIZE
  logic quot_valid;
  logic [Lanes-1:0] num_zero;
  logic [Lanes-1:0] num_sign;
  wide_exp_t num_exp[Lanes];
  logic den_zero;
  logic unused_den_out_sign;
  wide_exp_t den_exp;
  logic [HeadW-1:0] quot_head;
  logic [Lanes-1:0] unused_num_valid;
  lns8_t unused_num_code[Lanes];
  lns8_t unused_den_code;
  logic [Lanes-1:0][HeadW-1:0] unused_num_tag;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_num
    lntl_lns8_log #(
        .TagW(HeadW)
    ) u_log (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(abort_i),
        .valid_i(sums_done_i),
        .value_i(num_i[lane]),
        .tag_i  (sums_head_i),
        .valid_o(unused_num_valid[lane]),
        .zero_o (num_zero[lane]),
        .sign_o (num_sign[lane]),
        .exp_o  (num_exp[lane]),
        .code_o (unused_num_code[lane]),
        .tag_o  (unused_num_tag[lane])
    );
  end

  lntl_lns8_log #(
      .TagW(HeadW)
  ) u_den_log (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(abort_i),
      .valid_i(sums_done_i),
      .value_i(den_i),
      .tag_i  (sums_head_i),
      .valid_o(quot_valid),
      .zero_o (den_zero),
      .sign_o (unused_den_out_sign),
      .exp_o  (den_exp),
      .code_o (unused_den_code),
      .tag_o  (quot_head)
  );

  // Both exponents are unsaturated, so the quotient saturates only here.
  out_t quotient;

  always_comb begin
    quotient.head = quot_head;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (num_zero[lane] || den_zero) begin
        quotient.data[lane*CodeW+:CodeW] = CodeZero;
      end else begin
        quotient.data[lane*CodeW+:CodeW] = saturate(num_sign[lane], num_exp[lane] - den_exp);
      end
    end
  end

  // OUTPUT QUEUE
  out_t out_head;

  lntl_res_fifo #(
      .Width($bits(out_t)),
      .Depth(OutDepth)
  ) u_out_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(abort_i),
      .push_i (quot_valid),
      .data_i (quotient),
      .pop_i  (ovec.ready),
      .valid_o(ovec.valid),
      .data_o (out_head)
  );

  assign ovec.head = out_head.head;
  assign ovec.data = out_head.data;

endmodule
