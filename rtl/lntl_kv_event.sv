// Event queue of the KV cache: one counter pulse and one log record per faulty word.
module lntl_kv_event
  import lntl_pkg::*;
#(
    parameter int unsigned NumPages = KvPages,
    parameter int unsigned Depth = 16,
    localparam int unsigned PageW = $clog2(NumPages),
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // LINE EVENTS, AT MOST ONE PUSH PER CYCLE
    input  logic                      push_i,
    input  logic   [WordsPerLine-1:0] push_corrected_i,
    input  logic   [WordsPerLine-1:0] push_uncorrectable_i,
    input  logic                      push_extra_i,          // one event of push_kind_i
    input  event_e                    push_kind_i,
    input  logic   [             1:0] push_layer_i,
    input  logic   [       PageW-1:0] push_page_i,
    input  logic   [   PageLineW-1:0] push_line_i,
    input  seq_t                      push_seq_i,
    output logic   [      CountW-1:0] count_o,

    lntl_event_if.source events
);

  localparam int unsigned QueueW = $clog2(Depth);
  localparam int unsigned Flags = WordsPerLine + 1;

  typedef struct packed {
    logic [WordsPerLine-1:0] corrected;
    logic [WordsPerLine-1:0] uncorrectable;
    logic extra;
    event_e kind;
    logic [1:0] layer;
    logic [PageW-1:0] page;
    logic [PageLineW-1:0] line;
    seq_t seq;
  } entry_t;

  entry_t queue_q[Depth];
  logic [QueueW-1:0] write_q;
  logic [QueueW-1:0] read_q;
  logic [CountW-1:0] count_q;
  logic [Flags-1:0] done_q;
  logic full;
  logic accept;
  logic pop;
  entry_t push_entry;
  entry_t head;

  assign full   = count_q == CountW'(Depth);
  assign accept = push_i && !full;
  assign head   = queue_q[read_q];

  always_comb begin
    push_entry.corrected = push_corrected_i;
    push_entry.uncorrectable = push_uncorrectable_i;
    push_entry.extra = push_extra_i;
    push_entry.kind = push_kind_i;
    push_entry.layer = push_layer_i;
    push_entry.page = push_page_i;
    push_entry.line = push_line_i;
    push_entry.seq = push_seq_i;
  end

  // HEAD ENTRY, ONE EVENT PER CYCLE
  logic [Flags-1:0] pending;
  logic [Flags-1:0] emit_bit;
  logic emit;
  event_e emit_kind;
  logic [1:0] emit_word;

  assign pending = {head.extra, head.corrected | head.uncorrectable} & ~done_q &
      {Flags{count_q != '0}};
  assign emit = pending != '0;
  assign emit_bit = pending & (~pending + 1'b1);
  assign pop = emit && (pending & ~emit_bit) == '0;

  always_comb begin
    emit_word = '0;
    for (int w = WordsPerLine - 1; w >= 0; w--) begin
      if (emit_bit[w]) begin
        emit_word = 2'(w);
      end
    end
  end

  always_comb begin
    emit_kind = head.kind;
    if (!emit_bit[WordsPerLine]) begin
      emit_kind = head.uncorrectable[emit_word] ? EvKvUe : EvKvCe;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
      done_q  <= '0;
    end else begin
      if (accept) begin
        write_q <= write_q + 1'b1;
      end
      if (pop) begin
        read_q <= read_q + 1'b1;
        done_q <= '0;
      end else if (emit) begin
        done_q <= done_q | emit_bit;
      end
      count_q <= count_q + CountW'(accept) - CountW'(pop);
    end
  end

  // queue storage has no reset; entries are read only below the count
  always_ff @(posedge clk_i) begin
    if (accept) begin
      queue_q[write_q] <= push_entry;
    end
  end

  // COUNTERS AND LOG
  err_rec_t record;
  logic log_valid_q;
  err_rec_t log_rec_q;
  logic [LogDropW-1:0] log_drop_q;
  logic [LogDropW-1:0] emit_lost;
  logic [LogDropW-1:0] push_lost;
  logic [Events-1:0] inc_q;

  always_comb begin
    record.kind  = emit_kind;
    record.layer = head.layer;
    record.where = 13'({head.page, head.line});
    record.word  = emit_bit[WordsPerLine] ? 2'd0 : emit_word;
    record.seq   = head.seq;
  end

  // A push into a full queue loses the record of every event it carries.
  assign emit_lost = LogDropW'(emit && log_valid_q && !events.log_ready);
  assign push_lost = push_i && full ? LogDropW'($countones(
      {push_extra_i, push_corrected_i | push_uncorrectable_i}
  )) : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      log_valid_q <= 1'b0;
      log_rec_q <= '0;
      log_drop_q <= '0;
      inc_q <= '0;
    end else begin
      inc_q <= emit ? Events'(1) << emit_kind : '0;
      log_drop_q <= emit_lost + push_lost;
      if (!log_valid_q || events.log_ready) begin
        log_valid_q <= emit;
        if (emit) begin
          log_rec_q <= record;
        end
      end
    end
  end

  assign events.inc = inc_q;
  assign events.log_valid = log_valid_q;
  assign events.log_rec = log_rec_q;
  assign events.log_drop = log_drop_q;
  assign count_o = count_q;

endmodule
