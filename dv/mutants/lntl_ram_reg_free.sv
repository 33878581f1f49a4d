// Stand-in for the register-file RAM wrapper in the miter proofs: the read data is left undriven.
module lntl_ram_reg #(
    parameter  int unsigned Width = 16,
    parameter  int unsigned Depth = 128,
    parameter  int unsigned Reads = 1,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic                        clk_i,
    input  logic                        we_i,
    input  logic [AddrW-1:0]            waddr_i,
    input  logic [Width-1:0]            wdata_i,
    input  logic [Reads-1:0]            re_i,
    input  logic [Reads-1:0][AddrW-1:0] raddr_i,
    output logic [Reads-1:0][Width-1:0] rdata_o
);

  // The proof script makes this a free value in every cycle. The miter assumes equal read data
  // in the two designs only while it also proves their write and read ports equal. It is a net,
  // because the front end reads an undriven variable as a constant x.
  wire [Reads-1:0][Width-1:0] free_data;

  logic unused_inputs;
  assign unused_inputs = ^{clk_i, we_i, waddr_i, wdata_i, re_i, raddr_i};

  assign rdata_o = free_data;

endmodule
