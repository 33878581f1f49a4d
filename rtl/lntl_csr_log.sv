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
    input  logic     [Sources-1:0] req_i,
    input  err_rec_t               rec_i  [Sources],
    input  logic     [Sources-1:0] drop_i,
    output logic     [Sources-1:0] grant_o,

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
  localparam int unsigned LostIncW = $clog2(Sources + 2);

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
  logic [32:0] lost_sum;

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

  assign lost_sum = {1'b0, lost_q} + 33'(lost_inc);

  // a clear in the cycle of a loss keeps that cycle's losses
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lost_q <= '0;
    end else if (lost_clear_i) begin
      lost_q <= 32'(lost_inc);
    end else if (lost_sum[32]) begin
      lost_q <= '1;
    end else begin
      lost_q <= lost_sum[31:0];
    end
  end

  assign lost_o = lost_q;

endmodule
