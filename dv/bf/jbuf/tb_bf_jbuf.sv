// Unit bench top for the BF jitter buffer.
module tb_bf_jbuf
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // COMMIT
    input  logic               write,
    input  logic [  SlotW-1:0] write_slot,
    input  logic [        1:0] write_mask,
    input  logic [SampleW-1:0] write_data0,
    input  logic [SampleW-1:0] write_data1,
    output logic [  Slots-1:0] valid,

    // READ
    input  logic               read,
    input  logic [  SlotW-1:0] read_slot,
    output logic [SampleW-1:0] read_data0,
    output logic [SampleW-1:0] read_data1,
    output logic [        1:0] read_valid,

    // FREEING
    input logic             advance,
    input logic [TickW-1:0] base,
    input logic             clear
);

  lntl_bf_jbuf_if jbuf ();

  assign jbuf.write = write;
  assign jbuf.write_slot = write_slot;
  assign jbuf.write_mask = write_mask;
  assign jbuf.write_data[0] = write_data0;
  assign jbuf.write_data[1] = write_data1;
  assign valid = jbuf.valid;

  assign jbuf.read = read;
  assign jbuf.read_slot = read_slot;
  assign read_data0 = jbuf.read_data[0];
  assign read_data1 = jbuf.read_data[1];
  assign read_valid = jbuf.read_valid;

  assign jbuf.advance = advance;
  assign jbuf.base = base;
  assign jbuf.clear = clear;

  lntl_bf_jbuf u_jbuf (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .jbuf  (jbuf)
  );

endmodule
