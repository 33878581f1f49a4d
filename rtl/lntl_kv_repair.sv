// Frame-end repair of the KV cache: write-back queue of corrected lines and the remap copy.
module lntl_kv_repair
  import lntl_pkg::*;
#(
    parameter int unsigned NumPages = KvPages,
    parameter int unsigned NumLayers = Layers,
    parameter int unsigned QueueDepth = 8,
    localparam int unsigned PageW = $clog2(NumPages),
    localparam int unsigned LayerW = (NumLayers > 1) ? $clog2(NumLayers) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // QUEUE PUSH, CORRECTED WORD IN A CLOSED PAGE
    input logic                 push_i,
    input logic                 push_value_i,  // line of the V half
    input logic [   LayerW-1:0] push_layer_i,
    input logic [    PageW-1:0] push_page_i,
    input logic [PageLineW-1:0] push_line_i,
    input logic [          1:0] push_slots_i,

    // WRITE-BACK
    input  logic                writeback_start_i,
    output logic                writeback_done_o,
    input  logic [NumPages-1:0] bad_i,
    output logic [NumPages-1:0] bad_set_o,

    // REMAP COPY
    input  logic                 copy_start_i,
    input  logic [    PageW-1:0] copy_source_i,
    input  logic [    PageW-1:0] copy_target_i,
    input  logic [PageSlots-1:0] copy_mask_i,
    output logic                 copy_done_o,
    output logic [PageSlots-1:0] copy_ue_o,

    // STORES, INDEX 0 FOR K AND 1 FOR V
    input  logic [1:0]                   read_phase_i,
    output logic [1:0]                   read_o,
    output logic [1:0][       PageW-1:0] read_page_o,
    output logic [1:0][   PageLineW-1:0] read_line_o,
    input  logic [1:0][       LineW-1:0] line_data_i,
    input  logic [1:0][WordsPerLine-1:0] line_uncorrectable_i,
    output logic [1:0]                   write_o,
    output logic [1:0][       PageW-1:0] write_page_o,
    output logic [1:0][   PageLineW-1:0] write_line_o,
    output logic [1:0][    EccLineW-1:0] write_data_o,

    // EVENTS
    output logic                    drop_o,
    output logic [WordsPerLine-1:0] ue_words_o,     // write-back re-read only
    output logic [      LayerW-1:0] event_layer_o,
    output logic [       PageW-1:0] event_page_o,
    output logic [   PageLineW-1:0] event_line_o,
    output logic                    busy_o
);

  localparam int unsigned QueueW = $clog2(QueueDepth);
  localparam int unsigned LineInHeadW = PageLineW - 2;
  localparam int unsigned CopySteps = 2 * PageLines;
  localparam int unsigned StepW = $clog2(CopySteps + 1);

  typedef struct packed {
    logic value;
    logic [LayerW-1:0] layer;
    logic [PageW-1:0] page;
    logic [PageLineW-1:0] line;
    logic [1:0] slots;
  } entry_t;

  typedef enum logic [2:0] {
    StIdle,
    StPop,
    StRead,
    StWait,
    StCopy
  } state_e;

  // QUEUE
  entry_t queue_q[QueueDepth];
  logic [QueueW-1:0] queue_write_q;
  logic [QueueW-1:0] queue_read_q;
  logic [QueueW:0] queue_count_q;
  logic queue_full;
  logic queue_pop;
  entry_t push_entry;

  assign queue_full = queue_count_q == (QueueW + 1)'(QueueDepth);

  always_comb begin
    push_entry.value = push_value_i;
    push_entry.layer = push_layer_i;
    push_entry.page  = push_page_i;
    push_entry.line  = push_line_i;
    push_entry.slots = push_slots_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      queue_write_q <= '0;
      queue_read_q  <= '0;
      queue_count_q <= '0;
    end else begin
      if (push_i && !queue_full) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (queue_pop) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
      queue_count_q <= queue_count_q + (QueueW + 1)'(push_i && !queue_full) -
          (QueueW + 1)'(queue_pop);
    end
  end

  // queue storage has no reset; entries are read only below the count
  always_ff @(posedge clk_i) begin
    if (push_i && !queue_full) begin
      queue_q[queue_write_q] <= push_entry;
    end
  end

  // ENGINE
  state_e state_q;
  entry_t entry_q;
  logic [StepW-1:0] step_q;
  logic [PageW-1:0] source_q;
  logic [PageW-1:0] target_q;
  logic [PageSlots-1:0] mask_q;
  logic [PageSlots-1:0] ue_q;

  logic entry_store;
  logic read_now;
  logic copy_store;
  logic copy_issue;
  logic copy_last;

  assign entry_store = entry_q.value;
  assign read_now = state_q == StRead && read_phase_i[entry_store];
  assign copy_store = step_q[0];
  assign copy_last = step_q == StepW'(CopySteps);
  assign copy_issue = state_q == StCopy && !copy_last && read_phase_i[copy_store];
  assign queue_pop = state_q == StPop && queue_count_q != '0;

  // PIPELINE TAGS
  logic [1:0] s1_valid_q;
  logic [1:0] s2_valid_q;
  logic [1:0][PageLineW-1:0] s1_line_q;
  logic [1:0][PageLineW-1:0] s2_line_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_valid_q <= '0;
      s2_valid_q <= '0;
      s1_line_q  <= '0;
      s2_line_q  <= '0;
    end else begin
      s1_valid_q <= read_o;
      s2_valid_q <= s1_valid_q;
      s1_line_q  <= read_line_o;
      s2_line_q  <= s1_line_q;
    end
  end

  // read requests
  always_comb begin
    read_o = '0;
    read_page_o = '0;
    read_line_o = '0;
    if (read_now) begin
      read_o[entry_store] = 1'b1;
      read_page_o[entry_store] = entry_q.page;
      read_line_o[entry_store] = entry_q.line;
    end
    if (copy_issue) begin
      read_o[copy_store] = 1'b1;
      read_page_o[copy_store] = source_q;
      read_line_o[copy_store] = PageLineW'(step_q[StepW-1:1]);
    end
  end

  // LINE RESULTS
  logic [1:0][1:0] result_slots;
  logic [1:0][WordsPerLine-1:0] result_ue;
  logic [1:0] result_failed;
  logic [1:0][PageSlots-1:0] result_ue_slots;

  for (genvar s = 0; s < 2; s++) begin : g_result
    logic [LineInHeadW-1:0] line_in_head;
    logic [1:0] slot_failed;

    assign line_in_head = s2_line_q[s][LineInHeadW-1:0];
    assign result_slots[s] = state_q == StCopy ? mask_q[2*line_in_head+:2] : entry_q.slots;
    assign result_ue[s] = line_uncorrectable_i[s] &
        {{2{result_slots[s][1]}}, {2{result_slots[s][0]}}};
    assign slot_failed = {|result_ue[s][3:2], |result_ue[s][1:0]};
    assign result_failed[s] = s2_valid_q[s] && slot_failed != '0;
    assign result_ue_slots[s] = s2_valid_q[s] ?
        PageSlots'(slot_failed) << {line_in_head, 1'b0} : '0;
  end

  // WRITES, ONE CYCLE AFTER THE RESULT
  logic [1:0] write_d;

  for (genvar s = 0; s < 2; s++) begin : g_write
    logic [WordsPerLine-1:0][WordCheckW-1:0] check;

    for (genvar w = 0; w < WordsPerLine; w++) begin : g_enc
      lntl_secded_enc u_enc (
          .data_i (line_data_i[s][WordW*w+:WordW]),
          .check_o(check[w])
      );
    end

    // a line with a failed word in a valid slot stays unwritten on write-back
    assign write_d[s] = s2_valid_q[s] && (state_q == StCopy || !result_failed[s]);

    always_ff @(posedge clk_i) begin
      if (write_d[s]) begin
        write_page_o[s] <= state_q == StCopy ? target_q : entry_q.page;
        write_line_o[s] <= s2_line_q[s];
        write_data_o[s] <= {check, line_data_i[s]};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_o <= '0;
    end else begin
      write_o <= write_d;
    end
  end

  // index padded to a power of two, so that no read passes the end
  logic [2**PageW-1:0] bad_padded;

  assign bad_padded = (2 ** PageW)'(bad_i);

  // SEQUENCE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      entry_q <= '0;
      step_q <= '0;
      source_q <= '0;
      target_q <= '0;
      mask_q <= '0;
      ue_q <= '0;
    end else begin
      unique case (state_q)
        StIdle: begin
          if (writeback_start_i) begin
            state_q <= StPop;
          end else if (copy_start_i) begin
            source_q <= copy_source_i;
            target_q <= copy_target_i;
            mask_q <= copy_mask_i;
            ue_q <= '0;
            step_q <= '0;
            state_q <= StCopy;
          end
        end

        // write-backs to a bad page are skipped
        StPop: begin
          if (queue_count_q == '0) begin
            state_q <= StIdle;
          end else begin
            entry_q <= queue_q[queue_read_q];
            if (!bad_padded[queue_q[queue_read_q].page]) begin
              state_q <= StRead;
            end
          end
        end

        StRead: begin
          if (read_now) begin
            state_q <= StWait;
          end
        end

        StWait: begin
          if (s2_valid_q[entry_store]) begin
            state_q <= StPop;
          end
        end

        StCopy: begin
          if (copy_issue) begin
            step_q <= step_q + 1'b1;
          end
          ue_q <= ue_q | result_ue_slots[0] | result_ue_slots[1];
          if (copy_last && s1_valid_q == '0 && s2_valid_q == '0) begin
            state_q <= StIdle;
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  assign writeback_done_o = state_q == StPop && queue_count_q == '0;
  assign copy_done_o = state_q == StCopy && copy_last && s1_valid_q == '0 && s2_valid_q == '0;
  assign copy_ue_o = ue_q;

  always_comb begin
    bad_set_o = '0;
    if (state_q == StWait && result_failed[entry_store]) begin
      bad_set_o[entry_q.page] = 1'b1;
    end
  end

  // EVENTS
  // the remap copy counts nothing, because the pass has already counted its failed words
  logic writeback_result;

  assign writeback_result = state_q == StWait && s2_valid_q[entry_store];
  assign drop_o = push_i && queue_full;
  assign ue_words_o = writeback_result ? result_ue[entry_store] : '0;

  always_comb begin
    event_layer_o = push_layer_i;
    event_page_o  = push_page_i;
    event_line_o  = push_line_i;
    if (writeback_result) begin
      event_layer_o = entry_q.layer;
      event_page_o  = entry_q.page;
      event_line_o  = entry_q.line;
    end
  end

  assign busy_o = state_q != StIdle || write_o != '0;

endmodule
