// Stream ports of the feedback canceller: tick admission, forward path and output FIFOs.
module lntl_afc_io
  import lntl_afc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // MICROPHONE STREAM
    input  logic [Channels*SampleW-1:0] s_axis_mic_tdata,
    input  logic                        s_axis_mic_tvalid,
    output logic                        s_axis_mic_tready,

    // FORWARD STREAM
    input  logic [SampleW-1:0] s_axis_fwd_tdata,
    input  logic               s_axis_fwd_tvalid,
    output logic               s_axis_fwd_tready,

    // ERROR STREAM
    output logic [Channels*SampleW-1:0] m_axis_err_tdata,
    output logic                        m_axis_err_tvalid,
    input  logic                        m_axis_err_tready,

    // RECEIVER STREAM
    output logic [SampleW-1:0] m_axis_rcv_tdata,
    output logic               m_axis_rcv_tvalid,
    input  logic               m_axis_rcv_tready,

    lntl_afc_reg_if.user regs,
    lntl_afc_mic_if.io   mic,
    lntl_afc_probe_if.io probe,
    lntl_afc_est_if.user est,
    lntl_afc_tick_if.io  tick
);

  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned WideW = SampleW + 2;

  typedef logic signed [WideW-1:0] wide_t;

  // TICK ADMISSION
  logic fire;
  logic err_room;
  logic rcv_room;

  // FORWARD PATH
  logic fwd_push;
  logic fwd_pop;
  sample_t fwd_head;
  logic [FwdCountW-1:0] fwd_count;
  logic fwd_has_sample;
  logic fwd_reached;
  logic fwd_take;
  logic fwd_underrun;
  logic prefill_q;

  // TICK ARITHMETIC
  sample_t [Channels-1:0] y;
  sample_t g;
  sample_t w;
  wide_t [Channels-1:0] e_wide;
  sample_t [Channels-1:0] e;
  logic [Channels-1:0] e_clip;
  wide_t u_wide;
  sample_t u_taken;
  sample_t u_empty;
  sample_t u;
  logic u_clip;
  logic clip;

  // OUTPUT FIFOS
  logic [OutCountW-1:0] err_count;
  logic [OutCountW-1:0] rcv_count;

  // TICK RECORD
  logic tick_valid_q;
  sample_t [Channels-1:0] tick_y_q;
  sample_t [Channels-1:0] tick_e_q;
  sample_t tick_g_q;
  sample_t tick_u_q;
  sample_t tick_w_q;
  logic tick_underrun_q;
  logic tick_clip_q;

  // TICK ADMISSION
  assign err_room = err_count != OutCountW'(OutDepth);
  assign rcv_room = rcv_count != OutCountW'(OutDepth);
  assign s_axis_mic_tready = rst_ni && mic.accept && probe.ready && err_room && rcv_room;
  assign fire = s_axis_mic_tvalid && s_axis_mic_tready;
  assign mic.fire = fire;

  // FORWARD FIFO
  assign s_axis_fwd_tready = rst_ni && !mic.clearing && (fwd_count != FwdCountW'(FwdDepth));
  assign fwd_push = s_axis_fwd_tvalid && s_axis_fwd_tready;
  assign fwd_pop = fire && fwd_take;

  lntl_fifo #(
      .Width(SampleW),
      .Depth(FwdDepth)
  ) u_fwd_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (fwd_push),
      .data_i (s_axis_fwd_tdata),
      .pop_i  (fwd_pop),
      .data_o (fwd_head),
      .count_o(fwd_count)
  );

  // PREFILL AND UNDERRUN
  // The fill is the registered count, so a sample pushed in the cycle of the tick is not seen.
  assign fwd_has_sample = fwd_count != '0;
  assign fwd_reached = fwd_count >= regs.cfg.prefill;
  assign fwd_take = fwd_has_sample && (!prefill_q || fwd_reached);
  assign fwd_underrun = !prefill_q && !fwd_has_sample;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prefill_q <= 1'b1;
    end else if (fire) begin
      if (fwd_take) begin
        prefill_q <= 1'b0;
      end else if (fwd_underrun) begin
        prefill_q <= 1'b1;
      end
    end
  end

  // ERROR AND RECEIVER SAMPLES
  assign y = s_axis_mic_tdata;
  assign g = fwd_take ? fwd_head : '0;
  assign w = probe.w;

  // A sum of two samples fits SampleW + 1 bits, so it saturates when its top two bits differ.
  for (genvar c = 0; c < Channels; c++) begin : g_error
    assign e_wide[c] = wide_t'(y[c]) - wide_t'(est.yhat[c]);
    assign e[c] = regs.cfg.en ? sat_sample(e_wide[c]) : y[c];
    assign e_clip[c] = regs.cfg.en && (e_wide[c][SampleW] != e_wide[c][SampleW-1]);
  end

  // The add takes the FIFO head directly and the take selects afterwards, which keeps the
  // prefill compare off the adder path. With g = 0 the sum is w and cannot saturate.
  assign u_wide = wide_t'(fwd_head) + wide_t'(w);
  assign u_taken = regs.cfg.en ? sat_sample(u_wide) : fwd_head;
  assign u_empty = regs.cfg.en ? w : '0;
  assign u = fwd_take ? u_taken : u_empty;
  assign u_clip = regs.cfg.en && fwd_take && (u_wide[SampleW] != u_wide[SampleW-1]);
  assign clip = (|e_clip) || u_clip;

  // OUTPUT FIFOS
  // Both take the tick's samples in the transfer cycle, so TVALID rises in the next one.
  lntl_fifo #(
      .Width(Channels * SampleW),
      .Depth(OutDepth)
  ) u_err_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (fire),
      .data_i (e),
      .pop_i  (m_axis_err_tready),
      .data_o (m_axis_err_tdata),
      .count_o(err_count)
  );

  lntl_fifo #(
      .Width(SampleW),
      .Depth(OutDepth)
  ) u_rcv_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(1'b0),
      .push_i (fire),
      .data_i (u),
      .pop_i  (m_axis_rcv_tready),
      .data_o (m_axis_rcv_tdata),
      .count_o(rcv_count)
  );

  // The counts clear at the first edge of a reset, so the valids are also gated in its first cycle.
  assign m_axis_err_tvalid = rst_ni && (err_count != '0);
  assign m_axis_rcv_tvalid = rst_ni && (rcv_count != '0);

  // TICK RECORD
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tick_valid_q <= 1'b0;
      tick_underrun_q <= 1'b0;
      tick_clip_q <= 1'b0;
    end else begin
      tick_valid_q <= fire;
      if (fire) begin
        tick_underrun_q <= fwd_underrun;
        tick_clip_q <= clip;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      tick_y_q <= y;
      tick_e_q <= e;
      tick_g_q <= g;
      tick_u_q <= u;
      tick_w_q <= w;
    end
  end

  assign tick.valid = tick_valid_q;
  assign tick.y = tick_y_q;
  assign tick.e = tick_e_q;
  assign tick.g = tick_g_q;
  assign tick.u = tick_u_q;
  assign tick.w = tick_w_q;
  assign tick.underrun = tick_underrun_q;
  assign tick.clip = tick_clip_q;
  assign tick.prefill = prefill_q;
  assign tick.fwd_level = fwd_count;

endmodule
