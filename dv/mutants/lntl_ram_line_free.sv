// Stand-in for a weight store bank in the miter proofs: the read data is left undriven.
module lntl_ram_line
  import lntl_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [BankAddrW-1:0] addr_i,
    input  logic [ EccLineW-1:0] wdata_i,
    output logic [ EccLineW-1:0] rdata_o
);

  // The proof script makes this a free value in every cycle. The miter assumes equal read data
  // in the two designs only while it also proves their bank inputs equal. It is a net, because
  // the front end reads an undriven variable as a constant x.
  wire [EccLineW-1:0] free_data;

  logic unused_inputs;
  assign unused_inputs = ^{clk_i, req_i, we_i, addr_i, wdata_i};

  assign rdata_o = free_data;

endmodule
