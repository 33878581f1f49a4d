// Unit bench top for lntl_mac: flat signals around the unit's interfaces.
module tb_mac
  import lntl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // COMMAND
    input  logic       cmd_valid,
    output logic       cmd_ready,
    input  logic       cmd_mode,
    input  logic [1:0] cmd_head,

    // OPERAND A
    input  logic              wgt_valid,
    output logic              wgt_ready,
    input  logic [SliceW-1:0] wgt_data,
    input  logic              wgt_last,
    input  logic              wgt_fin,

    // OPERAND B
    input  logic              act_valid,
    output logic              act_ready,
    input  logic [SliceW-1:0] act_data,
    input  logic              act_last,
    input  logic              act_fin,

    // KEYS
    input  logic              key_valid,
    output logic              key_ready,
    input  logic [SliceW-1:0] key_data,
    input  logic [       1:0] key_head,
    input  logic [ SlotW-1:0] key_slot,
    input  logic              key_ok,
    input  logic              key_own,
    input  logic              key_block_last,
    input  logic              key_pass_last,

    input logic [VecW-1:0] q_vec_i,

    // PROJECTION RESULTS
    output logic             proj_valid,
    input  logic             proj_ready,
    output logic [ AccW-1:0] proj_sum,
    output logic [CodeW-1:0] proj_code,
    output logic [      9:0] proj_meta,
    output logic             proj_fin,

    // SCORE RESULTS
    output logic             score_valid,
    input  logic             score_ready,
    output logic [ AccW-1:0] score_sum,
    output logic [CodeW-1:0] score_code,
    output logic [      1:0] score_head,
    output logic [SlotW-1:0] score_slot,
    output logic             score_ok,
    output logic             score_own,
    output logic             score_block_last,
    output logic             score_pass_last,
    output logic             score_fin,

    // ABORT AND STATUS
    input  logic abort_pulse,
    output logic idle,
    output logic active_o
);

  lntl_maccmd_if mac_cmd ();
  lntl_slice_if wgt ();
  lntl_slice_if act ();
  lntl_kv_if key ();
  lntl_sum_if proj ();
  lntl_sum_if score ();
  lntl_abort_if abort_if ();

  // COMMAND
  assign mac_cmd.valid = cmd_valid;
  assign mac_cmd.cmd.mode = mac_mode_e'(cmd_mode);
  assign mac_cmd.cmd.head = cmd_head;
  assign cmd_ready = mac_cmd.ready;

  // OPERANDS
  assign wgt.valid = wgt_valid;
  assign wgt.data = wgt_data;
  assign wgt.last = wgt_last;
  assign wgt.fin = wgt_fin;
  assign wgt_ready = wgt.ready;

  assign act.valid = act_valid;
  assign act.data = act_data;
  assign act.last = act_last;
  assign act.fin = act_fin;
  assign act_ready = act.ready;

  assign key.valid = key_valid;
  assign key.data = key_data;
  assign key.meta.head = key_head;
  assign key.meta.slot = key_slot;
  assign key.meta.ok = key_ok;
  assign key.meta.own = key_own;
  assign key.meta.block_last = key_block_last;
  assign key.meta.pass_last = key_pass_last;
  assign key_ready = key.ready;

  // RESULTS
  assign proj.ready = proj_ready;
  assign proj_valid = proj.valid;
  assign proj_sum = proj.sum;
  assign proj_code = proj.code;
  assign proj_meta = proj.meta;
  assign proj_fin = proj.fin;

  assign score.ready = score_ready;
  assign score_valid = score.valid;
  assign score_sum = score.sum;
  assign score_code = score.code;
  assign score_head = score.meta.head;
  assign score_slot = score.meta.slot;
  assign score_ok = score.meta.ok;
  assign score_own = score.meta.own;
  assign score_block_last = score.meta.block_last;
  assign score_pass_last = score.meta.pass_last;
  assign score_fin = score.fin;

  assign abort_if.abort = abort_pulse;
  assign idle = abort_if.idle;

  lntl_mac u_mac (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .cmd     (mac_cmd),
      .wgt     (wgt),
      .act     (act),
      .key     (key),
      .q_vec_i (q_vec_i),
      .proj    (proj),
      .score   (score),
      .abort   (abort_if),
      .active_o(active_o)
  );

endmodule
