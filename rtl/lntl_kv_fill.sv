// Pong writer: copies the ping lines a pass reads into the pong and adds the frame's own slot.
module lntl_kv_fill
  import lntl_pkg::*;
#(
    parameter int unsigned NumPages = KvPages,
    localparam int unsigned PageW = $clog2(NumPages)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic drop_i,

    // LINE RESULT OF THE PLAYER
    input logic                   result_valid_i,
    input logic                   result_own_i,
    input logic                   result_ping_i,
    input logic   [PageLineW-1:0] result_line_i,
    input logic   [    LineW-1:0] result_data_i,
    input slice_t                 own_slice_i,

    // LAYER STATE
    input logic                 pong_valid_i,
    input logic [    PageW-1:0] pong_page_i,
    input logic                 ping_valid_i,
    input logic [PageSlots-1:0] ping_mask_i,
    input logic [    SlotW-1:0] own_slot_i,

    // WRITE, ONE CYCLE AFTER THE RESULT
    output logic                      write_o,
    output logic      [    PageW-1:0] write_page_o,
    output logic      [PageLineW-1:0] write_line_o,
    output ecc_line_t                 write_data_o
);

  localparam int unsigned LineInHeadW = PageLineW - 2;

  logic own_line;
  logic own_line_read;
  logic [PageLineW-1:0] line;
  logic [LineW-1:0] data;
  logic [LineW-1:0] merged;
  logic write;

  // the own slot shares its line with one other slot of the ping
  assign own_line = result_line_i[LineInHeadW-1:0] == own_slot_i[SlotW-1:1];
  assign own_line_read = ping_valid_i && ping_mask_i[{own_slot_i[SlotW-1:1], 1'b0}+:2] != '0;

  always_comb begin
    merged = result_data_i;
    if (result_own_i) begin
      merged = '0;
    end
    if (own_slot_i[0]) begin
      merged[LineW-1:SliceW] = own_slice_i;
    end else begin
      merged[SliceW-1:0] = own_slice_i;
    end
  end

  always_comb begin
    write = 1'b0;
    data  = result_data_i;
    line  = result_line_i;
    if (result_valid_i && pong_valid_i && !drop_i) begin
      if (result_ping_i) begin
        write = 1'b1;
        if (own_line) begin
          data = merged;
        end
      end else if (result_own_i && !own_line_read) begin
        write = 1'b1;
        data  = merged;
        line  = {result_line_i[PageLineW-1:LineInHeadW], own_slot_i[SlotW-1:1]};
      end
    end
  end

  // ENCODE
  logic [WordsPerLine-1:0][WordCheckW-1:0] check;

  for (genvar w = 0; w < WordsPerLine; w++) begin : g_enc
    lntl_secded_enc u_enc (
        .data_i (data[WordW*w+:WordW]),
        .check_o(check[w])
    );
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_o <= 1'b0;
    end else begin
      write_o <= write && !drop_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      write_page_o <= pong_page_i;
      write_line_o <= line;
      write_data_o <= {check, data};
    end
  end

endmodule
