// Three-stage linear to LNS8 converter: magnitude, leading one, rounding.
module lntl_lns8_log
  import lntl_pkg::*;
#(
    parameter int unsigned TagW = 1
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 flush_i,
    input  logic                 valid_i,
    input  acc_t                 value_i,
    input  logic      [TagW-1:0] tag_i,
    output logic                 valid_o,
    output logic                 zero_o,
    output logic                 sign_o,
    output wide_exp_t            exp_o,    // rounded log2 in eighths, unsaturated
    output lns8_t                code_o,   // saturated
    output logic      [TagW-1:0] tag_o
);

  localparam int unsigned LeadW = 5;
  localparam int unsigned MantW = 16;

  // MAGNITUDE
  logic mag_valid_q;
  logic mag_sign_q;
  logic [AccW-1:0] mag_q;
  logic [TagW-1:0] mag_tag_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      mag_valid_q <= 1'b0;
    end else begin
      mag_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      mag_sign_q <= value_i[AccW-1];
      mag_q <= value_i[AccW-1] ? AccW'(-value_i) : AccW'(value_i);
      mag_tag_q <= tag_i;
    end
  end

  // LEADING ONE
  logic [LeadW-1:0] lead;
  logic norm_valid_q;
  logic norm_zero_q;
  logic norm_sign_q;
  logic [LeadW-1:0] norm_lead_q;
  logic [MantW-1:0] norm_mant_q;
  logic [TagW-1:0] norm_tag_q;

  always_comb begin
    lead = '0;
    for (int bit_index = 0; bit_index < AccW; bit_index++) begin
      if (mag_q[bit_index]) begin
        lead = LeadW'(bit_index);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      norm_valid_q <= 1'b0;
    end else begin
      norm_valid_q <= mag_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mag_valid_q) begin
      norm_zero_q <= mag_q == '0;
      norm_sign_q <= mag_sign_q;
      norm_lead_q <= lead;
      norm_mant_q <= MantW'((mag_q << (~lead)) >> (AccW - 1 - MantW));
      norm_tag_q  <= mag_tag_q;
    end
  end

  // ROUNDING
  logic [3:0] frac;
  logic signed [LeadW:0] whole;
  wide_exp_t exp;

  assign frac  = round_frac(norm_mant_q);
  assign whole = $signed({1'b0, norm_lead_q}) - (LeadW + 1)'(FracBits);
  assign exp   = (wide_exp_t'(whole) <<< 3) + wide_exp_t'({1'b0, frac});

  // RESULT
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= norm_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (norm_valid_q) begin
      zero_o <= norm_zero_q;
      sign_o <= norm_sign_q;
      exp_o  <= exp;
      code_o <= norm_zero_q ? CodeZero : saturate(norm_sign_q, exp);
      tag_o  <= norm_tag_q;
    end
  end

endmodule
