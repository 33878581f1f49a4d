// Formal stand-in for the ECC line RAM whose read data is free in every cycle.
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

  // left undriven, the proof script turns it into a free input
  (* anyseq *) logic [EccLineW-1:0] free_data;

  assign rdata_o = free_data;

endmodule
