// Flop FIFO with a synchronous clear.
module lntl_fifo #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 2,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clear_i,
    input  logic              push_i,
    input  logic [ Width-1:0] data_i,
    input  logic              pop_i,
    output logic [ Width-1:0] data_o,
    output logic [CountW-1:0] count_o
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastSlot = PtrW'(Depth - 1);

  logic [Width-1:0] slots[Depth];
  logic [PtrW-1:0] write_ptr;
  logic [PtrW-1:0] read_ptr;
  logic [CountW-1:0] count;
  logic do_push;
  logic do_pop;

  // A push into a full FIFO or a pop from an empty one is ignored.
  assign do_push = push_i && (count != CountW'(Depth));
  assign do_pop  = pop_i && (count != '0);

  // POINTERS
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (do_push) begin
        write_ptr <= (write_ptr == LastSlot) ? '0 : write_ptr + 1'b1;
      end
      if (do_pop) begin
        read_ptr <= (read_ptr == LastSlot) ? '0 : read_ptr + 1'b1;
      end
      if (do_push && !do_pop) begin
        count <= count + 1'b1;
      end else if (do_pop && !do_push) begin
        count <= count - 1'b1;
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (do_push) begin
      slots[write_ptr] <= data_i;
    end
  end

  // The read pointer wraps at the last slot. With a depth that is not a power of two, the
  // unused pointer values read slot 0 so that the read mux has no undefined arm.
  if (Depth == (1 << PtrW)) begin : g_read
    assign data_o = slots[read_ptr];
  end else begin : g_read_wrap
    assign data_o = (read_ptr > LastSlot) ? slots[0] : slots[read_ptr];
  end

  assign count_o = count;

endmodule
