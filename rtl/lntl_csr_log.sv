// Error log: round-robin intake from the units, record FIFO and lost-record count.
module lntl_csr_log
  import lntl_pkg::*;
#(
    parameter int unsigned Sources = 4,
    parameter int unsigned Depth   = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // UNIT RECORDS
    input  logic     [ Sources-1:0] req_i,
    input  err_rec_t                rec_i  [Sources],
    input  logic     [LogDropW-1:0] drop_i [Sources],
    output logic     [ Sources-1:0] grant_o,

    // REGISTER SIDE
    input  logic                       pop_i,
    input  logic                       lost_clear_i,
    output logic                       valid_o,
    output err_rec_t                   head_o,
    output logic     [$clog2(Depth):0] count_o,
    output logic     [           31:0] lost_o
);

  localparam int unsigned PtrW = $clog2(Depth);
  localparam int unsigned SourceW = $clog2(Sources);
  localparam int unsigned LostIncW = $clog2(Sources * (2 ** LogDropW - 1) + 2);
  localparam int unsigned LostHighW = 32 - LostIncW;

  // ARBITER
  logic [SourceW-1:0] next_q;
  logic [SourceW-1:0] pick;
  logic [SourceW-1:0] candidate;
  logic any;

  // FIFO
  err_rec_t mem_q[Depth];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW:0] count_q;
  logic full;
  logic push;
  logic pop;
  logic discard;

  // LOST COUNT
  logic [31:0] lost_q;
  logic [LostIncW-1:0] lost_inc;
  logic [LostIncW-1:0] lost_inc_q;
  logic [31:0] lost_sum;
  logic [LostIncW:0] lost_low;
  logic lost_high_q;  // bits 31:LostIncW all ones

  // ARBITER
  // Search starts at the source after the last one granted.
  always_comb begin
    any  = 1'b0;
    pick = next_q;
    for (int k = Sources - 1; k >= 0; k--) begin
      candidate = next_q + SourceW'(k);
      if (req_i[candidate]) begin
        any  = 1'b1;
        pick = candidate;
      end
    end
  end

  always_comb begin
    grant_o = '0;
    grant_o[pick] = any;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      next_q <= '0;
    end else if (any) begin
      next_q <= pick + SourceW'(1);
    end
  end

  // FIFO
  // A record that finds the FIFO full is granted and discarded, so units never
  // wait on a full log. A pop in the same cycle makes room for it.
  assign pop = pop_i && count_q != '0;
  assign full = count_q == (PtrW + 1)'(Depth);
  assign push = any && (!full || pop);
  assign discard = any && full && !pop;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + PtrW'(1);
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + PtrW'(1);
      end
      count_q <= count_q + (PtrW + 1)'(push) - (PtrW + 1)'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= rec_i[pick];
    end
  end

  assign valid_o = count_q != '0;
  assign head_o  = mem_q[rd_ptr_q];
  assign count_o = count_q;

  // LOST COUNT
  always_comb begin
    lost_inc = LostIncW'(discard);
    for (int k = 0; k < Sources; k++) begin
      lost_inc += LostIncW'(drop_i[k]);
    end
  end

  // Losses are registered before the add because the discard depends on the
  // pop of the APB access. The count shows them one cycle later.
  assign lost_sum = lost_q + 32'(lost_inc_q);
  assign lost_low = {1'b0, lost_q[LostIncW-1:0]} + (LostIncW + 1)'(lost_inc_q);

  // A clear keeps the registered losses, which the count does not show yet,
  // and those of the write cycle. Near the top the count adds in its low bits
  // only, as the event counters do.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lost_inc_q <= '0;
      lost_q <= '0;
      lost_high_q <= 1'b0;
    end else begin
      lost_inc_q <= lost_inc;
      if (lost_clear_i) begin
        lost_q <= 32'(lost_inc_q);
        lost_high_q <= 1'b0;
      end else if (lost_high_q) begin
        if (lost_low[LostIncW]) begin
          lost_q <= '1;
        end else begin
          lost_q[LostIncW-1:0] <= lost_low[LostIncW-1:0];
        end
      end else begin
        lost_q <= lost_sum;
        lost_high_q <= lost_q[31:LostIncW] == {{(LostHighW - 1) {1'b1}}, 1'b0} &&
            lost_low[LostIncW];
      end
    end
  end

  assign lost_o = lost_q;

endmodule
