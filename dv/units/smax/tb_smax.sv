// Unit bench top for lntl_smax: flat signals around the unit's interfaces.
module tb_smax
  import lntl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // SCORES
    input  logic             score_valid,
    output logic             score_ready,
    input  logic [ AccW-1:0] score_sum,
    input  logic [CodeW-1:0] score_code,
    input  logic [      1:0] score_head,
    input  logic [SlotW-1:0] score_slot,
    input  logic             score_ok,
    input  logic             score_own,
    input  logic             score_block_last,
    input  logic             score_pass_last,
    input  logic             score_fin,

    // VALUES
    input  logic              value_valid,
    output logic              value_ready,
    input  logic [SliceW-1:0] value_data,
    input  logic [       1:0] value_head,
    input  logic [ SlotW-1:0] value_slot,
    input  logic              value_ok,
    input  logic              value_own,
    input  logic              value_block_last,
    input  logic              value_pass_last,

    // ATTENTION OUTPUT
    output logic              ovec_valid,
    input  logic              ovec_ready,
    output logic [       1:0] ovec_head,
    output logic [SliceW-1:0] ovec_data,

    // ABORT AND STATUS
    input  logic abort_pulse,
    output logic idle
);

  lntl_sum_if score ();
  lntl_kv_if value ();
  lntl_ovec_if ovec ();
  lntl_abort_if abort_if ();

  // SCORES
  assign score.valid = score_valid;
  assign score.sum = score_sum;
  assign score.code = score_code;
  assign score.meta.head = score_head;
  assign score.meta.slot = score_slot;
  assign score.meta.ok = score_ok;
  assign score.meta.own = score_own;
  assign score.meta.block_last = score_block_last;
  assign score.meta.pass_last = score_pass_last;
  assign score.fin = score_fin;
  assign score_ready = score.ready;

  // VALUES
  assign value.valid = value_valid;
  assign value.data = value_data;
  assign value.meta.head = value_head;
  assign value.meta.slot = value_slot;
  assign value.meta.ok = value_ok;
  assign value.meta.own = value_own;
  assign value.meta.block_last = value_block_last;
  assign value.meta.pass_last = value_pass_last;
  assign value_ready = value.ready;

  // OUTPUT
  assign ovec.ready = ovec_ready;
  assign ovec_valid = ovec.valid;
  assign ovec_head = ovec.head;
  assign ovec_data = ovec.data;

  assign abort_if.abort = abort_pulse;
  assign idle = abort_if.idle;

  lntl_smax u_smax (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .score (score),
      .value (value),
      .ovec  (ovec),
      .abort (abort_if)
  );

endmodule
