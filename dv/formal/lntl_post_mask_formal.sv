// Formal harness of the two mask slots with the sequencer's reserve, start and handoff left free.
module lntl_post_mask_formal
  import lntl_pkg::*;
  import lntl_ctl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // free inputs
    input logic             reserve_i,
    input seq_t             reserve_seq_i,
    input logic             z_valid_i,
    input logic [      5:0] z_row_i,
    input acc_t             z_sum_i,
    input logic             start_i,
    input logic             fallback_i,
    input logic [FadeW-1:0] fade_i,
    input logic             handoff_i,
    input logic             m_axis_tready
);

  logic slot_free;
  logic [SliceW-1:0] m_axis_tdata;
  logic [SeqW:0] m_axis_tuser;
  logic m_axis_tlast;
  logic m_axis_tvalid;

  lntl_post_mask u_mask (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .reserve_i    (reserve_i),
      .reserve_seq_i(reserve_seq_i),
      .slot_free_o  (slot_free),
      .z_valid_i    (z_valid_i),
      .z_row_i      (z_row_i),
      .z_sum_i      (z_sum_i),
      .start_i      (start_i),
      .fallback_i   (fallback_i),
      .fade_i       (fade_i),
      .handoff_i    (handoff_i),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready)
  );

  // RESERVATIONS IN ORDER
  // Entry 0 of the list is the oldest reservation that has not left.
  logic started_q = 1'b0;
  logic [1:0] used_q;
  seq_t [1:0] order_seq_q;
  logic [1:0] order_fallback_q;
  logic [1:0] order_full_q;
  logic open_q;
  logic staged_q;
  logic fallback_q;
  logic [1:0] beat_q;
  logic frame_out;

  assign frame_out = m_axis_tvalid && m_axis_tready && m_axis_tlast;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      used_q <= '0;
      order_seq_q <= '0;
      order_fallback_q <= '0;
      order_full_q <= '0;
      open_q <= 1'b0;
      staged_q <= 1'b0;
      fallback_q <= 1'b0;
      beat_q <= '0;
    end else begin
      logic [1:0] used;
      seq_t [1:0] order_seq;
      logic [1:0] order_fallback;
      logic [1:0] order_full;
      used = used_q;
      order_seq = order_seq_q;
      order_fallback = order_fallback_q;
      order_full = order_full_q;

      // the open frame is always the newest entry
      if (handoff_i && used != '0) begin
        order_full[used-1] = 1'b1;
        order_fallback[used-1] = fallback_q;
      end
      if (frame_out) begin
        order_seq[0] = order_seq[1];
        order_fallback[0] = order_fallback[1];
        order_full[0] = order_full[1];
        order_full[1] = 1'b0;
        used = used - 2'd1;
      end
      if (reserve_i) begin
        order_seq[used[0]] = reserve_seq_i;
        order_full[used[0]] = 1'b0;
        used = used + 2'd1;
      end

      used_q <= used;
      order_seq_q <= order_seq;
      order_fallback_q <= order_fallback;
      order_full_q <= order_full;

      if (reserve_i) begin
        open_q   <= 1'b1;
        staged_q <= 1'b0;
      end else if (handoff_i) begin
        open_q <= 1'b0;
      end
      if (start_i) begin
        staged_q   <= 1'b1;
        fallback_q <= fallback_i;
      end
      if (m_axis_tvalid && m_axis_tready) begin
        beat_q <= beat_q + 2'd1;
      end
    end
  end

  // SEQUENCER
  // One frame is open at a time. It reserves a free slot, writes its mask and hands it over.
  always_comb begin
    assume (started_q || !rst_ni);
    assume (!reserve_i || (slot_free && !open_q));
    assume (!start_i || (open_q && !reserve_i));
    assume (!handoff_i || (open_q && staged_q && !reserve_i && !start_i));
  end

  // SLOT WRITES
  localparam logic [1:0] SlotFull = 2'd2;  // slot state encoding of the unit

  logic write_full;

  assign write_full = (reserve_i && u_mask.slot_state_q[u_mask.write_ptr_q] == SlotFull) ||
      (start_i && u_mask.slot_state_q[u_mask.reserved_q] == SlotFull);

  // COVER
  always_comb begin
    if (started_q && rst_ni) begin
      cover (used_q == 2'd2 && order_full_q == 2'b11 && m_axis_tvalid && !m_axis_tready);
      cover (frame_out && reserve_i);
    end
  end

  // PROPERTIES
  always_comb begin
    if (started_q && rst_ni) begin
      assert (used_q <= 2'd2);
      assert (!m_axis_tvalid || (used_q != '0 && order_full_q[0] &&
              m_axis_tuser == {order_fallback_q[0], order_seq_q[0]}));
      assert (!m_axis_tvalid || m_axis_tlast == (beat_q == 2'd3));
      assert (used_q == '0 || !order_full_q[0] || m_axis_tvalid);
      assert (slot_free == (used_q < 2'd2));
      assert (!write_full);
    end
  end

endmodule
