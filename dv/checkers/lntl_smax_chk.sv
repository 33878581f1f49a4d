// Assertions bound into the softmax unit.
module lntl_smax_chk
  import lntl_pkg::*;
#(
    parameter int unsigned Entries = 34,
    parameter int unsigned UsedW = 6,
    parameter int unsigned Records = 34,
    parameter int unsigned RecordW = 6,
    parameter int unsigned OutDepth = 4,
    parameter int unsigned CreditW = 3,
    parameter int unsigned WeightExpW = 19
) (
    input logic clk_i,
    input logic rst_ni,

    // SCORES AND VALUES
    input logic     score_valid,
    input logic     score_ready,
    input acc_t     score_sum,
    input lns8_t    score_code,
    input kv_meta_t score_meta,
    input logic     score_fin,
    input logic     value_valid,
    input logic     value_ready,
    input slice_t   value_data,
    input kv_meta_t value_meta,

    // OUTPUT
    input logic         ovec_valid,
    input logic         ovec_ready,
    input logic   [1:0] ovec_head,
    input slice_t       ovec_data,

    // ABORT
    input logic abort,
    input logic idle,

    // INTERNAL
    input logic                         value_take,
    input logic                         counted,
    input logic signed [WeightExpW-1:0] weight_exp,
    input logic        [     UsedW-1:0] used_q,
    input logic        [     RecordW:0] blocks_q,
    input logic        [   CreditW-1:0] credit_q,
    input logic        [   CreditW-1:0] out_count,
    input logic                         den_write,
    input acc_t                         den_q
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

  localparam int unsigned BlockMax = 17;
  localparam int unsigned TagDepth = 64;
  localparam int unsigned TagPtrW = $clog2(TagDepth);

  // RESET
  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !score_ready && !value_ready)
  else $error("softmax takes a transfer in reset");

  a_no_valid_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !ovec_valid)
  else $error("softmax offers an output in reset");

  a_known_outputs :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(
      {score_ready, value_ready, ovec_valid, idle}
  ))
  else $error("unknown softmax control output");

  // SOURCES HOLD THEIR OFFER
  a_score_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      score_valid && !score_ready && !abort |=>
      score_valid && $stable(
      {score_sum, score_code, score_meta, score_fin}
  ))
  else $error("score changed before it was taken");

  // The KV cache drops its streams in the abort cycle itself, when softmax takes nothing.
  a_value_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      value_valid && !value_ready && !abort |=> abort || value_valid && $stable(
      {value_data, value_meta}
  ))
  else $error("value half-line changed before it was taken");

  a_ovec_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      ovec_valid && !ovec_ready && !abort |=> ovec_valid && $stable(
      {ovec_head, ovec_data}
  ))
  else $error("attention output changed before it was taken");

  a_pass_last_closes_block :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      score_valid && score_meta.pass_last |-> score_meta.block_last)
  else $error("score pass_last without block_last");

  // BLOCK SIZE
  logic [4:0] block_size_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort) begin
      block_size_q <= '0;
    end else if (score_valid && score_ready) begin
      block_size_q <= (score_meta.block_last || score_meta.pass_last) ? '0 : block_size_q + 1'b1;
    end
  end

  a_block_size :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      score_valid && score_ready |-> block_size_q < 5'(BlockMax))
  else $error("score block longer than 17 entries");

  // VALUE TAGS FOLLOW SCORE TAGS
  kv_meta_t tag_q[TagDepth];
  logic [TagPtrW-1:0] tag_write_q;
  logic [TagPtrW-1:0] tag_read_q;
  kv_meta_t expected_tag;
  logic unused_tag_ok;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort) begin
      tag_write_q <= '0;
      tag_read_q  <= '0;
    end else begin
      if (score_valid && score_ready) begin
        tag_write_q <= tag_write_q + 1'b1;
      end
      if (value_valid && value_ready) begin
        tag_read_q <= tag_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (score_valid && score_ready) begin
      tag_q[tag_write_q] <= score_meta;
    end
  end

  assign expected_tag  = tag_q[tag_read_q];
  assign unused_tag_ok = expected_tag.ok;

  a_value_after_score :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      value_valid && value_ready |-> tag_read_q != tag_write_q)
  else $error("value taken before its score");

  a_value_tags :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      value_valid && value_ready |->
      value_meta.head == expected_tag.head && value_meta.slot == expected_tag.slot
      && value_meta.own == expected_tag.own && value_meta.block_last == expected_tag.block_last
      && value_meta.pass_last == expected_tag.pass_last)
  else $error("value tags differ from the score tags");

  // BUFFER AND CREDIT BOUNDS
  a_entries_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on) used_q <= UsedW'(Entries))
  else $error("score buffer over its size");

  a_records_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on) blocks_q <= (RecordW + 1)'(Records))
  else $error("more blocks in flight than records");

  // The score side has no record gate of its own, which is safe only while this holds.
  a_blocks_hold_entries :
  assert property (@(posedge clk_i) disable iff (!checks_on) blocks_q <= (RecordW + 1)'(u_score.used_q))
  else $error("a block in flight holds no entry of the score ring");

  a_credit_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on) credit_q <= CreditW'(OutDepth))
  else $error("output credits above the queue depth");

  a_out_covered :
  assert property (@(posedge clk_i) disable iff (!checks_on) out_count <= credit_q)
  else $error("output queue holds a head without a credit");

  // ARITHMETIC INVARIANTS
  a_weight_at_most_one :
  assert property (@(posedge clk_i) disable iff (!checks_on) value_take && counted |-> weight_exp <= 0)
  else $error("a counted score lies above the running maximum");

  a_den_not_negative :
  assert property (@(posedge clk_i) disable iff (!checks_on) den_write |=> !den_q[AccW-1])
  else $error("softmax denominator went negative");

  // ABORT
  a_nothing_taken_in_abort :
  assert property (@(posedge clk_i) disable iff (!checks_on) abort |-> !score_ready && !value_ready)
  else $error("softmax takes a transfer in an abort cycle");

  a_idle_means_empty :
  assert property (@(posedge clk_i) disable iff (!checks_on) idle |-> !ovec_valid)
  else $error("softmax idle with an output waiting");

  // DRAIN BOUND
  // The score ring, the block records, the value stages and the output queue are cleared by
  // the abort, whatever the length of the block in flight.
  localparam int unsigned DrainBound = 1;
  localparam int unsigned DrainW = $clog2(DrainBound + 2);

  logic drain_q;
  logic [DrainW-1:0] drain_cycles_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      drain_q <= 1'b0;
      drain_cycles_q <= '0;
    end else if (abort) begin
      drain_q <= 1'b1;
      drain_cycles_q <= DrainW'(1);
    end else if (drain_q && idle) begin
      drain_q <= 1'b0;
    end else if (drain_q && drain_cycles_q <= DrainW'(DrainBound)) begin
      drain_cycles_q <= drain_cycles_q + 1'b1;
    end
  end

  a_drain_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      drain_q && !idle |-> drain_cycles_q < DrainW'(DrainBound))
  else $error("softmax not idle within %0d cycles of an abort", DrainBound);

endmodule

bind lntl_smax lntl_smax_chk #(
    .Entries   (lntl_smax_pkg::Entries),
    .UsedW     (lntl_smax_pkg::UsedW),
    .Records   (lntl_smax_pkg::Records),
    .RecordW   (lntl_smax_pkg::RecordW),
    .OutDepth  (lntl_smax_pkg::OutDepth),
    .CreditW   (lntl_smax_pkg::CreditW),
    .WeightExpW(lntl_smax_pkg::WeightExpW)
) u_smax_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .score_valid(score.valid),
    .score_ready(score.ready),
    .score_sum  (score.sum),
    .score_code (score.code),
    .score_meta (score.meta),
    .score_fin  (score.fin),
    .value_valid(value.valid),
    .value_ready(value.ready),
    .value_data (value.data),
    .value_meta (value.meta),
    .ovec_valid (ovec.valid),
    .ovec_ready (ovec.ready),
    .ovec_head  (ovec.head),
    .ovec_data  (ovec.data),
    .abort      (abort.abort),
    .idle       (abort.idle),
    .value_take (u_weight.value_take),
    .counted    (u_weight.counted),
    .weight_exp (u_weight.weight_exp),
    .used_q     (u_score.used_q),
    .blocks_q   (u_score.blocks_q),
    .credit_q   (u_weight.credit_q),
    .out_count  (u_quotient.u_out_queue.count_q),
    .den_write  (u_sum.high_q.valid),
    .den_q      (u_sum.den_q)
);
