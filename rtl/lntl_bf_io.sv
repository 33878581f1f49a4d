// BF stream unit: microphone intake, time base, reset clear walk and output FIFO.
module lntl_bf_io
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // MICROPHONE STREAM
    input  logic [2*SampleW-1:0] s_axis_mic_tdata,
    input  logic                 s_axis_mic_tvalid,
    output logic                 s_axis_mic_tready,

    // OUTPUT STREAM
    output logic [SampleW-1:0] m_axis_out_tdata,
    output logic               m_axis_out_tvalid,
    input  logic               m_axis_out_tready,

    lntl_bf_cfg_if.unit     cfg,
    lntl_bf_win_if.observer win,
    lntl_bf_tick_if.io      tick,
    lntl_bf_event_if.io     events
);

  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam logic [CycleCountW-1:0] CycleMax = '1;
  localparam logic [FracW-1:0] FracMax = '1;
  localparam logic [StorePtrW-1:0] ClearLast = StorePtrW'(ClearCycles - 1);

  logic fire;
  logic clearing;
  logic out_room;
  logic out_handshake;

  // CLEAR WALK
  logic clear_q;
  logic [StorePtrW-1:0] clear_slot_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      clear_q <= 1'b1;
      clear_slot_q <= '0;
    end else if (clear_q) begin
      clear_slot_q <= clear_slot_q + 1'b1;
      if (clear_slot_q == ClearLast) begin
        clear_q <= 1'b0;
      end
    end
  end

  // The first cycle of a reset still shows the walk state from before it, so reset gates the flag.
  assign clearing = !rst_ni || clear_q;
  assign tick.clearing = clearing;
  assign tick.clear_slot = clear_slot_q;

  // PASS IN FLIGHT
  logic running_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else if (fire) begin
      running_q <= 1'b1;
    end else if (tick.pass_done) begin
      running_q <= 1'b0;
    end
  end

  // OUTPUT CREDITS
  // An entry is taken from the transfer on, so the pass always finds room for its sample.
  logic [OutCountW-1:0] taken_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (fire && !out_handshake) begin
      taken_q <= taken_q + 1'b1;
    end else if (out_handshake && !fire) begin
      taken_q <= taken_q - 1'b1;
    end
  end

  assign out_room = taken_q != OutCountW'(OutDepth);

  // TICK ADMISSION
  assign s_axis_mic_tready = rst_ni && !clearing && !running_q && !win.busy && !win.waiting &&
      out_room;
  assign fire = s_axis_mic_tvalid && s_axis_mic_tready;

  // TICK COUNT
  // A host write wins over the transfer of the same cycle, whose tick keeps the old index.
  tick_t tick_count_q;
  tick_t last_index_q;  // TICK_COUNT - 1

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tick_count_q <= '0;
      last_index_q <= '1;
    end else if (cfg.tick_count_write) begin
      tick_count_q <= cfg.tick_count_data;
      last_index_q <= cfg.tick_count_data - 1'b1;
    end else if (fire) begin
      tick_count_q <= tick_count_q + 1'b1;
      last_index_q <= tick_count_q;
    end
  end

  // FRACTION
  // The multiply takes two stages, so it is fed with the c of two cycles later, and the fraction
  // of a cycle uses TICK_RECIP as it stood two cycles before. c cannot be foreseen across a
  // transfer, but c is then 0 or 1, and both give a fraction of 0.
  logic [CycleCountW-1:0] ahead_q;  // c two cycles later, without a transfer
  logic [CycleCountW-1:0] factor;
  logic after_fire_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ahead_q <= CycleMax;
      after_fire_q <= 1'b0;
    end else begin
      after_fire_q <= fire;
      if (fire) begin
        ahead_q <= CycleCountW'(3);
      end else if (ahead_q != CycleMax) begin
        ahead_q <= ahead_q + 1'b1;
      end
    end
  end

  assign factor = fire ? CycleCountW'(2) : ahead_q;

  // PRODUCT, TWO STAGES
  localparam int unsigned ByteW = RecipTickW / 2;
  localparam int unsigned PartW = CycleCountW + ByteW;
  localparam int unsigned UpperW = PartW + 1 - ByteW;  // product bits 31:16

  logic [ PartW-1:0] part_high_q;
  logic [ PartW-1:0] part_low_q;
  logic [UpperW-1:0] upper;
  logic [ FracW-1:0] frac_q;
  logic [ FracW-1:0] frac;

  always_ff @(posedge clk_i) begin
    part_high_q <= PartW'(factor) * PartW'(cfg.cfg.tick_recip[RecipTickW-1:ByteW]);
    part_low_q  <= PartW'(factor) * PartW'(cfg.cfg.tick_recip[ByteW-1:0]);
  end

  assign upper = UpperW'(((PartW + 1)'(part_high_q) + (PartW + 1)'(part_low_q >> ByteW)) >> ByteW);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      frac_q <= FracMax;
    end else begin
      frac_q <= (upper[UpperW-1:FracW] != '0) ? FracMax : upper[FracW-1:0];
    end
  end

  assign frac = after_fire_q ? '0 : frac_q;

  // TICK
  assign tick.tick = fire;
  assign tick.index = tick_count_q;
  assign tick.next_index = tick_count_q;
  assign tick.x_front = s_axis_mic_tdata[SampleW-1:0];
  assign tick.x_rear = s_axis_mic_tdata[2*SampleW-1:SampleW];
  assign tick.now = fire ? {tick_count_q, {FracW{1'b0}}} : {last_index_q, frac};
  assign events.tick = fire;

  // OUTPUT FIFO
  logic [OutCountW-1:0] out_count;

  lntl_fifo #(
      .Width(SampleW),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (tick.out_push),
      .data_i (tick.out_sample),
      .pop_i  (m_axis_out_tready),
      .data_o (m_axis_out_tdata),
      .count_o(out_count)
  );

  // The count clears at the first edge of a reset, so the valid is gated in its first cycle.
  assign m_axis_out_tvalid = rst_ni && (out_count != '0);
  assign out_handshake = m_axis_out_tvalid && m_axis_out_tready;

endmodule
