// Per-layer page tables, the page pool and the frame transactions of the KV cache.
module lntl_kv_table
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

    // COMMANDS
    input  logic             begin_i,
    input  seq_t             begin_seq_i,
    input  logic             begin_flush_i,
    input  logic             commit_i,
    input  logic             skip_i,
    output logic             idle_o,
    output seq_t             frame_seq_o,
    output logic [SlotW-1:0] frame_slot_o,

    // ERROR MARKS
    input  logic [ NumPages-1:0] bad_set_i,
    output logic [ NumPages-1:0] bad_o,
    input logic [   LayerW-1:0] ping_ue_layer_i,
    input logic [PageSlots-1:0] ping_ue_set_i,

    // FRAME-END REPAIR
    output logic                 writeback_start_o,
    input  logic                 writeback_done_i,
    output logic                 copy_start_o,
    output logic [    PageW-1:0] copy_source_o,
    output logic [    PageW-1:0] copy_target_o,
    output logic [PageSlots-1:0] copy_mask_o,
    input  logic                 copy_done_i,
    input  logic [PageSlots-1:0] copy_ue_i,

    // TABLE VIEW
    output logic [NumLayers-1:0][   CountW-1:0]                closed_count_o,
    output logic [NumLayers-1:0][ClosedMax-1:0][    PageW-1:0] closed_page_o,
    output logic [NumLayers-1:0][ClosedMax-1:0][PageSlots-1:0] closed_mask_o,
    output logic [NumLayers-1:0]                               ping_valid_o,
    output logic [NumLayers-1:0][    PageW-1:0]                ping_page_o,
    output logic [NumLayers-1:0][PageSlots-1:0]                ping_mask_o,
    output logic [NumLayers-1:0]                               pong_valid_o,
    output logic [NumLayers-1:0][    PageW-1:0]                pong_page_o,

    // RETIREMENT EVENT
    output logic              retire_o,
    output logic [ PageW-1:0] retire_page_o,
    output logic [LayerW-1:0] retire_layer_o
);

  typedef enum logic [3:0] {
    StIdle,
    StRelease,
    StClose,
    StAlloc,
    StCommit,
    StSkip,
    StWriteBack,
    StRetire,
    StCopy
  } state_e;

  typedef logic [LogicalW-1:0] logical_t;

  state_e state_q;
  logic [LayerW-1:0] layer_q;
  seq_t seq_q;
  logic flush_q;
  logical_t open_logical_q;

  // TABLES
  logic [NumLayers-1:0][CountW-1:0] count_q;
  logic [NumLayers-1:0][ClosedMax-1:0][PageW-1:0] closed_page_q;
  logical_t [NumLayers-1:0][ClosedMax-1:0] closed_logical_q;
  logic [NumLayers-1:0][ClosedMax-1:0][PageSlots-1:0] closed_mask_q;
  logic [NumLayers-1:0] ping_valid_q;
  logic [NumLayers-1:0][PageW-1:0] ping_page_q;
  logic [NumLayers-1:0][PageSlots-1:0] ping_mask_q;
  logic [NumLayers-1:0][PageSlots-1:0] ping_ue_q;
  logic [NumLayers-1:0] pong_valid_q;
  logic [NumLayers-1:0][PageW-1:0] pong_page_q;

  // POOL
  logic [NumPages-1:0] free_q;
  logic [NumPages-1:0] retired_q;
  logic [NumPages-1:0] bad_q;

  // remap in progress
  logic [LayerW-1:0] ref_layer_q;
  logic [CountW-1:0] ref_index_q;
  logic ref_ping_q;

  logic last_layer;
  logical_t frame_logical;
  logic [SlotW-1:0] frame_slot;
  logic [CountW-1:0] count;
  logic head_out;
  logic ping_out;
  logic [PageW-1:0] head_page;

  assign last_layer = layer_q == LayerW'(NumLayers - 1);
  assign frame_logical = seq_q[SeqW-1:SlotW];
  assign frame_slot = seq_q[SlotW-1:0];
  assign count = count_q[layer_q];
  assign head_page = closed_page_q[layer_q][0];

  // A closed page leaves the window once it is WindowLen logical pages old. The age is found
  // for every layer and then picked, which keeps the layer select ahead of the subtraction off
  // the release path.
  logic [NumLayers-1:0] head_out_layer;

  for (genvar l = 0; l < NumLayers; l++) begin : g_head_out
    assign head_out_layer[l] = LogicalW'(frame_logical - closed_logical_q[l][0]) >=
        LogicalW'(WindowLen);
  end

  assign head_out = head_out_layer[layer_q];
  assign ping_out = LogicalW'(frame_logical - open_logical_q) >= LogicalW'(WindowLen);

  // LOWEST-FREE PICKER
  // The search runs on the registered pool and its result is used a cycle later. A release in that
  // cycle is merged in by a compare. No allocation follows an allocation or a retirement directly,
  // so the release is the only pool change the merge has to cover.
  logic [NumPages-1:0] available;
  logic search_valid;
  logic [PageW-1:0] search_page;
  logic search_valid_q;
  logic [PageW-1:0] search_page_q;
  logic released_q;
  logic [PageW-1:0] released_page_q;
  logic pick_valid;
  logic [PageW-1:0] pick_page;

  assign available = free_q & ~retired_q;

  always_comb begin
    search_valid = 1'b0;
    search_page  = '0;
    for (int p = NumPages - 1; p >= 0; p--) begin
      if (available[p]) begin
        search_valid = 1'b1;
        search_page  = PageW'(p);
      end
    end
  end

  assign pick_valid = search_valid_q || released_q;
  assign pick_page = released_q && (!search_valid_q || released_page_q < search_page_q) ?
      released_page_q : search_page_q;

  // LOWEST BAD PAGE
  logic bad_valid;
  logic [PageW-1:0] bad_page;

  always_comb begin
    bad_valid = 1'b0;
    bad_page  = '0;
    for (int p = NumPages - 1; p >= 0; p--) begin
      if (bad_q[p]) begin
        bad_valid = 1'b1;
        bad_page  = PageW'(p);
      end
    end
  end

  logic lowest_bad_valid_q;
  logic [PageW-1:0] lowest_bad_page_q;

  // TABLE ENTRY OF THE BAD PAGE
  logic ref_valid;
  logic [LayerW-1:0] ref_layer;
  logic [CountW-1:0] ref_index;
  logic ref_ping;

  always_comb begin
    ref_valid = 1'b0;
    ref_layer = '0;
    ref_index = '0;
    ref_ping  = 1'b0;
    for (int l = NumLayers - 1; l >= 0; l--) begin
      if (ping_valid_q[l] && ping_page_q[l] == lowest_bad_page_q) begin
        ref_valid = 1'b1;
        ref_layer = LayerW'(l);
        ref_index = '0;
        ref_ping  = 1'b1;
      end
      for (int k = ClosedMax - 1; k >= 0; k--) begin
        if (CountW'(k) < count_q[l] && closed_page_q[l][k] == lowest_bad_page_q) begin
          ref_valid = 1'b1;
          ref_layer = LayerW'(l);
          ref_index = CountW'(k);
          ref_ping  = 1'b0;
        end
      end
    end
  end

  // REGISTERED RETIREMENT LOOKUP
  // The search for the lowest bad page and the search for its table entry take a cycle each, so
  // the retirement acts on a lookup that started two cycles earlier. It waits while either of
  // those cycles changed a table or the bad bitmap, so that it never acts on a stale page.
  logic found_bad_valid_q;
  logic [PageW-1:0] found_bad_page_q;
  logic found_ref_valid_q;
  logic [LayerW-1:0] found_ref_layer_q;
  logic [CountW-1:0] found_ref_index_q;
  logic found_ref_ping_q;
  logic found_fresh_q;
  logic settled;
  logic settled_q;

  // index padded to a power of two, so that no read passes the end
  logic [2**PageW-1:0] bad_padded;
  logic ping_bad;

  assign bad_padded = (2 ** PageW)'(bad_q);
  assign ping_bad   = bad_padded[ping_page_q[layer_q]];

  // POOL OPERATIONS
  logic release_en;
  logic [PageW-1:0] release_page;
  logic alloc_en;
  logic [PageW-1:0] alloc_page;
  logic retire_en;
  logic [PageW-1:0] retire_page;

  always_comb begin
    release_en = 1'b0;
    release_page = '0;
    alloc_en = 1'b0;
    alloc_page = pick_page;
    retire_en = 1'b0;
    retire_page = found_bad_page_q;
    unique case (state_q)
      StRelease: begin
        release_en   = (count != '0) && (flush_q || head_out);
        release_page = head_page;
      end
      StClose: begin
        release_en = ping_valid_q[layer_q] &&
            (flush_q || (frame_logical != open_logical_q &&
            (ping_mask_q[layer_q] == '0 || ping_out)));
        release_page = ping_page_q[layer_q];
      end
      StAlloc: begin
        alloc_en = pick_valid;
        release_en = !pick_valid && count != '0;
        release_page = head_page;
      end
      StCommit: begin
        release_en = pong_valid_q[layer_q] && ping_valid_q[layer_q] && !ping_bad;
        release_page = ping_page_q[layer_q];
        retire_en = pong_valid_q[layer_q] && ping_valid_q[layer_q] && ping_bad;
        retire_page = ping_page_q[layer_q];
      end
      StSkip: begin
        release_en   = pong_valid_q[layer_q];
        release_page = pong_page_q[layer_q];
      end
      StRetire: begin
        retire_en = found_fresh_q && found_bad_valid_q;
        alloc_en  = retire_en && found_ref_valid_q && pick_valid;
      end
      default: ;
    endcase
  end

  logic [NumPages-1:0] release_bit;
  logic [NumPages-1:0] alloc_bit;
  logic [NumPages-1:0] retire_bit;

  assign release_bit = release_en ? NumPages'(1) << release_page : '0;
  assign alloc_bit   = alloc_en ? NumPages'(1) << alloc_page : '0;
  assign retire_bit  = retire_en ? NumPages'(1) << retire_page : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      free_q <= '1;
      retired_q <= '0;
      bad_q <= '0;
    end else begin
      free_q <= (free_q | release_bit) & ~alloc_bit & ~retire_bit;
      retired_q <= retired_q | retire_bit;
      bad_q <= (bad_q | bad_set_i) & ~retire_bit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      search_valid_q <= 1'b1;
      search_page_q <= '0;
      released_q <= 1'b0;
      released_page_q <= '0;
      found_bad_valid_q <= 1'b0;
      found_bad_page_q <= '0;
      found_ref_valid_q <= 1'b0;
      found_ref_layer_q <= '0;
      found_ref_index_q <= '0;
      found_ref_ping_q <= 1'b0;
      found_fresh_q <= 1'b0;
      lowest_bad_valid_q <= 1'b0;
      lowest_bad_page_q <= '0;
      settled_q <= 1'b0;
    end else begin
      search_valid_q <= search_valid;
      search_page_q <= search_page;
      released_q <= release_en;
      released_page_q <= release_page;
      lowest_bad_valid_q <= bad_valid;
      lowest_bad_page_q <= bad_page;
      found_bad_valid_q <= lowest_bad_valid_q;
      found_bad_page_q <= lowest_bad_page_q;
      found_ref_valid_q <= ref_valid;
      found_ref_layer_q <= ref_layer;
      found_ref_index_q <= ref_index;
      found_ref_ping_q <= ref_ping;
      settled_q <= settled;
      found_fresh_q <= settled && settled_q;
    end
  end

  assign settled = bad_set_i == '0 &&
      (state_q == StWriteBack || state_q == StCopy || (state_q == StRetire && !retire_en));

  // SEQUENCER
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      layer_q <= '0;
      seq_q <= '0;
      flush_q <= 1'b0;
      open_logical_q <= '0;
      ref_layer_q <= '0;
      ref_index_q <= '0;
      ref_ping_q <= 1'b0;
    end else begin
      unique case (state_q)
        StIdle: begin
          layer_q <= '0;
          if (begin_i) begin
            seq_q   <= begin_seq_i;
            flush_q <= begin_flush_i;
            state_q <= StRelease;
          end else if (commit_i) begin
            state_q <= StCommit;
          end else if (skip_i) begin
            state_q <= StSkip;
          end
        end

        StRelease: begin
          if (!release_en) begin
            state_q <= StClose;
          end
        end

        StClose: state_q <= StAlloc;

        StAlloc: begin
          if (alloc_en || count == '0) begin
            layer_q <= layer_q + 1'b1;
            state_q <= StRelease;
            if (last_layer) begin
              open_logical_q <= frame_logical;
              state_q <= StIdle;
            end
          end
        end

        StCommit, StSkip: begin
          layer_q <= layer_q + 1'b1;
          if (last_layer) begin
            state_q <= StWriteBack;
          end
        end

        StWriteBack: begin
          if (writeback_done_i) begin
            state_q <= StRetire;
          end
        end

        StRetire: begin
          if (found_fresh_q && !found_bad_valid_q) begin
            state_q <= StIdle;
          end else if (alloc_en) begin
            ref_layer_q <= found_ref_layer_q;
            ref_index_q <= found_ref_index_q;
            ref_ping_q <= found_ref_ping_q;
            state_q <= StCopy;
          end
        end

        StCopy: begin
          if (copy_done_i) begin
            state_q <= StRetire;
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  // TABLE UPDATES
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
      closed_page_q <= '0;
      closed_logical_q <= '0;
      closed_mask_q <= '0;
      ping_valid_q <= '0;
      ping_page_q <= '0;
      ping_mask_q <= '0;
      ping_ue_q <= '0;
      pong_valid_q <= '0;
      pong_page_q <= '0;
    end else begin
      if (ping_ue_set_i != '0) begin
        ping_ue_q[ping_ue_layer_i] <= ping_ue_q[ping_ue_layer_i] | ping_ue_set_i;
      end

      unique case (state_q)
        StIdle: begin
          if (begin_i) begin
            ping_ue_q <= '0;
          end
        end

        // pops the oldest closed page
        StRelease, StAlloc: begin
          if (release_en) begin
            for (int k = 0; k < ClosedMax - 1; k++) begin
              closed_page_q[layer_q][k] <= closed_page_q[layer_q][k+1];
              closed_logical_q[layer_q][k] <= closed_logical_q[layer_q][k+1];
              closed_mask_q[layer_q][k] <= closed_mask_q[layer_q][k+1];
            end
            count_q[layer_q] <= count - 1'b1;
          end
          if (alloc_en) begin
            pong_valid_q[layer_q] <= 1'b1;
            pong_page_q[layer_q]  <= alloc_page;
          end
        end

        StClose: begin
          if (ping_valid_q[layer_q] && (flush_q || frame_logical != open_logical_q)) begin
            ping_valid_q[layer_q] <= 1'b0;
            if (!release_en) begin
              closed_page_q[layer_q][count] <= ping_page_q[layer_q];
              closed_logical_q[layer_q][count] <= open_logical_q;
              closed_mask_q[layer_q][count] <= ping_mask_q[layer_q];
              count_q[layer_q] <= count + 1'b1;
            end
          end
        end

        StCommit: begin
          if (pong_valid_q[layer_q]) begin
            pong_valid_q[layer_q] <= 1'b0;
            ping_valid_q[layer_q] <= 1'b1;
            ping_page_q[layer_q] <= pong_page_q[layer_q];
            ping_mask_q[layer_q] <= (ping_valid_q[layer_q] ?
                ping_mask_q[layer_q] & ~ping_ue_q[layer_q] : '0) |
                (PageSlots'(1) << frame_slot);
          end
        end

        StSkip: pong_valid_q[layer_q] <= 1'b0;

        // points the table at the copy, or drops the page with no spare
        StRetire: begin
          if (retire_en && found_ref_valid_q) begin
            if (found_ref_ping_q) begin
              if (alloc_en) begin
                ping_page_q[found_ref_layer_q] <= alloc_page;
              end else begin
                ping_valid_q[found_ref_layer_q] <= 1'b0;
              end
            end else if (alloc_en) begin
              closed_page_q[found_ref_layer_q][found_ref_index_q] <= alloc_page;
            end else begin
              for (int k = 0; k < ClosedMax - 1; k++) begin
                if (CountW'(k) >= found_ref_index_q) begin
                  closed_page_q[found_ref_layer_q][k] <= closed_page_q[found_ref_layer_q][k+1];
                  closed_logical_q[found_ref_layer_q][k] <= closed_logical_q[found_ref_layer_q][k+1];
                  closed_mask_q[found_ref_layer_q][k] <= closed_mask_q[found_ref_layer_q][k+1];
                end
              end
              count_q[found_ref_layer_q] <= count_q[found_ref_layer_q] - 1'b1;
            end
          end
        end

        StCopy: begin
          if (copy_done_i) begin
            if (ref_ping_q) begin
              ping_mask_q[ref_layer_q] <= ping_mask_q[ref_layer_q] & ~copy_ue_i;
            end else begin
              for (int k = 0; k < ClosedMax; k++) begin
                if (ref_index_q == CountW'(k)) begin
                  closed_mask_q[ref_layer_q][k] <= closed_mask_q[ref_layer_q][k] & ~copy_ue_i;
                end
              end
            end
          end
        end

        default: ;
      endcase
    end
  end

  // REPAIR REQUESTS
  logic writeback_start_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      writeback_start_q <= 1'b0;
    end else begin
      writeback_start_q <= (state_q == StCommit || state_q == StSkip) && last_layer;
    end
  end

  assign writeback_start_o = writeback_start_q;
  assign copy_start_o = state_q == StRetire && alloc_en;
  assign copy_source_o = found_bad_page_q;
  assign copy_target_o = alloc_page;
  always_comb begin
    copy_mask_o = ping_mask_q[found_ref_layer_q];
    for (int k = 0; k < ClosedMax; k++) begin
      if (!found_ref_ping_q && found_ref_index_q == CountW'(k)) begin
        copy_mask_o = closed_mask_q[found_ref_layer_q][k];
      end
    end
  end

  assign retire_o = retire_en;
  assign retire_page_o = retire_page;
  assign retire_layer_o = state_q == StRetire ? found_ref_layer_q : layer_q;

  // OUTPUTS
  assign idle_o = state_q == StIdle;
  assign bad_o = bad_q;
  assign frame_seq_o = seq_q;
  assign frame_slot_o = frame_slot;
  assign closed_count_o = count_q;
  assign closed_page_o = closed_page_q;
  assign closed_mask_o = closed_mask_q;
  assign ping_valid_o = ping_valid_q;
  assign ping_page_o = ping_page_q;
  assign ping_mask_o = ping_mask_q;
  assign pong_valid_o = pong_valid_q;
  assign pong_page_o = pong_page_q;

endmodule
