// Formal harness of the AFC stream unit with its admission, probe, settings and estimate left free.
module lntl_afc_io_formal
  import lntl_afc_pkg::*;
#(
    localparam int unsigned PendingW = $clog2(OutDepth + 1) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // free inputs
    input logic    [Channels*SampleW-1:0] s_axis_mic_tdata,
    input logic                           s_axis_mic_tvalid,
    input logic    [         SampleW-1:0] s_axis_fwd_tdata,
    input logic                           s_axis_fwd_tvalid,
    input logic                           m_axis_err_tready,
    input logic                           m_axis_rcv_tready,
    input cfg_t                           cfg_i,
    input logic                           accept_i,
    input logic                           clearing_i,
    input sample_t                        probe_w_i,
    input logic                           probe_ready_i,
    input sample_t [        Channels-1:0] yhat_i,
    input logic                           track_i             // follow this transfer
);

  lntl_afc_reg_if regs ();
  lntl_afc_mic_if mic ();
  lntl_afc_probe_if probe ();
  lntl_afc_est_if est ();
  lntl_afc_tick_if tick ();

  assign regs.cfg = cfg_i;
  assign regs.restore_req = '0;
  assign regs.reseed = 1'b0;
  assign regs.probe_write = 1'b0;
  assign regs.take = 1'b0;
  assign mic.accept = accept_i;
  assign mic.clearing = clearing_i;
  assign probe.w = probe_w_i;
  assign probe.ready = probe_ready_i;
  assign est.yhat = yhat_i;
  assign est.pw = '0;
  assign est.sat = 1'b0;

  logic                        s_axis_mic_tready;
  logic                        s_axis_fwd_tready;
  logic [Channels*SampleW-1:0] m_axis_err_tdata;
  logic                        m_axis_err_tvalid;
  logic [         SampleW-1:0] m_axis_rcv_tdata;
  logic                        m_axis_rcv_tvalid;

  lntl_afc_io u_io (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s_axis_mic_tdata (s_axis_mic_tdata),
      .s_axis_mic_tvalid(s_axis_mic_tvalid),
      .s_axis_mic_tready(s_axis_mic_tready),
      .s_axis_fwd_tdata (s_axis_fwd_tdata),
      .s_axis_fwd_tvalid(s_axis_fwd_tvalid),
      .s_axis_fwd_tready(s_axis_fwd_tready),
      .m_axis_err_tdata (m_axis_err_tdata),
      .m_axis_err_tvalid(m_axis_err_tvalid),
      .m_axis_err_tready(m_axis_err_tready),
      .m_axis_rcv_tdata (m_axis_rcv_tdata),
      .m_axis_rcv_tvalid(m_axis_rcv_tvalid),
      .m_axis_rcv_tready(m_axis_rcv_tready),
      .regs             (regs),
      .mic              (mic),
      .probe            (probe),
      .est              (est),
      .tick             (tick)
  );

  // HANDSHAKES
  logic started_q = 1'b0;
  logic fire;
  logic err_handshake;
  logic rcv_handshake;

  assign fire = s_axis_mic_tvalid && s_axis_mic_tready;
  assign err_handshake = m_axis_err_tvalid && m_axis_err_tready;
  assign rcv_handshake = m_axis_rcv_tvalid && m_axis_rcv_tready;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (started_q || !rst_ni);
  end

  // PENDING BEATS
  // Transfers whose e or u has not left yet.
  logic [PendingW-1:0] err_pending_q;
  logic [PendingW-1:0] rcv_pending_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_pending_q <= '0;
      rcv_pending_q <= '0;
    end else begin
      err_pending_q <= err_pending_q + PendingW'(fire) - PendingW'(err_handshake);
      rcv_pending_q <= rcv_pending_q + PendingW'(fire) - PendingW'(rcv_handshake);
    end
  end

  // FOLLOWED TRANSFER
  // One transfer picked by track_i is followed through both outputs. Its position counts the
  // beats still ahead of it. Its e is formed here from the transfer, its u is the tick record's.
  logic                           tracking_q;
  logic                           fresh_q;
  logic                           err_open_q;
  logic                           rcv_open_q;
  logic    [        PendingW-1:0] err_ahead_q;
  logic    [        PendingW-1:0] rcv_ahead_q;
  logic    [Channels*SampleW-1:0] track_e_q;
  sample_t                        track_u_q;
  logic    [Channels*SampleW-1:0] e_expected;
  sample_t                        u_expected;
  logic                           err_leaves;
  logic                           rcv_leaves;

  for (genvar c = 0; c < Channels; c++) begin : g_error
    sample_t y;
    assign y = s_axis_mic_tdata[c*SampleW+:SampleW];
    assign e_expected[c*SampleW+:SampleW] = cfg_i.en ? sat_sample(
        (SampleW + 2)'(y) - (SampleW + 2)'(yhat_i[c])
    ) : y;
  end

  assign u_expected = fresh_q ? tick.u : track_u_q;

