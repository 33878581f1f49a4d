// Magnitude of an LNS8 code in linear form, 16 fraction bits.
module lntl_lns8_lin
  import lntl_pkg::*;
  import lntl_tab_pkg::*;
#(
    parameter int unsigned MagW = 24
) (
    input  lns8_t            code_i,
    output logic             zero_o,
    output logic             sign_o,
    output logic  [MagW-1:0] mag_o
);

  localparam int unsigned TableW = 17;
  localparam int unsigned SpanW = TableW + 8;  // table value placed eight bits up

  logic [SpanW-1:0] span;
  logic [4:0] drop;

  // A right shift by 8 - floor(e/8) covers both directions, because e/8 runs from -8 to 7.
  assign span   = {EXP_TABLE[code_i[2:0]], 8'b0};
  assign drop   = 5'd8 - {code_i[ExpW-1], code_i[ExpW-1:3]};

  assign zero_o = is_zero(code_i);
  assign sign_o = code_i[CodeW-1];
  assign mag_o  = zero_o ? '0 : MagW'(span >> drop);

endmodule
