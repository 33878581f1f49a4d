// Feature stream intake with framing, sequence check and a two-frame buffer.
module lntl_ingress
  import lntl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // FEATURE STREAM
    input  slice_t s_axis_tdata,
    input  seq_t   s_axis_tuser,
    input  logic   s_axis_tlast,
    input  logic   s_axis_tvalid,
    output logic   s_axis_tready,

    lntl_frame_if.source frame,
    lntl_reg_if.ingress  regs,
    lntl_event_if.source events
);

  localparam int unsigned Buffers = 2;
  localparam int unsigned BeatW = 2;
  localparam int unsigned GapW = 13;  // gap bits kept in a record
  localparam slice_t PadSlice = {Lanes{CodeZero}};

  typedef enum logic [1:0] {
    StIdle,  // next beat starts a frame
    StFill,  // frame open, fewer than four beats in
    StDrop   // fourth beat had no TLAST, dropping to TLAST
  } state_e;

  // INPUT STAGE
  logic stage_valid_q;
  slice_t stage_data_q;
  seq_t stage_user_q;
  logic stage_last_q;
  logic stage_flush_q;  // beat arrived after a host flush request
  logic stage_take;
  logic in_take;

  // FRAMING
  state_e state_q;
  state_e state_d;
  seq_t frame_seq_q;
  logic [BeatW-1:0] beat_q;
  logic same_frame;
  logic start;
  logic fill;
  logic cut;
  logic close;
  logic close_short;
  logic close_long;
  logic [BeatW:0] beats_kept;

  // BUFFERS
  vec_t feat_q[Buffers];
  frame_t desc_q[Buffers];
  logic [Buffers-1:0] full_q;
  logic [Buffers-1:0] full_d;
  logic wr_ptr_q;
  logic rd_ptr_q;
  logic pop;

  // SEQUENCE CHECK
  seq_t expect_q;
  logic expect_valid_q;
  logic flush_pending_q;
  logic flush_pending_d;
  logic flush_later_q;  // request owed to a frame after the staged beat
  logic take_flush;
  seq_t gap;
  logic check;
  logic gap_small;
  logic gap_flush;
  logic gap_back;
  logic frame_flush;

  // EVENTS
  logic [Events-1:0] inc_d;
  logic [Events-1:0] inc_q;
  logic seq_new;
  err_rec_t seq_new_rec;
  logic frame_new;
  err_rec_t frame_new_rec;
  logic seq_pend_q;
  err_rec_t seq_rec_q;
  logic frame_pend_q;
  err_rec_t frame_rec_q;
  logic frame_older_q;
  logic show_frame;
  logic log_take;
  logic seq_keep;
  logic frame_keep;
  logic [LogDropW-1:0] drop_q;

  // INPUT STAGE
  // The stage holds a beat that starts a frame until a buffer is free, so TREADY
  // never depends on TUSER or on the sequencer's ready in the same cycle.
  assign s_axis_tready = rst_ni && !(&full_q) && (!stage_valid_q || stage_take);
  assign in_take = s_axis_tvalid && s_axis_tready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_user_q  <= '0;
      stage_last_q  <= 1'b0;
      stage_flush_q <= 1'b0;
    end else if (in_take) begin
      stage_valid_q <= 1'b1;
      stage_user_q  <= s_axis_tuser;
      stage_last_q  <= s_axis_tlast;
      stage_flush_q <= flush_pending_d;
    end else if (stage_take) begin
      stage_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_take) begin
      stage_data_q <= s_axis_tdata;
    end
  end

  // FRAMING
  assign same_frame = stage_user_q == frame_seq_q;
  assign start = stage_valid_q && state_q == StIdle && !full_q[wr_ptr_q];
  assign fill = stage_valid_q && state_q == StFill && same_frame;
  assign cut = stage_valid_q && state_q == StFill && !same_frame;

  always_comb begin
    state_d = state_q;
    close = 1'b0;
    close_short = 1'b0;
    close_long = 1'b0;
    stage_take = 1'b0;
    beats_kept = {1'b0, beat_q};

    if (start) begin
      stage_take = 1'b1;
      beats_kept = (BeatW + 1)'(1);
      if (stage_last_q) begin
        close = 1'b1;
        close_short = 1'b1;
      end else begin
        state_d = StFill;
      end
    end

    if (fill) begin
      stage_take = 1'b1;
      beats_kept = {1'b0, beat_q} + (BeatW + 1)'(1);
      if (beat_q == BeatW'(FrameBeats - 1)) begin
        close = 1'b1;
        if (stage_last_q) begin
          state_d = StIdle;
        end else begin
          close_long = 1'b1;
          state_d = StDrop;
        end
      end else if (stage_last_q) begin
        close = 1'b1;
        close_short = 1'b1;
        state_d = StIdle;
      end
    end

    // the beat with the new number stays in the stage and starts the next frame
    if (cut) begin
      close = 1'b1;
      close_short = 1'b1;
      state_d = StIdle;
    end

    if (stage_valid_q && state_q == StDrop) begin
      if (same_frame) begin
        stage_take = 1'b1;
        if (stage_last_q) begin
          state_d = StIdle;
        end
      end else begin
        state_d = StIdle;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      frame_seq_q <= '0;
      beat_q <= '0;
    end else begin
      state_q <= state_d;
      if (start) begin
        frame_seq_q <= stage_user_q;
        beat_q <= BeatW'(1);
      end else if (fill) begin
        beat_q <= beat_q + BeatW'(1);
      end
    end
  end

  // BUFFERS
  assign pop = frame.valid && frame.ready;

  always_comb begin
    for (int i = 0; i < Buffers; i++) begin
      full_d[i] = full_q[i];
      if (pop && rd_ptr_q == 1'(i)) begin
        full_d[i] = 1'b0;
      end
      if (close && wr_ptr_q == 1'(i)) begin
        full_d[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      full_q   <= '0;
      wr_ptr_q <= 1'b0;
      rd_ptr_q <= 1'b0;
    end else begin
      full_q <= full_d;
      if (close) begin
        wr_ptr_q <= !wr_ptr_q;
      end
      if (pop) begin
        rd_ptr_q <= !rd_ptr_q;
      end
    end
  end

  // missing beats of a short frame keep the zero padding written at its start
  always_ff @(posedge clk_i) begin
    if (start) begin
      feat_q[wr_ptr_q] <= {{(FrameBeats - 1) {PadSlice}}, stage_data_q};
    end else if (fill) begin
      feat_q[wr_ptr_q][beat_q*SliceW+:SliceW] <= stage_data_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int i = 0; i < Buffers; i++) begin
        desc_q[i] <= '0;
      end
    end else if (start) begin
      desc_q[wr_ptr_q].seq   <= stage_user_q;
      desc_q[wr_ptr_q].flush <= frame_flush;
    end
  end

  assign frame.valid = full_q[rd_ptr_q];
  assign frame.desc = desc_q[rd_ptr_q];
  assign frame.feat = feat_q[rd_ptr_q];

  // SEQUENCE CHECK
  // A host flush goes to the first frame whose first beat reaches the port
  // after the request. A beat already waiting in the stage does not take it.
  // A request that comes while the staged beat is owed an earlier one waits in
  // flush_later_q and becomes pending when that beat starts its frame. A beat
  // takes its tag from the next pending value, so one that enters as the staged
  // beat starts its frame does not also claim the flush that frame has taken.
  assign take_flush = flush_pending_q && stage_flush_q;
  assign gap = stage_user_q - expect_q;
  assign check = expect_valid_q && !take_flush;
  assign gap_back = check && gap[SeqW-1];
  assign gap_flush = check && !gap[SeqW-1] && |gap[SeqW-2:7];
  assign gap_small = check && gap[SeqW-1:7] == '0 && gap != '0;
  assign frame_flush = take_flush || gap_flush || gap_back;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      expect_q <= '0;
      expect_valid_q <= 1'b0;
    end else if (start) begin
      expect_q <= stage_user_q + SeqW'(1);
      expect_valid_q <= 1'b1;
    end
  end

  always_comb begin
    flush_pending_d = flush_pending_q;
    if (start && take_flush) begin
      flush_pending_d = flush_later_q;
    end
    if (regs.flush_req) begin
      flush_pending_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flush_pending_q <= 1'b0;
      flush_later_q   <= 1'b0;
    end else begin
      flush_pending_q <= flush_pending_d;
      if (stage_take) begin
        flush_later_q <= 1'b0;
      end else if (regs.flush_req && stage_valid_q && take_flush) begin
        flush_later_q <= 1'b1;
      end
    end
  end

  // EVENT PULSES
  always_comb begin
    inc_d = '0;
    inc_d[EvSeqGap] = start && gap_small;
    inc_d[EvSeqFlush] = start && gap_flush;
    inc_d[EvSeqBack] = start && gap_back;
    inc_d[EvFrameBad] = close_short || close_long;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      inc_q <= '0;
    end else begin
      inc_q <= inc_d;
    end
  end

  assign events.inc = inc_q;

  // LOG RECORDS
  // A sequence record holds the gap in its location field. A bad-frame record
  // holds the beats kept, with bit 3 for a missing TLAST on the fourth beat and
  // bit 4 for a TUSER change.
  assign seq_new = start && (gap_small || gap_flush || gap_back);
  assign frame_new = close_short || close_long;

  always_comb begin
    seq_new_rec = '0;
    seq_new_rec.kind = gap_back ? EvSeqBack : (gap_flush ? EvSeqFlush : EvSeqGap);
    seq_new_rec.where = gap[GapW-1:0];
    seq_new_rec.seq = stage_user_q;

    frame_new_rec = '0;
    frame_new_rec.kind = EvFrameBad;
    frame_new_rec.where[BeatW:0] = beats_kept;
    frame_new_rec.where[3] = close_long;
    frame_new_rec.where[4] = cut;
    frame_new_rec.seq = frame_seq_q;
    if (start) begin
      frame_new_rec.seq = stage_user_q;
    end
  end

  // The older pending record is shown first, so the two kinds keep their order.
  assign show_frame = frame_pend_q && (frame_older_q || !seq_pend_q);
  assign log_take   = events.log_valid && events.log_ready;
  assign seq_keep   = seq_pend_q && !(log_take && !show_frame);
  assign frame_keep = frame_pend_q && !(log_take && show_frame);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seq_pend_q <= 1'b0;
      frame_pend_q <= 1'b0;
      frame_older_q <= 1'b0;
    end else begin
      seq_pend_q   <= seq_keep || seq_new;
      frame_pend_q <= frame_keep || frame_new;
      if (frame_keep) begin
        frame_older_q <= frame_older_q || !seq_keep;
      end else begin
        frame_older_q <= frame_new && !seq_keep && !seq_new;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seq_rec_q   <= '0;
      frame_rec_q <= '0;
    end else begin
      if (seq_new && !seq_keep) begin
        seq_rec_q <= seq_new_rec;
      end
      if (frame_new && !frame_keep) begin
        frame_rec_q <= frame_new_rec;
      end
    end
  end

  assign events.log_valid = seq_pend_q || frame_pend_q;
  assign events.log_rec   = show_frame ? frame_rec_q : seq_rec_q;

  // LOST RECORDS
  // A record that meets a pending one of its kind is lost. The count is registered
  // to line up with the event pulses.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      drop_q <= '0;
    end else begin
      drop_q <= LogDropW'(seq_new && seq_keep) + LogDropW'(frame_new && frame_keep);
    end
  end

  assign events.log_drop = drop_q;

endmodule
