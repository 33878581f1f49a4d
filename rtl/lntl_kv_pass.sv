// K or V player of the KV cache: walks a layer's pages per head and streams tagged half-lines.
module lntl_kv_pass
  import lntl_pkg::*;
#(
    parameter bit IsValue = 1'b0,
    parameter int unsigned NumPages = KvPages,
    parameter int unsigned WindowLen = WindowPages,
    parameter int unsigned KeyOkDepth = 64,
    localparam int unsigned PageW = $clog2(NumPages),
    localparam int unsigned ClosedMax = WindowLen - 1,
    localparam int unsigned CountW = $clog2(WindowLen),
    localparam int unsigned KeyOkCountW = $clog2(KeyOkDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic drop_i,  // abort: forget the pass and everything in flight

    // PASS
    input  logic                                start_i,
    input  logic [   CountW-1:0]                closed_count_i,
    input  logic [ClosedMax-1:0][    PageW-1:0] closed_page_i,
    input  logic [ClosedMax-1:0][PageSlots-1:0] closed_mask_i,
    input  logic                                ping_valid_i,
    input  logic [    PageW-1:0]                ping_page_i,
    input  logic [PageSlots-1:0]                ping_mask_i,
    input  logic [    SlotW-1:0]                own_slot_i,
    input  vec_t                                own_data_i,
    output logic                                busy_o,

    // STORE
    input  logic                    read_phase_i,
    input  logic                    event_room_i,
    output logic                    read_o,
    output logic [       PageW-1:0] read_page_o,
    output logic [   PageLineW-1:0] read_line_o,
    input  logic [       LineW-1:0] line_data_i,          // decoded, two cycles after read_o
    input  logic [WordsPerLine-1:0] line_corrected_i,
    input  logic [WordsPerLine-1:0] line_uncorrectable_i,

    // LINE RESULT, TWO CYCLES AFTER THE READ
    output logic                      result_valid_o,
    output logic                      result_own_o,
    output logic                      result_ping_o,
    output logic                      result_closed_o,
    output logic   [       PageW-1:0] result_page_o,
    output logic   [   PageLineW-1:0] result_line_o,
    output logic   [             1:0] result_slots_o,          // valid slots of the line
    output logic   [   PageSlots-1:0] result_ue_slots_o,       // valid slots with a failed word
    output logic   [WordsPerLine-1:0] result_corrected_o,      // words of live slots
    output logic   [WordsPerLine-1:0] result_uncorrectable_o,
    output logic   [       LineW-1:0] result_data_o,
    output slice_t                    own_slice_o,

    // KEY DECODE STATUS, FROM THE K PLAYER TO THE V PLAYER
    output logic [            1:0] key_ok_push_o,
    output logic [            1:0] key_ok_o,
    input  logic [            1:0] key_ok_push_i,
    input  logic [            1:0] key_ok_i,
    output logic [KeyOkCountW-1:0] key_ok_count_o,
    input  logic [KeyOkCountW-1:0] key_ok_count_i,

    // STREAM
    lntl_kv_if.source stream
);

  localparam int unsigned FifoDepth = 8;
  localparam int unsigned FifoW = $clog2(FifoDepth);
  localparam int unsigned LinesPerHead = PageLines / Heads;
  localparam int unsigned LineInHeadW = $clog2(LinesPerHead);
  localparam logic [CountW:0] CursorPing = (CountW + 1)'(ClosedMax);
  localparam logic [CountW:0] CursorOwn = (CountW + 1)'(ClosedMax + 1);

  typedef struct packed {
    logic own;
    logic ping;
    logic closed;
    logic [1:0] head;
    logic [LineInHeadW-1:0] line;
    logic [PageW-1:0] page;
    logic [1:0] slots;
    logic block_last;
  } tag_t;

  typedef struct packed {
    slice_t   data;
    kv_meta_t meta;
  } entry_t;

  // WALK STATE
  logic active_q;
  logic [1:0] head_q;
  logic [CountW:0] cursor_q;
  logic loaded_q;
  logic [LinesPerHead-1:0] remaining_q;

  logic [PageSlots-1:0] cursor_mask;
  logic [PageW-1:0] cursor_page;
  logic cursor_closed;
  logic cursor_own;
  logic [LinesPerHead-1:0] mask_lines;
  logic [LinesPerHead-1:0] lines;
  logic [LineInHeadW-1:0] line_pick;
  logic [LinesPerHead-1:0] lines_after;
  logic [CountW:0] cursor_next;
  logic issue;
  logic advance;
  logic head_done;

  assign cursor_closed = cursor_q < (CountW + 1)'(closed_count_i);
  assign cursor_own = cursor_q == CursorOwn;

  always_comb begin
    cursor_mask = '0;
    cursor_page = ping_page_i;
    for (int k = 0; k < ClosedMax; k++) begin
      if (cursor_closed && cursor_q == (CountW + 1)'(k)) begin
        cursor_mask = closed_mask_i[k];
        cursor_page = closed_page_i[k];
      end
    end
    if (cursor_q == CursorPing && ping_valid_i) begin
      cursor_mask = ping_mask_i;
    end
  end

  // a line is read if either of its two slots is valid
  always_comb begin
    for (int j = 0; j < LinesPerHead; j++) begin
      mask_lines[j] = |cursor_mask[2*j+:2];
    end
  end

  assign lines = loaded_q ? remaining_q : mask_lines;

  always_comb begin
    line_pick = '0;
    for (int j = LinesPerHead - 1; j >= 0; j--) begin
      if (lines[j]) begin
        line_pick = LineInHeadW'(j);
      end
    end
  end

  assign lines_after = lines & ~(LinesPerHead'(1) << line_pick);

  // closed pages in age order, then the ping, then the own slot
  always_comb begin
    if (cursor_q == CursorPing) begin
      cursor_next = CursorOwn;
    end else if (cursor_q + 1'b1 < (CountW + 1)'(closed_count_i)) begin
      cursor_next = cursor_q + 1'b1;
    end else begin
      cursor_next = CursorPing;
    end
  end

  // CREDIT
  logic [FifoW:0] fifo_count_q;
  logic s1_valid_q;
  logic s2_valid_q;
  logic [FifoW+2:0] committed;
  logic room;

  assign committed = (FifoW + 3)'(fifo_count_q) +
      (FifoW + 3)'(2) * ((FifoW + 3)'(s1_valid_q) + (FifoW + 3)'(s2_valid_q));
  assign room = committed + (FifoW + 3)'(2) <= (FifoW + 3)'(FifoDepth);

  logic key_room;

  assign issue = active_q && read_phase_i && room && key_room && event_room_i && !drop_i &&
      (cursor_own || lines != '0);
  assign advance = active_q && !drop_i && !cursor_own && (lines == '0 || (issue && lines_after == '0));
  assign head_done = issue && cursor_own;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      head_q <= '0;
      cursor_q <= '0;
      loaded_q <= 1'b0;
      remaining_q <= '0;
    end else if (drop_i) begin
      active_q <= 1'b0;
      loaded_q <= 1'b0;
    end else if (start_i) begin
      active_q <= 1'b1;
      head_q   <= '0;
      cursor_q <= closed_count_i != '0 ? '0 : CursorPing;
      loaded_q <= 1'b0;
    end else if (advance) begin
      cursor_q <= cursor_next;
      loaded_q <= 1'b0;
    end else if (head_done) begin
      head_q   <= head_q + 1'b1;
      cursor_q <= closed_count_i != '0 ? '0 : CursorPing;
      if (head_q == 2'(Heads - 1)) begin
        active_q <= 1'b0;
      end
    end else if (issue) begin
      loaded_q <= 1'b1;
      remaining_q <= lines_after;
    end
  end

  // READ REQUEST
  tag_t issue_tag;

  always_comb begin
    issue_tag.own = cursor_own;
    issue_tag.ping = cursor_q == CursorPing;
    issue_tag.closed = cursor_closed;
    issue_tag.head = head_q;
    issue_tag.line = line_pick;
    issue_tag.page = cursor_page;
    issue_tag.slots = cursor_mask[2*line_pick+:2];
    issue_tag.block_last = cursor_closed && lines_after == '0;
  end

  assign read_o = issue && !cursor_own;
  assign read_page_o = cursor_page;
  assign read_line_o = {head_q, line_pick};

  // PIPELINE TAGS
  tag_t s1_tag_q;
  tag_t s2_tag_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s1_tag_q   <= '0;
      s2_tag_q   <= '0;
    end else begin
      s1_valid_q <= issue;
      s2_valid_q <= s1_valid_q && !drop_i;
      if (issue) begin
        s1_tag_q <= issue_tag;
      end
      if (s1_valid_q) begin
        s2_tag_q <= s1_tag_q;
      end
    end
  end

  // LINE STATUS
  logic [1:0] key_ok;
  logic [1:0] live;
  logic [1:0] slot_failed;
  logic [1:0] slot_ok;
  logic [WordsPerLine-1:0] live_words;
  logic [WordsPerLine-1:0] ue_words;
  logic [WordsPerLine-1:0] ce_words;
  logic [SlotW-1:0] slot_low;
  slice_t own_slice;

  // words of a slot whose key failed are not decoded again in the V stream
  assign live = s2_tag_q.slots & key_ok;
  assign live_words = {{2{live[1]}}, {2{live[0]}}};
  assign ue_words = line_uncorrectable_i & live_words;
  assign ce_words = line_corrected_i & live_words;
  assign slot_failed = {|ue_words[3:2], |ue_words[1:0]};
  assign slot_ok = live & ~slot_failed;
  assign slot_low = {s2_tag_q.line, 1'b0};
  assign own_slice = own_data_i[SliceW*s2_tag_q.head+:SliceW];

  logic result_line;

  assign result_line = s2_valid_q && !s2_tag_q.own && !drop_i;

  assign result_valid_o = s2_valid_q && !drop_i;
  assign result_own_o = s2_tag_q.own;
  assign result_ping_o = s2_tag_q.ping;
  assign result_closed_o = s2_tag_q.closed;
  assign result_page_o = s2_tag_q.page;
  assign result_line_o = {s2_tag_q.head, s2_tag_q.line};
  assign result_slots_o = s2_tag_q.slots;
  assign result_ue_slots_o = result_line ? PageSlots'(slot_failed) << slot_low : '0;
  assign result_corrected_o = result_line ? ce_words : '0;
  assign result_uncorrectable_o = result_line ? ue_words : '0;
  assign result_data_o = line_data_i;
  assign own_slice_o = own_slice;

  // HALF-LINE FIFO
  entry_t fifo_q[FifoDepth];
  logic [FifoW-1:0] write_q;
  logic [FifoW-1:0] read_q;
  entry_t push_low;
  entry_t push_high;
  logic [1:0] push_count;
  logic pop;

  always_comb begin
    push_low.data = line_data_i[SliceW-1:0];
    push_low.meta.head = s2_tag_q.head;
    push_low.meta.slot = slot_low;
    push_low.meta.ok = slot_ok[0];
    push_low.meta.own = 1'b0;
    push_low.meta.block_last = 1'b0;
    push_low.meta.pass_last = 1'b0;

    push_high.data = line_data_i[LineW-1:SliceW];
    push_high.meta.head = s2_tag_q.head;
    push_high.meta.slot = slot_low | SlotW'(1);
    push_high.meta.ok = slot_ok[1];
    push_high.meta.own = 1'b0;
    push_high.meta.block_last = s2_tag_q.block_last;
    push_high.meta.pass_last = 1'b0;

    // the own slot closes the ping block and the head
    if (s2_tag_q.own) begin
      push_low.data = own_slice;
      push_low.meta.slot = own_slot_i;
      push_low.meta.ok = 1'b1;
      push_low.meta.own = 1'b1;
      push_low.meta.block_last = 1'b1;
      push_low.meta.pass_last = 1'b1;
    end
  end

  assign push_count = !result_valid_o ? 2'd0 : s2_tag_q.own ? 2'd1 : 2'd2;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q <= '0;
      fifo_count_q <= '0;
    end else if (drop_i) begin
      write_q <= '0;
      read_q <= '0;
      fifo_count_q <= '0;
    end else begin
      write_q <= write_q + FifoW'(push_count);
      read_q <= read_q + FifoW'(pop);
      fifo_count_q <= fifo_count_q + (FifoW + 1)'(push_count) - (FifoW + 1)'(pop);
    end
  end

  // FIFO storage has no reset; entries are read only below the count
  always_ff @(posedge clk_i) begin
    if (push_count != '0) begin
      fifo_q[write_q] <= push_low;
    end
    if (push_count == 2'd2) begin
      fifo_q[write_q+1'b1] <= push_high;
    end
  end

  // KEY DECODE STATUS
  entry_t head_entry;

  assign head_entry = fifo_q[read_q];

  if (IsValue) begin : g_key_ok_value
    localparam int unsigned KeyOkW = $clog2(KeyOkDepth);

    logic key_ok_q[KeyOkDepth];
    logic [KeyOkW-1:0] key_write_q;
    logic [KeyOkW-1:0] key_read_q;
    logic [KeyOkCountW-1:0] key_count_q;
    logic [1:0] key_push_count;
    logic [1:0] key_pop_count;

    assign key_push_count = 2'(key_ok_push_i[0]) + 2'(key_ok_push_i[1]);
    assign key_pop_count  = push_count;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        key_write_q <= '0;
        key_read_q  <= '0;
        key_count_q <= '0;
      end else if (drop_i) begin
        key_write_q <= '0;
        key_read_q  <= '0;
        key_count_q <= '0;
      end else begin
        key_write_q <= key_write_q + KeyOkW'(key_push_count);
        key_read_q  <= key_read_q + KeyOkW'(key_pop_count);
        key_count_q <= key_count_q + KeyOkCountW'(key_push_count) - KeyOkCountW'(key_pop_count);
      end
    end

    // status storage has no reset; entries are read only below the count
    always_ff @(posedge clk_i) begin
      if (key_ok_push_i[0]) begin
        key_ok_q[key_write_q] <= key_ok_i[0];
      end
      if (key_ok_push_i[1]) begin
        key_ok_q[key_write_q+1'b1] <= key_ok_i[1];
      end
    end

    // a read waits until the K player has decoded its half-lines; reads in flight hold theirs
    logic [KeyOkCountW-1:0] key_held;
    logic [KeyOkCountW-1:0] key_need;
    logic unused_key_ok_count;

    assign unused_key_ok_count = ^key_ok_count_i;
    assign key_held = (s1_valid_q ? (s1_tag_q.own ? KeyOkCountW'(1) : KeyOkCountW'(2)) : '0) +
        (s2_valid_q ? (s2_tag_q.own ? KeyOkCountW'(1) : KeyOkCountW'(2)) : '0);
    assign key_need = cursor_own ? KeyOkCountW'(1) : KeyOkCountW'(2);
    assign key_room = key_count_q >= key_held + key_need;
    assign key_ok_count_o = key_count_q;
    assign key_ok = s2_tag_q.own ? 2'b11 : {key_ok_q[key_read_q+1'b1], key_ok_q[key_read_q]};
    assign key_ok_push_o = '0;
    assign key_ok_o = '0;
  end else begin : g_key_ok_key
    logic unused_key_ok;

    assign unused_key_ok = ^{key_ok_push_i, key_ok_i};
    assign key_ok = 2'b11;
    assign key_room = key_ok_count_i + KeyOkCountW'(2) * (KeyOkCountW'(s1_valid_q) +
        KeyOkCountW'(s2_valid_q) + 1'b1) <= KeyOkCountW'(KeyOkDepth);
    assign key_ok_count_o = '0;
    assign key_ok_push_o = {push_count == 2'd2, push_count != '0};
    assign key_ok_o = {push_high.meta.ok, push_low.meta.ok};
  end

  // STREAM OUT
  assign pop = stream.valid && stream.ready;

  assign stream.valid = fifo_count_q != '0 && !drop_i && rst_ni;
  assign stream.data = head_entry.data;
  assign stream.meta = head_entry.meta;

  assign busy_o = active_q || s1_valid_q || s2_valid_q || fifo_count_q != '0;

endmodule
