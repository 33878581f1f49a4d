// Block and head sums of the softmax in carry-save form, with the rescale and the merge.
module lntl_smax_sum
  import lntl_pkg::*;
  import lntl_smax_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    // TERMS
    input step_t             step_i,
    input acc_t              num_term_i    [Lanes],
    input logic  [Lanes-1:0] num_negative_i,
    input logic  [ MagW-1:0] den_term_i,

    // HEAD SUMS
    output logic             done_o,         // the sums of a head are complete
    output logic [HeadW-1:0] head_o,
    output acc_t             num_o [Lanes],
    output acc_t             den_o,

    output logic idle_o
);

  step_t v3_q;

  // STAGE 4: BLOCK SUMS AND RESCALE
  // Each block is summed from zero in carry-save form and then merged into the head sums. The
  // sums wrap modulo 2^32 either way, so the result equals rescaling the head sums at the
  // block's first value.
  logic [AccW-1:0] block_num_sum_q[Lanes];
  logic [AccW-1:0] block_num_carry_q[Lanes];
  logic [AccW-1:0] block_den_sum_q;
  logic [AccW-1:0] block_den_carry_q;
  acc_t base_num_q[Lanes];
  acc_t base_den_q;
  acc_t num_q[Lanes];
  acc_t den_q;
  acc_t num_shifted[Lanes];
  acc_t den_shifted;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_block_num
    logic [AccW-1:0] operand[4];
    logic [AccW-1:0] sum;
    logic [AccW-1:0] carry;

    assign operand[0] = v3_q.block_first ? '0 : block_num_sum_q[lane];
    assign operand[1] = v3_q.block_first ? '0 : block_num_carry_q[lane];
    assign operand[2] = num_term_i[lane];
    assign operand[3] = AccW'(num_negative_i[lane]);

    lntl_csa_tree #(
        .Inputs(4),
        .Width (AccW)
    ) u_save (
        .operand_i(operand),
        .sum_o    (sum),
        .carry_o  (carry)
    );

    always_ff @(posedge clk_i) begin
      if (v3_q.valid) begin
        block_num_sum_q[lane]   <= sum;
        block_num_carry_q[lane] <= carry;
      end
    end
  end

  logic [AccW-1:0] block_den_in[3];
  logic [AccW-1:0] block_den_sum;
  logic [AccW-1:0] block_den_carry;

  assign block_den_in[0] = v3_q.block_first ? '0 : block_den_sum_q;
  assign block_den_in[1] = v3_q.block_first ? '0 : block_den_carry_q;
  assign block_den_in[2] = AccW'(den_term_i);

  lntl_csa_tree #(
      .Inputs(3),
      .Width (AccW)
  ) u_den_save (
      .operand_i(block_den_in),
      .sum_o    (block_den_sum),
      .carry_o  (block_den_carry)
  );

  always_ff @(posedge clk_i) begin
    if (v3_q.valid) begin
      block_den_sum_q   <= block_den_sum;
      block_den_carry_q <= block_den_carry;
    end
  end

  // Block ends are three cycles apart at least, so the head sums hold the previous block's
  // merge here. The shifts stand alone, because an unsigned zero beside them would make them
  // logical.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      num_shifted[lane] = num_q[lane] >>> v3_q.shift;
    end
    den_shifted = den_q >>> v3_q.shift;
  end

  always_ff @(posedge clk_i) begin
    if (v3_q.valid && v3_q.block_last) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        base_num_q[lane] <= v3_q.head_first ? '0 : num_shifted[lane];
      end
      base_den_q <= v3_q.head_first ? '0 : den_shifted;
    end
  end

  // STAGES 5 AND 6: MERGE
  // The base and the block's pair are reduced to one pair, which is added in two halves.
  typedef struct packed {
    logic valid;
    logic last;  // closes the head
    logic [HeadW-1:0] head;
  } merge_t;

  merge_t merge_q;
  merge_t high_q;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_merge_num
    logic [AccW-1:0] operand[3];
    logic [AccW-1:0] sum;
    logic [AccW-1:0] carry;

    assign operand[0] = base_num_q[lane];
    assign operand[1] = block_num_sum_q[lane];
    assign operand[2] = block_num_carry_q[lane];

    lntl_csa_tree #(
        .Inputs(3),
        .Width (AccW)
    ) u_merge (
        .operand_i(operand),
        .sum_o    (sum),
        .carry_o  (carry)
    );

    lntl_split_add #(
        .Width  (AccW),
        .HoldLow(1'b0)
    ) u_add (
        .clk_i    (clk_i),
        .low_en_i (merge_q.valid),
        .high_en_i(high_q.valid),
        .sum_i    (sum),
        .carry_i  (carry),
        .value_o  (num_q[lane])
    );
  end

  logic [AccW-1:0] merge_den_in[3];
  logic [AccW-1:0] merge_den_sum;
  logic [AccW-1:0] merge_den_carry;

  assign merge_den_in[0] = base_den_q;
  assign merge_den_in[1] = block_den_sum_q;
  assign merge_den_in[2] = block_den_carry_q;

  lntl_csa_tree #(
      .Inputs(3),
      .Width (AccW)
  ) u_den_merge (
      .operand_i(merge_den_in),
      .sum_o    (merge_den_sum),
      .carry_o  (merge_den_carry)
  );

  lntl_split_add #(
      .Width  (AccW),
      .HoldLow(1'b0)
  ) u_den_add (
      .clk_i    (clk_i),
      .low_en_i (merge_q.valid),
      .high_en_i(high_q.valid),
      .sum_i    (merge_den_sum),
      .carry_i  (merge_den_carry),
      .value_o  (den_q)
  );

  // STAGE VALIDS
  logic sums_done_q;
  logic [HeadW-1:0] sums_head_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort_i) begin
      v3_q <= '0;
      merge_q <= '0;
      high_q <= '0;
      sums_done_q <= 1'b0;
    end else begin
      v3_q <= step_i;
      merge_q <= '{valid: v3_q.valid && v3_q.block_last, last: v3_q.last, head: v3_q.head};
      high_q <= merge_q;
      sums_done_q <= high_q.valid && high_q.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (high_q.valid && high_q.last) begin
      sums_head_q <= high_q.head;
    end
  end

  assign done_o = sums_done_q;
  assign head_o = sums_head_q;
  assign num_o  = num_q;
  assign den_o  = den_q;

  // IDLE
  assign idle_o = !v3_q.valid && !merge_q.valid && !high_q.valid;

endmodule