`ifdef CHECK_LEMMAS
  // the followed beats in the output FIFOs, for the induction
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned SlotW = $clog2(OutDepth);

  logic [Channels*SampleW-1:0] err_slot;
  sample_t rcv_slot;

  assign err_slot = u_io.u_err_fifo.slots[SlotW'(u_io.u_err_fifo.read_ptr+SlotW'(err_ahead_q))];
  assign rcv_slot = u_io.u_rcv_fifo.slots[SlotW'(u_io.u_rcv_fifo.read_ptr+SlotW'(rcv_ahead_q))];
`endif
  assign err_leaves = tracking_q && err_open_q && err_handshake && err_ahead_q == '0;
  assign rcv_leaves = tracking_q && rcv_open_q && rcv_handshake && rcv_ahead_q == '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      fresh_q <= 1'b0;
      err_open_q <= 1'b0;
      rcv_open_q <= 1'b0;
      err_ahead_q <= '0;
      rcv_ahead_q <= '0;
    end else begin
      fresh_q <= 1'b0;
      if (fire && track_i && !tracking_q) begin
        tracking_q <= 1'b1;
        fresh_q <= 1'b1;
        err_open_q <= 1'b1;
        rcv_open_q <= 1'b1;
        err_ahead_q <= err_pending_q - PendingW'(err_handshake);
        rcv_ahead_q <= rcv_pending_q - PendingW'(rcv_handshake);
        track_e_q <= e_expected;
      end else if (tracking_q) begin
        if (err_leaves) begin
          err_open_q <= 1'b0;
        end else if (err_handshake && err_ahead_q != '0) begin
          err_ahead_q <= err_ahead_q - 1'b1;
        end
        if (rcv_leaves) begin
          rcv_open_q <= 1'b0;
        end else if (rcv_handshake && rcv_ahead_q != '0) begin
          rcv_ahead_q <= rcv_ahead_q - 1'b1;
        end
      end
      if (fresh_q) begin
        track_u_q <= tick.u;
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (started_q && rst_ni) begin
      // neither output FIFO overflows or underflows
      assert (err_pending_q <= PendingW'(OutDepth));
      assert (rcv_pending_q <= PendingW'(OutDepth));
      assert (!fire || err_pending_q < PendingW'(OutDepth));
      assert (!fire || rcv_pending_q < PendingW'(OutDepth));
      assert (m_axis_err_tvalid == (err_pending_q != '0));
      assert (m_axis_rcv_tvalid == (rcv_pending_q != '0));

      // the followed transfer's beats leave in order, once each, with its samples
      assert (!err_leaves || m_axis_err_tdata == track_e_q);
      assert (!rcv_leaves || m_axis_rcv_tdata == u_expected);
      assert (!(tracking_q && err_open_q) || err_ahead_q < err_pending_q);
      assert (!(tracking_q && rcv_open_q) || rcv_ahead_q < rcv_pending_q);
      assert (!fresh_q || tick.valid);
`ifdef CHECK_LEMMAS
      assert (u_io.err_count == OutCountW'(err_pending_q));
      assert (u_io.rcv_count == OutCountW'(rcv_pending_q));
      assert (u_io.u_err_fifo.write_ptr == SlotW'(u_io.u_err_fifo.read_ptr + u_io.err_count));
      assert (u_io.u_rcv_fifo.write_ptr == SlotW'(u_io.u_rcv_fifo.read_ptr + u_io.rcv_count));
      assert (!(tracking_q && err_open_q) || err_slot == track_e_q);
      assert (!(tracking_q && rcv_open_q) || rcv_slot == u_expected);
`endif
    end
  end

  // COVER
  always_comb begin
    if (started_q && rst_ni) begin
      cover (err_leaves && err_pending_q == PendingW'(OutDepth));
      cover (rcv_leaves && fresh_q);
      cover (fire && err_pending_q == PendingW'(OutDepth) - 1 && !err_handshake);
      cover (tick.valid && tick.underrun);
    end
  end

endmodule
