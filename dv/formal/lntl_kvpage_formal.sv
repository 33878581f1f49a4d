// Formal harness of the whole KV cache at four pages, one layer and a window of two logical pages.
module lntl_kvpage_formal
  import lntl_pkg::*;
#(
    parameter int unsigned NumPages = 4,
    parameter int unsigned NumLayers = 1,
    parameter int unsigned WindowLen = 2,
    parameter int unsigned QueueDepth = 8,  // write-back queue of the repair engine
    parameter int unsigned DrainBase = 10,  // frame-end work, cycles without write-backs or bad pages
    parameter int unsigned DrainPerWriteback = 5,
    parameter int unsigned DrainPerBadPage = 72,
    localparam int unsigned PageW = $clog2(NumPages),
    localparam int unsigned LayerW = (NumLayers > 1) ? $clog2(NumLayers) : 1,
    localparam int unsigned ClosedMax = WindowLen - 1,
    localparam int unsigned CountW = $clog2(WindowLen),
    localparam int unsigned LogicalW = SeqW - SlotW,
    localparam int unsigned LinesPerHead = PageLines / Heads,
    localparam int unsigned BeginBound = NumLayers * (WindowLen + 3) + 2,
    localparam int unsigned BeginOpsBound = NumLayers * (WindowLen + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    // free inputs
    input logic          cmd_valid_i,
    input kv_cmd_t       cmd_i,
    input logic          kvwr_valid_i,
    input logic    [1:0] kvwr_layer_i,
    input vec_t          kvwr_key_i,
    input vec_t          kvwr_value_i,
    input logic          key_ready_i,
    input logic          value_ready_i,
    input logic          abort_i,
    input logic          log_ready_i
);

  lntl_kvcmd_if cmd ();
  lntl_kvwr_if kvwr ();
  lntl_kv_if key ();
  lntl_kv_if value ();
  lntl_abort_if abort ();
  lntl_event_if events ();

  assign cmd.valid = cmd_valid_i;
  assign cmd.cmd = cmd_i;
  assign kvwr.valid = kvwr_valid_i;
  assign kvwr.layer = kvwr_layer_i;
  assign kvwr.key = kvwr_key_i;
  assign kvwr.value = kvwr_value_i;
  assign key.ready = key_ready_i;
  assign value.ready = value_ready_i;
  assign abort.abort = abort_i;
  assign events.log_ready = log_ready_i;

  lntl_kvpage #(
      .NumPages (NumPages),
      .NumLayers(NumLayers),
      .WindowLen(WindowLen)
  ) u_kvpage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .cmd   (cmd),
      .kvwr  (kvwr),
      .key   (key),
      .value (value),
      .abort (abort),
      .events(events)
  );

  // TAPS
  logic table_idle;
  logic unit_idle;
  logic [NumLayers-1:0][CountW-1:0] closed_count;
  logic [NumLayers-1:0][ClosedMax-1:0][PageW-1:0] closed_page;
  logic [NumLayers-1:0][ClosedMax-1:0][PageSlots-1:0] closed_mask;
  logic [NumLayers-1:0][ClosedMax-1:0][LogicalW-1:0] closed_logical;
  logic [NumLayers-1:0] ping_valid;
  logic [NumLayers-1:0][PageW-1:0] ping_page;
  logic [NumLayers-1:0][PageSlots-1:0] ping_mask;
  logic [NumLayers-1:0] pong_valid;
  logic [NumLayers-1:0][PageW-1:0] pong_page;
  logic [NumPages-1:0] free;
  logic [NumPages-1:0] retired;
  logic [NumPages-1:0] bad;
  logic [NumPages-1:0] bad_set;
  seq_t frame_seq;
  logic pass_active;
  logic [LayerW-1:0] pass_layer;
  logic [1:0] player_read;
  logic [1:0][PageW-1:0] player_read_page;
  logic [1:0][PageLineW-1:0] player_read_line;
  logic [1:0] store_req;
  logic [1:0] store_write;
  logic [1:0][PageW-1:0] store_page;
  logic [4:0] writeback_count;

  assign table_idle = u_kvpage.table_idle;
  assign unit_idle = u_kvpage.unit_idle;
  assign closed_count = u_kvpage.closed_count;
  assign closed_page = u_kvpage.closed_page;
  assign closed_mask = u_kvpage.closed_mask;
  assign closed_logical = u_kvpage.u_table.closed_logical_q;
  assign ping_valid = u_kvpage.ping_valid;
  assign ping_page = u_kvpage.ping_page;
  assign ping_mask = u_kvpage.ping_mask;
  assign pong_valid = u_kvpage.pong_valid;
  assign pong_page = u_kvpage.pong_page;
  assign free = u_kvpage.u_table.free_q;
  assign retired = u_kvpage.u_table.retired_q;
  assign bad = u_kvpage.bad;
  assign bad_set = u_kvpage.bad_set;
  assign frame_seq = u_kvpage.frame_seq;
  assign pass_active = u_kvpage.pass_active_q;
  assign pass_layer = u_kvpage.pass_layer_q;
  assign player_read = u_kvpage.player_read;
  assign player_read_page = u_kvpage.player_read_page;
  assign player_read_line = u_kvpage.player_read_line;
  assign store_req = u_kvpage.store_req;
  assign store_write = u_kvpage.store_write;
  assign store_page = u_kvpage.store_page;
  assign writeback_count = 5'(u_kvpage.u_repair.queue_count_q);

  // HANDSHAKES
  logic accept;
  logic begin_accept;
  logic end_accept;

  assign accept = cmd.valid && cmd.ready;
  assign begin_accept = accept && cmd_i.op == KvBegin;
  assign end_accept = accept && (cmd_i.op == KvCommit || cmd_i.op == KvSkip);

  // FRAME STATE
  logic started_q = 1'b0;
  logic in_frame_q;
  logic have_seq_q;
  seq_t last_seq_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      have_seq_q <= 1'b0;
      last_seq_q <= '0;
    end else if (begin_accept) begin
      in_frame_q <= 1'b1;
      have_seq_q <= 1'b1;
      last_seq_q <= cmd_i.seq;
    end else if (end_accept) begin
      in_frame_q <= 1'b0;
    end
  end

  // ENVIRONMENT
  seq_t step;

  assign step = cmd_i.seq - last_seq_q;

  always_comb begin
    assume (started_q || !rst_ni);

    // begin outside a frame, pass, commit and skip inside
    assume (!cmd_valid_i || (cmd_i.op == KvBegin) == !in_frame_q);

    // a step back or of 129 frames or more comes with a flush
    assume (!cmd_valid_i || cmd_i.op != KvBegin || !have_seq_q || cmd_i.flush ||
            (step >= 16'd1 && step <= 16'd128));

    // layers that exist
    assume (!cmd_valid_i || cmd_i.op != KvPass || 32'(cmd_i.layer) < NumLayers);
    assume (!kvwr_valid_i || 32'(kvwr_layer_i) < NumLayers);
  end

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

  // NO PAGE WRITTEN AND READ IN ONE FRAME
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
    if (!rst_ni || begin_accept) begin
      read_q <= '0;
      written_q <= '0;
    end else begin
      read_q <= read_now;
      written_q <= written_now;
    end
  end

  // READS ONLY VALID SLOTS OF THE WINDOW
  logic [1:0] read_ok;
  logic window_ok;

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
      read_ok[s] = !player_read[s] || (in_frame_q && pass_active && found &&
          !free[player_read_page[s]] && !retired[player_read_page[s]] &&
          mask[2*player_read_line[s][$clog2(LinesPerHead)-1:0]+:2] != '0);
    end
  end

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
      if (ping_valid[l] && (ping_mask[l] >> frame_seq[SlotW-1:0]) != '0) begin
        window_ok = 1'b0;
      end
    end
  end

  // BEGIN BOUND
  // A close that keeps the ping shows as a longer closed list in the next cycle.
  logic [7:0] begin_cycles_q;
  logic [7:0] begin_ops_q;
  logic [7:0] begin_ops;
  logic [NumLayers-1:0][CountW-1:0] count_q;
  logic appended;

  always_comb begin
    appended = 1'b0;
    for (int l = 0; l < NumLayers; l++) begin
      appended = appended || closed_count[l] > count_q[l];
    end
  end

  assign begin_ops = begin_ops_q + 8'(u_kvpage.u_table.release_en) +
      8'(u_kvpage.u_table.alloc_en) + 8'(appended);

  always_ff @(posedge clk_i) begin
    count_q <= closed_count;
    if (!rst_ni) begin
      begin_cycles_q <= '0;
      begin_ops_q <= '0;
    end else if (begin_accept) begin
      begin_cycles_q <= 8'd1;
      begin_ops_q <= '0;
    end else if (begin_cycles_q != '0 && (!table_idle || appended)) begin
      begin_cycles_q <= table_idle ? '0 : begin_cycles_q + 8'd1;
      begin_ops_q <= begin_ops;
    end else begin
      begin_cycles_q <= '0;
    end
  end

  // FRAME-END BOUND
  // The budget grows by one bad page for every page that turns bad during the work.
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
    end else if (drain_cycles_q != '0 && !unit_idle) begin
      drain_cycles_q <= drain_cycles_q + 16'd1;
      drain_budget_q <= drain_budget_q + 16'(DrainPerBadPage) * new_bad;
    end else begin
      drain_cycles_q <= '0;
    end
  end

  // REMAINING FRAME-END WORK
  // An upper bound on the cycles left until the unit is idle, read off the table and repair state
  // machines. The induction shows that it falls by one a cycle, or rises by at most PageCost for
  // a page that turns bad, and that it never passes the budget left. State codes follow the
  // declaration order of the two state machines.
  localparam int unsigned PageCost = 69;  // retirement, copy of 64 lines and the next lookup
  localparam logic [3:0] TableCommit = 4'd4;
  localparam logic [3:0] TableSkip = 4'd5;
  localparam logic [3:0] TableWriteBack = 4'd6;
  localparam logic [3:0] TableRetire = 4'd7;
  localparam logic [3:0] TableCopy = 4'd8;
  localparam logic [2:0] RepairIdle = 3'd0;
  localparam logic [2:0] RepairPop = 3'd1;
  localparam logic [2:0] RepairRead = 3'd2;
  localparam logic [2:0] RepairWait = 3'd3;
  localparam logic [2:0] RepairCopy = 3'd4;
  localparam int unsigned CopySteps = 2 * PageLines;

  // every write-back re-read can add one bad page to the budget
  localparam int unsigned BudgetMax = DrainBase + (DrainPerWriteback + DrainPerBadPage) *
      QueueDepth + DrainPerBadPage * NumPages;

  logic [3:0] table_state;
  logic [2:0] repair_state;
  logic entry_store;
  logic [15:0] bad_work;
  logic [15:0] pop_work;
  logic [15:0] retire_work;
  logic [15:0] work;

  assign table_state = u_kvpage.u_table.state_q;
  assign repair_state = u_kvpage.u_repair.state_q;
  assign entry_store = u_kvpage.u_repair.entry_store;
  assign bad_work = 16'(PageCost) * 16'($countones(bad));

  // from a pop with the queue as it stands to the first retirement lookup
  assign pop_work = 16'(DrainPerWriteback) * 16'(writeback_count) + 16'd3 + bad_work;
  assign retire_work = (u_kvpage.u_table.found_fresh_q ? 16'd0 :
      u_kvpage.u_table.settled_q ? 16'd1 : 16'd2) + bad_work + 16'd1;

  always_comb begin
    work = '0;
    unique case (table_state)
      TableCommit, TableSkip: begin
        work = 16'(NumLayers) - 16'(u_kvpage.u_table.layer_q) + 16'd1 + pop_work;
      end
      TableWriteBack: begin
        unique case (repair_state)
          RepairIdle: work = 16'd1 + pop_work;
          RepairPop: work = pop_work;
          RepairRead: work = (u_kvpage.u_repair.read_now ? 16'd3 : 16'd4) + pop_work;
          RepairWait: work = (u_kvpage.u_repair.s2_valid_q[entry_store] ? 16'd1 : 16'd2) + pop_work;
          default: work = '0;
        endcase
      end
      TableRetire: work = retire_work;
      TableCopy: begin
        if (u_kvpage.u_repair.copy_last) begin
          work = (u_kvpage.u_repair.s1_valid_q != '0 ? 16'd2 :
              u_kvpage.u_repair.s2_valid_q != '0 ? 16'd1 : 16'd0) + 16'd1 + bad_work + 16'd1;
        end else begin
          work = 16'(CopySteps) - 16'(u_kvpage.u_repair.step_q) -
              (u_kvpage.u_repair.copy_issue ? 16'd1 : 16'd0) + 16'd3 + 16'd1 + bad_work + 16'd1;
        end
      end
      default: work = '0;
    endcase
  end

  // ABORT
  // An abort while the tables rest drops the pass at once. One during a begin or the frame-end
  // work lets that work finish, which the begin and frame-end bounds cover.
  logic abort_resting_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      abort_resting_q <= 1'b0;
    end else begin
      abort_resting_q <= abort_i && table_idle && !accept;
    end
  end

  // COVER
  always_comb begin
    if (started_q && rst_ni) begin
      cover (begin_cycles_q != '0 && table_idle && begin_ops_q >= 8'd3);
      cover (u_kvpage.u_table.retire_o && u_kvpage.u_table.copy_start_o);
      cover (player_read[0] && in_frame_q && closed_count[0] != '0 &&
             player_read_page[0] == closed_page[0][0]);
      cover (drain_cycles_q != '0 && unit_idle && drain_budget_q > 16'(DrainBase));
    end
  end

  // INDUCTION LEMMAS
  // The runs by induction need the facts below as well. Each is proved together with the
  // property, and together they are inductive.
  localparam logic [3:0] LastBeginState = 4'd3;  // idle and the three begin states of the table

  logic [NumPages-1:0] readable;
  logic view_ok;
  logic players_ok;
  logic repair_quiet;

  always_comb begin
    readable = '0;
    for (int k = 0; k < ClosedMax; k++) begin
      if (CountW'(k) < closed_count[pass_layer]) begin
        readable[closed_page[pass_layer][k]] = 1'b1;
      end
    end
    if (ping_valid[pass_layer]) begin
      readable[ping_page[pass_layer]] = 1'b1;
    end
  end

  assign view_ok = u_kvpage.view_count_q == closed_count[pass_layer] &&
      u_kvpage.view_page_q == closed_page[pass_layer] &&
      u_kvpage.view_mask_q == closed_mask[pass_layer] &&
      u_kvpage.view_ping_valid_q == ping_valid[pass_layer] &&
      u_kvpage.view_ping_page_q == ping_page[pass_layer] &&
      u_kvpage.view_ping_mask_q == ping_mask[pass_layer] &&
      u_kvpage.view_pong_valid_q == pong_valid[pass_layer] &&
      u_kvpage.view_pong_page_q == pong_page[pass_layer];

  assign players_ok =
      (!u_kvpage.u_key_pass.loaded_q || (u_kvpage.u_key_pass.active_q &&
       !u_kvpage.u_key_pass.cursor_own &&
       (u_kvpage.u_key_pass.remaining_q & ~u_kvpage.u_key_pass.mask_lines) == '0)) &&
      (!u_kvpage.u_value_pass.loaded_q || (u_kvpage.u_value_pass.active_q &&
       !u_kvpage.u_value_pass.cursor_own &&
       (u_kvpage.u_value_pass.remaining_q & ~u_kvpage.u_value_pass.mask_lines) == '0)) &&
      (!u_kvpage.u_key_pass.active_q ||
       (u_kvpage.u_key_pass.cursor_q < u_kvpage.u_key_pass.CursorPing ?
        u_kvpage.u_key_pass.cursor_q < (CountW + 1)'(u_kvpage.view_count_q) :
        u_kvpage.u_key_pass.cursor_q <= u_kvpage.u_key_pass.CursorOwn)) &&
      (!u_kvpage.u_value_pass.active_q ||
       (u_kvpage.u_value_pass.cursor_q < u_kvpage.u_value_pass.CursorPing ?
        u_kvpage.u_value_pass.cursor_q < (CountW + 1)'(u_kvpage.view_count_q) :
        u_kvpage.u_value_pass.cursor_q <= u_kvpage.u_value_pass.CursorOwn));

  assign repair_quiet = u_kvpage.u_repair.state_q == '0 && u_kvpage.u_repair.write_o == '0 &&
      u_kvpage.u_repair.s1_valid_q == '0 && u_kvpage.u_repair.s2_valid_q == '0 &&
      !u_kvpage.u_table.writeback_start_q && u_kvpage.u_table.state_q <= LastBeginState;

`ifdef CHECK_LEMMAS
  always_comb begin
    if (started_q && rst_ni) begin
      assert (32'(pass_layer) < NumLayers && 32'(u_kvpage.own_layer_q) < NumLayers);
      assert (!pass_active || (in_frame_q && table_idle && view_ok));
      assert (u_kvpage.player_busy == '0 || pass_active);
      assert (!u_kvpage.u_key_pass.active_q || u_kvpage.pass_started_q);
      assert (!u_kvpage.u_value_pass.active_q || u_kvpage.pass_started_q);
      assert (players_ok);
      assert (!in_frame_q || repair_quiet);
      assert (!in_frame_q || table_idle || (read_q == '0 && written_q == '0));
      assert (!in_frame_q || (read_q & ~readable) == '0);
      assert (!in_frame_q || !pong_valid[pass_layer] || written_q == '0 ||
              written_q == (NumPages'(1) << pong_page[pass_layer]));
      assert (!in_frame_q || pong_valid[pass_layer] || written_q == '0);
      assert (u_kvpage.fill_write == '0 || (in_frame_q && table_idle && view_ok &&
              pong_valid[pass_layer]));
      assert (!u_kvpage.fill_write[0] || u_kvpage.fill_page[0] == pong_page[pass_layer]);
      assert (!u_kvpage.fill_write[1] || u_kvpage.fill_page[1] == pong_page[pass_layer]);
    end
  end
`endif

  // SLOT TAGS OF THE READS IN FLIGHT
  // A half-line leaves the decode stage marked valid only for a slot that the tag marks valid,
  // so the tags of both pipeline stages are checked against the live table.
  localparam int unsigned LineInHeadW = $clog2(LinesPerHead);

  function automatic logic tag_ok(input logic valid, input logic own, input logic closed,
                                  input logic ping, input logic [PageW-1:0] page,
                                  input logic [LineInHeadW-1:0] line, input logic [1:0] slots);
    logic found;
    found = 1'b0;
    for (int k = 0; k < ClosedMax; k++) begin
      if (CountW'(k) < closed_count[pass_layer] && closed_page[pass_layer][k] == page &&
          closed_mask[pass_layer][k][2*line+:2] == slots) begin
        found = 1'b1;
      end
    end
    if (ping_valid[pass_layer] && ping_page[pass_layer] == page &&
        ping_mask[pass_layer][2*line+:2] == slots) begin
      found = found || ping;
    end
    return !valid || own || (found && closed != ping);
  endfunction

  logic [3:0] tags_ok;

  assign tags_ok[0] = tag_ok(u_kvpage.u_key_pass.s1_valid_q, u_kvpage.u_key_pass.s1_tag_q.own,
                             u_kvpage.u_key_pass.s1_tag_q.closed, u_kvpage.u_key_pass.s1_tag_q.ping,
                             u_kvpage.u_key_pass.s1_tag_q.page, u_kvpage.u_key_pass.s1_tag_q.line,
                             u_kvpage.u_key_pass.s1_tag_q.slots);
  assign tags_ok[1] = tag_ok(u_kvpage.u_key_pass.s2_valid_q, u_kvpage.u_key_pass.s2_tag_q.own,
                             u_kvpage.u_key_pass.s2_tag_q.closed, u_kvpage.u_key_pass.s2_tag_q.ping,
                             u_kvpage.u_key_pass.s2_tag_q.page, u_kvpage.u_key_pass.s2_tag_q.line,
                             u_kvpage.u_key_pass.s2_tag_q.slots);
  assign tags_ok[2] = tag_ok(u_kvpage.u_value_pass.s1_valid_q, u_kvpage.u_value_pass.s1_tag_q.own,
                             u_kvpage.u_value_pass.s1_tag_q.closed,
                             u_kvpage.u_value_pass.s1_tag_q.ping, u_kvpage.u_value_pass.s1_tag_q.page,
                             u_kvpage.u_value_pass.s1_tag_q.line, u_kvpage.u_value_pass.s1_tag_q.slots);
  assign tags_ok[3] = tag_ok(u_kvpage.u_value_pass.s2_valid_q, u_kvpage.u_value_pass.s2_tag_q.own,
                             u_kvpage.u_value_pass.s2_tag_q.closed,
                             u_kvpage.u_value_pass.s2_tag_q.ping, u_kvpage.u_value_pass.s2_tag_q.page,
                             u_kvpage.u_value_pass.s2_tag_q.line, u_kvpage.u_value_pass.s2_tag_q.slots);

  // TABLE LEMMAS
  // The tables alone keep the pool and the window under any error marks and repair handshakes,
  // which the table harness proves, so runs of the whole unit may take both as given.
`ifdef ASSUME_TABLE
  always_comb begin
    if (started_q && rst_ni) begin
      assume (pool_ok);
      assume (!in_frame_q || !table_idle || begin_accept || window_ok);
    end
  end
`endif

  // PROPERTIES
  // Each group is proved in a run of its own, so that every run keeps a small cone of logic.
  always_comb begin
    if (started_q && rst_ni) begin
`ifdef CHECK_POOL
      assert (pool_ok);
`endif
`ifdef CHECK_EXCLUSIVE
      assert ((read_now & written_now) == '0);
`endif
`ifdef CHECK_READS
      assert (read_ok == '1);
      assert (tags_ok == '1);
      assert ((u_kvpage.u_key_pass.slot_ok & ~u_kvpage.u_key_pass.s2_tag_q.slots) == '0);
      assert ((u_kvpage.u_value_pass.slot_ok & ~u_kvpage.u_value_pass.s2_tag_q.slots) == '0);
`endif
`ifdef CHECK_BEGIN
      assert (begin_cycles_q == '0 || table_idle || begin_cycles_q < 8'(BeginBound));
      assert (begin_cycles_q == '0 || begin_ops <= 8'(BeginOpsBound));
`endif
`ifdef CHECK_DRAIN
      assert (drain_cycles_q == '0 || unit_idle || drain_cycles_q < drain_budget_q);
      assert (drain_cycles_q == '0 || unit_idle ||
              32'(drain_cycles_q) + 32'(work) <= 32'(drain_budget_q));
      assert (drain_cycles_q == '0 || 32'(drain_budget_q) + 32'(DrainPerBadPage) *
              (32'(writeback_count) + 32'(repair_state inside {RepairRead, RepairWait})) <=
              32'(BudgetMax));
      assert (drain_cycles_q == '0 || (!in_frame_q && !pass_active &&
              u_kvpage.player_busy == '0 && u_kvpage.fill_write == '0));
      assert (table_state != TableWriteBack || repair_state inside {RepairPop, RepairRead, RepairWait} ||
              (repair_state == RepairIdle && u_kvpage.u_table.writeback_start_q));
      assert (table_state != TableCopy || repair_state == RepairCopy);
      assert (writeback_count <= 5'(QueueDepth));
      assert (drain_cycles_q == '0 || unit_idle || table_state >= TableCommit);
      assert (32'(u_kvpage.u_repair.step_q) <= CopySteps);
      assert (!(table_state inside {TableCommit, TableSkip}) ||
              32'(u_kvpage.u_table.layer_q) < NumLayers);
      assert (table_state == TableWriteBack || table_state == TableCopy ||
              (repair_state == RepairIdle && u_kvpage.u_repair.write_o == '0 &&
               u_kvpage.u_repair.s1_valid_q == '0 && u_kvpage.u_repair.s2_valid_q == '0));
      assert (table_state < TableCommit || (!pass_active && u_kvpage.player_busy == '0 &&
              u_kvpage.fill_write == '0));
      assert (!(repair_state inside {RepairPop, RepairRead}) ||
              (u_kvpage.u_repair.s1_valid_q == '0 && u_kvpage.u_repair.s2_valid_q == '0));
      assert (repair_state != RepairWait ||
              ({u_kvpage.u_repair.s1_valid_q, u_kvpage.u_repair.s2_valid_q} ==
               (entry_store ? 4'b1000 : 4'b0100)) ||
              ({u_kvpage.u_repair.s1_valid_q, u_kvpage.u_repair.s2_valid_q} ==
               (entry_store ? 4'b0010 : 4'b0001)));
      assert (!(repair_state inside {RepairIdle, RepairRead, RepairWait}) ||
              u_kvpage.u_repair.write_o == '0);
      assert (table_state != TableCopy || u_kvpage.u_repair.step_q < 2 ||
              u_kvpage.u_table.settled_q);
      assert (table_state != TableRetire || !u_kvpage.u_table.found_fresh_q ||
              (u_kvpage.u_table.found_bad_valid_q ? bad[u_kvpage.u_table.found_bad_page_q] :
               bad == '0));
      assert (!abort_resting_q || unit_idle);
`endif
    end
  end

endmodule
