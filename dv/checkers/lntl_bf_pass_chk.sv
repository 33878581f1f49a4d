// Assertions bound into the BF pass sequencer.
module lntl_bf_pass_chk
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // TICK AND WINDOW
    input logic tick,
    input logic pass_done,
    input logic out_push,
    input logic win_busy,
    input logic win_waiting,
    input logic clearing,

    // PER-TICK STEPS
    input logic step_req,
    input logic step_done,
    input logic rx_req,
    input logic rx_done,
    input logic check_req,
    input logic check_done,
    input logic agree_req,
    input logic agree_done,

    // SIGNAL PATH
    input logic                  mac_issue,
    input logic                  mac_resample,
    input logic                  tap_issue,
    input logic                  jbuf_read,
    input logic                  x_write,
    input logic                  store_read,
    input logic                  store_write,
    input logic                  b_write,
    input logic                  power_start,
    input logic                  z_done,
    input logic                  step_formed,
    input logic                  sample_valid,
    input logic [FrameTickW-1:0] sample_pos,
    input logic                  queue,

    // EVENTS
    input logic  concealed,
    input logic  sat_output,
    input mode_e effective_mode,
    input logic  fading
);

  localparam int unsigned AgeW = 9;
  localparam int unsigned DenStages = 10;  // cycles from b[n] to the reciprocal of the step

  // The state before the first reset is random, so checks start there. The flag alone is
  // given a start value, because it must not come up set.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic running_q;
  logic checks_on;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end
    running_q <= rst_ni;
  end

  // The checks are gated by a flop, because disable iff sees the values after the clock edge in
  // the simulator. Reset gates them as well, because Verilator takes them from before the edge.
  assign checks_on = running_q && reset_seen_q && rst_ni;

  a_known_controls :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(
      {
        tick,
        pass_done,
        out_push,
        win_busy,
        step_req,
        rx_req,
        check_req,
        agree_req,
        mac_issue,
        tap_issue,
        jbuf_read,
        store_read,
        store_write,
        b_write,
        sample_valid,
        queue
      }
  ))
  else $error("unknown pass control");

  // PASS WINDOW
  // pass_q runs from the cycle after the transfer to the pass_done, age_q counts its cycles.
  logic pass_q;
  logic [AgeW-1:0] age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pass_q <= 1'b0;
      age_q  <= '0;
    end else if (tick) begin
      pass_q <= 1'b1;
      age_q  <= AgeW'(1);
    end else begin
      if (pass_done) begin
        pass_q <= 1'b0;
      end
      if (pass_q && age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
    end
  end

  a_tick_between_passes :
  assert property (@(posedge clk_i) disable iff (!checks_on) tick |-> !pass_q && !win_waiting)
  else $error("transfer while a pass runs or a host access waits");

  a_no_tick_in_clear :
  assert property (@(posedge clk_i) disable iff (!checks_on) clearing |-> !tick && !pass_q)
  else $error("pass during the clear walk");

  a_busy :
  assert property (@(posedge clk_i) disable iff (!checks_on) win_busy == pass_q)
  else $error("busy differs from the pass window");

  a_pass_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on) pass_q |-> age_q <= AgeW'(PassBound))
  else $error("pass longer than 256 cycles from its transfer");

  a_done_in_pass :
  assert property (@(posedge clk_i) disable iff (!checks_on) pass_done |-> pass_q)
  else $error("pass_done outside a pass");

  // ONE OF EACH PER PASS
  // Each of these happens exactly once between the transfer and the pass_done.
  localparam int unsigned Once = 11;
  logic [Once-1:0] once;
  logic [Once-1:0] seen_q;

  assign once = {
    out_push,
    step_req,
    rx_req,
    check_req,
    agree_req,
    store_read,
    store_write,
    b_write,
    sample_valid,
    power_start,
    z_done
  };

  always_ff @(posedge clk_i) begin
    if (!rst_ni || tick) begin
      seen_q <= '0;
    end else begin
      seen_q <= seen_q | once;
    end
  end

  a_once :
  assert property (@(posedge clk_i) disable iff (!checks_on) (once & seen_q) == '0)
  else $error("output, request, store, b write or sample twice in one pass");

  a_all_at_done :
  assert property (@(posedge clk_i) disable iff (!checks_on) pass_done |-> (seen_q | once) == '1)
  else $error("pass ended without its output, requests, writes or step");

  a_push_with_done :
  assert property (@(posedge clk_i) disable iff (!checks_on) out_push == pass_done)
  else $error("output pushed away from the end of the pass");

  a_outside_pass :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      !pass_q |-> once == '0 && !mac_issue && !tap_issue && !jbuf_read)
  else $error("pass activity outside a pass");

  a_x_write :
  assert property (@(posedge clk_i) disable iff (!checks_on) x_write == tick)
  else $error("microphone history written away from the transfer");

  // STEP ORDER
  // Loop step, packets, silence check and agreement, each after the done of the one before.
  typedef enum logic [2:0] {
    OrderIdle,
    OrderStep,
    OrderRx,
    OrderCheck,
    OrderAgree,
    OrderDone
  } order_e;

  order_e order_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || tick) begin
      order_q <= OrderIdle;
    end else begin
      unique case (order_q)
        OrderIdle: order_q <= step_req ? (step_done ? OrderRx : OrderStep) : OrderIdle;
        OrderStep: order_q <= step_done ? OrderRx : OrderStep;
        OrderRx: order_q <= rx_done ? OrderCheck : OrderRx;
        OrderCheck: order_q <= check_done ? OrderAgree : OrderCheck;
        OrderAgree: order_q <= agree_done ? OrderDone : OrderAgree;
        default: order_q <= order_q;
      endcase
    end
  end

  a_rx_after_step :
  assert property (@(posedge clk_i) disable iff (!checks_on) rx_req |-> order_q == OrderRx)
  else $error("packets processed before the loop step was done");

  a_check_after_rx :
  assert property (@(posedge clk_i) disable iff (!checks_on) check_req |-> order_q == OrderCheck)
  else $error("silence check before the packets were done");

  a_agree_after_check :
  assert property (@(posedge clk_i) disable iff (!checks_on) agree_req |-> order_q == OrderAgree)
  else $error("agreement step before the silence check was done");

  a_read_after_steps :
  assert property (@(posedge clk_i) disable iff (!checks_on) jbuf_read |-> order_q == OrderDone)
  else $error("resampler read before the per-tick steps were done");

  a_jbuf_with_resampler :
  assert property (@(posedge clk_i) disable iff (!checks_on) jbuf_read == (mac_issue && mac_resample))
  else $error("jitter buffer read away from a resampler issue");

  // STEP TIMING
  // z must come after the reciprocal of the step is formed, and the step of the next pass is
  // formed before the pass ends.
  logic [AgeW-1:0] power_age_q;
  logic formed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || power_start) begin
      power_age_q <= '0;
    end else if (power_age_q != '1) begin
      power_age_q <= power_age_q + 1'b1;
    end
    if (!rst_ni || tick) begin
      formed_q <= 1'b0;
    end else if (step_formed) begin
      formed_q <= 1'b1;
    end
  end

  a_z_after_reciprocal :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      z_done |-> power_age_q >= AgeW'(DenStages))
  else $error("z arrived before the reciprocal of its step");

  a_step_before_end :
  assert property (@(posedge clk_i) disable iff (!checks_on) pass_done |-> formed_q || step_formed)
  else $error("pass ended before the step of the next pass was formed");

  // FRAME
  a_queue_at_frame_end :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      queue |-> pass_done && sample_pos == FrameTickW'(FrameTicks - 1))
  else $error("packet queued away from the end of a frame's last pass");

  // EVENTS
  a_concealed_in_pass :
  assert property (@(posedge clk_i) disable iff (!checks_on) concealed |-> pass_q)
  else $error("concealed tick outside a pass");

  a_sat_output_at_end :
  assert property (@(posedge clk_i) disable iff (!checks_on) sat_output |-> pass_done)
  else $error("output saturation counted away from the end of a pass");

  a_mode_legal :
  assert property (@(posedge clk_i) disable iff (!checks_on) effective_mode != ModeReserved)
  else $error("reserved effective mode");

  a_mode_held_when_idle :
  assert property (@(posedge clk_i) disable iff (!checks_on) !pass_q && !tick |=> $stable(
      effective_mode
  ) && $stable(
      fading
  ))
  else $error("effective mode or fade changed between passes");

  // COVER
  c_fade_start :
  cover property (@(posedge clk_i) disable iff (!checks_on) !fading ##1 fading);
  c_concealed :
  cover property (@(posedge clk_i) disable iff (!checks_on) concealed);
  c_queue :
  cover property (@(posedge clk_i) disable iff (!checks_on) queue);

endmodule

bind lntl_bf_pass lntl_bf_pass_chk u_pass_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tick          (tick.tick),
    .pass_done     (tick.pass_done),
    .out_push      (tick.out_push),
    .win_busy      (win.busy),
    .win_waiting   (win.waiting),
    .clearing      (tick.clearing),
    .step_req      (sync.step_req),
    .step_done     (sync.step_done),
    .rx_req        (rxproc.req),
    .rx_done       (rxproc.done),
    .check_req     (sync.check_req),
    .check_done    (sync.check_done),
    .agree_req     (agree.tick_req),
    .agree_done    (agree.tick_done),
    .mac_issue     (lane.mac_issue),
    .mac_resample  (lane.mac_resample),
    .tap_issue     (lane.tap_issue),
    .jbuf_read     (jbuf.read),
    .x_write       (hist.x_write),
    .store_read    (hist.store_read),
    .store_write   (hist.store_write),
    .b_write       (hist.b_write),
    .power_start   (b_ready_q),
    .z_done        (lane.z_done),
    .step_formed   (u_step.part_valid_q),
    .sample_valid  (txq.sample_valid),
    .sample_pos    (txq.sample_pos),
    .queue         (txq.queue),
    .concealed     (events.concealed),
    .sat_output    (events.sat_output),
    .effective_mode(events.effective_mode),
    .fading        (events.fading)
);
