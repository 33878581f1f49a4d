// Step mantissas and shift of a pass, from the tick's errors, P_w, DELTA and MU_SHIFT.
module lntl_afc_ctl_step
  import lntl_afc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // TICK
    input logic start_i,  // the tick's samples are valid
    input sample_t [Channels-1:0] e_i,
    input power_t pw_i,
    input logic [DeltaW-1:0] delta_i,
    input logic [MuShiftW-1:0] mu_shift_i,
    input logic [Channels-1:0] update_i,  // read in the last stage

    // STEP
    output step_t [Channels-1:0] step_o,
    output step_shift_t shift_o,
    output logic done_o  // step_o and shift_o are new from the next cycle
);

  localparam int unsigned DenLowW = DenW / 2;
  localparam int unsigned DenHighW = DenW - DenLowW;
  localparam int unsigned ShiftSumW = LeadW + 2;
  localparam int unsigned ByteW = 8;
  localparam int unsigned MantissaW = SampleW + RecipW;  // error times reciprocal, modulo 2^32
  localparam logic [MantissaW-1:0] MantissaHalf = MantissaW'(1) << (StepScale - 1);

  typedef logic [2*ByteW-1:0] byte_product_t;
  typedef logic [MantissaW-1:0] mantissa_t;
  typedef logic signed [ShiftSumW-1:0] shift_sum_t;

  // STAGE VALIDS
  logic sum_valid_q;
  logic den_valid_q;
  logic lead_valid_q;
  logic index_valid_q;
  logic recip_valid_q;
  logic part_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sum_valid_q   <= 1'b0;
      den_valid_q   <= 1'b0;
      lead_valid_q  <= 1'b0;
      index_valid_q <= 1'b0;
      recip_valid_q <= 1'b0;
      part_valid_q  <= 1'b0;
    end else begin
      sum_valid_q   <= start_i;
      den_valid_q   <= sum_valid_q;
      lead_valid_q  <= den_valid_q;
      index_valid_q <= lead_valid_q;
      recip_valid_q <= index_valid_q;
      part_valid_q  <= recip_valid_q;
    end
  end

  // DENOMINATOR, LOW HALF
  logic [DeltaW-1:0] delta;
  logic [DenLowW-1:0] den_low_q;
  logic den_carry_q;
  logic [PowerW-DenLowW-1:0] pw_high_q;
  logic [DeltaW-DenLowW-1:0] delta_high_q;
  sample_t [Channels-1:0] e_q;

  assign delta = (delta_i == '0) ? DeltaW'(1) : delta_i;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      {den_carry_q, den_low_q} <= (DenLowW + 1)'(pw_i[DenLowW-1:0]) +
          (DenLowW + 1)'(delta[DenLowW-1:0]);
      pw_high_q <= pw_i[PowerW-1:DenLowW];
      delta_high_q <= delta[DeltaW-1:DenLowW];
      e_q <= e_i;
    end
  end

  // DENOMINATOR, HIGH HALF
  logic [DenW-1:0] den_q;

  always_ff @(posedge clk_i) begin
    if (sum_valid_q) begin
      den_q <= {DenHighW'(pw_high_q) + DenHighW'(delta_high_q) + DenHighW'(den_carry_q), den_low_q};
    end
  end

  // LEADING ONE
  logic [DenW-1:0] above;  // a higher bit of the denominator is set
  logic [DenW-1:0] lead_q;

  always_comb begin
    for (int q = 0; q < DenW; q++) begin
      above[q] = (den_q >> (q + 1)) != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (den_valid_q) begin
      lead_q <= den_q & ~above;
    end
  end

  // POSITION AND TABLE INDEX
  // The index takes the six bits below the leading one, with zeros below bit 0. The leading one
  // is one-hot, so both fields are an OR of the selected terms.
  logic [DenW+RecipIndexW-1:0] den_extended;
  logic [LeadW-1:0] lead_position;
  logic [RecipIndexW-1:0] index;
  logic [LeadW-1:0] lead_position_q;
  logic [RecipIndexW-1:0] index_q;

  assign den_extended = {den_q, RecipIndexW'(0)};

  always_comb begin
    lead_position = '0;
    index = '0;
    for (int q = 0; q < DenW; q++) begin
      if (lead_q[q]) begin
        lead_position = lead_position | LeadW'(q);
        index = index | den_extended[q+:RecipIndexW];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lead_valid_q) begin
      lead_position_q <= lead_position;
      index_q <= index;
    end
  end

  // RECIPROCAL AND SHIFT
  logic [RecipW-1:0] recip;
  logic [RecipW-1:0] recip_q;
  logic [RecipW-1:0] recip_negative_q;  // -r modulo 2^16
  shift_sum_t shift_sum;
  step_shift_t shift_q;

  assign recip = lntl_afc_tab_pkg::RECIP_TABLE[index_q];
  assign shift_sum = shift_sum_t'({1'b0, lead_position_q}) + shift_sum_t'({1'b0, mu_shift_i}) -
      shift_sum_t'(StepBias);

  always_ff @(posedge clk_i) begin
    if (index_valid_q) begin
      recip_q <= recip;
      recip_negative_q <= RecipW'(0) - recip;
      shift_q <= (shift_sum > shift_sum_t'(StepShiftMax)) ? step_shift_t'(StepShiftMax) :
          step_shift_t'(shift_sum);
    end
  end

  assign shift_o = shift_q;

  // MANTISSA, TWO STAGES
  // The error enters the products as an unsigned number, and a negative one adds -r 2^16 to
  // make up for it. Stage one is then four unsigned 8 x 8 products, and the sum modulo 2^32
  // holds e r + 2^15 exactly.
  byte_product_t [Channels-1:0] high_high_q;  // error byte times reciprocal byte
  byte_product_t [Channels-1:0] high_low_q;
  byte_product_t [Channels-1:0] low_high_q;
  byte_product_t [Channels-1:0] low_low_q;
  logic [Channels-1:0][RecipW-1:0] correction_q;
  step_t [Channels-1:0] step_q;

  always_ff @(posedge clk_i) begin
    if (recip_valid_q) begin
      for (int c = 0; c < Channels; c++) begin
        high_high_q[c] <= byte_product(e_q[c][SampleW-1:ByteW], recip_q[RecipW-1:ByteW]);
        high_low_q[c] <= byte_product(e_q[c][SampleW-1:ByteW], recip_q[ByteW-1:0]);
        low_high_q[c] <= byte_product(e_q[c][ByteW-1:0], recip_q[RecipW-1:ByteW]);
        low_low_q[c] <= byte_product(e_q[c][ByteW-1:0], recip_q[ByteW-1:0]);
        correction_q[c] <= e_q[c][SampleW-1] ? recip_negative_q : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (part_valid_q) begin
      for (int c = 0; c < Channels; c++) begin
        if (update_i[c]) begin
          step_q[c] <= mantissa_step(high_high_q[c], high_low_q[c], low_high_q[c], low_low_q[c],
                                     correction_q[c]);
        end else begin
          step_q[c] <= '0;
        end
      end
    end
  end

  function automatic byte_product_t byte_product(input logic [ByteW-1:0] a,
                                                 input logic [ByteW-1:0] b);
    return byte_product_t'(a) * byte_product_t'(b);
  endfunction

  function automatic step_t mantissa_step(
      input byte_product_t high_high, input byte_product_t high_low, input byte_product_t low_high,
      input byte_product_t low_low, input logic [RecipW-1:0] correction);
    return step_t'((mantissa_t'(low_low) + (mantissa_t'(high_low) << ByteW) +
                    (mantissa_t'(low_high) << ByteW) + (mantissa_t'(high_high) << (2 * ByteW)) +
                    (mantissa_t'(correction) << (2 * ByteW)) + MantissaHalf) >> StepScale);
  endfunction

  assign step_o = step_q;
  assign done_o = part_valid_q;

endmodule
