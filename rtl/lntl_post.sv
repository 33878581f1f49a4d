// Post unit: activation vectors, the operand stream to the MAC, norms, residuals and the mask.
module lntl_post
  import lntl_pkg::*;
  import lntl_ctl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

           lntl_post_if.sink    ctl,
           lntl_frame_if.data   feat,
           lntl_slice_if.source act,
    output vec_t                q_vec_o,
           lntl_sum_if.sink     proj,
           lntl_slice_if.sink   gain,
           lntl_ovec_if.sink    ovec,
           lntl_kvwr_if.source  kvwr,

    output logic [SliceW-1:0] m_axis_tdata,
    output logic [    SeqW:0] m_axis_tuser,
    output logic              m_axis_tlast,
    output logic              m_axis_tvalid,
    input  logic              m_axis_tready
);

  localparam int unsigned ActDepth = 2;
  localparam int unsigned ActCountW = $clog2(ActDepth + 1);
  localparam int unsigned DestDepth = 4;
  localparam int unsigned DestPtrW = $clog2(DestDepth);
  localparam int unsigned DestCountW = $clog2(DestDepth + 1);
  localparam int unsigned SliceIdxW = $clog2(FfnDim / Lanes);
  localparam int unsigned VecSliceIdxW = $clog2(NetDim / Lanes);
  localparam int unsigned HeadW = $clog2(Heads);
  localparam logic [SliceIdxW-1:0] LastSliceVec = SliceIdxW'(NetDim / Lanes - 1);
  localparam logic [SliceIdxW-1:0] LastSliceFfn = SliceIdxW'(FfnDim / Lanes - 1);

  // VECTORS
  vec_t f_q;
  vec_t q_q;
  vec_t k_q;
  vec_t v_q;
  vec_t o_q;
  logic [FfnDim*CodeW-1:0] u_q;
  vec_t h;

  always_ff @(posedge clk_i) begin
    if (feat.valid && feat.ready) begin
      f_q <= feat.feat;
    end
  end

  assign q_vec_o = q_q;

  // COMMANDS
  logic cmd_fire;
  logic [ActCountW-1:0] act_count_q;
  logic [DestCountW-1:0] dest_count_q;
  logic norm_ready;
  logic kvwr_pending_q;

  always_comb begin
    unique case (ctl.cmd.op)
      PostAct:  ctl.cmd_ready = act_count_q != ActCountW'(ActDepth);
      PostDest: ctl.cmd_ready = dest_count_q != DestCountW'(DestDepth);
      PostNorm: ctl.cmd_ready = norm_ready;
      PostKvwr: ctl.cmd_ready = !kvwr_pending_q;
      default:  ctl.cmd_ready = 1'b1;
    endcase
  end

  assign cmd_fire = ctl.cmd_valid && ctl.cmd_ready && !ctl.frame_abort;

  // OPERAND STREAM
  act_vec_e act_vec_q[ActDepth];
  row_t act_last_row_q[ActDepth];
  logic act_read_q;
  logic act_write_q;
  logic [SliceIdxW-1:0] slice_q;
  row_t act_row_q;
  act_vec_e act_vec;
  logic [SliceIdxW-1:0] last_slice;
  logic act_push;
  logic act_pop;

  assign act_push = cmd_fire && ctl.cmd.op == PostAct;
  assign act_vec = act_vec_q[act_read_q];
  assign last_slice = (act_vec == VecU) ? LastSliceFfn : LastSliceVec;

  assign act.valid = act_count_q != '0;
  assign act.last = slice_q == last_slice;
  assign act.fin = act.last && act_row_q == act_last_row_q[act_read_q];
  assign act_pop = act.valid && act.ready && act.fin;

  always_comb begin
    unique case (act_vec)
      VecF: act.data = f_q[slice_q[VecSliceIdxW-1:0]*SliceW+:SliceW];
      VecH: act.data = h[slice_q[VecSliceIdxW-1:0]*SliceW+:SliceW];
      VecO: act.data = o_q[slice_q[VecSliceIdxW-1:0]*SliceW+:SliceW];
      default: act.data = u_q[slice_q*SliceW+:SliceW];
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (act_push) begin
      act_vec_q[act_write_q] <= ctl.cmd.vec;
      act_last_row_q[act_write_q] <= ctl.cmd.last_row;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctl.frame_abort) begin
      act_count_q <= '0;
      act_read_q <= 1'b0;
      act_write_q <= 1'b0;
      slice_q <= '0;
      act_row_q <= '0;
    end else begin
      act_count_q <= act_count_q + ActCountW'(act_push) - ActCountW'(act_pop);
      if (act_push) begin
        act_write_q <= !act_write_q;
      end
      if (act.valid && act.ready) begin
        if (!act.last) begin
          slice_q <= slice_q + 1'b1;
        end else begin
          slice_q <= '0;
          if (act.fin) begin
            act_row_q  <= '0;
            act_read_q <= !act_read_q;
          end else begin
            act_row_q <= act_row_q + 1'b1;
          end
        end
      end
    end
  end

  // RESULT DESTINATIONS
  // Results with no destination queued can only follow an abort and are dropped.
  dest_e dest_q[DestDepth];
  logic [DestPtrW-1:0] dest_read_q;
  logic [DestPtrW-1:0] dest_write_q;
  row_t dest_row_q;
  dest_e dest;
  logic dest_push;
  logic result;
  logic result_end;
  post_done_t result_done_q;

  assign dest_push = cmd_fire && ctl.cmd.op == PostDest;
  assign dest = dest_q[dest_read_q];
  assign proj.ready = 1'b1;
  assign result = proj.valid && dest_count_q != '0;
  assign result_end = result && proj.fin;

  always_ff @(posedge clk_i) begin
    if (dest_push) begin
      dest_q[dest_write_q] <= ctl.cmd.dest;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctl.frame_abort) begin
      dest_count_q <= '0;
      dest_read_q <= '0;
      dest_write_q <= '0;
      dest_row_q <= '0;
      result_done_q <= '0;
    end else begin
      dest_count_q <= dest_count_q + DestCountW'(dest_push) - DestCountW'(result_end);
      if (dest_push) begin
        dest_write_q <= dest_write_q + 1'b1;
      end
      if (result_end) begin
        dest_read_q <= dest_read_q + 1'b1;
        dest_row_q  <= '0;
      end else if (result) begin
        dest_row_q <= dest_row_q + 1'b1;
      end
      result_done_q <= '0;
      if (result_end) begin
        unique case (dest)
          DestQ:   result_done_q.q <= 1'b1;
          DestK:   result_done_q.k <= 1'b1;
          DestV:   result_done_q.v <= 1'b1;
          DestU:   result_done_q.u <= 1'b1;
          DestZ:   result_done_q.z <= 1'b1;
          default: result_done_q <= '0;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (result) begin
      unique case (dest)
        DestQ:   q_q[dest_row_q[NetIndexW-1:0]*CodeW+:CodeW] <= proj.code;
        DestK:   k_q[dest_row_q[NetIndexW-1:0]*CodeW+:CodeW] <= proj.code;
        DestV:   v_q[dest_row_q[NetIndexW-1:0]*CodeW+:CodeW] <= proj.code;
        DestU:   u_q[dest_row_q*CodeW+:CodeW] <= (proj.sum > 0) ? proj.code : CodeZero;
        default: ;
      endcase
    end
  end

  // RESIDUAL AND NORM
  logic norm_idle;
  logic x_done;
  logic h_done;

  lntl_post_norm u_norm (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (ctl.frame_abort),
      .result_valid_i(result && (dest == DestXSet || dest == DestXAdd)),
      .result_add_i  (dest == DestXAdd),
      .result_row_i  (dest_row_q[NetIndexW-1:0]),
      .result_sum_i  (proj.sum),
      .result_last_i (proj.fin),
      .gain          (gain),
      .start_i       (cmd_fire && ctl.cmd.op == PostNorm),
      .ready_o       (norm_ready),
      .idle_o        (norm_idle),
      .x_done_o      (x_done),
      .h_done_o      (h_done),
      .h_o           (h)
  );

  // ATTENTION OUTPUT
  logic [HeadW-1:0] o_count_q;
  logic o_done_q;

  assign ovec.ready = 1'b1;

  always_ff @(posedge clk_i) begin
    if (ovec.valid) begin
      o_q[ovec.head*SliceW+:SliceW] <= ovec.data;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctl.frame_abort) begin
      o_count_q <= '0;
      o_done_q  <= 1'b0;
    end else begin
      o_done_q <= ovec.valid && o_count_q == HeadW'(Heads - 1);
      if (ovec.valid) begin
        o_count_q <= o_count_q + 1'b1;
      end
    end
  end

  // OWN KEY AND VALUE
  logic kvwr_done_q;

  assign kvwr.valid = kvwr_pending_q;
  assign kvwr.key   = k_q;
  assign kvwr.value = v_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctl.frame_abort) begin
      kvwr_pending_q <= 1'b0;
      kvwr.layer <= '0;
      kvwr_done_q <= 1'b0;
    end else begin
      kvwr_done_q <= kvwr.valid && kvwr.ready;
      if (cmd_fire && ctl.cmd.op == PostKvwr) begin
        kvwr_pending_q <= 1'b1;
        kvwr.layer <= ctl.cmd.layer;
      end else if (kvwr.ready) begin
        kvwr_pending_q <= 1'b0;
      end
    end
  end

  // MASK
  logic mask_start;
  logic mask_done_q;

  assign mask_start = cmd_fire && ctl.cmd.op == PostMask;

  lntl_post_mask u_mask (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .reserve_i    (ctl.reserve),
      .reserve_seq_i(ctl.seq),
      .slot_free_o  (ctl.slot_free),
      .z_valid_i    (result && dest == DestZ),
      .z_row_i      (dest_row_q[NetIndexW-1:0]),
      .z_sum_i      (proj.sum),
      .start_i      (mask_start),
      .fallback_i   (ctl.cmd.fallback),
      .fade_i       (ctl.cmd.fade),
      .handoff_i    (ctl.handoff),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready)
  );

  // COMPLETIONS
  always_ff @(posedge clk_i) begin
    if (!rst_ni || ctl.frame_abort) begin
      mask_done_q <= 1'b0;
      ctl.done <= '0;
    end else begin
      mask_done_q <= mask_start;
      ctl.done <= result_done_q;
      ctl.done.x <= x_done;
      ctl.done.h <= h_done;
      ctl.done.o <= o_done_q;
      ctl.done.kvwr <= kvwr_done_q;
      ctl.done.mask <= mask_done_q;
    end
  end

  assign ctl.idle = act_count_q == '0 && dest_count_q == '0 && norm_idle && !kvwr_pending_q &&
      result_done_q == '0 && !o_done_q && !kvwr_done_q && !mask_done_q && ctl.done == '0;

endmodule
