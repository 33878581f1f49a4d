// Assertions bound into the post unit.
module lntl_post_chk
  import lntl_pkg::*;
  import lntl_ctl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CONTROL
    input logic       reserve,
    input seq_t       reserve_seq,
    input logic       slot_free,
    input logic       cmd_valid,
    input logic       cmd_ready,
    input post_cmd_t  cmd,
    input post_done_t done,
    input logic       handoff,
    input logic       abort,

    // OPERANDS AND RESULTS
    input logic act_valid,
    input logic act_ready,
    input slice_t act_data,
    input logic act_last,
    input logic act_fin,
    input logic proj_valid,
    input logic proj_ready,
    input logic gain_valid,
    input logic gain_ready,
    input logic kvwr_valid,
    input logic kvwr_ready,
    input logic [1:0] kvwr_layer,
    input vec_t kvwr_key,
    input vec_t kvwr_value,

    // MASK STREAM
    input slice_t          m_axis_tdata,
    input logic   [SeqW:0] m_axis_tuser,
    input logic            m_axis_tlast,
    input logic            m_axis_tvalid,
    input logic            m_axis_tready,

    // INTERNAL
    input logic [1:0] act_count,
    input logic [2:0] dest_count,

    // MASK SLOTS
    input logic [1:0] slot_state_0,
    input logic [1:0] slot_state_1,
    input logic       slot_write_ptr,
    input logic       slot_reserved,

    // DRAIN
    input logic       idle
);

  // SLOT MODEL
  // Reserved frames in order, oldest at the read pointer; a frame leaves with its last beat.
  seq_t order_q[2];
  logic read_q;
  logic write_q;
  logic [1:0] used_q;
  logic open_q;  // reserved slot not yet handed over
  logic staged_q;  // mask written into the open slot
  logic [1:0] beat_q;
  logic frame_out;

  assign frame_out = m_axis_tvalid && m_axis_tready && m_axis_tlast;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_q   <= 1'b0;
      write_q  <= 1'b0;
      used_q   <= '0;
      open_q   <= 1'b0;
      staged_q <= 1'b0;
      beat_q   <= '0;
    end else begin
      used_q <= used_q + 2'(reserve) - 2'(frame_out);
      if (reserve) begin
        order_q[write_q] <= reserve_seq;
        write_q <= !write_q;
        open_q <= 1'b1;
        staged_q <= 1'b0;
      end
      if (cmd_valid && cmd_ready && cmd.op == PostMask) begin
        staged_q <= 1'b1;
      end
      if (abort) begin
        staged_q <= 1'b0;
      end
      if (handoff) begin
        open_q <= 1'b0;
      end
      if (frame_out) begin
        read_q <= !read_q;
      end
      if (m_axis_tvalid && m_axis_tready) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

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
  a_no_valid_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !m_axis_tvalid)
  else $error("mask TVALID high in reset");

  a_known_controls :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(
      {m_axis_tvalid, slot_free, cmd_ready, done, act_valid, kvwr_valid, gain_ready}
  ))
  else $error("unknown control output");

  // SLOTS
  a_slots_within_two :
  assert property (@(posedge clk_i) disable iff (!checks_on) used_q <= 2'd2)
  else $error("more than two mask slots in use");

  a_reserve_free_slot :
  assert property (@(posedge clk_i) disable iff (!checks_on) reserve |-> slot_free && used_q < 2'd2)
  else $error("slot reserved with none free");

  a_free_matches :
  assert property (@(posedge clk_i) disable iff (!checks_on) slot_free == (used_q < 2'd2))
  else $error("slot_free disagrees with the slots in use");

  a_one_open_frame :
  assert property (@(posedge clk_i) disable iff (!checks_on) reserve |-> !open_q)
  else $error("second slot reserved before the first was handed over");

  a_mask_code_range :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      cmd_valid && cmd.op == PostMask |-> cmd.fallback || (cmd.fade >= 4'd1 && cmd.fade <= FadeFull))
  else $error("network mask with a fade index outside 1 to 8");

  // The mask unit takes the fade reach from the cycle before the command.
  a_fade_settled :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      cmd_valid && cmd_ready && cmd.op == PostMask && !cmd.fallback |-> $stable(cmd.fade))
  else $error("fade index changed in the cycle of a network mask command");

  a_act_rows :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      cmd_valid && cmd.op == PostAct |-> cmd.last_row == 7'd63 ||
      (cmd.last_row == 7'd127 && cmd.vec == VecH))
  else $error("operand command with a row count other than 64, or 128 of h");

  a_known_command :
  assert property (@(posedge clk_i) disable iff (!checks_on) cmd_valid |-> !$isunknown(cmd))
  else $error("post command with unknown fields");

  a_handoff_staged :
  assert property (@(posedge clk_i) disable iff (!checks_on) handoff |-> open_q && staged_q)
  else $error("handoff without a mask written into the reserved slot");

  // MASK STREAM
  a_mask_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ))
  else $error("mask beat changed before TREADY");

  a_mask_tlast :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      m_axis_tvalid |-> m_axis_tlast == (beat_q == 2'd3))
  else $error("TLAST not on the fourth beat");

  a_mask_in_order :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      m_axis_tvalid |-> used_q != '0 && m_axis_tuser[SeqW-1:0] == order_q[read_q])
  else $error("mask out of order or for no reserved frame");

  a_mask_handed_over :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      open_q && used_q == 2'd1 |-> !m_axis_tvalid)
  else $error("mask sent before its handoff");

  // OPERAND STREAM AND OWN KEY
  a_act_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      act_valid && !act_ready && !abort |=> (act_valid && $stable(
      act_data
  ) && $stable(
      act_last
  ) && $stable(
      act_fin
  )) || abort)
  else $error("operand slice changed before it was accepted");

  a_fin_is_last :
  assert property (@(posedge clk_i) disable iff (!checks_on) act_valid && act_fin |-> act_last)
  else $error("command end in the middle of a row");

  a_kvwr_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      kvwr_valid && !kvwr_ready && !abort |=> (kvwr_valid && $stable(
      kvwr_layer
  ) && $stable(
      kvwr_key
  ) && $stable(
      kvwr_value
  )) || abort)
  else $error("own key and value changed before they were accepted");

  a_results_taken :
  assert property (@(posedge clk_i) disable iff (!checks_on) proj_valid |-> proj_ready)
  else $error("projection result stalled");

  // COMMAND QUEUES
  logic aborted_q;  // an abort since the last reservation

  always_ff @(posedge clk_i) begin
    if (!rst_ni || reserve) begin
      aborted_q <= 1'b0;
    end else if (abort) begin
      aborted_q <= 1'b1;
    end
  end

  a_act_queue :
  assert property (@(posedge clk_i) disable iff (!checks_on) act_count <= 2'd2)
  else $error("operand command queue over its depth");

  a_dest_queue :
  assert property (@(posedge clk_i) disable iff (!checks_on) dest_count <= 3'd4)
  else $error("destination queue over its depth");

  a_result_has_dest :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      proj_valid |-> dest_count != '0 || aborted_q || abort)
  else $error("projection result with no destination queued");

  a_act_queued :
  assert property (@(posedge clk_i) disable iff (!checks_on) act_valid |-> act_count != '0)
  else $error("operand slice with no command queued");

  // MASK ORDER
  // Each reserved frame leaves once, oldest first, with the fallback flag of its last mask command.
  localparam logic [1:0] SlotFull = 2'd2;  // slot state encoding of the mask unit

  logic [1:0] full_q;
  logic [1:0] fallback_q;
  logic fallback_staged_q;
  logic mask_start;
  logic slot_write_full;

  assign mask_start = cmd_valid && cmd_ready && cmd.op == PostMask;
  assign slot_write_full =
      (reserve && (slot_write_ptr ? slot_state_1 : slot_state_0) == SlotFull) ||
      (mask_start && (slot_reserved ? slot_state_1 : slot_state_0) == SlotFull);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      full_q <= '0;
      fallback_q <= '0;
      fallback_staged_q <= 1'b0;
    end else begin
      if (mask_start) begin
        fallback_staged_q <= cmd.fallback;
      end
      if (handoff) begin
        full_q[!write_q] <= 1'b1;
        fallback_q[!write_q] <= fallback_staged_q;
      end
      if (frame_out) begin
        full_q[read_q] <= 1'b0;
      end
    end
  end

  a_mask_start_open :
  assert property (@(posedge clk_i) disable iff (!checks_on) mask_start |-> open_q && !reserve && !handoff)
  else $error("mask command outside the reserved frame");

  a_slot_not_overwritten :
  assert property (@(posedge clk_i) disable iff (!checks_on) !slot_write_full)
  else $error("a full mask slot was written");

  a_mask_fallback_flag :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      m_axis_tvalid |-> full_q[read_q] && m_axis_tuser[SeqW] == fallback_q[read_q])
  else $error("mask sent with another frame's fallback flag or before its handoff");

  a_mask_offered :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      used_q != '0 && full_q[read_q] |-> m_axis_tvalid)
  else $error("a handed-over mask is held back");

  // COVER
  c_dest_queue_full :
  cover property (@(posedge clk_i) disable iff (!checks_on) dest_count == 3'd4);
  c_act_queue_full :
  cover property (@(posedge clk_i) disable iff (!checks_on) act_count == 2'd2);
  c_mask_stall :
  cover property (@(posedge clk_i) disable iff (!checks_on) m_axis_tvalid && !m_axis_tready);
  c_both_slots :
  cover property (@(posedge clk_i) disable iff (!checks_on) used_q == 2'd2);
  c_reserve_while_sending :
  cover property (@(posedge clk_i) disable iff (!checks_on) reserve && m_axis_tvalid);
  c_gain_stall :
  cover property (@(posedge clk_i) disable iff (!checks_on) gain_valid && !gain_ready);

  // DRAIN BOUND
  // The operand and destination queues, the norm and residual pipelines, the own key buffer and
  // the completion flags are cleared by the abort. The mask slots are not part of idle: the slot
  // of the frame was reserved at dispatch, and the fallback mask is taken at once, so a stalled
  // mask output never holds an abort.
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
  else $error("post not idle within %0d cycles of an abort", DrainBound);

  a_abort_slot_reserved :
  assert property (@(posedge clk_i) disable iff (!checks_on) abort |-> open_q && used_q != '0)
  else $error("abort without a reserved mask slot for the frame");

  a_mask_taken_at_once :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      cmd_valid && cmd.op == PostMask |-> cmd_ready)
  else $error("mask command held back");

  c_abort_mask_stalled :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      abort && m_axis_tvalid && !m_axis_tready);
  c_drain_both_slots :
  cover property (@(posedge clk_i) disable iff (!checks_on) drain_q && used_q == 2'd2);

endmodule

bind lntl_post lntl_post_chk u_post_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .reserve       (ctl.reserve),
    .reserve_seq   (ctl.seq),
    .slot_free     (ctl.slot_free),
    .cmd_valid     (ctl.cmd_valid),
    .cmd_ready     (ctl.cmd_ready),
    .cmd           (ctl.cmd),
    .done          (ctl.done),
    .handoff       (ctl.handoff),
    .abort         (ctl.frame_abort),
    .act_valid     (act.valid),
    .act_ready     (act.ready),
    .act_data      (act.data),
    .act_last      (act.last),
    .act_fin       (act.fin),
    .proj_valid    (proj.valid),
    .proj_ready    (proj.ready),
    .gain_valid    (gain.valid),
    .gain_ready    (gain.ready),
    .kvwr_valid    (kvwr.valid),
    .kvwr_ready    (kvwr.ready),
    .kvwr_layer    (kvwr.layer),
    .kvwr_key      (kvwr.key),
    .kvwr_value    (kvwr.value),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tuser  (m_axis_tuser),
    .m_axis_tlast  (m_axis_tlast),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .act_count     (act_count_q),
    .dest_count    (dest_count_q),
    .slot_state_0  (u_mask.slot_state_q[0]),
    .slot_state_1  (u_mask.slot_state_q[1]),
    .slot_write_ptr(u_mask.write_ptr_q),
    .slot_reserved (u_mask.reserved_q),
    .idle          (ctl.idle)
);
