// Payload commit of one BF link packet into the jitter buffer, two slots a cycle.
module lntl_bf_rx_commit
  import lntl_bf_pkg::*;
#(
    parameter int unsigned OffsetW = 21
) (
    input logic clk_i,
    input logic rst_ni,

    // PACKET
    input logic start_i,
    input logic own_i,  // with start_i: write the packet's own frame
    input logic copy_i,  // with start_i: the packet holds a copy
    input  logic [SlotW-FrameTickW-1:0] own_frame_i,    // with start_i: jitter-buffer frame of the packet
    input logic signed [OffsetW-1:0] copy_offset_i,  // with start_i: first copy tick less W
    input logic abort_i,  // the jitter buffer is cleared
    output logic [PacketWordW-1:0] word_index_o,  // staging word of the next pair
    input logic [WordW-1:0] word_i,
    output logic busy_o,
    output logic ending_o,  // the last cycle of busy_o
    output logic refilled_o,  // the copy wrote a slot, from ending_o

    // JITTER BUFFER
    input  logic    [Slots-1:0] valid_i,
    output logic                write_o,
    output slot_t               slot_o,
    output logic    [      1:0] mask_o,
    output sample_t [      1:0] data_o
);

  localparam int unsigned PairW = FrameTickW - 1;
  localparam int unsigned IndexW = FrameTickW + 1;  // 0 to 32
  localparam int unsigned FrameSlotW = SlotW - FrameTickW;
  localparam logic signed [OffsetW-1:0] CopyFirst = -OffsetW'(FrameTicks - 1);
  localparam logic signed [OffsetW-1:0] CopyLast = OffsetW'(Slots - 1);
  localparam logic signed [OffsetW-1:0] FullFrom = OffsetW'(Slots - FrameTicks);

  typedef enum logic [1:0] {
    CommitIdle,
    CommitOwn,
    CommitCopy
  } commit_e;

  commit_e state_q;
  logic [PairW-1:0] pair_q;
  logic last_pair;
  logic [FrameSlotW-1:0] own_frame_q;
  logic [FrameSlotW-1:0] copy_frame_q;
  logic [FrameSlotW-1:0] frame;

  // COPY WINDOW
  // The copy is written only into its ticks from copy_low_q to copy_high_q, the part in_window the
  // write window.
  logic copy_any;
  logic [IndexW-1:0] copy_low;
  logic [IndexW-1:0] copy_high;
  logic copy_any_q;
  logic [IndexW-1:0] copy_low_q;
  logic [IndexW-1:0] copy_high_q;
  logic [FrameTicks-1:0] copy_window;
  logic [FrameTicks-1:0] copy_valid;
  logic copy_needed;

  // PAIR
  slot_t slot_low;
  slot_t slot_high;
  logic [1:0] in_window;
  logic [1:0] mask;
  logic writing;
  logic refill;
  logic refilled_q;

  // COPY WINDOW
  always_comb begin
    copy_any  = copy_i && copy_offset_i >= CopyFirst && copy_offset_i <= CopyLast;
    copy_low  = '0;
    copy_high = IndexW'(FrameTicks - 1);
    if (copy_offset_i < 0) begin
      copy_low = IndexW'(-copy_offset_i);
    end
    if (copy_offset_i > FullFrom) begin
      copy_high = IndexW'(~copy_offset_i[SlotW-1:0]);
    end
  end

  always_comb begin
    for (int i = 0; i < FrameTicks; i++) begin
      copy_window[i] = copy_any_q && IndexW'(i) >= copy_low_q && IndexW'(i) <= copy_high_q;
      copy_valid[i]  = valid_i[{copy_frame_q, FrameTickW'(i)}];
    end
  end

  assign copy_needed = |(copy_window & ~copy_valid);

  // SEQUENCE
  // The own frame goes first, then the copy. A copy with nothing to write ends the commit in its
  // first cycle.
  assign last_pair = pair_q == '1;
  assign writing = state_q == CommitOwn || (state_q == CommitCopy && (pair_q != '0 || copy_needed));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= CommitIdle;
      pair_q  <= '0;
    end else begin
      case (state_q)
        CommitIdle: begin
          pair_q <= '0;
          if (start_i) begin
            state_q <= own_i ? CommitOwn : CommitCopy;
          end
        end
        CommitOwn: begin
          pair_q <= pair_q + 1'b1;
          if (last_pair) begin
            state_q <= CommitCopy;
          end
        end
        default: begin
          pair_q <= pair_q + 1'b1;
          if (!writing || last_pair) begin
            state_q <= CommitIdle;
          end
        end
      endcase
      if (abort_i) begin
        state_q <= CommitIdle;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      own_frame_q  <= own_frame_i;
      copy_frame_q <= own_frame_i - 1'b1;
      copy_any_q   <= copy_any;
      copy_low_q   <= copy_low;
      copy_high_q  <= copy_high;
    end
  end

  // PAIR
  assign frame = state_q == CommitOwn ? own_frame_q : copy_frame_q;
  assign slot_low = {frame, pair_q, 1'b0};
  assign slot_high = {frame, pair_q, 1'b1};
  assign in_window[0] = state_q == CommitOwn || copy_window[{pair_q, 1'b0}];
  assign in_window[1] = state_q == CommitOwn || copy_window[{pair_q, 1'b1}];
  assign mask[0] = in_window[0] && !valid_i[slot_low];
  assign mask[1] = in_window[1] && !valid_i[slot_high];
  assign word_index_o = state_q == CommitOwn ?
      PacketWordW'(HeaderWords) + PacketWordW'(pair_q) :
      PacketWordW'(HeaderWords + FrameWords) + PacketWordW'(pair_q);
  assign busy_o = state_q != CommitIdle;
  assign ending_o = state_q == CommitCopy && (!writing || last_pair);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_o <= 1'b0;
      refilled_q <= 1'b0;
    end else begin
      write_o <= writing && mask != '0 && !abort_i;
      if (start_i) begin
        refilled_q <= 1'b0;
      end else if (refill) begin
        refilled_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    slot_o <= slot_low;
    mask_o <= mask;
    data_o <= {word_i[WordW-1-:SampleW], word_i[SampleW-1:0]};
  end

  assign refill = state_q == CommitCopy && writing && mask != '0 && !abort_i;
  assign refilled_o = refilled_q || refill;

endmodule
