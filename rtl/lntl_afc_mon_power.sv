// First-order average of the square of one sample stream, for the AFC monitor.
module lntl_afc_mon_power
  import lntl_afc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                    start_i,
    input  sample_t                 x_i,
    input  logic    [PowShiftW-1:0] shift_i,
    input  logic                    set_i,        // load set_value_i
    input  avg_t                    set_value_i,
    output avg_t                    average_o,
    output logic                    done_o        // average_o shows the tick's average
);

  localparam int unsigned HalfW = SampleW / 2;
  localparam int unsigned PartW = SampleW + HalfW;  // sample times one of its bytes
  localparam int unsigned DiffW = AvgW + 1;
  localparam int unsigned LowW = DiffW / 2;  // low half of the split adds
  localparam int unsigned AvgHighW = AvgW - LowW;

  typedef logic signed [PartW-1:0] part_t;
  typedef logic signed [DiffW-1:0] diff_t;

  // STAGE VALIDS
  logic part_valid_q;
  logic square_valid_q;
  logic diff_low_valid_q;
  logic diff_valid_q;
  logic step_valid_q;
  logic sum_low_valid_q;
  logic done_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      part_valid_q     <= 1'b0;
      square_valid_q   <= 1'b0;
      diff_low_valid_q <= 1'b0;
      diff_valid_q     <= 1'b0;
      step_valid_q     <= 1'b0;
      sum_low_valid_q  <= 1'b0;
      done_q           <= 1'b0;
    end else begin
      part_valid_q     <= start_i;
      square_valid_q   <= part_valid_q;
      diff_low_valid_q <= square_valid_q;
      diff_valid_q     <= diff_low_valid_q;
      step_valid_q     <= diff_valid_q;
      sum_low_valid_q  <= step_valid_q;
      done_q           <= sum_low_valid_q;
    end
  end

  // SQUARE, TWO STAGES
  part_t part_high_q;
  part_t part_low_q;
  avg_t  square_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      part_high_q <= part_t'(x_i) * part_t'($signed(x_i[SampleW-1:HalfW]));
      part_low_q  <= part_t'(x_i) * part_t'({1'b0, x_i[HalfW-1:0]});
    end
  end

  // The square lies in [0, 2^30], so the sum is exact modulo 2^31.
  always_ff @(posedge clk_i) begin
    if (part_valid_q) begin
      square_q <= (avg_t'(part_high_q) << HalfW) + avg_t'(part_low_q);
    end
  end

  // DIFFERENCE, TWO STAGES
  // A 31-bit add behind the load mux of the average misses the cycle at the slow corner, so the
  // difference and the new average are formed in halves. The square and the average hold their
  // values meanwhile.
  avg_t average_q;
  logic [LowW-1:0] diff_low_q;
  logic diff_borrow_q;
  diff_t diff_q;

  always_ff @(posedge clk_i) begin
    if (square_valid_q) begin
      {diff_borrow_q, diff_low_q} <= (LowW + 1)'(square_q[LowW-1:0]) -
          (LowW + 1)'(average_q[LowW-1:0]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (diff_low_valid_q) begin
      diff_q <= {
        (DiffW - LowW)'(square_q[AvgW-1:LowW]) - (DiffW - LowW)'(average_q[AvgW-1:LowW]) -
            (DiffW - LowW)'(diff_borrow_q),
        diff_low_q
      };
    end
  end

  // STEP
  avg_t step_q;

  always_ff @(posedge clk_i) begin
    if (diff_valid_q) begin
      step_q <= avg_t'(diff_q >>> shift_i);
    end
  end

  // AVERAGE, TWO STAGES
  // The new average lies between the old one and the square, so the sum is exact modulo 2^31.
  logic [LowW-1:0] sum_low_q;
  logic sum_carry_q;

  always_ff @(posedge clk_i) begin
    if (step_valid_q) begin
      {sum_carry_q, sum_low_q} <= (LowW + 1)'(average_q[LowW-1:0]) + (LowW + 1)'(step_q[LowW-1:0]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      average_q <= '0;
    end else if (set_i) begin
      average_q <= set_value_i;
    end else if (sum_low_valid_q) begin
      average_q <= {
        average_q[AvgW-1:LowW] + step_q[AvgW-1:LowW] + AvgHighW'(sum_carry_q), sum_low_q
      };
    end
  end

  assign average_o = average_q;
  assign done_o = done_q;

endmodule
