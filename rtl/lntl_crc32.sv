// CRC-32 (IEEE, reflected) over one 64-bit word per cycle.
module lntl_crc32
  import lntl_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic             valid_i,
    input  logic [WordW-1:0] data_i,   // byte 0 in bits 7:0
    output logic [     31:0] crc_o     // the zlib value of the words so far
);

  localparam logic [31:0] Poly = 32'hEDB8_8320;
  localparam logic [31:0] Seed = 32'hFFFF_FFFF;

  logic [31:0] state;
  logic [31:0] next_state;

  // BIT SERIAL STEPS, UNROLLED
  always_comb begin
    next_state = state;
    for (int i = 0; i < WordW; i++) begin
      next_state = (next_state >> 1) ^ ((next_state[0] ^ data_i[i]) ? Poly : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      state <= Seed;
    end else if (valid_i) begin
      state <= next_state;
    end
  end

  assign crc_o = ~state;

endmodule
