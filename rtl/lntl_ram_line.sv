// Single-port 256-line RAM of 288-bit ECC lines built from two ASAP7 macros.
module lntl_ram_line
  import lntl_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [BankAddrW-1:0] addr_i,
    input  logic [ EccLineW-1:0] wdata_i,
    output logic [ EccLineW-1:0] rdata_o   // registered at the macro, valid the cycle after a read
);

  // DATA HALF
  fakeram7_256x256 u_data (
      .clk    (clk_i),
      .ce_in  (req_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (wdata_i[LineW-1:0]),
      .rd_out (rdata_o[LineW-1:0])
  );

  // CHECK HALF
  fakeram7_256x32 u_check (
      .clk    (clk_i),
      .ce_in  (req_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (wdata_i[EccLineW-1:LineW]),
      .rd_out (rdata_o[EccLineW-1:LineW])
  );

endmodule
