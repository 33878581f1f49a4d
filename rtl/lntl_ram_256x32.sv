// Single-port 256 x 32 RAM on one ASAP7 macro.
module lntl_ram_256x32 #(
    localparam int unsigned AddrW = 8,
    localparam int unsigned Width = 32
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o   // registered at the macro, valid the cycle after a read
);

  fakeram7_256x32 u_macro (
      .clk    (clk_i),
      .ce_in  (req_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (wdata_i),
      .rd_out (rdata_o)
  );

endmodule
