// Sum and carry pair resolved to one word in two half-width stages.
module lntl_split_add #(
    parameter int unsigned Width = 32,
    parameter bit HoldLow = 1'b1  // low half registered again beside the high half
) (
    input logic clk_i,
    input logic low_en_i,
    input logic high_en_i,
    input logic [Width-1:0] sum_i,
    input logic [Width-1:0] carry_i,
    output logic [Width-1:0] value_o
);

  localparam int unsigned LowW = Width / 2;
  localparam int unsigned HighW = Width - LowW;

  // LOW HALF
  logic [LowW-1:0] low_q;
  logic low_carry_q;
  logic [HighW-1:0] high_sum_q;
  logic [HighW-1:0] high_carry_q;

  always_ff @(posedge clk_i) begin
    if (low_en_i) begin
      {low_carry_q, low_q} <= (LowW + 1)'(sum_i[LowW-1:0]) + (LowW + 1)'(carry_i[LowW-1:0]);
      high_sum_q <= sum_i[Width-1:LowW];
      high_carry_q <= carry_i[Width-1:LowW];
    end
  end

  // HIGH HALF
  logic [HighW-1:0] high_q;

  always_ff @(posedge clk_i) begin
    if (high_en_i) begin
      high_q <= high_sum_q + high_carry_q + HighW'(low_carry_q);
    end
  end

  // RESULT
  // Without HoldLow the low half is read from the first stage, so a user must not load a new
  // pair while it still reads the previous result.
  if (HoldLow) begin : g_hold
    logic [LowW-1:0] low_hold_q;

    always_ff @(posedge clk_i) begin
      if (high_en_i) begin
        low_hold_q <= low_q;
      end
    end

    assign value_o = {high_q, low_hold_q};
  end else begin : g_pass
    assign value_o = {high_q, low_q};
  end

endmodule
