// (72,64) SECDED decode of one memory word: correct one bit, detect two.
module lntl_secded_dec
  import lntl_pkg::*;
  import lntl_tab_pkg::*;
(
    input  logic [     WordW-1:0] data_i,
    input  logic [WordCheckW-1:0] check_i,
    output logic [     WordW-1:0] data_o,
    output logic                  corrected_o,
    output logic                  uncorrectable_o
);

  logic [WordCheckW-1:0] expected;
  logic [WordCheckW-1:0] syndrome;
  logic [     WordW-1:0] flip;

  lntl_secded_enc u_enc (
      .data_i (data_i),
      .check_o(expected)
  );

  assign syndrome = expected ^ check_i;

  // data bit hit
  always_comb begin
    for (int i = 0; i < WordW; i++) begin
      flip[i] = syndrome == SECDED_COLUMNS[i];
    end
  end

  assign data_o = data_i ^ flip;
  assign corrected_o = (syndrome != '0) && ((|flip) || ($countones(syndrome) == 1));
  assign uncorrectable_o = (syndrome != '0) && !corrected_o;

endmodule
