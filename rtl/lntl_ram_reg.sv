// Register-file RAM wrapper: one write port and synchronous read ports, for arrays that stay in flops.
module lntl_ram_reg #(
    parameter  int unsigned Width = 16,
    parameter  int unsigned Depth = 128,
    parameter  int unsigned Reads = 1,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic                        clk_i,
    input  logic                        we_i,
    input  logic [       AddrW-1:0]     waddr_i,
    input  logic [       Width-1:0]     wdata_i,
    input  logic [       Reads-1:0]     re_i,
    input  logic [Reads-1:0][AddrW-1:0] raddr_i,
    output logic [Reads-1:0][Width-1:0] rdata_o   // the cycle after re_i, old data on a same-cycle write
);

  localparam int unsigned MaxBits = 4096;

  logic [Width-1:0] words[Depth];

  // Arrays past 4,096 bits belong in a macro, which this wrapper does not map.
  if (Width * Depth > MaxBits) begin : g_too_large
    $error("lntl_ram_reg holds at most 4,096 bits");
  end

  // WRITE
  always_ff @(posedge clk_i) begin
    if (we_i) begin
      words[waddr_i] <= wdata_i;
    end
  end

  // READ
  for (genvar port = 0; port < Reads; port++) begin : g_read
    always_ff @(posedge clk_i) begin
      if (re_i[port]) begin
        rdata_o[port] <= words[raddr_i[port]];
      end
    end
  end

endmodule
