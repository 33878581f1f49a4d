// Update, filter and probe-power lane of the AFC, one (channel, tap) pair a cycle.
module lntl_afc_lane
  import lntl_afc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    lntl_afc_pass_if.lane pass,
    lntl_afc_hist_if.lane hist,
    lntl_afc_coef_if.lane coef,
    lntl_afc_est_if.lane  est
);

  // STAGES
  // Cycles after the issue of a pair in which its stage works.
  localparam int unsigned StageMulLow = 1;  // coefficient and history data arrive
  localparam int unsigned StageMulHigh = 2;
  localparam int unsigned StageShift = 3;
  localparam int unsigned StageRound = 4;
  localparam int unsigned StageSumLow = 5;
  localparam int unsigned StageSumHigh = 6;
  localparam int unsigned StageSat = 7;
  localparam int unsigned StageWrite = 8;
  localparam int unsigned StageFilterMulLow = 9;
  localparam int unsigned StageFilterMulHigh = 10;
  localparam int unsigned StageAccLow = 11;
  localparam int unsigned StageAccHigh = 12;
  localparam int unsigned StageResult = 13;
  localparam int unsigned Stages = StageResult;
  localparam int unsigned StagePowerLow = StageShift;
  localparam int unsigned StagePowerHigh = StageRound;

  // WIDTHS
  localparam int unsigned MulAW = FilterCoefW;  // wider operand, signed
  localparam int unsigned MulSplit = SampleW / 2;  // low part of the narrower operand
  localparam int unsigned MulPartW = MulAW + MulSplit + 1;
  localparam int unsigned UpdateSatW = CoefW + 2;  // d clamp, exact for |f| < 2^31
  localparam int unsigned SumW = UpdateSatW + 1;  // f + d
  localparam int unsigned RightAmountW = 5;
  localparam int unsigned LeftAmountW = 6;
  localparam int unsigned LeftAmountMax = UpdateSatW - 1;
  localparam int unsigned ShiftedW = UpdateW + LeftAmountMax;
  localparam int unsigned AccLowW = AccW / 2;
  localparam int unsigned AccHighW = AccW - AccLowW;
  localparam int unsigned PowerLowW = PowerW / 2;
  localparam int unsigned PowerHighW = PowerW - PowerLowW;
  localparam int unsigned RoundedW = AccW - AccShift + 2;

  typedef logic signed [MulAW-1:0] mul_a_t;
  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [UpdateSatW-1:0] update_t;
  typedef logic signed [ShiftedW-1:0] shifted_t;

  typedef struct packed {
    logic signed [MulPartW-1:0] high;  // times the signed upper byte
    logic signed [MulPartW-1:0] low;   // times the unsigned lower byte
  } partial_t;

  typedef struct packed {
    logic [ChannelW-1:0] channel;
    tap_t tap;
    logic first;
    logic last;
  } tag_t;

  // TWO-STAGE MULTIPLY
  function automatic partial_t mul_split(mul_a_t a, sample_t b);
    partial_t partial;
    partial.high = MulPartW'(a * $signed(b[SampleW-1:MulSplit]));
    partial.low  = MulPartW'(a * $signed({1'b0, b[MulSplit-1:0]}));
    return partial;
  endfunction

  function automatic product_t mul_join(partial_t partial);
    return (ProductW'(partial.high) <<< MulSplit) + ProductW'(partial.low);
  endfunction

  // rnd(sum, 16) is taken as ((sum >>> 15) + 1) >>> 1, so the add stays short.
  function automatic sample_t round_output(acc_t acc);
    logic signed [RoundedW-1:0] half;
    logic signed [RoundedW-1:0] rounded_sum;
    half = RoundedW'(acc >>> (AccShift - 1));
    rounded_sum = (half + RoundedW'(1)) >>> 1;
    if (rounded_sum > RoundedW'(2 ** (SampleW - 1) - 1)) begin
      return {1'b0, {(SampleW - 1) {1'b1}}};
    end
    if (rounded_sum < -RoundedW'(2 ** (SampleW - 1))) begin
      return {1'b1, {(SampleW - 1) {1'b0}}};
    end
    return rounded_sum[SampleW-1:0];
  endfunction

  // PAIR TAGS
  logic [Stages:1] valid_q;
  tag_t tag_q[1:Stages];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-1:1], pass.issue};
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass.issue) begin
      tag_q[1] <= '{channel: pass.channel, tap: pass.tap, first: pass.first, last: pass.last};
    end
    for (int stage = 2; stage <= Stages; stage++) begin
      if (valid_q[stage-1]) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  // READS
  assign coef.rd = pass.issue;
  assign coef.rd_channel = pass.channel;
  assign coef.rd_tap = pass.tap;
  assign coef.rd_snap = pass.restore[pass.channel];

  // SHIFT DECODE
  // The shift holds for the whole pass, so its decode is registered once ahead of the shift
  // stage. A right shift by t rounds as ((x >>> (t - 1)) + 1) >>> 1, which keeps the rounding
  // add within the product width. Amounts past the clamps give the same result.
  logic shift_right_q;
  logic [RightAmountW-1:0] right_amount_q;
  logic [LeftAmountW-1:0] left_amount_q;

  always_ff @(posedge clk_i) begin
    shift_right_q <= pass.shift > 0;
    if (pass.shift > step_shift_t'(2 ** RightAmountW)) begin
      right_amount_q <= '1;
    end else begin
      right_amount_q <= RightAmountW'(pass.shift - 1'b1);
    end
    if (pass.shift < -step_shift_t'(LeftAmountMax)) begin
      left_amount_q <= LeftAmountW'(LeftAmountMax);
    end else begin
      left_amount_q <= LeftAmountW'(-pass.shift);
    end
  end

  // STEP AND HISTORY PRODUCTS
  step_t step_q;
  partial_t update_partial_q;
  partial_t power_partial_q;
  coef_t coef_q[StageMulHigh:StageSumLow];
  sample_t u_q[StageMulHigh:StageFilterMulLow];

  always_ff @(posedge clk_i) begin
    if (pass.issue) begin
      step_q <= pass.step[pass.channel];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[StageMulLow]) begin
      update_partial_q <= mul_split(mul_a_t'(step_q), hist.w_update);
      power_partial_q  <= mul_split(mul_a_t'(hist.w_power), hist.w_power);
    end
  end

  // The coefficient waits for its update and the receiver sample for the filter.
  always_ff @(posedge clk_i) begin
    if (valid_q[StageMulLow]) begin
      coef_q[StageMulHigh] <= coef.rd_data;
      u_q[StageMulHigh] <= hist.u;
    end
    for (int stage = StageMulHigh + 1; stage <= StageSumLow; stage++) begin
      if (valid_q[stage-1]) begin
        coef_q[stage] <= coef_q[stage-1];
      end
    end
    for (int stage = StageMulHigh + 1; stage <= StageFilterMulLow; stage++) begin
      if (valid_q[stage-1]) begin
        u_q[stage] <= u_q[stage-1];
      end
    end
  end

  logic signed [UpdateW-1:0] update_product_q;
  logic [SquareW-1:0] square_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[StageMulHigh]) begin
      update_product_q <= UpdateW'(mul_join(update_partial_q));
      square_q <= SquareW'(mul_join(power_partial_q));
    end
  end

  // BARREL SHIFT
  shifted_t shifted_q;
  logic shifted_right_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[StageShift]) begin
      shifted_right_q <= shift_right_q;
      if (shift_right_q) begin
        shifted_q <= ShiftedW'(update_product_q >>> right_amount_q);
      end else begin
        shifted_q <= ShiftedW'(update_product_q) <<< left_amount_q;
      end
    end
  end

  // ROUNDING AND CLAMP
  logic signed [UpdateW-1:0] rounded;
  update_t update;
  update_t update_q;

  assign rounded = shifted_q[UpdateW-1:0] + 1'b1;

  always_comb begin
    if (pass.restore[tag_q[StageRound].channel]) begin
      update = '0;
    end else if (shifted_right_q) begin
      update = UpdateSatW'(rounded >>> 1);
    end else if (shifted_q[ShiftedW-1:UpdateSatW-1] == '0 ||
                 shifted_q[ShiftedW-1:UpdateSatW-1] == '1) begin
      update = shifted_q[UpdateSatW-1:0];
    end else begin
      update = {shifted_q[ShiftedW-1], {(UpdateSatW - 1) {!shifted_q[ShiftedW-1]}}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[StageRound]) begin
      update_q <= update;
    end
  end

  // COEFFICIENT SUM
  logic [SumW-1:0] sum;

  lntl_split_add #(
      .Width  (SumW),
      .HoldLow(1'b1)
  ) u_sum (
      .clk_i    (clk_i),
      .low_en_i (valid_q[StageSumLow]),
      .high_en_i(valid_q[StageSumHigh]),
      .sum_i    (SumW'(coef_q[StageSumLow])),
      .carry_i  (SumW'(update_q)),
      .value_o  (sum)
  );

  // SATURATION
  logic  sum_high;
  logic  sum_low;
  coef_t coef_new_q;
  logic  sat_q;

  assign sum_high = !sum[SumW-1] && sum[SumW-2:CoefW-1] != '0;
  assign sum_low  = sum[SumW-1] && sum[SumW-2:CoefW-1] != '1;

  always_ff @(posedge clk_i) begin
    if (valid_q[StageSat]) begin
      if (sum_high) begin
        coef_new_q <= {1'b0, {(CoefW - 1) {1'b1}}};
      end else if (sum_low) begin
        coef_new_q <= {1'b1, {(CoefW - 1) {1'b0}}};
      end else begin
        coef_new_q <= sum[CoefW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sat_q <= 1'b0;
    end else begin
      sat_q <= valid_q[StageSat] && (sum_high || sum_low);
    end
  end

  assign est.sat = sat_q;

  // WRITE BACK
  // A restore leaves the snapshot bank alone, which is also what a snapshot write would leave.
  logic [ChannelW-1:0] write_channel;

  assign write_channel = tag_q[StageWrite].channel;
  assign coef.wr = valid_q[StageWrite];
  assign coef.wr_channel = write_channel;
  assign coef.wr_tap = tag_q[StageWrite].tap;
  assign coef.wr_live = 1'b1;
  assign coef.wr_snap = pass.snap[write_channel] && !pass.restore[write_channel];
  assign coef.wr_data = coef_new_q;

  // FILTER COEFFICIENT
  // Rounding half up can carry a coefficient of 0x7FFFE000 or above to +2.0, which the clamp
  // holds at the largest Q2.16 value.
  logic signed [FilterCoefW:0] filter_rounded;
  fcoef_t filter_coef_q;

  assign filter_rounded = {coef_new_q[CoefW-1], coef_new_q[CoefW-1:FilterCoefShift]} +
      (FilterCoefW + 1)'(coef_new_q[FilterCoefShift-1]);

  always_ff @(posedge clk_i) begin
    if (valid_q[StageWrite]) begin
      if (filter_rounded[FilterCoefW] != filter_rounded[FilterCoefW-1]) begin
        filter_coef_q <= {
          filter_rounded[FilterCoefW], {(FilterCoefW - 1) {!filter_rounded[FilterCoefW]}}
        };
      end else begin
        filter_coef_q <= filter_rounded[FilterCoefW-1:0];
      end
    end
  end

  // FILTER PRODUCT
  partial_t filter_partial_q;
  product_t filter_product_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[StageFilterMulLow]) begin
      filter_partial_q <= mul_split(filter_coef_q, u_q[StageFilterMulLow]);
    end
    if (valid_q[StageFilterMulHigh]) begin
      filter_product_q <= mul_join(filter_partial_q);
    end
  end

  // FILTER SUMS
  // Each channel sums in two halves, and the carry of the low half joins the high half one
  // cycle later. The first pair of a pass clears both channels.
  logic [Channels-1:0][AccLowW-1:0] acc_low_q;
  logic [Channels-1:0][AccHighW-1:0] acc_high_q;
  logic acc_carry_q;
  logic [AccHighW-1:0] acc_product_high_q;

  always_ff @(posedge clk_i) begin
    if (valid_q[StageAccLow]) begin
      for (int channel = 0; channel < Channels; channel++) begin
        if (ChannelW'(channel) == tag_q[StageAccLow].channel) begin
          {acc_carry_q, acc_low_q[channel]} <=
              (AccLowW + 1)'(tag_q[StageAccLow].first ? '0 : acc_low_q[channel]) +
              (AccLowW + 1)'(filter_product_q[AccLowW-1:0]);
        end else if (tag_q[StageAccLow].first) begin
          acc_low_q[channel] <= '0;
        end
      end
      acc_product_high_q <= AccHighW'(filter_product_q >>> AccLowW);
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[StageAccHigh]) begin
      for (int channel = 0; channel < Channels; channel++) begin
        if (ChannelW'(channel) == tag_q[StageAccHigh].channel) begin
          acc_high_q[channel] <= (tag_q[StageAccHigh].first ? '0 : acc_high_q[channel]) +
              acc_product_high_q + AccHighW'(acc_carry_q);
        end else if (tag_q[StageAccHigh].first) begin
          acc_high_q[channel] <= '0;
        end
      end
    end
  end

  // PROBE POWER
  // Only the pairs of channel 0 count, one per tap.
  logic [PowerLowW-1:0] power_low_q;
  logic [PowerHighW-1:0] power_high_q;
  logic power_carry_q;
  logic [SquareW-PowerLowW-1:0] power_square_high_q;
  logic power_count_low;
  logic power_count_high;
  logic [PowerLowW-1:0] power_low_base;
  logic [PowerHighW-1:0] power_high_base;

  assign power_count_low  = valid_q[StagePowerLow] && tag_q[StagePowerLow].channel == '0;
  assign power_count_high = valid_q[StagePowerHigh] && tag_q[StagePowerHigh].channel == '0;
  assign power_low_base   = tag_q[StagePowerLow].first ? '0 : power_low_q;
  assign power_high_base  = tag_q[StagePowerHigh].first ? '0 : power_high_q;

  always_ff @(posedge clk_i) begin
    if (power_count_low) begin
      {power_carry_q, power_low_q} <= (PowerLowW + 1)'(power_low_base) +
          (PowerLowW + 1)'(square_q[PowerLowW-1:0]);
      power_square_high_q <= square_q[SquareW-1:PowerLowW];
    end else if (valid_q[StagePowerLow] && tag_q[StagePowerLow].first) begin
      power_low_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (power_count_high) begin
      power_high_q <= power_high_base + PowerHighW'(power_square_high_q) + PowerHighW'(power_carry_q);
    end else if (valid_q[StagePowerHigh] && tag_q[StagePowerHigh].first) begin
      power_high_q <= '0;
    end
  end

  // RESULTS
  logic result;
  sample_t [Channels-1:0] yhat_q;
  power_t pw_q;

  assign result = valid_q[StageResult] && tag_q[StageResult].last;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      yhat_q <= '0;
      pw_q   <= '0;
    end else if (result) begin
      for (int channel = 0; channel < Channels; channel++) begin
        yhat_q[channel] <= round_output({acc_high_q[channel], acc_low_q[channel]});
      end
      pw_q <= {power_high_q, power_low_q};
    end
  end

  assign est.yhat  = yhat_q;
  assign est.pw    = pw_q;
  assign pass.done = result;

endmodule
