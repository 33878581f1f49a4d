// Formal harness of the KV page tables alone, with every error mark and repair handshake free.
module lntl_kv_table_formal
  import lntl_pkg::*;
#(
    parameter int unsigned NumPages = 4,
    parameter int unsigned NumLayers = 1,
    parameter int unsigned WindowLen = 2,
    localparam int unsigned PageW = $clog2(NumPages),
    localparam int unsigned LayerW = (NumLayers > 1) ? $clog2(NumLayers) : 1,
    localparam int unsigned ClosedMax = WindowLen - 1,
    localparam int unsigned CountW = $clog2(WindowLen),
    localparam int unsigned LogicalW = SeqW - SlotW
) (
    input logic clk_i,
    input logic rst_ni,

    // free inputs
    input logic                 begin_i,
    input seq_t                 begin_seq_i,
    input logic                 begin_flush_i,
    input logic                 commit_i,
    input logic                 skip_i,
    input logic [ NumPages-1:0] bad_set_i,
    input logic [   LayerW-1:0] ping_ue_layer_i,
    input logic [PageSlots-1:0] ping_ue_set_i,
    input logic                 writeback_done_i,
    input logic                 copy_done_i,
    input logic [PageSlots-1:0] copy_ue_i
);

  logic idle;
  seq_t frame_seq;
  logic [SlotW-1:0] frame_slot;
  logic [NumPages-1:0] bad;
  logic writeback_start;
  logic copy_start;
  logic [PageW-1:0] copy_source;
  logic [PageW-1:0] copy_target;
  logic [PageSlots-1:0] copy_mask;
  logic [NumLayers-1:0][CountW-1:0] closed_count;
  logic [NumLayers-1:0][ClosedMax-1:0][PageW-1:0] closed_page;
  logic [NumLayers-1:0][ClosedMax-1:0][PageSlots-1:0] closed_mask;
  logic [NumLayers-1:0] ping_valid;
  logic [NumLayers-1:0][PageW-1:0] ping_page;
  logic [NumLayers-1:0][PageSlots-1:0] ping_mask;
  logic [NumLayers-1:0] pong_valid;
  logic [NumLayers-1:0][PageW-1:0] pong_page;
  logic retire;
  logic [PageW-1:0] retire_page;
  logic [LayerW-1:0] retire_layer;

  lntl_kv_table #(
      .NumPages (NumPages),
      .NumLayers(NumLayers),
      .WindowLen(WindowLen)
  ) u_table (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .begin_i          (begin_i),
      .begin_seq_i      (begin_seq_i),
      .begin_flush_i    (begin_flush_i),
      .commit_i         (commit_i),
      .skip_i           (skip_i),
      .idle_o           (idle),
      .frame_seq_o      (frame_seq),
      .frame_slot_o     (frame_slot),
      .bad_set_i        (bad_set_i),
      .bad_o            (bad),
      .ping_ue_layer_i  (ping_ue_layer_i),
      .ping_ue_set_i    (ping_ue_set_i),
      .writeback_start_o(writeback_start),
      .writeback_done_i (writeback_done_i),
      .copy_start_o     (copy_start),
      .copy_source_o    (copy_source),
      .copy_target_o    (copy_target),
      .copy_mask_o      (copy_mask),
      .copy_done_i      (copy_done_i),
      .copy_ue_i        (copy_ue_i),
      .closed_count_o   (closed_count),
      .closed_page_o    (closed_page),
      .closed_mask_o    (closed_mask),
      .ping_valid_o     (ping_valid),
      .ping_page_o      (ping_page),
      .ping_mask_o      (ping_mask),
      .pong_valid_o     (pong_valid),
      .pong_page_o      (pong_page),
      .retire_o         (retire),
      .retire_page_o    (retire_page),
      .retire_layer_o   (retire_layer)
  );

  // HARNESS STATE
  logic started_q = 1'b0;
  logic in_frame_q;
  logic have_seq_q;
  seq_t last_seq_q;
  logic [NumPages-1:0] read_seen_q;
  logic [NumPages-1:0] written_seen_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // PAGES THE FRAME CAN READ AND WRITE
  logic [NumPages-1:0] readable;
  logic [NumPages-1:0] writable;
  logic [NumPages-1:0][2:0] owners;
  logic pool_ok;
  logic count_ok;

  always_comb begin
    readable = '0;
    writable = '0;
    count_ok = 1'b1;
    for (int l = 0; l < NumLayers; l++) begin
      count_ok = count_ok && closed_count[l] <= CountW'(ClosedMax);
      for (int k = 0; k < ClosedMax; k++) begin
        if (CountW'(k) < closed_count[l]) begin
          readable[closed_page[l][k]] = 1'b1;
        end
      end
      if (ping_valid[l]) begin
        readable[ping_page[l]] = 1'b1;
      end
      if (pong_valid[l]) begin
        writable[pong_page[l]] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPages; p++) begin
      owners[p] = 3'(u_table.free_q[p]) + 3'(u_table.retired_q[p]);
      for (int l = 0; l < NumLayers; l++) begin
        for (int k = 0; k < ClosedMax; k++) begin
          if (CountW'(k) < closed_count[l] && closed_page[l][k] == PageW'(p)) begin
            owners[p] = owners[p] + 3'd1;
          end
        end
        if (ping_valid[l] && ping_page[l] == PageW'(p)) begin
          owners[p] = owners[p] + 3'd1;
        end
        if (pong_valid[l] && pong_page[l] == PageW'(p)) begin
          owners[p] = owners[p] + 3'd1;
        end
      end
    end
    pool_ok = 1'b1;
    for (int p = 0; p < NumPages; p++) begin
      pool_ok = pool_ok && owners[p] == 3'd1;
    end
  end

  // CAUSAL WINDOW OF THE FRAME IN FLIGHT
  logic window_ok;

  always_comb begin
    logic [LogicalW-1:0] age;
    window_ok = 1'b1;
    for (int l = 0; l < NumLayers; l++) begin
      for (int k = 0; k < ClosedMax; k++) begin
        age = frame_seq[SeqW-1:SlotW] - u_table.closed_logical_q[l][k];
        if (CountW'(k) < closed_count[l] && (age == '0 || age >= LogicalW'(WindowLen))) begin
          window_ok = 1'b0;
        end
      end
      if (ping_valid[l] && (ping_mask[l] >> frame_seq[SlotW-1:0]) != '0) begin
        window_ok = 1'b0;
      end
    end
  end

  // passes run only while the tables rest inside a frame
  logic reading;

  assign reading = in_frame_q && idle;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      have_seq_q <= 1'b0;
      last_seq_q <= '0;
      read_seen_q <= '0;
      written_seen_q <= '0;
    end else if (begin_i && idle) begin
      in_frame_q <= 1'b1;
      have_seq_q <= 1'b1;
      last_seq_q <= begin_seq_i;
      read_seen_q <= '0;
      written_seen_q <= '0;
    end else if ((commit_i || skip_i) && idle) begin
      in_frame_q <= 1'b0;
    end else if (reading) begin
      read_seen_q <= read_seen_q | readable;
      written_seen_q <= written_seen_q | writable;
    end
  end

  // ENVIRONMENT
  seq_t step;

  assign step = begin_seq_i - last_seq_q;

  always_comb begin
    assume (started_q || !rst_ni);

    // at most one command, begin outside a frame, commit or skip inside
    assume (32'(begin_i) + 32'(commit_i) + 32'(skip_i) <= 1);
    assume (!begin_i || !in_frame_q);
    assume (!(commit_i || skip_i) || in_frame_q);

    // a step back or of 129 frames or more comes with a flush
    assume (!begin_i || !have_seq_q || begin_flush_i || (step >= 16'd1 && step <= 16'd128));
  end

  // PAGE OPERATIONS OF ONE BEGIN
  logic [3:0] begin_ops_q;
  logic [NumLayers-1:0][CountW-1:0] count_q;
  logic appended;

  always_comb begin
    appended = 1'b0;
    for (int l = 0; l < NumLayers; l++) begin
      appended = appended || closed_count[l] > count_q[l];
    end
  end

  always_ff @(posedge clk_i) begin
    count_q <= closed_count;
    if (!rst_ni || (begin_i && idle)) begin
      begin_ops_q <= '0;
    end else if (in_frame_q && (!idle || appended)) begin
      begin_ops_q <= begin_ops_q + 4'(u_table.release_en) + 4'(u_table.alloc_en) + 4'(appended);
    end
  end

  always_comb begin
    if (started_q && rst_ni) begin
      cover (in_frame_q && idle && begin_ops_q == 4'd3);
      cover (retire && copy_start);
    end
  end

  // PROPERTIES
  always_comb begin
    if (started_q && rst_ni) begin
      assert (pool_ok);
      assert (count_ok);
      assert (((read_seen_q | (reading ? readable : '0)) &
               (written_seen_q | (reading ? writable : '0))) == '0);
      assert (!reading || window_ok);
    end
  end

endmodule
