// Paged key-value cache with SECDED, ping-pong write pages and spare-page remapping.
module lntl_kvpage
  import lntl_pkg::*;
#(
    parameter int unsigned NumPages = KvPages,
    parameter int unsigned NumLayers = Layers,
    parameter int unsigned WindowLen = WindowPages,
    localparam int unsigned PageW = $clog2(NumPages),
    localparam int unsigned LayerW = (NumLayers > 1) ? $clog2(NumLayers) : 1,
    localparam int unsigned ClosedMax = WindowLen - 1,
    localparam int unsigned CountW = $clog2(WindowLen),
    localparam int unsigned NumBanks = (NumPages + PagesPerBank - 1) / PagesPerBank
) (
    input logic clk_i,
    input logic rst_ni,

    lntl_kvcmd_if.sink   cmd,
    lntl_kvwr_if.sink    kvwr,
    lntl_kv_if.source    key,
    lntl_kv_if.source    value,
    lntl_abort_if.unit   abort,
    lntl_event_if.source events
);

  localparam int unsigned RowPageW = $clog2(PagesPerBank);
  localparam int unsigned BankW = (NumBanks > 1) ? $clog2(NumBanks) : 1;
  localparam int unsigned WidePageW = BankW + RowPageW;
  localparam int unsigned KeyOkDepth = 128;
  localparam int unsigned KeyOkCountW = $clog2(KeyOkDepth + 1);
  localparam int unsigned StoreK = 0;
  localparam int unsigned StoreV = 1;

  // STORE PHASE
  // K reads in even cycles and V in odd ones. Each store writes in the cycles it does not read.
  logic phase_q;
  logic [1:0] read_phase;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
    end
  end

  assign read_phase = {phase_q, !phase_q};

  // OWN KEY AND VALUE
  logic own_valid_q;
  logic [LayerW-1:0] own_layer_q;
  vec_t own_key_q;
  vec_t own_value_q;

  // COMMAND STATE
  logic table_idle;
  logic pass_active_q;
  logic pass_started_q;
  logic [LayerW-1:0] pass_layer_q;
  logic pass_start;
  logic pass_done;
  logic repair_busy;
  logic [1:0] player_busy;
  logic [1:0] fill_write;
  logic unit_idle;
  logic accept;
  logic drop;

  assign drop = abort.abort;
  assign unit_idle = table_idle && !pass_active_q && !repair_busy && fill_write == '0;
  assign accept = cmd.valid && cmd.ready;
  assign cmd.ready = unit_idle && rst_ni;
  assign cmd.busy = !unit_idle;
  assign abort.idle = unit_idle;

  assign pass_start = pass_active_q && !pass_started_q && own_valid_q &&
      own_layer_q == pass_layer_q && !drop;
  assign pass_done = pass_active_q && pass_started_q && player_busy == '0 && fill_write == '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pass_active_q  <= 1'b0;
      pass_started_q <= 1'b0;
      pass_layer_q   <= '0;
    end else if (drop) begin
      pass_active_q  <= 1'b0;
      pass_started_q <= 1'b0;
    end else if (accept && cmd.cmd.op == KvPass) begin
      pass_active_q  <= 1'b1;
      pass_started_q <= 1'b0;
      pass_layer_q   <= LayerW'(cmd.cmd.layer);
    end else if (pass_done) begin
      pass_active_q  <= 1'b0;
      pass_started_q <= 1'b0;
    end else if (pass_start) begin
      pass_started_q <= 1'b1;
    end
  end

  // the buffer is held until the pass that plays it is over
  assign kvwr.ready = !own_valid_q && rst_ni;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      own_valid_q <= 1'b0;
      own_layer_q <= '0;
    end else if (drop || pass_done) begin
      own_valid_q <= 1'b0;
    end else if (kvwr.valid && kvwr.ready) begin
      own_valid_q <= 1'b1;
      own_layer_q <= LayerW'(kvwr.layer);
    end
  end

  always_ff @(posedge clk_i) begin
    if (kvwr.valid && kvwr.ready) begin
      own_key_q   <= kvwr.key;
      own_value_q <= kvwr.value;
    end
  end

  // PAGE TABLES AND POOL
  seq_t frame_seq;
  logic [SlotW-1:0] frame_slot;
  logic [NumPages-1:0] bad;
  logic [NumPages-1:0] bad_set;
  logic [NumPages-1:0] repair_bad_set;
  logic [PageSlots-1:0] ping_ue_set;
  logic writeback_start;
  logic writeback_done;
  logic copy_start;
  logic [PageW-1:0] copy_source;
  logic [PageW-1:0] copy_target;
  logic [PageSlots-1:0] copy_mask;
  logic copy_done;
  logic [PageSlots-1:0] copy_ue;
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
      .begin_i          (accept && cmd.cmd.op == KvBegin),
      .begin_seq_i      (cmd.cmd.seq),
      .begin_flush_i    (cmd.cmd.flush),
      .commit_i         (accept && cmd.cmd.op == KvCommit),
      .skip_i           (accept && cmd.cmd.op == KvSkip),
      .idle_o           (table_idle),
      .frame_seq_o      (frame_seq),
      .frame_slot_o     (frame_slot),
      .bad_set_i        (bad_set),
      .bad_o            (bad),
      .ping_ue_layer_i  (pass_layer_q),
      .ping_ue_set_i    (ping_ue_set),
      .writeback_start_o(writeback_start),
      .writeback_done_i (writeback_done),
      .copy_start_o     (copy_start),
      .copy_source_o    (copy_source),
      .copy_target_o    (copy_target),
      .copy_mask_o      (copy_mask),
      .copy_done_i      (copy_done),
      .copy_ue_i        (copy_ue),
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

  // PASS LAYER VIEW
  // The tables rest during a pass, so the pass layer's entries are registered when the command is
  // taken. This keeps the layer multiplexer out of the read address path to the macros.
  logic [CountW-1:0] view_count_q;
  logic [ClosedMax-1:0][PageW-1:0] view_page_q;
  logic [ClosedMax-1:0][PageSlots-1:0] view_mask_q;
  logic view_ping_valid_q;
  logic [PageW-1:0] view_ping_page_q;
  logic [PageSlots-1:0] view_ping_mask_q;
  logic view_pong_valid_q;
  logic [PageW-1:0] view_pong_page_q;
  logic [LayerW-1:0] cmd_layer;

  assign cmd_layer = LayerW'(cmd.cmd.layer);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      view_count_q <= '0;
      view_page_q <= '0;
      view_mask_q <= '0;
      view_ping_valid_q <= 1'b0;
      view_ping_page_q <= '0;
      view_ping_mask_q <= '0;
      view_pong_valid_q <= 1'b0;
      view_pong_page_q <= '0;
    end else if (accept && cmd.cmd.op == KvPass) begin
      view_count_q <= closed_count[cmd_layer];
      view_page_q <= closed_page[cmd_layer];
      view_mask_q <= closed_mask[cmd_layer];
      view_ping_valid_q <= ping_valid[cmd_layer];
      view_ping_page_q <= ping_page[cmd_layer];
      view_ping_mask_q <= ping_mask[cmd_layer];
      view_pong_valid_q <= pong_valid[cmd_layer];
      view_pong_page_q <= pong_page[cmd_layer];
    end
  end

  // STORE PORTS
  logic [1:0] player_read;
  logic [1:0][PageW-1:0] player_read_page;
  logic [1:0][PageLineW-1:0] player_read_line;
  logic [1:0][PageW-1:0] fill_page;
  logic [1:0][PageLineW-1:0] fill_line;
  logic [1:0][EccLineW-1:0] fill_data;
  logic [1:0] repair_read;
  logic [1:0][PageW-1:0] repair_read_page;
  logic [1:0][PageLineW-1:0] repair_read_line;
  logic [1:0] repair_write;
  logic [1:0][PageW-1:0] repair_write_page;
  logic [1:0][PageLineW-1:0] repair_write_line;
  logic [1:0][EccLineW-1:0] repair_write_data;

  logic [1:0][LineW-1:0] line_data;
  logic [1:0][WordsPerLine-1:0] line_corrected;
  logic [1:0][WordsPerLine-1:0] line_uncorrectable;

  logic [1:0] store_req;
  logic [1:0] store_write;
  logic [1:0][PageW-1:0] store_page;
  logic [1:0][PageLineW-1:0] store_line;
  logic [1:0][EccLineW-1:0] store_wdata;
  logic [1:0][NumBanks-1:0][EccLineW-1:0] bank_rdata;

  // one access per store and cycle: reads in the read phase, writes in the other
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      store_write[s] = fill_write[s] || repair_write[s];
      store_req[s]   = player_read[s] || repair_read[s] || store_write[s];
      store_page[s]  = player_read[s] ? player_read_page[s] : repair_read_page[s];
      store_line[s]  = player_read[s] ? player_read_line[s] : repair_read_line[s];
      store_wdata[s] = fill_write[s] ? fill_data[s] : repair_write_data[s];
      if (fill_write[s]) begin
        store_page[s] = fill_page[s];
        store_line[s] = fill_line[s];
      end else if (repair_write[s]) begin
        store_page[s] = repair_write_page[s];
        store_line[s] = repair_write_line[s];
      end
    end
  end

  // page p sits in bank p / PagesPerBank at rows (p % PagesPerBank) * PageLines + line
  logic [1:0][BankW-1:0] store_bank;
  logic [1:0][RowPageW-1:0] store_row_page;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      logic [WidePageW-1:0] wide;
      wide = WidePageW'(store_page[s]);
      store_bank[s] = wide[WidePageW-1-:BankW];
      store_row_page[s] = wide[RowPageW-1:0];
    end
  end

  // BANKS
  for (genvar b = 0; b < NumBanks; b++) begin : g_kbank
    logic select;

    assign select = store_req[StoreK] && store_bank[StoreK] == BankW'(b);

    lntl_ram_line u_ram (
        .clk_i  (clk_i),
        .req_i  (select),
        .we_i   (store_write[StoreK]),
        .addr_i ({store_row_page[StoreK], store_line[StoreK]}),
        .wdata_i(store_wdata[StoreK]),
        .rdata_o(bank_rdata[StoreK][b])
    );
  end

  for (genvar b = 0; b < NumBanks; b++) begin : g_vbank
    logic select;

    assign select = store_req[StoreV] && store_bank[StoreV] == BankW'(b);

    lntl_ram_line u_ram (
        .clk_i  (clk_i),
        .req_i  (select),
        .we_i   (store_write[StoreV]),
        .addr_i ({store_row_page[StoreV], store_line[StoreV]}),
        .wdata_i(store_wdata[StoreV]),
        .rdata_o(bank_rdata[StoreV][b])
    );
  end

  // DECODE, ONE STAGE AFTER THE MACRO REGISTER
  for (genvar s = 0; s < 2; s++) begin : g_store
    logic read_q;
    logic [NumBanks-1:0] bank_q;  // one-hot
    ecc_line_t raw;
    logic [LineW-1:0] decoded;
    logic [WordsPerLine-1:0] corrected;
    logic [WordsPerLine-1:0] uncorrectable;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        read_q <= 1'b0;
        bank_q <= '0;
      end else begin
        read_q <= store_req[s] && !store_write[s];
        for (int b = 0; b < NumBanks; b++) begin
          bank_q[b] <= store_bank[s] == BankW'(b);
        end
      end
    end

    // the macro outputs leave late, so the bank is picked by a registered one-hot and-or
    always_comb begin
      raw = '0;
      for (int b = 0; b < NumBanks; b++) begin
        raw = raw | (bank_rdata[s][b] & {EccLineW{bank_q[b]}});
      end
    end

    for (genvar w = 0; w < WordsPerLine; w++) begin : g_word
      lntl_secded_dec u_dec (
          .data_i         (raw[WordW*w+:WordW]),
          .check_i        (raw[LineW+WordCheckW*w+:WordCheckW]),
          .data_o         (decoded[WordW*w+:WordW]),
          .corrected_o    (corrected[w]),
          .uncorrectable_o(uncorrectable[w])
      );
    end

    always_ff @(posedge clk_i) begin
      if (read_q) begin
        line_data[s] <= decoded;
        line_corrected[s] <= corrected;
        line_uncorrectable[s] <= uncorrectable;
      end
    end
  end

  // PLAYERS
  logic [1:0] result_valid;
  logic [1:0] result_own;
  logic [1:0] result_ping;
  logic [1:0] result_closed;
  logic [1:0][PageW-1:0] result_page;
  logic [1:0][PageLineW-1:0] result_line;
  logic [1:0][1:0] result_slots;
  logic [1:0][PageSlots-1:0] result_ue_slots;
  logic [1:0][WordsPerLine-1:0] result_corrected;
  logic [1:0][WordsPerLine-1:0] result_uncorrectable;
  logic event_room;
  logic [1:0][LineW-1:0] result_data;
  logic [1:0][SliceW-1:0] own_slice;
  logic [1:0] key_ok_push;
  logic [1:0] key_ok;
  logic [KeyOkCountW-1:0] key_ok_count;
  logic [1:0] unused_key_ok_push;
  logic [1:0] unused_key_ok;
  logic [KeyOkCountW-1:0] unused_key_ok_count;

  lntl_kv_pass #(
      .IsValue   (1'b0),
      .NumPages  (NumPages),
      .WindowLen (WindowLen),
      .KeyOkDepth(KeyOkDepth)
  ) u_key_pass (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .drop_i                (drop),
      .start_i               (pass_start),
      .closed_count_i        (view_count_q),
      .closed_page_i         (view_page_q),
      .closed_mask_i         (view_mask_q),
      .ping_valid_i          (view_ping_valid_q),
      .ping_page_i           (view_ping_page_q),
      .ping_mask_i           (view_ping_mask_q),
      .own_slot_i            (frame_slot),
      .own_data_i            (own_key_q),
      .busy_o                (player_busy[StoreK]),
      .read_phase_i          (read_phase[StoreK]),
      .event_room_i          (event_room),
      .read_o                (player_read[StoreK]),
      .read_page_o           (player_read_page[StoreK]),
      .read_line_o           (player_read_line[StoreK]),
      .line_data_i           (line_data[StoreK]),
      .line_corrected_i      (line_corrected[StoreK]),
      .line_uncorrectable_i  (line_uncorrectable[StoreK]),
      .result_valid_o        (result_valid[StoreK]),
      .result_own_o          (result_own[StoreK]),
      .result_ping_o         (result_ping[StoreK]),
      .result_closed_o       (result_closed[StoreK]),
      .result_page_o         (result_page[StoreK]),
      .result_line_o         (result_line[StoreK]),
      .result_slots_o        (result_slots[StoreK]),
      .result_ue_slots_o     (result_ue_slots[StoreK]),
      .result_corrected_o    (result_corrected[StoreK]),
      .result_uncorrectable_o(result_uncorrectable[StoreK]),
      .result_data_o         (result_data[StoreK]),
      .own_slice_o           (own_slice[StoreK]),
      .key_ok_push_o         (key_ok_push),
      .key_ok_o              (key_ok),
      .key_ok_push_i         ('0),
      .key_ok_i              ('0),
      .key_ok_count_o        (unused_key_ok_count),
      .key_ok_count_i        (key_ok_count),
      .stream                (key)
  );

  lntl_kv_pass #(
      .IsValue   (1'b1),
      .NumPages  (NumPages),
      .WindowLen (WindowLen),
      .KeyOkDepth(KeyOkDepth)
  ) u_value_pass (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .drop_i                (drop),
      .start_i               (pass_start),
      .closed_count_i        (view_count_q),
      .closed_page_i         (view_page_q),
      .closed_mask_i         (view_mask_q),
      .ping_valid_i          (view_ping_valid_q),
      .ping_page_i           (view_ping_page_q),
      .ping_mask_i           (view_ping_mask_q),
      .own_slot_i            (frame_slot),
      .own_data_i            (own_value_q),
      .busy_o                (player_busy[StoreV]),
      .read_phase_i          (read_phase[StoreV]),
      .event_room_i          (event_room),
      .read_o                (player_read[StoreV]),
      .read_page_o           (player_read_page[StoreV]),
      .read_line_o           (player_read_line[StoreV]),
      .line_data_i           (line_data[StoreV]),
      .line_corrected_i      (line_corrected[StoreV]),
      .line_uncorrectable_i  (line_uncorrectable[StoreV]),
      .result_valid_o        (result_valid[StoreV]),
      .result_own_o          (result_own[StoreV]),
      .result_ping_o         (result_ping[StoreV]),
      .result_closed_o       (result_closed[StoreV]),
      .result_page_o         (result_page[StoreV]),
      .result_line_o         (result_line[StoreV]),
      .result_slots_o        (result_slots[StoreV]),
      .result_ue_slots_o     (result_ue_slots[StoreV]),
      .result_corrected_o    (result_corrected[StoreV]),
      .result_uncorrectable_o(result_uncorrectable[StoreV]),
      .result_data_o         (result_data[StoreV]),
      .own_slice_o           (own_slice[StoreV]),
      .key_ok_push_o         (unused_key_ok_push),
      .key_ok_o              (unused_key_ok),
      .key_ok_push_i         (key_ok_push),
      .key_ok_i              (key_ok),
      .key_ok_count_o        (key_ok_count),
      .key_ok_count_i        ('0),
      .stream                (value)
  );

  // PONG WRITERS
  for (genvar s = 0; s < 2; s++) begin : g_fill
    lntl_kv_fill #(
        .NumPages(NumPages)
    ) u_fill (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .drop_i        (drop),
        .result_valid_i(result_valid[s]),
        .result_own_i  (result_own[s]),
        .result_ping_i (result_ping[s]),
        .result_line_i (result_line[s]),
        .result_data_i (result_data[s]),
        .own_slice_i   (own_slice[s]),
        .pong_valid_i  (view_pong_valid_q),
        .pong_page_i   (view_pong_page_q),
        .ping_valid_i  (view_ping_valid_q),
        .ping_mask_i   (view_ping_mask_q),
        .own_slot_i    (frame_slot),
        .write_o       (fill_write[s]),
        .write_page_o  (fill_page[s]),
        .write_line_o  (fill_line[s]),
        .write_data_o  (fill_data[s])
    );
  end

  // ERROR MARKS
  logic [1:0] closed_corrected;

  always_comb begin
    bad_set = repair_bad_set;
    ping_ue_set = '0;
    for (int s = 0; s < 2; s++) begin
      if (result_ue_slots[s] != '0) begin
        bad_set[result_page[s]] = 1'b1;
        if (result_ping[s]) begin
          ping_ue_set = ping_ue_set | result_ue_slots[s];
        end
      end
      closed_corrected[s] = result_corrected[s] != '0 && result_closed[s];
    end
  end

  // REPAIR
  logic repair_drop;
  logic [WordsPerLine-1:0] repair_ue;
  logic [LayerW-1:0] repair_layer;
  logic [PageW-1:0] repair_page;
  logic [PageLineW-1:0] repair_line;

  // K and V results fall in different phases, so at most one line is queued per cycle
  lntl_kv_repair #(
      .NumPages (NumPages),
      .NumLayers(NumLayers)
  ) u_repair (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .push_i              (closed_corrected != '0),
      .push_value_i        (closed_corrected[StoreV]),
      .push_layer_i        (pass_layer_q),
      .push_page_i         (result_page[closed_corrected[StoreV]]),
      .push_line_i         (result_line[closed_corrected[StoreV]]),
      .push_slots_i        (result_slots[closed_corrected[StoreV]]),
      .writeback_start_i   (writeback_start),
      .writeback_done_o    (writeback_done),
      .bad_i               (bad),
      .bad_set_o           (repair_bad_set),
      .copy_start_i        (copy_start),
      .copy_source_i       (copy_source),
      .copy_target_i       (copy_target),
      .copy_mask_i         (copy_mask),
      .copy_done_o         (copy_done),
      .copy_ue_o           (copy_ue),
      .read_phase_i        (read_phase),
      .read_o              (repair_read),
      .read_page_o         (repair_read_page),
      .read_line_o         (repair_read_line),
      .line_data_i         (line_data),
      .line_uncorrectable_i(line_uncorrectable),
      .write_o             (repair_write),
      .write_page_o        (repair_write_page),
      .write_line_o        (repair_write_line),
      .write_data_o        (repair_write_data),
      .drop_o              (repair_drop),
      .ue_words_o          (repair_ue),
      .event_layer_o       (repair_layer),
      .event_page_o        (repair_page),
      .event_line_o        (repair_line),
      .busy_o              (repair_busy)
  );

  // EVENTS
  // Sources never meet: K and V results fall in different phases, a dropped write-back rides
  // on the result that caused it, and the frame-end sources run after the passes.
  localparam int unsigned EventDepth = 16;
  localparam int unsigned EventCountW = $clog2(EventDepth + 1);

  logic event_push;
  logic [WordsPerLine-1:0] event_corrected;
  logic [WordsPerLine-1:0] event_uncorrectable;
  logic event_extra;
  event_e event_kind;
  logic [1:0] event_layer;
  logic [PageW-1:0] event_page;
  logic [PageLineW-1:0] event_line;
  logic [EventCountW-1:0] event_count;
  logic [1:0] result_event;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      result_event[s] = result_corrected[s] != '0 || result_uncorrectable[s] != '0;
    end
  end

  always_comb begin
    event_push = 1'b1;
    event_corrected = '0;
    event_uncorrectable = '0;
    event_extra = repair_drop;
    event_kind = EvKvWbDrop;
    event_layer = 2'(pass_layer_q);
    event_page = result_page[StoreK];
    event_line = result_line[StoreK];
    if (result_event[StoreK]) begin
      event_corrected = result_corrected[StoreK];
      event_uncorrectable = result_uncorrectable[StoreK];
    end else if (result_event[StoreV]) begin
      event_corrected = result_corrected[StoreV];
      event_uncorrectable = result_uncorrectable[StoreV];
      event_page = result_page[StoreV];
      event_line = result_line[StoreV];
    end else if (repair_ue != '0) begin
      event_uncorrectable = repair_ue;
      event_layer = 2'(repair_layer);
      event_page = repair_page;
      event_line = repair_line;
    end else if (retire) begin
      event_extra = 1'b1;
      event_kind  = EvKvRetire;
      event_layer = 2'(retire_layer);
      event_page  = retire_page;
      event_line  = '0;
    end else begin
      event_push = 1'b0;
    end
  end

  // players stall while the queue could not take the results of every read in flight
  assign event_room = event_count <= EventCountW'(EventDepth - 6);

  lntl_kv_event #(
      .NumPages(NumPages),
      .Depth   (EventDepth)
  ) u_event (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .push_i              (event_push),
      .push_corrected_i    (event_corrected),
      .push_uncorrectable_i(event_uncorrectable),
      .push_extra_i        (event_extra),
      .push_kind_i         (event_kind),
      .push_layer_i        (event_layer),
      .push_page_i         (event_page),
      .push_line_i         (event_line),
      .push_seq_i          (frame_seq),
      .count_o             (event_count),
      .events              (events)
  );

endmodule
