// Flop FIFO for unit results, with a synchronous flush.
module lntl_res_fifo #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             flush_i,
    input  logic             push_i,
    input  logic [Width-1:0] data_i,
    input  logic             pop_i,
    output logic             valid_o,
    output logic [Width-1:0] data_o
);

  logic [Width-1:0] store_q[Depth];
  logic [PtrW-1:0] write_q;
  logic [PtrW-1:0] read_q;
  logic [CountW-1:0] count_q;
  logic do_push;
  logic do_pop;

  assign do_pop  = pop_i && valid_o;
  assign do_push = push_i && (count_q != CountW'(Depth) || do_pop);

  // Nothing leaves while the queue is held in reset.
  assign valid_o = rst_ni && count_q != '0;
  assign data_o  = store_q[read_q];

  // POINTERS
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else begin
      if (do_push) begin
        write_q <= (write_q == PtrW'(Depth - 1)) ? '0 : write_q + 1'b1;
      end
      if (do_pop) begin
        read_q <= (read_q == PtrW'(Depth - 1)) ? '0 : read_q + 1'b1;
      end
      count_q <= count_q + CountW'(do_push) - CountW'(do_pop);
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (do_push) begin
      store_q[write_q] <= data_i;
    end
  end

endmodule
