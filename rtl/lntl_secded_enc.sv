// (72,64) SECDED check bits of one memory word.
module lntl_secded_enc
  import lntl_pkg::*;
  import lntl_tab_pkg::*;
(
    input  logic [WordW-1:0]      data_i,
    output logic [WordCheckW-1:0] check_o
);

  always_comb begin
    for (int j = 0; j < WordCheckW; j++) begin
      check_o[j] = ^(data_i & SECDED_ROWS[j]);
    end
  end

endmodule
