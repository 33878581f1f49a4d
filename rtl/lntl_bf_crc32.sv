// CRC-32 (IEEE 802.3, reflected) over one 32-bit link word per cycle.
module lntl_bf_crc32
  import lntl_bf_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,  // start a new message, with valid_i its first word
    input  logic             valid_i,
    input  logic [WordW-1:0] data_i,   // byte 0 in bits 7:0
    output logic [WordW-1:0] crc_o     // the zlib value of the words taken so far
);

  localparam logic [WordW-1:0] Poly = 32'hEDB8_8320;
  localparam logic [WordW-1:0] Seed = 32'hFFFF_FFFF;

  logic [WordW-1:0] state_q;
  logic [WordW-1:0] base;
  logic [WordW-1:0] next_state;

  // BIT SERIAL STEPS, UNROLLED
  assign base = clear_i ? Seed : state_q;

  always_comb begin
    next_state = base;
    for (int i = 0; i < WordW; i++) begin
      next_state = (next_state >> 1) ^ ((next_state[0] ^ data_i[i]) ? Poly : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= Seed;
    end else if (valid_i || clear_i) begin
      state_q <= valid_i ? next_state : Seed;
    end
  end

  assign crc_o = ~state_q;

endmodule
