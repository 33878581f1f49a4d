// Online base-2 softmax over page blocks and the weighted value sum of one head.
module lntl_smax
  import lntl_pkg::*;
  import lntl_smax_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    lntl_sum_if.sink score,
    lntl_kv_if.sink value,
    lntl_ovec_if.source ovec,
    lntl_abort_if.unit abort
);

  // SCORE SIDE
  lntl_smax_ring_if ring ();
  logic score_idle;

  lntl_smax_score u_score (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .abort_i(abort.abort),
      .score  (score),
      .ring   (ring),
      .idle_o (score_idle)
  );

  // VALUE SIDE
  step_t term_step;
  acc_t num_term[Lanes];
  logic [Lanes-1:0] num_negative;
  logic [MagW-1:0] den_term;
  logic weight_idle;

  lntl_smax_weight u_weight (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort.abort),
      .value         (value),
      .ring          (ring),
      .out_taken_i   (ovec.valid && ovec.ready),
      .step_o        (term_step),
      .num_term_o    (num_term),
      .num_negative_o(num_negative),
      .den_term_o    (den_term),
      .idle_o        (weight_idle)
  );

  // HEAD SUMS
  logic sums_done;
  logic [HeadW-1:0] sums_head;
  acc_t num_sum[Lanes];
  acc_t den_sum;
  logic sum_idle;

  lntl_smax_sum u_sum (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort.abort),
      .step_i        (term_step),
      .num_term_i    (num_term),
      .num_negative_i(num_negative),
      .den_term_i    (den_term),
      .done_o        (sums_done),
      .head_o        (sums_head),
      .num_o         (num_sum),
      .den_o         (den_sum),
      .idle_o        (sum_idle)
  );

  // QUOTIENT AND OUTPUT QUEUE
  lntl_smax_quotient u_quotient (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .abort_i    (abort.abort),
      .sums_done_i(sums_done),
      .sums_head_i(sums_head),
      .num_i      (num_sum),
      .den_i      (den_sum),
      .ovec       (ovec)
  );

  // UNUSED TAGS
  logic unused_tags;

  assign unused_tags = ^{
          score.code,
          score.fin,
          score.meta.head,
          score.meta.slot,
          score.meta.own,
          value.meta.slot,
          value.meta.own
      };

  // IDLE
  assign abort.idle = score_idle && weight_idle && sum_idle;

endmodule
