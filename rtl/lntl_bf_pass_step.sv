// P_b and the step of the next BF pass, from b[n], b[n-64], z[n], DELTA and MU_SHIFT.
module lntl_bf_pass_step
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // POWER
    input logic power_start_i,  // b[n] is known
    input sample_t b_new_i,
    input sample_t b_old_i,  // b[n-64], zero when never written or invalid
    input logic [DeltaW-1:0] delta_i,  // held from power_start_i to the step

    // MANTISSA
    input logic mantissa_start_i,  // z[n] is known, at least DenStages after power_start_i
    input sample_t z_i,
    input logic [MuShiftW-1:0] mu_shift_i,
    input logic [LeakShiftW-1:0] leak_shift_i,  // with mantissa_start_i
    input logic allow_i,  // with mantissa_start_i

    // STEP OF THE NEXT PASS
    output step_t step_o,
    output step_shift_t shift_o,
    output logic [LeakShiftW-1:0] leak_shift_o  // zero when not allowed
);

  localparam int unsigned SquareW = 2 * SampleW;
  localparam int unsigned SquareSplit = SampleW / 2;
  localparam int unsigned SquarePartW = SampleW + SquareSplit + 1;
  localparam int unsigned DiffW = SquareW;  // squares lie within 2^30
  localparam int unsigned ShiftSumW = LeadW + 2;
  localparam int unsigned ByteW = 8;
  localparam int unsigned MantissaW = SampleW + RecipW;  // z times r, modulo 2^32
  localparam logic [MantissaW-1:0] MantissaHalf = MantissaW'(1) << (StepScale - 1);
  localparam int unsigned RecipEntries = 2 ** RecipIndexW;

  typedef logic [2*ByteW-1:0] byte_product_t;
  typedef logic [MantissaW-1:0] mantissa_t;
  typedef logic signed [ShiftSumW-1:0] shift_sum_t;
  typedef logic signed [SquareW-1:0] square_t;

  typedef struct packed {
    logic signed [SquarePartW-1:0] high;
    logic signed [SquarePartW-1:0] low;
  } square_part_t;

  // RECIPROCAL TABLE
  // RECIP[i] = round(2^23 / (129 + 2i)), formed at elaboration.
  function automatic logic [RecipEntries-1:0][RecipW-1:0] recip_table();
    logic [RecipEntries-1:0][RecipW-1:0] table_value;
    for (int i = 0; i < RecipEntries; i++) begin
      table_value[i] = RecipW'(((2 ** 24) / (129 + 2 * i) + 1) / 2);
    end
    return table_value;
  endfunction

  localparam logic [RecipEntries-1:0][RecipW-1:0] RecipTable = recip_table();

  function automatic square_part_t square_split(sample_t value);
    square_part_t part;
    part.high = SquarePartW'(value * $signed(value[SampleW-1:SquareSplit]));
    part.low  = SquarePartW'(value * $signed({1'b0, value[SquareSplit-1:0]}));
    return part;
  endfunction

  function automatic square_t square_join(square_part_t part);
    return (SquareW'(part.high) <<< SquareSplit) + SquareW'(part.low);
  endfunction

  // STAGE VALIDS
  localparam int unsigned SquareLow = 0;
  localparam int unsigned SquareHigh = 1;
  localparam int unsigned Diff = 2;
  localparam int unsigned PowerLow = 3;
  localparam int unsigned PowerHigh = 4;
  localparam int unsigned DenLow = 5;
  localparam int unsigned DenHigh = 6;
  localparam int unsigned Lead = 7;
  localparam int unsigned Index = 8;
  localparam int unsigned Recip = 9;
  localparam int unsigned DenStages = Recip + 1;

  logic [DenStages-2:0] valid_q;
  logic [DenStages-1:0] valid;

  assign valid = {valid_q, power_start_i};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid[DenStages-2:0];
    end
  end

  // SQUARES
  square_part_t new_part_q;
  square_part_t old_part_q;
  square_t new_square_q;
  square_t old_square_q;
  logic signed [DiffW-1:0] diff_q;

  always_ff @(posedge clk_i) begin
    if (valid[SquareLow]) begin
      new_part_q <= square_split(b_new_i);
      old_part_q <= square_split(b_old_i);
    end
    if (valid[SquareHigh]) begin
      new_square_q <= square_join(new_part_q);
      old_square_q <= square_join(old_part_q);
    end
    if (valid[Diff]) begin
      diff_q <= DiffW'(new_square_q) - DiffW'(old_square_q);
    end
  end

  // P_B
  // P_b is exact and never negative, so the sum modulo 2^38 is P_b itself.
  logic [PowerW-1:0] power_sum;
  power_t power_q;

  lntl_split_add #(
      .Width  (PowerW),
      .HoldLow(1'b0)
  ) u_power (
      .clk_i    (clk_i),
      .low_en_i (valid[PowerLow]),
      .high_en_i(valid[PowerHigh]),
      .sum_i    (power_q),
      .carry_i  (PowerW'(diff_q)),
      .value_o  (power_sum)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      power_q <= '0;
    end else if (valid[DenLow]) begin
      power_q <= power_sum;
    end
  end

  // DENOMINATOR
  logic [DeltaW-1:0] delta;
  logic [  DenW-1:0] den;

  assign delta = (delta_i == '0) ? DeltaW'(1) : delta_i;

  lntl_split_add #(
      .Width  (DenW),
      .HoldLow(1'b1)
  ) u_den (
      .clk_i    (clk_i),
      .low_en_i (valid[DenLow]),
      .high_en_i(valid[DenHigh]),
      .sum_i    (DenW'(power_sum)),
      .carry_i  (DenW'(delta)),
      .value_o  (den)
  );

  // LEADING ONE
  logic [DenW-1:0] above;  // a higher bit of the denominator is set
  logic [DenW-1:0] lead_q;

  always_comb begin
    for (int q = 0; q < DenW; q++) begin
      above[q] = (den >> (q + 1)) != '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid[Lead]) begin
      lead_q <= den & ~above;
    end
  end

  // POSITION AND TABLE INDEX
  // The index takes the six bits below the leading one, with zeros below bit 0. The leading one
  // is one-hot, so both fields are an OR of the selected terms.
  logic [DenW+RecipIndexW-1:0] den_extended_q;
  logic [LeadW-1:0] lead_position;
  logic [RecipIndexW-1:0] index;
  logic [LeadW-1:0] lead_position_q;
  logic [RecipIndexW-1:0] index_q;

  always_ff @(posedge clk_i) begin
    if (valid[Lead]) begin
      den_extended_q <= {den, RecipIndexW'(0)};
    end
  end

  always_comb begin
    lead_position = '0;
    index = '0;
    for (int q = 0; q < DenW; q++) begin
      if (lead_q[q]) begin
        lead_position = lead_position | LeadW'(q);
        index = index | den_extended_q[q+:RecipIndexW];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid[Index]) begin
      lead_position_q <= lead_position;
      index_q <= index;
    end
  end

  // RECIPROCAL AND SHIFT
  logic [RecipW-1:0] recip_q;
  logic [RecipW-1:0] recip_negative_q;  // -r modulo 2^16
  shift_sum_t shift_sum;
  step_shift_t shift_next_q;

  assign shift_sum = shift_sum_t'({1'b0, lead_position_q}) + shift_sum_t'({1'b0, mu_shift_i}) -
      shift_sum_t'(StepBias);

  always_ff @(posedge clk_i) begin
    if (valid[Recip]) begin
      recip_q <= RecipTable[index_q];
      recip_negative_q <= RecipW'(0) - RecipTable[index_q];
    end
  end

  // MU_SHIFT may come from the settings of this tick, which are ready only after its apply
  // point, so the shift is formed with the mantissa.
  always_ff @(posedge clk_i) begin
    if (mantissa_start_i) begin
      shift_next_q <= (shift_sum > shift_sum_t'(StepShiftMax)) ? step_shift_t'(StepShiftMax) :
          step_shift_t'(shift_sum);
    end
  end

  // MANTISSA, TWO STAGES
  // z enters the products as an unsigned number, and a negative one adds -r 2^16 to make up
  // for it. Stage one is then four unsigned 8 x 8 products, and the sum modulo 2^32 holds
  // z r + 2^15 exactly.
  byte_product_t high_high_q;
  byte_product_t high_low_q;
  byte_product_t low_high_q;
  byte_product_t low_low_q;
  logic [RecipW-1:0] correction_q;
  logic allow_q;
  logic [LeakShiftW-1:0] leak_shift_q;
  logic part_valid_q;

  function automatic byte_product_t byte_product(input logic [ByteW-1:0] a,
                                                 input logic [ByteW-1:0] b);
    return byte_product_t'(a) * byte_product_t'(b);
  endfunction

  always_ff @(posedge clk_i) begin
    if (mantissa_start_i) begin
      high_high_q <= byte_product(z_i[SampleW-1:ByteW], recip_q[RecipW-1:ByteW]);
      high_low_q <= byte_product(z_i[SampleW-1:ByteW], recip_q[ByteW-1:0]);
      low_high_q <= byte_product(z_i[ByteW-1:0], recip_q[RecipW-1:ByteW]);
      low_low_q <= byte_product(z_i[ByteW-1:0], recip_q[ByteW-1:0]);
      correction_q <= z_i[SampleW-1] ? recip_negative_q : '0;
      allow_q <= allow_i;
      leak_shift_q <= leak_shift_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      part_valid_q <= 1'b0;
    end else begin
      part_valid_q <= mantissa_start_i;
    end
  end

  // STEP REGISTERS
  // They change only at the end of a pass, after the lane has used them for its last tap.
  step_t step_q;
  step_shift_t shift_q;
  logic [LeakShiftW-1:0] step_leak_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step_q <= '0;
      shift_q <= '0;
      step_leak_q <= '0;
    end else begin
      if (part_valid_q) begin
        shift_q <= shift_next_q;
        step_leak_q <= allow_q ? leak_shift_q : '0;
        if (allow_q) begin
          step_q <= step_t'((mantissa_t'(low_low_q) + (mantissa_t'(high_low_q) << ByteW) +
                             (mantissa_t'(low_high_q) << ByteW) +
                             (mantissa_t'(high_high_q) << (2 * ByteW)) +
                             (mantissa_t'(correction_q) << (2 * ByteW)) + MantissaHalf) >>
                            StepScale);
        end else begin
          step_q <= '0;
        end
      end
    end
  end

  assign step_o = step_q;
  assign shift_o = shift_q;
  assign leak_shift_o = step_leak_q;

endmodule
