// Assertions bound into the BF stream unit.
module lntl_bf_io_chk
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // STREAMS
    input logic [2*SampleW-1:0] mic_tdata,
    input logic                 mic_tvalid,
    input logic                 mic_tready,
    input logic [  SampleW-1:0] out_tdata,
    input logic                 out_tvalid,
    input logic                 out_tready,

    // UNIT LINKS
    input logic                     tick,
    input tick_t                    index,
    input tick_t                    next_index,
    input sample_t                  x_front,
    input sample_t                  x_rear,
    input time_t                    now,
    input logic                     clearing,
    input logic    [ StorePtrW-1:0] clear_slot,
    input logic                     pass_done,
    input logic                     out_push,
    input sample_t                  out_sample,
    input logic                     waiting,
    input logic                     busy,
    input logic                     tick_count_write,
    input tick_t                    tick_count_data,
    input logic    [RecipTickW-1:0] tick_recip,
    input logic                     event_tick
);

  localparam int unsigned PendingW = 4;
  localparam int unsigned ShadowDepth = 8;
  localparam int unsigned ShadowPtrW = 3;
  localparam int unsigned WalkW = 10;
  localparam logic [CycleCountW-1:0] CycleMax = '1;
  localparam int unsigned ProductW = CycleCountW + RecipTickW;
  localparam int unsigned UpperW = ProductW / 2;
  localparam logic [FracW-1:0] FracMax = '1;

  // The state before the first reset is random, so checks start there. The flag alone is
  // given a start value, because it must not come up set.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic running_q;
  logic checks_on;
  logic past_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end
    running_q <= rst_ni;
    past_valid_q <= checks_on && rst_ni;
  end

  // The checks are gated by a flop, because disable iff sees the values after the clock edge in
  // the simulator. Reset gates them as well, because Verilator takes them from before the edge.
  assign checks_on = running_q && reset_seen_q && rst_ni;

  // Reset from its second cycle, as the first still shows the state from before it, then the
  // clear walk.
  logic quiet;
  assign quiet = reset_seen_q && (!rst_ni && !running_q || rst_ni && clearing);

  logic mic_handshake;
  logic out_handshake;

  assign mic_handshake = mic_tvalid && mic_tready;
  assign out_handshake = out_tvalid && out_tready;

  // RESET AND CLEAR WALK
  logic [WalkW-1:0] walk_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      walk_q <= '0;
    end else if (walk_q != WalkW'(ClearCycles)) begin
      walk_q <= walk_q + 1'b1;
    end
  end

  a_no_ready_in_reset :
  assert property (@(posedge clk_i) quiet |-> !mic_tready && !out_tvalid && !tick)
  else $error("s_axis_mic ready, m_axis_out valid or a tick in reset or during the clear walk");

  a_walk_length :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      clearing == (walk_q != WalkW'(ClearCycles)))
  else $error("clear walk not exactly 256 cycles after reset");

  a_walk_order :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      clearing |-> clear_slot == walk_q[StorePtrW-1:0])
  else $error("clear walk out of order");

  a_known_controls :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(
      {mic_tready, out_tvalid, tick, clearing}
  ))
  else $error("unknown stream control");

  // OUTPUT HOLDS ITS OFFER
  logic out_held_q;
  logic [SampleW-1:0] out_tdata_q;

  always_ff @(posedge clk_i) begin
    out_held_q  <= out_tvalid && !out_tready;
    out_tdata_q <= out_tdata;
  end

  a_out_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && out_held_q |-> out_tvalid && out_tdata == out_tdata_q)
  else $error("m_axis_out dropped or changed a beat before TREADY");

  // ADMISSION AND ONE TICK PER PASS
  logic pass_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pass_q <= 1'b0;
    end else if (mic_handshake) begin
      pass_q <= 1'b1;
    end else if (pass_done) begin
      pass_q <= 1'b0;
    end
  end

  a_tick_is_handshake :
  assert property (@(posedge clk_i) disable iff (!checks_on) tick == mic_handshake && event_tick == tick)
  else $error("tick.tick differs from the s_axis_mic handshake");

  a_one_tick_per_pass :
  assert property (@(posedge clk_i) disable iff (!checks_on) pass_q |-> !mic_tready)
  else $error("s_axis_mic ready while a pass runs");

  a_ready_needs_window :
  assert property (@(posedge clk_i) disable iff (!checks_on) mic_tready |-> !waiting && !busy)
  else $error("s_axis_mic ready while a host access waits or the pass reports busy");

  a_done_in_pass :
  assert property (@(posedge clk_i) disable iff (!checks_on) pass_done |-> pass_q)
  else $error("pass_done without a pass");

  a_tick_data :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      tick |-> {x_rear, x_front} == mic_tdata)
  else $error("tick samples differ from the microphone transfer");

  // ONE OUTPUT PUSH PER PASS
  logic pushed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || mic_handshake) begin
      pushed_q <= 1'b0;
    end else if (out_push) begin
      pushed_q <= 1'b1;
    end
  end

  a_push_in_pass :
  assert property (@(posedge clk_i) disable iff (!checks_on) out_push |-> pass_q && !pushed_q)
  else $error("output push outside a pass or twice in one pass");

  a_done_after_push :
  assert property (@(posedge clk_i) disable iff (!checks_on) pass_done |-> pushed_q || out_push)
  else $error("pass ended without its output push");

  // TICK COUNT
  tick_t next_index_q;
  logic  tick_q;
  logic  write_q;
  tick_t write_data_q;

  always_ff @(posedge clk_i) begin
    next_index_q <= next_index;
    tick_q <= tick;
    write_q <= tick_count_write;
    write_data_q <= tick_count_data;
  end

  a_index_is_count :
  assert property (@(posedge clk_i) disable iff (!checks_on) index == next_index)
  else $error("tick.index differs from TICK_COUNT");

  a_count_step :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q |-> next_index == (write_q ? write_data_q :
                                      tick_q ? next_index_q + 1'b1 : next_index_q))
  else $error("TICK_COUNT did not follow the transfers and host writes");

  // LOCAL TIME
  // The fraction is formed again with a plain multiply, from the cycle count and the TICK_RECIP
  // of two cycles before. The unit's multiply holds data from before a reset for two cycles,
  // which the clear walk covers, so the check starts three cycles out of reset.
  logic [CycleCountW-1:0] cycles_q;
  logic [RecipTickW-1:0] recip_q[2];
  logic [2:0] history_q;
  logic [CycleCountW-1:0] cycles;
  logic [UpperW-1:0] product_upper;  // bits 31:16
  logic [FracW-1:0] frac_expected;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cycles_q  <= CycleMax;
      history_q <= '0;
    end else begin
      cycles_q  <= (cycles == CycleMax) ? cycles : cycles + 1'b1;
      history_q <= {history_q[1:0], 1'b1};
    end
    recip_q[0] <= tick_recip;
    recip_q[1] <= recip_q[0];
  end

  assign cycles = tick ? '0 : cycles_q;
  assign product_upper = UpperW'((ProductW'(cycles) * ProductW'(recip_q[1])) >> UpperW);
  assign frac_expected = (product_upper[UpperW-1:FracW] != '0) ? FracMax : product_upper[FracW-1:0];

  a_now_at_tick :
  assert property (@(posedge clk_i) disable iff (!checks_on) tick |-> now == {index, 8'h00})
  else $error("local time at a transfer is not {n, 0}");

  a_now_tick_part :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      !tick |-> now[TimeW-1:FracW] == next_index - 1'b1)
  else $error("local time does not carry TICK_COUNT - 1");

  a_now_fraction :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      history_q == 3'b111 |-> now[FracW-1:0] == frac_expected)
  else $error("local time fraction differs from min(255, c TICK_RECIP >> 16)");

  // OUTPUT CREDITS AND ORDER
  // Ticks not yet sent on the output, counted from the microphone transfer.
  logic [PendingW-1:0] pending_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + PendingW'(mic_handshake) - PendingW'(out_handshake);
    end
  end

  a_out_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on) pending_q <= PendingW'(OutDepth))
  else $error("more output samples owed than the output FIFO holds");

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      mic_handshake |-> pending_q < PendingW'(OutDepth))
  else $error("microphone transfer with every output entry taken");

  a_out_after_tick :
  assert property (@(posedge clk_i) disable iff (!checks_on) out_handshake |-> pending_q != '0)
  else $error("output transfer without a microphone transfer");

  logic [SampleW-1:0] shadow_q[ShadowDepth];
  logic [ShadowPtrW-1:0] shadow_wr_q;
  logic [ShadowPtrW-1:0] shadow_rd_q;
  logic [ShadowPtrW:0] shadow_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shadow_wr_q <= '0;
      shadow_rd_q <= '0;
      shadow_count_q <= '0;
    end else begin
      if (out_push) begin
        shadow_q[shadow_wr_q] <= out_sample;
        shadow_wr_q <= shadow_wr_q + 1'b1;
      end
      if (out_handshake) begin
        shadow_rd_q <= shadow_rd_q + 1'b1;
      end
      shadow_count_q <= shadow_count_q + (ShadowPtrW + 1)'(out_push) -
          (ShadowPtrW + 1)'(out_handshake);
    end
  end

  a_out_offered :
  assert property (@(posedge clk_i) disable iff (!checks_on) out_tvalid == (shadow_count_q != '0))
  else $error("m_axis_out TVALID differs from the samples pushed and not sent");

  a_out_order :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      out_handshake |-> out_tdata == shadow_q[shadow_rd_q])
  else $error("output transfer differs from the oldest pushed sample");

  // COVER
  c_out_full :
  cover property (@(posedge clk_i) disable iff (!checks_on) pending_q == PendingW'(OutDepth));
  c_tick_after_walk :
  cover property (@(posedge clk_i) disable iff (!checks_on) tick && walk_q == WalkW'(ClearCycles));
  c_fraction_saturated :
  cover property (@(posedge clk_i) disable iff (!checks_on) !tick && now[FracW-1:0] == FracMax);

endmodule

bind lntl_bf_io lntl_bf_io_chk u_io_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .mic_tdata       (s_axis_mic_tdata),
    .mic_tvalid      (s_axis_mic_tvalid),
    .mic_tready      (s_axis_mic_tready),
    .out_tdata       (m_axis_out_tdata),
    .out_tvalid      (m_axis_out_tvalid),
    .out_tready      (m_axis_out_tready),
    .tick            (tick.tick),
    .index           (tick.index),
    .next_index      (tick.next_index),
    .x_front         (tick.x_front),
    .x_rear          (tick.x_rear),
    .now             (tick.now),
    .clearing        (tick.clearing),
    .clear_slot      (tick.clear_slot),
    .pass_done       (tick.pass_done),
    .out_push        (tick.out_push),
    .out_sample      (tick.out_sample),
    .waiting         (win.waiting),
    .busy            (win.busy),
    .tick_count_write(cfg.tick_count_write),
    .tick_count_data (cfg.tick_count_data),
    .tick_recip      (cfg.cfg.tick_recip),
    .event_tick      (events.tick)
);
