// Assertions bound into the frame sequencer.
module lntl_seq_chk
  import lntl_pkg::*;
  import lntl_ctl_pkg::*;
#(
    parameter int unsigned KvDrainBound = 10 + 5 * 8 + 72 * Layers * WindowPages,
    parameter int unsigned BeginBound = Layers * (WindowPages + 3) + 2,
    parameter int unsigned AbortBound = KvDrainBound  // cycles from abort until every unit is idle
) (
    input logic clk_i,
    input logic rst_ni,

    // DISPATCH
    input logic frame_valid,
    input logic frame_ready,
    input logic slot_free,

    // COMMANDS
    input logic      wgt_valid,
    input logic      wgt_ready,
    input wcmd_t     wgt_cmd,
    input logic      mac_valid,
    input logic      mac_ready,
    input mac_cmd_t  mac_cmd,
    input logic      kv_valid,
    input logic      kv_ready,
    input kv_cmd_t   kv_cmd,
    input logic      post_valid,
    input logic      post_ready,
    input post_cmd_t post_cmd,

    // FRAME END AND ABORT
    input logic handoff,
    input logic abort,
    input logic all_idle,

    // EVENTS
    input logic     log_valid,
    input logic     log_ready,
    input err_rec_t log_rec,

    // INTERNAL
    input logic network,
    input logic aborted,
    input logic draining,
    input logic expired,
    input logic end_fire,
    input logic running
);

  // FRAME MODEL
  logic in_flight_q;
  logic aborted_seen_q;
  logic [1:0] begins_q;
  logic [1:0] ends_q;
  logic [$clog2(AbortBound+1)-1:0] drain_cycles_q;
  logic dispatch;
  logic kv_fire;
  logic kv_end;

  assign dispatch = frame_valid && frame_ready;
  assign kv_fire  = kv_valid && kv_ready;
  assign kv_end   = kv_fire && (kv_cmd.op == KvCommit || kv_cmd.op == KvSkip);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_flight_q <= 1'b0;
      aborted_seen_q <= 1'b0;
      begins_q <= '0;
      ends_q <= '0;
      drain_cycles_q <= '0;
    end else begin
      if (dispatch) begin
        in_flight_q <= 1'b1;
        aborted_seen_q <= 1'b0;
        begins_q <= '0;
        ends_q <= '0;
      end else begin
        if (handoff) begin
          in_flight_q <= 1'b0;
        end
        if (abort) begin
          aborted_seen_q <= 1'b1;
        end
        if (kv_fire && kv_cmd.op == KvBegin) begin
          begins_q <= begins_q + 1'b1;
        end
        if (kv_end) begin
          ends_q <= ends_q + 1'b1;
        end
      end
      drain_cycles_q <= draining ? drain_cycles_q + 1'b1 : '0;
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
  a_quiet_after_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !wgt_valid && !mac_valid && !kv_valid &&
      !post_valid && !handoff && !abort)
  else $error("command or frame end right after reset");

  a_known_controls :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(
      {frame_ready, wgt_valid, mac_valid, kv_valid, post_valid, handoff, abort, log_valid}
  ))
  else $error("unknown control output");

  // HANDSHAKES
  // Commands are withdrawn in the cycle after the abort pulse. The KV command is
  // withdrawn in the abort cycle itself.
  a_wgt_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      wgt_valid && !wgt_ready && !abort |=> wgt_valid && $stable(
      wgt_cmd
  ))
  else $error("weight command changed before it was accepted");

  a_mac_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      mac_valid && !mac_ready && !abort |=> mac_valid && $stable(
      mac_cmd
  ))
  else $error("MAC command changed before it was accepted");

  a_kv_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      kv_valid && !kv_ready |=> (kv_valid && $stable(
      kv_cmd
  )) || abort)
  else $error("KV command changed before it was accepted");

  a_no_kv_in_abort :
  assert property (@(posedge clk_i) disable iff (!checks_on) abort |-> !kv_valid)
  else $error("KV command offered in the abort cycle");

  a_post_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      post_valid && !post_ready && !abort |=> post_valid && $stable(
      post_cmd
  ))
  else $error("post command changed before it was accepted");

  a_log_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      log_valid && !log_ready |=> log_valid && $stable(
      log_rec
  ))
  else $error("log record changed while waiting");

  a_log_kind :
  assert property (@(posedge clk_i) disable iff (!checks_on) log_valid |-> log_rec.kind == EvDeadline)
  else $error("sequencer logged another unit's event");

  // ONE MASK PER FRAME
  a_dispatch_with_slot :
  assert property (@(posedge clk_i) disable iff (!checks_on) dispatch |-> slot_free && !in_flight_q)
  else $error("frame dispatched without a free mask slot or with a frame in flight");

  a_handoff_in_frame :
  assert property (@(posedge clk_i) disable iff (!checks_on) handoff |-> in_flight_q)
  else $error("mask handed over with no frame in flight");

  a_commands_in_frame :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      wgt_valid || mac_valid || kv_valid || post_valid |-> in_flight_q)
  else $error("command outside a frame");

  // KV FRAME TRANSACTIONS
  a_begin_first :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      kv_fire && kv_cmd.op == KvBegin |-> begins_q == '0 && ends_q == '0)
  else $error("second begin in a frame");

  a_pass_after_begin :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      kv_fire && kv_cmd.op == KvPass |-> begins_q == 2'd1 && ends_q == '0 && !aborted_seen_q)
  else $error("pass outside the frame's begin and end");

  a_end_after_begin :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      kv_end |-> begins_q == 2'd1 && ends_q == '0)
  else $error("commit or skip without a begin, or a second one");

  a_no_commit_after_abort :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      kv_valid && kv_cmd.op == KvCommit |-> !aborted_seen_q && !abort)
  else $error("commit requested after an abort in the same frame");

  a_commit_with_handoff :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      kv_fire && kv_cmd.op == KvCommit |-> handoff)
  else $error("commit without the mask handoff in the same cycle");

  a_end_count :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      handoff |-> begins_q == 2'd1 && (ends_q == 2'd1 || kv_end))
  else $error("frame ended without exactly one begin and one commit or skip");

  a_network_commits :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      handoff && network && !aborted_seen_q |-> kv_fire && kv_cmd.op == KvCommit)
  else $error("network frame ended without a commit");

  // ABORT
  a_abort_in_network_frame :
  assert property (@(posedge clk_i) disable iff (!checks_on) abort |-> in_flight_q && network)
  else $error("abort outside a network frame");

  a_single_abort :
  assert property (@(posedge clk_i) disable iff (!checks_on) abort |-> !aborted_seen_q)
  else $error("second abort in a frame");

  a_fallback_after_abort :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      post_valid && post_cmd.op == PostMask && aborted_seen_q |-> post_cmd.fallback)
  else $error("network mask requested after an abort");

  a_skip_after_abort :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      kv_valid && aborted |-> kv_cmd.op == KvSkip || (kv_cmd.op == KvBegin && begins_q == '0))
  else $error("KV command other than a skip or a first begin in the tail of an aborted frame");

  // COVER
  c_abort :
  cover property (@(posedge clk_i) disable iff (!checks_on) abort);
  c_abort_before_begin :
  cover property (@(posedge clk_i) disable iff (!checks_on) abort && begins_q == '0);
  c_late_begin :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      kv_fire && kv_cmd.op == KvBegin && aborted_seen_q);
  c_commit_wins :
  cover property (@(posedge clk_i) disable iff (!checks_on) running && expired && end_fire && network);
  c_drain_wait :
  cover property (@(posedge clk_i) disable iff (!checks_on) draining && !all_idle);
  c_fallback_frame :
  cover property (@(posedge clk_i) disable iff (!checks_on) handoff && !network);

  // DRAIN BOUND
  // The abort reaches the MAC, softmax, post, the weight store and the KV cache in one cycle,
  // and none of them waits on another to drain, so the wait is the longest unit bound (the KV
  // cache) rather than their sum. The others drain in one cycle. The fallback path adds the
  // late begin, when the cache had not taken it, and the mask command.
  localparam int unsigned FallbackBound = BeginBound + 1;
  localparam int unsigned TailBound = AbortBound + FallbackBound;
  localparam int unsigned TailW = $clog2(TailBound + 2);

  a_abort_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on) 32'(drain_cycles_q) < AbortBound)
  else $error("units not idle within %0d cycles of the abort", AbortBound);

  logic tail_q;
  logic [TailW-1:0] tail_cycles_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tail_q <= 1'b0;
      tail_cycles_q <= '0;
    end else if (abort) begin
      tail_q <= 1'b1;
      tail_cycles_q <= TailW'(1);
    end else if (tail_q && handoff) begin
      tail_q <= 1'b0;
    end else if (tail_q && tail_cycles_q <= TailW'(TailBound)) begin
      tail_cycles_q <= tail_cycles_q + 1'b1;
    end
  end

  a_abort_to_handoff :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      tail_q && !handoff |-> tail_cycles_q < TailW'(TailBound))
  else $error("aborted frame not handed over within %0d cycles of the abort", TailBound);

  c_long_drain :
  cover property (@(posedge clk_i) disable iff (!checks_on) draining && 32'(drain_cycles_q) >= 32'd64);

endmodule

bind lntl_seq lntl_seq_chk u_seq_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .frame_valid(frame.valid),
    .frame_ready(frame.ready),
    .slot_free  (post_ctl.slot_free),
    .wgt_valid  (wgt_cmd.valid),
    .wgt_ready  (wgt_cmd.ready),
    .wgt_cmd    (wgt_cmd.cmd),
    .mac_valid  (mac_cmd.valid),
    .mac_ready  (mac_cmd.ready),
    .mac_cmd    (mac_cmd.cmd),
    .kv_valid   (kv_cmd.valid),
    .kv_ready   (kv_cmd.ready),
    .kv_cmd     (kv_cmd.cmd),
    .post_valid (post_ctl.cmd_valid),
    .post_ready (post_ctl.cmd_ready),
    .post_cmd   (post_ctl.cmd),
    .handoff    (post_ctl.handoff),
    .abort      (post_ctl.frame_abort),
    .all_idle   (all_idle),
    .log_valid  (events.log_valid),
    .log_ready  (events.log_ready),
    .log_rec    (events.log_rec),
    .network    (network_q),
    .aborted    (aborted_q),
    .draining   (state_q == SeqDrain),
    .expired    (expired),
    .end_fire   (end_fire),
    .running    (running)
);
