// Cover points of the test plan, bound into the top level.
module lntl_attn_cov
  import lntl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // PORTS
    input logic s_axis_tvalid,
    input logic s_axis_tready,
    input logic s_axis_tlast,
    input logic m_axis_tready,
    input logic psel,

    // ERROR EVENTS
    input logic     [Events-1:0] inc_ingress,
    input logic     [Events-1:0] inc_seq,
    input logic     [Events-1:0] inc_kv,
    input logic     [Events-1:0] inc_wmem,
    input logic                  seq_log_valid,
    input logic                  seq_log_ready,
    input err_rec_t              seq_log_rec,
    input logic                  kv_log_valid,
    input logic                  kv_log_ready,
    input err_rec_t              kv_log_rec,
    input logic                  wgt_ce,
    input logic                  wgt_ue,
    input wgt_line_t             wgt_line,

    // SEQUENCE CHECK
    input logic frame_start,
    input logic gap_checked,
    input seq_t gap,

    // PAGE POOL
    input logic [3:0] table_state,
    input logic       retire,
    input logic       ping_valid,
    input logic       ping_bad,
    input logic       retire_has_entry,
    input logic       spare_available,

    // SEQUENCER
    input logic       abort_now,
    input logic       expired,
    input logic [1:0] layer,
    input logic [5:0] pc,

    // WEIGHT LOAD AND MASK SLOTS
    input logic       load_busy,
    input logic       weights_valid,
    input logic [1:0] mask_slot_first,
    input logic [1:0] mask_slot_second
);

  // feed-forward steps of the layer microprogram, weights g2 to the W2 residual
  localparam int unsigned PcFfnFirst = 31;
  localparam int unsigned PcFfnLast = 40;
  localparam logic [1:0] LastLayer = 2'(Layers - 1);

  // State codes of the page-table and mask-slot enums. Verilator 5.052 stops with an internal
  // fault on an enum literal reached through the hierarchy, so the codes are repeated here.
  localparam logic [3:0] TableAlloc = 4'd3;
  localparam logic [3:0] TableCommit = 4'd4;
  localparam logic [3:0] TableSkip = 4'd5;
  localparam logic [3:0] TableRetire = 4'd7;
  localparam logic [1:0] SlotFull = 2'd2;

  // The state before the first reset is random, so covers start there. The flag alone is given a
  // start value, because it must not come up set.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic checks_on;
  logic in_reset_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end
    in_reset_q <= !rst_ni;
  end

  assign checks_on = rst_ni && reset_seen_q;

  // ERROR KINDS
  logic [Events-1:0] inc;

  assign inc = inc_ingress | inc_seq | inc_kv | inc_wmem;

  // All instances of a cover in a generate loop share one counter in the coverage tool, so each
  // point is written out.
  c_event_kv_ce :
  cover property (@(posedge clk_i) disable iff (!checks_on) inc[EvKvCe]);

  c_event_kv_ue :
  cover property (@(posedge clk_i) disable iff (!checks_on) inc[EvKvUe]);

  c_event_kv_retire :
  cover property (@(posedge clk_i) disable iff (!checks_on) inc[EvKvRetire]);

  c_event_kv_wb_drop :
  cover property (@(posedge clk_i) disable iff (!checks_on) inc[EvKvWbDrop]);

  c_event_w_ce :
  cover property (@(posedge clk_i) disable iff (!checks_on) inc[EvWCe]);

  c_event_w_ue :
  cover property (@(posedge clk_i) disable iff (!checks_on) inc[EvWUe]);

  c_event_w_scrub_ue :
  cover property (@(posedge clk_i) disable iff (!checks_on) inc[EvWScrubUe]);

  c_event_w_wb_drop :
  cover property (@(posedge clk_i) disable iff (!checks_on) inc[EvWWbDrop]);

  c_event_crc_fail :
  cover property (@(posedge clk_i) disable iff (!checks_on) inc[EvCrcFail]);

  c_event_axi_err :
  cover property (@(posedge clk_i) disable iff (!checks_on) inc[EvAxiErr]);

  c_event_stray_r :
  cover property (@(posedge clk_i) disable iff (!checks_on) inc[EvStrayR]);

  c_event_deadline :
  cover property (@(posedge clk_i) disable iff (!checks_on) inc[EvDeadline]);

  c_event_seq_gap :
  cover property (@(posedge clk_i) disable iff (!checks_on) inc[EvSeqGap]);

  c_event_seq_flush :
  cover property (@(posedge clk_i) disable iff (!checks_on) inc[EvSeqFlush]);

  c_event_seq_back :
  cover property (@(posedge clk_i) disable iff (!checks_on) inc[EvSeqBack]);

  c_event_frame_bad :
  cover property (@(posedge clk_i) disable iff (!checks_on) inc[EvFrameBad]);

  // ERROR KINDS BY LAYER
  // KV and deadline records carry their layer. A weight line gives its layer by its place in the
  // image.
  logic kv_record;
  logic seq_record;
  logic wgt_in_layers;
  logic [1:0] wgt_layer;

  assign kv_record = kv_log_valid && kv_log_ready;
  assign seq_record = seq_log_valid && seq_log_ready;
  assign wgt_in_layers = wgt_line >= wgt_line_t'(LayerBase) &&
      wgt_line < wgt_line_t'(LayerBase + Layers * LayerLines);
  assign wgt_layer = 2'((wgt_line - wgt_line_t'(LayerBase)) / wgt_line_t'(LayerLines));

  c_kv_ce_0 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      kv_record && kv_log_rec.kind == EvKvCe && kv_log_rec.layer == 2'd0);

  c_kv_ce_1 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      kv_record && kv_log_rec.kind == EvKvCe && kv_log_rec.layer == 2'd1);

  c_kv_ce_2 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      kv_record && kv_log_rec.kind == EvKvCe && kv_log_rec.layer == 2'd2);

  c_kv_ce_3 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      kv_record && kv_log_rec.kind == EvKvCe && kv_log_rec.layer == 2'd3);

  c_kv_ue_0 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      kv_record && kv_log_rec.kind == EvKvUe && kv_log_rec.layer == 2'd0);

  c_kv_ue_1 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      kv_record && kv_log_rec.kind == EvKvUe && kv_log_rec.layer == 2'd1);

  c_kv_ue_2 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      kv_record && kv_log_rec.kind == EvKvUe && kv_log_rec.layer == 2'd2);

  c_kv_ue_3 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      kv_record && kv_log_rec.kind == EvKvUe && kv_log_rec.layer == 2'd3);

  c_kv_retire_0 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      kv_record && kv_log_rec.kind == EvKvRetire && kv_log_rec.layer == 2'd0);

  c_kv_retire_1 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      kv_record && kv_log_rec.kind == EvKvRetire && kv_log_rec.layer == 2'd1);

  c_kv_retire_2 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      kv_record && kv_log_rec.kind == EvKvRetire && kv_log_rec.layer == 2'd2);

  c_kv_retire_3 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      kv_record && kv_log_rec.kind == EvKvRetire && kv_log_rec.layer == 2'd3);

  c_weight_ce_0 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      wgt_ce && wgt_in_layers && wgt_layer == 2'd0);

  c_weight_ce_1 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      wgt_ce && wgt_in_layers && wgt_layer == 2'd1);

  c_weight_ce_2 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      wgt_ce && wgt_in_layers && wgt_layer == 2'd2);

  c_weight_ce_3 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      wgt_ce && wgt_in_layers && wgt_layer == 2'd3);

  c_weight_ue_0 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      wgt_ue && wgt_in_layers && wgt_layer == 2'd0);

  c_weight_ue_1 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      wgt_ue && wgt_in_layers && wgt_layer == 2'd1);

  c_weight_ue_2 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      wgt_ue && wgt_in_layers && wgt_layer == 2'd2);

  c_weight_ue_3 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      wgt_ue && wgt_in_layers && wgt_layer == 2'd3);

  c_deadline_0 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      seq_record && seq_log_rec.kind == EvDeadline && seq_log_rec.layer == 2'd0);

  c_deadline_1 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      seq_record && seq_log_rec.kind == EvDeadline && seq_log_rec.layer == 2'd1);

  c_deadline_2 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      seq_record && seq_log_rec.kind == EvDeadline && seq_log_rec.layer == 2'd2);

  c_deadline_3 :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      seq_record && seq_log_rec.kind == EvDeadline && seq_log_rec.layer == 2'd3);

  // SEQUENCE GAPS
  logic gap_seen;

  assign gap_seen = frame_start && gap_checked;

  c_gap_1 :
  cover property (@(posedge clk_i) disable iff (!checks_on) gap_seen && gap == seq_t'(1));

  c_gap_112 :
  cover property (@(posedge clk_i) disable iff (!checks_on) gap_seen && gap == seq_t'(112));

  c_gap_127 :
  cover property (@(posedge clk_i) disable iff (!checks_on) gap_seen && gap == seq_t'(127));

  c_gap_128 :
  cover property (@(posedge clk_i) disable iff (!checks_on) gap_seen && gap == seq_t'(128));

  c_gap_32767 :
  cover property (@(posedge clk_i) disable iff (!checks_on) gap_seen && gap == seq_t'(32767));

  c_gap_backward :
  cover property (@(posedge clk_i) disable iff (!checks_on) gap_seen && gap[SeqW-1]);

  // RETIREMENT AND THE POOL
  logic retire_at_commit;
  logic skip_with_bad_ping;
  logic retire_after_frame;
  logic alloc_step;
  logic mask_slots_full;

  assign retire_at_commit = retire && table_state == TableCommit;
  assign skip_with_bad_ping = table_state == TableSkip && ping_valid && ping_bad;
  assign retire_after_frame = retire && table_state == TableRetire;
  assign alloc_step = table_state == TableAlloc;
  assign mask_slots_full = mask_slot_first == SlotFull && mask_slot_second == SlotFull;

  c_retire_with_spare :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      retire_after_frame && retire_has_entry && spare_available);

  c_retire_without_spare :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      retire_after_frame && retire_has_entry && !spare_available);

  c_pool_empty :
  cover property (@(posedge clk_i) disable iff (!checks_on) alloc_step && !spare_available);

  // CORNER CASES
  // a double-bit error in the page written by the previous frame, found while it is the read copy
  c_rotated_page_commit :
  cover property (@(posedge clk_i) disable iff (!checks_on) retire_at_commit);

  c_rotated_page_abort :
  cover property (@(posedge clk_i) disable iff (!checks_on) skip_with_bad_ping);

  c_deadline_last_ffn :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      abort_now && expired && layer == LastLayer &&
      pc >= 6'(PcFfnFirst) && pc <= 6'(PcFfnLast));

  // The registers still hold their state in the first cycle of reset.
  logic had_weights_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      had_weights_q <= 1'b0;
    end else if (weights_valid) begin
      had_weights_q <= 1'b1;
    end
  end

  c_reset_in_reload :
  cover property (@(posedge clk_i) reset_seen_q && !in_reset_q && !rst_ni && load_busy && had_weights_q);

  c_mask_backpressure :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      mask_slots_full && !m_axis_tready && s_axis_tvalid && s_axis_tready && s_axis_tlast);

  c_apb_after_reset :
  cover property (@(posedge clk_i) disable iff (!checks_on) in_reset_q && psel);

endmodule

bind lntl_attn lntl_attn_cov u_attn_cov (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .s_axis_tvalid     (s_axis_feat_tvalid),
    .s_axis_tready     (s_axis_feat_tready),
    .s_axis_tlast      (s_axis_feat_tlast),
    .m_axis_tready     (m_axis_mask_tready),
    .psel              (s_apb_psel),
    .inc_ingress       (ev_ingress.inc),
    .inc_seq           (ev_seq.inc),
    .inc_kv            (ev_kv.inc),
    .inc_wmem          (ev_wmem.inc),
    .seq_log_valid     (ev_seq.log_valid),
    .seq_log_ready     (ev_seq.log_ready),
    .seq_log_rec       (ev_seq.log_rec),
    .kv_log_valid      (ev_kv.log_valid),
    .kv_log_ready      (ev_kv.log_ready),
    .kv_log_rec        (ev_kv.log_rec),
    .wgt_ce            (u_wmem.inc[lntl_pkg::EvWCe]),
    .wgt_ue            (u_wmem.inc[lntl_pkg::EvWUe]),
    .wgt_line          (u_wmem.read_line),
    .frame_start       (u_ingress.start),
    .gap_checked       (u_ingress.check),
    .gap               (u_ingress.gap),
    .table_state       (u_kvpage.u_table.state_q),
    .retire            (u_kvpage.u_table.retire_en),
    .ping_valid        (u_kvpage.u_table.ping_valid_q[u_kvpage.u_table.layer_q]),
    .ping_bad          (u_kvpage.u_table.ping_bad),
    .retire_has_entry  (u_kvpage.u_table.found_ref_valid_q),
    .spare_available   (u_kvpage.u_table.pick_valid),
    .abort_now         (u_seq.abort_now),
    .expired           (u_seq.expired),
    .layer             (u_seq.layer_q),
    .pc                (u_seq.pc_q),
    .load_busy         (u_wmem.u_loader.busy_o),
    .weights_valid     (wgt_ctl.weights_valid),
    .mask_slot_first   (u_post.u_mask.slot_state_q[0]),
    .mask_slot_second  (u_post.u_mask.slot_state_q[1])
);
