// Assertions bound into the feature stream intake.
module lntl_ingress_chk
  import lntl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // FEATURE STREAM
    input slice_t s_axis_tdata,
    input seq_t   s_axis_tuser,
    input logic   s_axis_tlast,
    input logic   s_axis_tvalid,
    input logic   s_axis_tready,

    // FRAME HAND-OVER
    input logic   frame_valid,
    input logic   frame_ready,
    input frame_t frame_desc,
    input vec_t   frame_feat,

    // EVENTS
    input logic     [  Events-1:0] inc,
    input logic                    log_valid,
    input logic                    log_ready,
    input err_rec_t                log_rec,
    input logic     [LogDropW-1:0] log_drop,

    // HOST FLUSH
    input logic flush_req,

    // INTERNAL
    input logic [1:0] full,
    input logic       wr_ptr,
    input logic       start,
    input logic       close,
    input logic       stage_take,
    input logic       take_flush
);

  localparam logic [Events-1:0] IngressKinds = Events'(
      (1 << EvSeqGap) | (1 << EvSeqFlush) | (1 << EvSeqBack) | (1 << EvFrameBad));

  // The state before the first reset is random, so checks start there. The flag alone is
  // given a start value, because it must not come up set.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic checks_on;

  // HOST FLUSH REFERENCE
  logic beat_in;
  logic stage_pass;  // staged beat leaves without starting a frame
  logic owed_next;
  logic owed_port_q;  // flush owed to the next beat transferred
  logic owed_stage_q;  // flush owed to the staged beat if it starts a frame

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end
  end

  assign checks_on = rst_ni && reset_seen_q;

  // HOST FLUSH REFERENCE
  // The owed flush rides on the beats instead of staying pending, so the model
  // does not share the intake's bookkeeping. A beat transferred in the cycle of
  // the request pulse is one cycle past the access phase and takes the flush.
  assign beat_in = s_axis_tvalid && s_axis_tready;
  assign stage_pass = stage_take && !start;
  assign owed_next = owed_port_q || flush_req || (stage_pass && owed_stage_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owed_port_q  <= 1'b0;
      owed_stage_q <= 1'b0;
    end else if (beat_in) begin
      owed_port_q  <= 1'b0;
      owed_stage_q <= owed_next;
    end else begin
      owed_port_q <= owed_next;
      if (stage_take) begin
        owed_stage_q <= 1'b0;
      end
    end
  end

  // RESET
  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !s_axis_tready)
  else $error("TREADY high in reset");

  a_no_frame_after_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !frame_valid)
  else $error("frame valid right after reset");

  a_known_outputs :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(
      {s_axis_tready, frame_valid, log_valid, log_drop, inc}
  ))
  else $error("unknown control output");

  // FEATURE STREAM
  // The first property checks the stream source in the testbench.
  a_axis_source_holds :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      s_axis_tvalid && !s_axis_tready |=>
      s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tuser
  ) && $stable(
      s_axis_tlast
  ))
  else $error("stream source changed a beat before TREADY");

  a_no_ready_when_full :
  assert property (@(posedge clk_i) disable iff (!checks_on) &full |-> !s_axis_tready)
  else $error("TREADY high with both frame buffers full");

  // FRAME HAND-OVER
  a_frame_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      frame_valid && !frame_ready |=>
      frame_valid && $stable(
      frame_desc
  ) && $stable(
      frame_feat
  ))
  else $error("frame descriptor or features changed while valid");

  a_frame_known :
  assert property (@(posedge clk_i) disable iff (!checks_on) frame_valid |-> !$isunknown(
      frame_desc
  ))
  else $error("unknown frame descriptor");

  a_write_free_buffer :
  assert property (@(posedge clk_i) disable iff (!checks_on) start || close |-> !full[wr_ptr])
  else $error("frame written into a full buffer");

  // HOST FLUSH
  a_host_flush_taken :
  assert property (@(posedge clk_i) disable iff (!checks_on) start && owed_stage_q |-> take_flush)
  else $error("frame did not take the host flush owed to it");

  a_host_flush_owed :
  assert property (@(posedge clk_i) disable iff (!checks_on) start && take_flush |-> owed_stage_q)
  else $error("frame took a host flush requested after its first beat");

  // EVENTS
  a_own_kinds :
  assert property (@(posedge clk_i) disable iff (!checks_on) (inc & ~IngressKinds) == '0)
  else $error("ingress pulsed another unit's event");

  a_log_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      log_valid && !log_ready |=> log_valid && $stable(
      log_rec
  ))
  else $error("log record changed while waiting");

  a_log_kind :
  assert property (@(posedge clk_i) disable iff (!checks_on) log_valid |-> IngressKinds[log_rec.kind])
  else $error("ingress logged another unit's event");

  // COVER
  c_both_full :
  cover property (@(posedge clk_i) disable iff (!checks_on) &full && s_axis_tvalid);
  c_frame_bad :
  cover property (@(posedge clk_i) disable iff (!checks_on) inc[EvFrameBad]);
  c_log_wait :
  cover property (@(posedge clk_i) disable iff (!checks_on) log_valid && !log_ready);
  c_flush_behind_stage :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      flush_req && owed_stage_q && !stage_take);

endmodule

bind lntl_ingress lntl_ingress_chk u_ingress_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tuser (s_axis_tuser),
    .s_axis_tlast (s_axis_tlast),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .frame_valid  (frame.valid),
    .frame_ready  (frame.ready),
    .frame_desc   (frame.desc),
    .frame_feat   (frame.feat),
    .inc          (events.inc),
    .log_valid    (events.log_valid),
    .log_ready    (events.log_ready),
    .log_rec      (events.log_rec),
    .log_drop     (events.log_drop),
    .flush_req    (regs.flush_req),
    .full         (full_q),
    .wr_ptr       (wr_ptr_q),
    .start        (start),
    .close        (close),
    .stage_take   (stage_take),
    .take_flush   (take_flush)
);
