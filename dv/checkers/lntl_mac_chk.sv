// Assertions bound into the dot-product unit.
module lntl_mac_chk
  import lntl_pkg::*;
#(
    parameter int unsigned QueueDepth = 16,
    parameter int unsigned CreditW = 5
) (
    input logic clk_i,
    input logic rst_ni,

    // COMMANDS AND OPERANDS
    input logic     cmd_valid,
    input logic     cmd_ready,
    input mac_cmd_t cmd_cmd,
    input logic     wgt_valid,
    input logic     wgt_ready,
    input slice_t   wgt_data,
    input logic     wgt_last,
    input logic     wgt_fin,
    input logic     act_valid,
    input logic     act_ready,
    input slice_t   act_data,
    input logic     act_last,
    input logic     act_fin,
    input logic     key_valid,
    input logic     key_ready,
    input slice_t   key_data,
    input kv_meta_t key_meta,

    // RESULTS
    input logic     proj_valid,
    input logic     proj_ready,
    input acc_t     proj_sum,
    input lns8_t    proj_code,
    input kv_meta_t proj_meta,
    input logic     proj_fin,
    input logic     score_valid,
    input logic     score_ready,
    input acc_t     score_sum,
    input lns8_t    score_code,
    input kv_meta_t score_meta,
    input logic     score_fin,

    // ABORT
    input logic abort,
    input logic idle,
    input logic active_o,

    // INTERNAL
    input logic               cmd_live_q,
    input logic               take,
    input logic [CreditW-1:0] proj_credit_q,
    input logic [CreditW-1:0] score_credit_q,
    input logic [CreditW-1:0] proj_count,
    input logic [CreditW-1:0] score_count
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

  // RESET
  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !cmd_ready && !wgt_ready && !act_ready && !key_ready)
  else $error("MAC takes a transfer in reset");

  a_no_valid_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !proj_valid && !score_valid)
  else $error("MAC offers a result in reset");

  a_known_outputs :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(
      {cmd_ready, wgt_ready, act_ready, key_ready, proj_valid, score_valid, idle, active_o}
  ))
  else $error("unknown MAC control output");

  // SOURCES HOLD THEIR OFFER
  // These check the units that feed the MAC; an abort may withdraw an offer.
  a_cmd_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      cmd_valid && !cmd_ready && !abort |=> cmd_valid && $stable(
      cmd_cmd
  ))
  else $error("MAC command changed before it was taken");

  a_wgt_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      wgt_valid && !wgt_ready && !abort |=> wgt_valid && $stable(
      {wgt_data, wgt_last, wgt_fin}
  ))
  else $error("weight slice changed before it was taken");

  a_act_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      act_valid && !act_ready && !abort |=> act_valid && $stable(
      {act_data, act_last, act_fin}
  ))
  else $error("activation slice changed before it was taken");

  // The KV cache drops its streams in the abort cycle itself, when the MAC takes nothing.
  a_key_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      key_valid && !key_ready && !abort |=> abort || key_valid && $stable(
      {key_data, key_meta}
  ))
  else $error("key half-line changed before it was taken");

  a_fin_is_last :
  assert property (@(posedge clk_i) disable iff (!checks_on) act_valid && act_fin |-> act_last)
  else $error("activation fin without last");

  // RESULTS HOLD THEIR OFFER
  a_proj_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      proj_valid && !proj_ready && !abort |=>
      proj_valid && $stable(
      {proj_sum, proj_code, proj_meta, proj_fin}
  ))
  else $error("projection result changed before it was taken");

  a_score_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      score_valid && !score_ready && !abort |=>
      score_valid && $stable(
      {score_sum, score_code, score_meta, score_fin}
  ))
  else $error("score changed before it was taken");

  // CREDITS
  a_proj_credit_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on) proj_credit_q <= CreditW'(QueueDepth))
  else $error("projection credits above the queue depth");

  a_score_credit_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on) score_credit_q <= CreditW'(QueueDepth))
  else $error("score credits above the queue depth");

  a_proj_queue_covered :
  assert property (@(posedge clk_i) disable iff (!checks_on) proj_count <= proj_credit_q)
  else $error("projection queue holds a result without a credit");

  a_score_queue_covered :
  assert property (@(posedge clk_i) disable iff (!checks_on) score_count <= score_credit_q)
  else $error("score queue holds a result without a credit");

  // ACTIVITY AND ABORT
  a_active_is_take :
  assert property (@(posedge clk_i) disable iff (!checks_on) active_o == take)
  else $error("active_o differs from an operand pair entering");

  a_take_needs_command :
  assert property (@(posedge clk_i) disable iff (!checks_on) take |-> cmd_live_q)
  else $error("operand pair taken without a command");

  a_nothing_taken_in_abort :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      abort |-> !cmd_ready && !wgt_ready && !act_ready && !key_ready)
  else $error("MAC takes a transfer in an abort cycle");

  a_idle_means_empty :
  assert property (@(posedge clk_i) disable iff (!checks_on) idle |-> !proj_valid && !score_valid)
  else $error("MAC idle with a result waiting");

  // DRAIN BOUND
  // Every stage valid, both result queues and the credit counters are cleared by the abort.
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
  else $error("MAC not idle within %0d cycles of an abort", DrainBound);

endmodule

bind lntl_mac lntl_mac_chk #(
    .QueueDepth(QueueDepth),
    .CreditW   (CreditW)
) u_mac_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cmd_valid     (cmd.valid),
    .cmd_ready     (cmd.ready),
    .cmd_cmd       (cmd.cmd),
    .wgt_valid     (wgt.valid),
    .wgt_ready     (wgt.ready),
    .wgt_data      (wgt.data),
    .wgt_last      (wgt.last),
    .wgt_fin       (wgt.fin),
    .act_valid     (act.valid),
    .act_ready     (act.ready),
    .act_data      (act.data),
    .act_last      (act.last),
    .act_fin       (act.fin),
    .key_valid     (key.valid),
    .key_ready     (key.ready),
    .key_data      (key.data),
    .key_meta      (key.meta),
    .proj_valid    (proj.valid),
    .proj_ready    (proj.ready),
    .proj_sum      (proj.sum),
    .proj_code     (proj.code),
    .proj_meta     (proj.meta),
    .proj_fin      (proj.fin),
    .score_valid   (score.valid),
    .score_ready   (score.ready),
    .score_sum     (score.sum),
    .score_code    (score.code),
    .score_meta    (score.meta),
    .score_fin     (score.fin),
    .abort         (abort.abort),
    .idle          (abort.idle),
    .active_o      (active_o),
    .cmd_live_q    (cmd_live_q),
    .take          (take),
    .proj_credit_q (proj_credit_q),
    .score_credit_q(score_credit_q),
    .proj_count    (u_proj_queue.count_q),
    .score_count   (u_score_queue.count_q)
);
