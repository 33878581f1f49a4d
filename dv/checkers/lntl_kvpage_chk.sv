// Assertions bound into the KV cache.
module lntl_kvpage_chk
  import lntl_pkg::*;
#(
    parameter int unsigned NumPages = KvPages,
    parameter int unsigned NumLayers = Layers,
    parameter int unsigned WindowLen = WindowPages,
    localparam int unsigned PageW = $clog2(NumPages),
    localparam int unsigned LayerW = (NumLayers > 1) ? $clog2(NumLayers) : 1,
    localparam int unsigned ClosedMax = WindowLen - 1,
    localparam int unsigned CountW = $clog2(WindowLen),
    localparam int unsigned LogicalW = SeqW - SlotW
) (
    input logic clk_i,
    input logic rst_ni,

    // PORTS
    input logic     cmd_valid,
    input logic     cmd_ready,
    input logic     cmd_busy,
    input kv_op_e   cmd_op,
    input logic     kvwr_ready,
    input logic     key_valid,
    input logic     key_ready,
    input slice_t   key_data,
    input kv_meta_t key_meta,
    input logic     value_valid,
    input logic     value_ready,
    input slice_t   value_data,
    input kv_meta_t value_meta,
    input logic     abort,
    input logic     idle,
    input logic     log_valid,
    input logic     log_ready,
    input err_rec_t log_rec,

    // PAGE TABLES AND POOL
    input logic                                               table_idle,
    input logic [NumLayers-1:0][   CountW-1:0]                closed_count,
    input logic [NumLayers-1:0][ClosedMax-1:0][    PageW-1:0] closed_page,
    input logic [NumLayers-1:0][ClosedMax-1:0][PageSlots-1:0] closed_mask,
    input logic [NumLayers-1:0][ClosedMax-1:0][ LogicalW-1:0] closed_logical,
    input logic [NumLayers-1:0]                               ping_valid,
    input logic [NumLayers-1:0][    PageW-1:0]                ping_page,
    input logic [NumLayers-1:0][PageSlots-1:0]                ping_mask,
    input logic [NumLayers-1:0]                               pong_valid,
    input logic [NumLayers-1:0][    PageW-1:0]                pong_page,
    input logic [ NumPages-1:0]                               free,
    input logic [ NumPages-1:0]                               retired,
    input logic                                               alloc,
    input logic [    PageW-1:0]                               alloc_page,
    input seq_t                                               frame_seq,

    // STORES AND PASSES
    input logic                             pass_active,
    input logic [LayerW-1:0]                pass_layer,
    input logic                             own_valid,
    input logic [LayerW-1:0]                own_layer,
    input logic [       1:0]                read_phase,
    input logic [       1:0]                player_read,
    input logic [       1:0][    PageW-1:0] player_read_page,
    input logic [       1:0][PageLineW-1:0] player_read_line,
    input logic [       1:0]                fill_write,
    input logic [       1:0][    PageW-1:0] fill_page,
    input logic [       1:0]                repair_read,
    input logic [       1:0]                repair_write,
    input logic [       1:0]                store_req,
    input logic [       1:0]                store_write,
    input logic [       1:0][    PageW-1:0] store_page,
    input logic [       1:0]                player_busy,
    input logic [       4:0]                key_fifo_count,
    input logic [       4:0]                value_fifo_count,
    input logic [       4:0]                event_count,
    input logic                             event_push,
    input logic [       3:0]                event_sources,
    input logic                             writeback_drop,
    input logic [       3:0]                writeback_count,

    // PAGE OPERATIONS AND BAD PAGES
    input logic [  LayerW-1:0] table_layer,
    input logic                page_release,
    input logic [NumPages-1:0] bad,
    input logic [NumPages-1:0] bad_set,

    // DECODED LINES OF THE PLAYERS
    input logic [1:0]                result_valid,
    input logic [1:0]                result_own,
    input logic [1:0]                result_closed,
    input logic [1:0]                result_ping,
    input logic [1:0][    PageW-1:0] result_page,
    input logic [1:0][PageLineW-1:0] result_line,
    input logic [1:0][          1:0] result_slots,
    input logic [1:0][          1:0] result_ok
);

  localparam int unsigned LinesPerHead = PageLines / Heads;
  localparam int unsigned BeginBound = NumLayers * (WindowLen + 3) + 2;

  logic accept;
  logic begin_accept;
  logic end_accept;

  assign accept = cmd_valid && cmd_ready;
  assign begin_accept = accept && cmd_op == KvBegin;
  assign end_accept = accept && (cmd_op == KvCommit || cmd_op == KvSkip);

  // The state before the first reset is random, so checks start there. The flag alone is
  // given a start value, because it must not come up set.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic checks_on;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end
  end

  assign checks_on = rst_ni && reset_seen_q;

  // RESET AND HANDSHAKES
  a_no_transfer_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !cmd_ready && !kvwr_ready && !key_valid &&
      !value_valid)
  else $error("KV cache offers or takes a transfer in reset");

  a_known_outputs :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(
      {cmd_ready, cmd_busy, kvwr_ready, key_valid, value_valid, idle, log_valid}
  ))
  else $error("unknown KV cache control output");

  a_ready_when_idle :
  assert property (@(posedge clk_i) disable iff (!checks_on) cmd_ready |-> !cmd_busy && idle)
  else $error("KV cache ready while busy");

  a_key_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      key_valid && !key_ready |=> abort || key_valid && $stable(
      {key_data, key_meta}
  ))
  else $error("K half-line changed before it was taken");

  a_value_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      value_valid && !value_ready |=> abort || value_valid && $stable(
      {value_data, value_meta}
  ))
  else $error("V half-line changed before it was taken");

  a_log_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      log_valid && !log_ready |=> log_valid && $stable(
      log_rec
  ))
  else $error("KV event record changed before it was taken");

  a_own_tags :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      key_valid && key_meta.own |-> key_meta.ok && key_meta.block_last && key_meta.pass_last)
  else $error("own K slot without its tags");

  a_abort_drops :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      abort |=> !key_valid && !value_valid && player_busy == '0)
  else $error("stream data survived an abort");

  a_own_layer :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      pass_active && own_valid |-> own_layer == pass_layer)
  else $error("own key and value of another layer than the pass");

  // FIFOS
  a_fifo_bounds :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      key_fifo_count <= 5'd8 && value_fifo_count <= 5'd8 && event_count <= 5'd16 &&
      writeback_count <= 4'd8)
  else $error("KV cache queue over its depth");

  // A push into a full event queue would lose its counts, which the event counters must not.
  a_event_push_room :
  assert property (@(posedge clk_i) disable iff (!checks_on) event_push |-> event_count < 5'd16)
  else $error("KV event pushed into a full queue");

  // The queue takes one source a cycle, and a dropped write-back rides on the result behind it.
  a_event_sources_apart :
  assert property (@(posedge clk_i) disable iff (!checks_on) $onehot0(event_sources))
  else $error("two KV event sources in one cycle");

  a_writeback_drop_carried :
  assert property (@(posedge clk_i) disable iff (!checks_on) writeback_drop |-> event_sources[1:0] != '0)
  else $error("dropped KV write-back with no result to carry it");

  // POOL: EVERY PAGE IS EXACTLY ONE OF FREE, IN USE, RETIRED
  logic [NumPages-1:0][2:0] owners;
  logic pool_ok;

  always_comb begin
    for (int p = 0; p < NumPages; p++) begin
      owners[p] = 3'(free[p]) + 3'(retired[p]);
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

  a_pool :
  assert property (@(posedge clk_i) disable iff (!checks_on) pool_ok)
  else $error("a page is lost from the pool or held twice");

  // ALLOCATION TAKES THE LOWEST FREE PAGE
  // The table picks from a search registered a cycle earlier, so the page is checked here against
  // the pool of the allocating cycle.
  logic lowest_valid;
  logic [PageW-1:0] lowest_page;

  always_comb begin
    lowest_valid = 1'b0;
    lowest_page  = '0;
    for (int p = NumPages - 1; p >= 0; p--) begin
      if (free[p] && !retired[p]) begin
        lowest_valid = 1'b1;
        lowest_page  = PageW'(p);
      end
    end
  end

  a_alloc_lowest :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      alloc |-> lowest_valid && alloc_page == lowest_page)
  else $error("allocation missed the lowest free page");

  // NO PAGE WRITTEN AND READ IN ONE FRAME
  logic in_frame_q;
  logic [NumPages-1:0] read_q;
  logic [NumPages-1:0] written_q;
  logic [NumPages-1:0] read_now;
  logic [NumPages-1:0] written_now;

  always_comb begin
    read_now = read_q;
    written_now = written_q;
    for (int s = 0; s < 2; s++) begin
      if (in_frame_q && store_req[s]) begin
        if (store_write[s]) begin
          written_now[store_page[s]] = 1'b1;
        end else begin
          read_now[store_page[s]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      read_q <= '0;
      written_q <= '0;
    end else if (begin_accept) begin
      in_frame_q <= 1'b1;
      read_q <= '0;
      written_q <= '0;
    end else begin
      read_q <= read_now;
      written_q <= written_now;
      if (end_accept) begin
        in_frame_q <= 1'b0;
      end
    end
  end

  a_written_or_read :
  assert property (@(posedge clk_i) disable iff (!checks_on) (read_now & written_now) == '0)
  else $error("a page is written and read in one frame");

  // READS ONLY VALID SLOTS OF THE WINDOW, WRITES ONLY THE PONG
  logic [1:0] read_ok;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      logic [PageSlots-1:0] mask;
      logic found;
      found = 1'b0;
      mask  = '0;
      for (int k = 0; k < ClosedMax; k++) begin
        if (CountW'(k) < closed_count[pass_layer] &&
            closed_page[pass_layer][k] == player_read_page[s]) begin
          found = 1'b1;
          mask  = closed_mask[pass_layer][k];
        end
      end
      if (ping_valid[pass_layer] && ping_page[pass_layer] == player_read_page[s]) begin
        found = 1'b1;
        mask  = ping_mask[pass_layer];
      end
      read_ok[s] = found && !free[player_read_page[s]] && !retired[player_read_page[s]] &&
          mask[2*player_read_line[s][$clog2(LinesPerHead)-1:0]+:2] != '0;
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_store
    a_read_window :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        player_read[s] |-> pass_active && read_ok[s])
    else $error("a pass reads a line outside the valid slots of its window");

    a_write_pong :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        fill_write[s] |-> in_frame_q && pong_valid[pass_layer] &&
        fill_page[s] == pong_page[pass_layer])
    else $error("a pass writes a page other than its pong");

    a_one_access :
    assert property (@(posedge clk_i) disable iff (!checks_on) $onehot0(
        {player_read[s], repair_read[s], fill_write[s], repair_write[s]}
    ))
    else $error("two accesses to one store in a cycle");

    a_read_phase :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        (player_read[s] || repair_read[s]) |-> read_phase[s])
    else $error("store read outside its read phase");

    a_write_phase :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        (fill_write[s] || repair_write[s]) |-> !read_phase[s])
    else $error("store write outside its write phase");
  end

  // WINDOW OF EVERY LAYER DURING THE FRAME
  logic window_ok;

  always_comb begin
    logic [LogicalW-1:0] age;
    window_ok = 1'b1;
    for (int l = 0; l < NumLayers; l++) begin
      for (int k = 0; k < ClosedMax; k++) begin
        age = frame_seq[SeqW-1:SlotW] - closed_logical[l][k];
        if (CountW'(k) < closed_count[l] && (age == '0 || age >= LogicalW'(WindowLen))) begin
          window_ok = 1'b0;
        end
      end

      // no future or own slot in the ping
      if (ping_valid[l] && (ping_mask[l] >> frame_seq[SlotW-1:0]) != '0) begin
        window_ok = 1'b0;
      end
    end
  end

  a_window :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      in_frame_q && table_idle && !begin_accept |-> window_ok)
  else $error("a table holds a slot outside the causal window");

  // BEGIN BOUND
  a_begin_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      begin_accept |-> ##[1:BeginBound] table_idle)
  else $error("begin took more than %0d cycles", BeginBound);

  // BOUNDS SHARED WITH THE FORMAL HARNESS
  // A close that keeps the ping shows as a longer closed list in the next cycle, still inside the
  // layer's steps.
  localparam int unsigned LayerOpsBound = WindowLen + 2;
  localparam int unsigned DrainBase = 10;
  localparam int unsigned DrainPerWriteback = 5;
  localparam int unsigned DrainPerBadPage = 72;
  localparam int unsigned AbortBound = DrainBase + DrainPerWriteback * 8 +
      DrainPerBadPage * NumPages;

  logic [NumLayers-1:0][CountW-1:0] count_q;
  logic [LayerW-1:0] table_layer_q;
  logic in_begin_q;
  logic [7:0] layer_ops_q;
  logic [7:0] layer_ops;
  logic appended;

  always_comb begin
    appended = 1'b0;
    for (int l = 0; l < NumLayers; l++) begin
      appended = appended || closed_count[l] > count_q[l];
    end
  end

  assign layer_ops = ((table_layer != table_layer_q) ? 8'd0 : layer_ops_q) + 8'(page_release) +
      8'(alloc) + 8'(appended);

  always_ff @(posedge clk_i) begin
    count_q <= closed_count;
    table_layer_q <= table_layer;
    if (!rst_ni) begin
      in_begin_q  <= 1'b0;
      layer_ops_q <= '0;
    end else if (begin_accept) begin
      in_begin_q  <= 1'b1;
      layer_ops_q <= '0;
    end else if (in_begin_q && !table_idle) begin
      layer_ops_q <= layer_ops;
    end else begin
      in_begin_q <= 1'b0;
    end
  end

  logic closed_count_ok;

  always_comb begin
    closed_count_ok = 1'b1;
    for (int l = 0; l < NumLayers; l++) begin
      closed_count_ok = closed_count_ok && closed_count[l] <= CountW'(ClosedMax);
    end
  end

  a_closed_count :
  assert property (@(posedge clk_i) disable iff (!checks_on) closed_count_ok)
  else $error("closed list longer than %0d pages", ClosedMax);

  a_begin_layer_ops :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      in_begin_q && !table_idle |-> layer_ops <= 8'(LayerOpsBound))
  else $error("a begin did more than %0d page operations in one layer", LayerOpsBound);

  // The frame-end budget grows by one bad page for every page that turns bad during the work.
  logic [15:0] drain_cycles_q;
  logic [15:0] drain_budget_q;
  logic [15:0] new_bad;

  always_comb begin
    new_bad = '0;
    for (int p = 0; p < NumPages; p++) begin
      new_bad = new_bad + 16'(bad_set[p] && !bad[p]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      drain_cycles_q <= '0;
      drain_budget_q <= '0;
    end else if (end_accept) begin
      drain_cycles_q <= 16'd1;
      drain_budget_q <= 16'(DrainBase) + 16'(DrainPerWriteback) * 16'(writeback_count) +
          16'(DrainPerBadPage) * (16'($countones(
          bad
      )) + new_bad);
    end else if (drain_cycles_q != '0 && !idle) begin
      drain_cycles_q <= drain_cycles_q + 16'd1;
      drain_budget_q <= drain_budget_q + 16'(DrainPerBadPage) * new_bad;
    end else begin
      drain_cycles_q <= '0;
    end
  end

  a_frame_end_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      drain_cycles_q != '0 && !idle |-> drain_cycles_q < drain_budget_q)
  else $error("frame-end work ran past 10 + 5 Q + 72 B cycles");

  // a half-line leaves the decode stage marked valid only for a valid slot of the table
  logic [1:0] result_tag_ok;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      logic [$clog2(LinesPerHead)-1:0] line;
      logic found;
      line  = result_line[s][$clog2(LinesPerHead)-1:0];
      found = 1'b0;
      for (int k = 0; k < ClosedMax; k++) begin
        if (CountW'(k) < closed_count[pass_layer] &&
            closed_page[pass_layer][k] == result_page[s] &&
            closed_mask[pass_layer][k][2*line+:2] == result_slots[s]) begin
          found = result_closed[s];
        end
      end
      if (ping_valid[pass_layer] && ping_page[pass_layer] == result_page[s] &&
          ping_mask[pass_layer][2*line+:2] == result_slots[s]) begin
        found = found || result_ping[s];
      end
      result_tag_ok[s] = found && (result_ok[s] & ~result_slots[s]) == '0;
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_result
    a_result_slots :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        result_valid[s] && !result_own[s] |-> result_tag_ok[s])
    else $error("a decoded half-line is marked valid outside the valid slots of its page");
  end

  // an abort while the tables rest drops the pass at once
  a_abort_at_rest :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      abort && table_idle && !accept |=> idle)
  else $error("KV cache still busy in the cycle after an abort");

  logic [15:0] abort_cycles_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      abort_cycles_q <= '0;
    end else if (abort && !idle && abort_cycles_q == '0) begin
      abort_cycles_q <= 16'd1;
    end else if (abort_cycles_q != '0 && !idle) begin
      abort_cycles_q <= abort_cycles_q + 16'd1;
    end else begin
      abort_cycles_q <= '0;
    end
  end

  a_abort_idle_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      abort_cycles_q != '0 && !idle |-> abort_cycles_q < 16'(AbortBound))
  else $error("KV cache not idle %0d cycles after an abort", AbortBound);

  // DRAIN BOUND
  // An abort ends a pass in the next cycle. A begin and the frame-end work of the previous frame
  // run to their end, and the abort can meet either one, so the bound is the longer of the two.
  // Only pages that the frame read can be bad, which gives a tighter bound than the one above.
  localparam int unsigned ReadPages = NumLayers * WindowLen;  // closed pages and ping of every layer
  localparam int unsigned BadPagesMax = (ReadPages < NumPages) ? ReadPages : NumPages;
  localparam int unsigned FrameEndBound = DrainBase + DrainPerWriteback * 8 +
      DrainPerBadPage * BadPagesMax;
  localparam int unsigned DrainBound = (FrameEndBound > BeginBound) ? FrameEndBound : BeginBound;
  localparam int unsigned DrainW = $clog2(DrainBound + 2);

  logic unit_drain_q;
  logic [DrainW-1:0] unit_drain_cycles_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      unit_drain_q <= 1'b0;
      unit_drain_cycles_q <= '0;
    end else if (abort) begin
      unit_drain_q <= 1'b1;
      unit_drain_cycles_q <= DrainW'(1);
    end else if (unit_drain_q && idle) begin
      unit_drain_q <= 1'b0;
    end else if (unit_drain_q && unit_drain_cycles_q <= DrainW'(DrainBound)) begin
      unit_drain_cycles_q <= unit_drain_cycles_q + 1'b1;
    end
  end

  a_drain_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      unit_drain_q && !idle |-> unit_drain_cycles_q < DrainW'(DrainBound))
  else $error("KV cache not idle within %0d cycles of an abort", DrainBound);

  a_bad_within_reads :
  assert property (@(posedge clk_i) disable iff (!checks_on) $countones(bad) <= BadPagesMax)
  else $error("more bad pages than a frame reads");

  c_abort_in_table_work :
  cover property (@(posedge clk_i) disable iff (!checks_on) abort && !table_idle);
  c_abort_in_pass :
  cover property (@(posedge clk_i) disable iff (!checks_on) abort && table_idle && !idle);

endmodule

bind lntl_kvpage lntl_kvpage_chk #(
    .NumPages (NumPages),
    .NumLayers(NumLayers),
    .WindowLen(WindowLen)
) u_kvpage_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cmd_valid       (cmd.valid),
    .cmd_ready       (cmd.ready),
    .cmd_busy        (cmd.busy),
    .cmd_op          (cmd.cmd.op),
    .kvwr_ready      (kvwr.ready),
    .key_valid       (key.valid),
    .key_ready       (key.ready),
    .key_data        (key.data),
    .key_meta        (key.meta),
    .value_valid     (value.valid),
    .value_ready     (value.ready),
    .value_data      (value.data),
    .value_meta      (value.meta),
    .abort           (abort.abort),
    .idle            (abort.idle),
    .log_valid       (events.log_valid),
    .log_ready       (events.log_ready),
    .log_rec         (events.log_rec),
    .table_idle      (table_idle),
    .closed_count    (closed_count),
    .closed_page     (closed_page),
    .closed_mask     (closed_mask),
    .closed_logical  (u_table.closed_logical_q),
    .ping_valid      (ping_valid),
    .ping_page       (ping_page),
    .ping_mask       (ping_mask),
    .pong_valid      (pong_valid),
    .pong_page       (pong_page),
    .free            (u_table.free_q),
    .retired         (u_table.retired_q),
    .alloc           (u_table.alloc_en),
    .alloc_page      (u_table.alloc_page),
    .frame_seq       (frame_seq),
    .pass_active     (pass_active_q),
    .pass_layer      (pass_layer_q),
    .own_valid       (own_valid_q),
    .own_layer       (own_layer_q),
    .read_phase      (read_phase),
    .player_read     (player_read),
    .player_read_page(player_read_page),
    .player_read_line(player_read_line),
    .fill_write      (fill_write),
    .fill_page       (fill_page),
    .repair_read     (repair_read),
    .repair_write    (repair_write),
    .store_req       (store_req),
    .store_write     (store_write),
    .store_page      (store_page),
    .player_busy     (player_busy),
    .key_fifo_count  (5'(u_key_pass.fifo_count_q)),
    .value_fifo_count(5'(u_value_pass.fifo_count_q)),
    .event_count     (5'(u_event.count_q)),
    .event_push      (event_push),
    .event_sources   ({retire, repair_ue != '0, result_event}),
    .writeback_drop  (repair_drop),
    .writeback_count (4'(u_repair.queue_count_q)),
    .table_layer     (u_table.layer_q),
    .page_release    (u_table.release_en),
    .bad             (bad),
    .bad_set         (bad_set),
    .result_valid    (result_valid),
    .result_own      (result_own),
    .result_closed   (result_closed),
    .result_ping     (result_ping),
    .result_page     (result_page),
    .result_line     (result_line),
    .result_slots    (result_slots),
    .result_ok       ({u_value_pass.slot_ok, u_key_pass.slot_ok})
);
