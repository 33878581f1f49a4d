// Assertions bound into the AFC stream unit.
module lntl_afc_io_chk
  import lntl_afc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // STREAMS
    input logic [Channels*SampleW-1:0] mic_tdata,
    input logic                        mic_tvalid,
    input logic                        mic_tready,
    input logic                        fwd_tready,
    input logic [Channels*SampleW-1:0] err_tdata,
    input logic                        err_tvalid,
    input logic                        err_tready,
    input logic [         SampleW-1:0] rcv_tdata,
    input logic                        rcv_tvalid,
    input logic                        rcv_tready,

    // UNIT LINKS
    input logic                    cfg_en,
    input logic                    cfg_probe,
    input logic                    mic_accept,
    input logic                    mic_clearing,
    input logic                    mic_fire,
    input sample_t                 probe_w,
    input logic                    probe_ready,
    input sample_t [ Channels-1:0] yhat,
    input logic                    tick_valid,
    input sample_t [ Channels-1:0] tick_y,
    input sample_t [ Channels-1:0] tick_e,
    input sample_t                 tick_g,
    input sample_t                 tick_u,
    input sample_t                 tick_w,
    input logic                    tick_underrun,
    input logic                    tick_clip,
    input logic    [FwdCountW-1:0] fwd_level
);

  localparam int unsigned PendingW = 4;
  localparam int unsigned ShadowDepth = 8;
  localparam int unsigned ShadowPtrW = 3;
  localparam int unsigned LatencyBound = 4;  // cycles from the transfer to TVALID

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
  // Past values count only from a cycle out of reset, so that a one-cycle reset never pairs them
  // with the state from before it.
  assign checks_on = running_q && reset_seen_q && rst_ni;

  // Reset from its second cycle, as the first still shows the state from before it, then the
  // clear walk.
  logic quiet;
  assign quiet = reset_seen_q && (!rst_ni && !running_q || rst_ni && mic_clearing);

  // HANDSHAKES
  logic mic_handshake;
  logic err_handshake;
  logic rcv_handshake;

  assign mic_handshake = mic_tvalid && mic_tready;
  assign err_handshake = err_tvalid && err_tready;
  assign rcv_handshake = rcv_tvalid && rcv_tready;

  // PREVIOUS CYCLE
  logic                           fire_q;
  logic    [Channels*SampleW-1:0] mic_tdata_q;
  logic                           en_q;
  logic                           probe_on_q;
  sample_t                        probe_w_q;
  sample_t [        Channels-1:0] yhat_q;
  logic                           err_held_q;
  logic    [Channels*SampleW-1:0] err_tdata_q;
  logic                           rcv_held_q;
  logic    [         SampleW-1:0] rcv_tdata_q;
  logic    [       FwdCountW-1:0] fwd_level_q;

  always_ff @(posedge clk_i) begin
    fire_q      <= mic_fire;
    mic_tdata_q <= mic_tdata;
    en_q        <= cfg_en;
    probe_on_q  <= cfg_probe;
    probe_w_q   <= probe_w;
    yhat_q      <= yhat;
    err_held_q  <= err_tvalid && !err_tready;
    err_tdata_q <= err_tdata;
    rcv_held_q  <= rcv_tvalid && !rcv_tready;
    rcv_tdata_q <= rcv_tdata;
    fwd_level_q <= fwd_level;
  end

  // RESET AND CLEAR
  a_no_ready_in_reset :
  assert property (@(posedge clk_i) quiet |-> !mic_tready && !fwd_tready)
  else $error("stream TREADY high in reset or during the clear walk");

  a_no_valid_in_reset :
  assert property (@(posedge clk_i) quiet |-> !err_tvalid && !rcv_tvalid)
  else $error("output TVALID high in reset or during the clear walk");

  a_no_tick_in_reset :
  assert property (@(posedge clk_i) quiet |-> !tick_valid)
  else $error("tick in reset or during the clear walk");

  a_known_controls :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(
      {mic_tready, fwd_tready, err_tvalid, rcv_tvalid, mic_fire, tick_valid}
  ))
  else $error("unknown stream control");

  // OUTPUT SOURCES HOLD THEIR OFFER
  a_err_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && err_held_q |-> err_tvalid && err_tdata == err_tdata_q)
  else $error("m_axis_err dropped or changed a beat before TREADY");

  a_rcv_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && rcv_held_q |-> rcv_tvalid && rcv_tdata == rcv_tdata_q)
  else $error("m_axis_rcv dropped or changed a beat before TREADY");

  // ADMISSION
  a_fire_is_handshake :
  assert property (@(posedge clk_i) disable iff (!checks_on) mic_fire == mic_handshake)
  else $error("mic.fire differs from the s_axis_mic handshake");

  a_ready_needs_accept :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      mic_tready |-> mic_accept && probe_ready)
  else $error("s_axis_mic ready without admission or a formed probe sample");

  // TICK
  sample_t     [Channels-1:0] y_expected;
  sample_t     [Channels-1:0] e_expected;
  logic        [Channels-1:0] e_clipped;
  sample_t                    w_expected;
  logic signed [ SampleW+1:0] u_sum;
  logic                       clip_expected;

  for (genvar c = 0; c < Channels; c++) begin : g_channel
    logic signed [SampleW+1:0] difference;
    assign y_expected[c] = mic_tdata_q[c*SampleW+:SampleW];
    assign difference = (SampleW + 2)'(tick_y[c]) - (SampleW + 2)'(yhat_q[c]);
    assign e_expected[c] = en_q ? sat_sample(difference) : tick_y[c];
    assign e_clipped[c] = en_q && sat_sample(difference) != SampleW'(difference);
  end

  assign w_expected = en_q && probe_on_q ? probe_w_q : '0;
  assign u_sum = (SampleW + 2)'(tick_g) + (SampleW + 2)'(tick_w);
  assign clip_expected = (|e_clipped) || sat_sample(u_sum) != SampleW'(u_sum);

  a_tick_follows_fire :
  assert property (@(posedge clk_i) disable iff (!checks_on) past_valid_q |-> tick_valid == fire_q)
  else $error("tick.valid is not the cycle after a microphone transfer");

  a_tick_y :
  assert property (@(posedge clk_i) disable iff (!checks_on) tick_valid |-> tick_y == y_expected)
  else $error("tick.y differs from the microphone transfer");

  a_tick_w :
  assert property (@(posedge clk_i) disable iff (!checks_on) tick_valid |-> tick_w == w_expected)
  else $error("tick.w differs from the probe sample at the transfer");

  a_tick_e :
  assert property (@(posedge clk_i) disable iff (!checks_on) tick_valid |-> tick_e == e_expected)
  else $error("tick.e differs from y - yhat at the transfer");

  a_tick_u :
  assert property (@(posedge clk_i) disable iff (!checks_on) tick_valid |-> tick_u == sat_sample(
      u_sum
  ))
  else $error("tick.u differs from sat16(g + w)");

  a_tick_clip :
  assert property (@(posedge clk_i) disable iff (!checks_on) tick_valid |-> tick_clip == clip_expected)
  else $error("tick.clip differs from the saturation of e and u");

  a_underrun_zero :
  assert property (@(posedge clk_i) disable iff (!checks_on) tick_valid && tick_underrun |-> tick_g == '0)
  else $error("g not zero on an underrun");

  // FORWARD FIFO
  a_fwd_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on) fwd_level <= FwdCountW'(FwdDepth))
  else $error("forward FIFO fill above its depth");

  a_fwd_full :
  assert property (@(posedge clk_i) disable iff (!checks_on) fwd_level == FwdCountW'(FwdDepth) |-> !fwd_tready)
  else $error("forward FIFO ready while full");

  a_fwd_step :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q |-> fwd_level <= fwd_level_q + 1'b1 && fwd_level + 1'b1 >= fwd_level_q)
  else $error("forward FIFO fill moved by more than one");

  a_fwd_empty_in_clear :
  assert property (@(posedge clk_i) disable iff (!checks_on) mic_clearing |-> fwd_level == '0)
  else $error("forward FIFO not empty during the clear walk");

  // ONE E AND ONE U PER TICK
  // Transfers not yet sent on each output, counted from the microphone transfer.
  logic [PendingW-1:0] err_pending_q;
  logic [PendingW-1:0] rcv_pending_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_pending_q <= '0;
      rcv_pending_q <= '0;
    end else begin
      err_pending_q <= err_pending_q + PendingW'(mic_handshake) - PendingW'(err_handshake);
      rcv_pending_q <= rcv_pending_q + PendingW'(mic_handshake) - PendingW'(rcv_handshake);
    end
  end

  a_err_after_tick :
  assert property (@(posedge clk_i) disable iff (!checks_on) err_handshake |-> err_pending_q != '0)
  else $error("error transfer without a microphone transfer");

  a_rcv_after_tick :
  assert property (@(posedge clk_i) disable iff (!checks_on) rcv_handshake |-> rcv_pending_q != '0)
  else $error("receiver transfer without a microphone transfer");

  a_err_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on) err_pending_q <= PendingW'(OutDepth))
  else $error("more error samples waiting than the output FIFO holds");

  a_rcv_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on) rcv_pending_q <= PendingW'(OutDepth))
  else $error("more receiver samples waiting than the output FIFO holds");

  a_err_no_overflow :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      mic_handshake |-> err_pending_q < PendingW'(OutDepth))
  else $error("microphone transfer into a full error FIFO");

  a_rcv_no_overflow :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      mic_handshake |-> rcv_pending_q < PendingW'(OutDepth))
  else $error("microphone transfer into a full receiver FIFO");

  a_err_offered :
  assert property (@(posedge clk_i) disable iff (!checks_on) err_tvalid == (err_pending_q != '0))
  else $error("m_axis_err TVALID differs from the error samples waiting");

  a_rcv_offered :
  assert property (@(posedge clk_i) disable iff (!checks_on) rcv_tvalid == (rcv_pending_q != '0))
  else $error("m_axis_rcv TVALID differs from the receiver samples waiting");

  a_err_latency :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      mic_handshake && err_pending_q == '0 |-> ##LatencyBound (err_tvalid || err_pending_q == '0))
  else $error("error sample not offered within 4 cycles of its transfer");

  a_rcv_latency :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      mic_handshake && rcv_pending_q == '0 |-> ##LatencyBound (rcv_tvalid || rcv_pending_q == '0))
  else $error("receiver sample not offered within 4 cycles of its transfer");

  // OUTPUT ORDER
  // A shadow queue takes e and u from every tick and the outputs must drain it in order. A
  // beat may leave in the cycle of its tick, so an empty queue passes the tick through.
  logic [Channels*SampleW-1:0] err_shadow_q[ShadowDepth];
  logic [         SampleW-1:0] rcv_shadow_q[ShadowDepth];
  logic [      ShadowPtrW-1:0] shadow_wr_q;
  logic [      ShadowPtrW-1:0] err_rd_q;
  logic [      ShadowPtrW-1:0] rcv_rd_q;
  logic [        ShadowPtrW:0] err_count_q;
  logic [        ShadowPtrW:0] rcv_count_q;
  logic [Channels*SampleW-1:0] err_head;
  logic [         SampleW-1:0] rcv_head;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shadow_wr_q <= '0;
      err_rd_q    <= '0;
      rcv_rd_q    <= '0;
      err_count_q <= '0;
      rcv_count_q <= '0;
    end else begin
      if (tick_valid) begin
        err_shadow_q[shadow_wr_q] <= tick_e;
        rcv_shadow_q[shadow_wr_q] <= tick_u;
        shadow_wr_q <= shadow_wr_q + 1'b1;
      end
      if (err_handshake) begin
        err_rd_q <= err_rd_q + 1'b1;
      end
      if (rcv_handshake) begin
        rcv_rd_q <= rcv_rd_q + 1'b1;
      end
      err_count_q <= err_count_q + (ShadowPtrW + 1)'(tick_valid) - (ShadowPtrW + 1)'(err_handshake);
      rcv_count_q <= rcv_count_q + (ShadowPtrW + 1)'(tick_valid) - (ShadowPtrW + 1)'(rcv_handshake);
    end
  end

  assign err_head = err_count_q == '0 ? tick_e : err_shadow_q[err_rd_q];
  assign rcv_head = rcv_count_q == '0 ? tick_u : rcv_shadow_q[rcv_rd_q];

  a_err_order :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      err_handshake |-> (err_count_q != '0 || tick_valid) && err_tdata == err_head)
  else $error("error transfer differs from the oldest tick's e");

  a_rcv_order :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      rcv_handshake |-> (rcv_count_q != '0 || tick_valid) && rcv_tdata == rcv_head)
  else $error("receiver transfer differs from the oldest tick's u");

  // COVER
  c_err_stalled_full :
  cover property (@(posedge clk_i) disable iff (!checks_on) err_pending_q == PendingW'(OutDepth));
  c_rcv_stalled_full :
  cover property (@(posedge clk_i) disable iff (!checks_on) rcv_pending_q == PendingW'(OutDepth));
  c_fwd_full :
  cover property (@(posedge clk_i) disable iff (!checks_on) fwd_level == FwdCountW'(FwdDepth));
  c_underrun :
  cover property (@(posedge clk_i) disable iff (!checks_on) tick_valid && tick_underrun);
  c_clip :
  cover property (@(posedge clk_i) disable iff (!checks_on) tick_valid && tick_clip);

endmodule

bind lntl_afc_io lntl_afc_io_chk u_io_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .mic_tdata    (s_axis_mic_tdata),
    .mic_tvalid   (s_axis_mic_tvalid),
    .mic_tready   (s_axis_mic_tready),
    .fwd_tready   (s_axis_fwd_tready),
    .err_tdata    (m_axis_err_tdata),
    .err_tvalid   (m_axis_err_tvalid),
    .err_tready   (m_axis_err_tready),
    .rcv_tdata    (m_axis_rcv_tdata),
    .rcv_tvalid   (m_axis_rcv_tvalid),
    .rcv_tready   (m_axis_rcv_tready),
    .cfg_en       (regs.cfg.en),
    .cfg_probe    (regs.cfg.probe),
    .mic_accept   (mic.accept),
    .mic_clearing (mic.clearing),
    .mic_fire     (mic.fire),
    .probe_w      (probe.w),
    .probe_ready  (probe.ready),
    .yhat         (est.yhat),
    .tick_valid   (tick.valid),
    .tick_y       (tick.y),
    .tick_e       (tick.e),
    .tick_g       (tick.g),
    .tick_u       (tick.u),
    .tick_w       (tick.w),
    .tick_underrun(tick.underrun),
    .tick_clip    (tick.clip),
    .fwd_level    (tick.fwd_level)
);
