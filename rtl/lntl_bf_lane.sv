// Two-multiplier lane of the BF: fixed-beam and resampler sums, then update and filter per adaptive tap.
module lntl_bf_lane
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    lntl_bf_lane_if.lane lane,
    lntl_bf_hist_if.lane hist,
    lntl_bf_coef_if.lane coef
);

  // STAGES OF A BEAM OR RESAMPLER ISSUE
  // Cycles after the issue in which each stage works.
  localparam int unsigned MacMulLow = 1;  // coefficients and samples arrive
  localparam int unsigned MacMulHigh = 2;
  localparam int unsigned MacAccLow = 3;
  localparam int unsigned MacAccHigh = 4;
  localparam int unsigned MacResult = 5;
  localparam int unsigned MacStages = MacResult;

  // STAGES OF A TAP ISSUE
  localparam int unsigned TapMulLow = 1;  // w_k and b[n-1-k] arrive
  localparam int unsigned TapMulHigh = 2;
  localparam int unsigned TapShift = 3;
  localparam int unsigned TapRound = 4;
  localparam int unsigned TapSumLow = 5;
  localparam int unsigned TapSumHigh = 6;
  localparam int unsigned TapSat = 7;
  localparam int unsigned TapWrite = 8;
  localparam int unsigned TapFilterMulLow = 9;
  localparam int unsigned TapFilterMulHigh = 10;
  localparam int unsigned TapAccLow = 11;
  localparam int unsigned TapAccHigh = 12;
  localparam int unsigned TapOutRound = 13;
  localparam int unsigned TapResult = 14;
  localparam int unsigned TapStages = TapResult;

  // WIDTHS
  localparam int unsigned MulAW = FilterCoefW;  // wider operand, signed
  localparam int unsigned MulSplit = SampleW / 2;  // low part of the sample operand
  localparam int unsigned MulPartW = MulAW + MulSplit + 1;
  localparam int unsigned ProductW = MulAW + SampleW;
  localparam int unsigned UpdateW = StepW + SampleW;  // m b
  localparam int unsigned UpdateSatW = CoefW + 2;  // d clamp, exact for |w - l| <= 2^31
  localparam int unsigned SumW = UpdateSatW + 1;  // w - l + d
  localparam int unsigned RightAmountW = 5;
  localparam int unsigned LeftAmountW = 6;
  localparam int unsigned LeftAmountMax = UpdateSatW - 1;
  localparam int unsigned ShiftedW = UpdateW + LeftAmountMax;
  localparam int unsigned AccLowW = AccW / 2;
  localparam int unsigned AccHighW = AccW - AccLowW;
  localparam int unsigned MacRoundedW = AccW - BeamShift + 2;
  localparam int unsigned ZRoundedW = AccW - AccShift + 2;
  localparam int unsigned ZDiffW = ZRoundedW + 1;

  typedef logic signed [MulAW-1:0] mul_a_t;
  typedef logic signed [ProductW-1:0] product_t;
  typedef logic signed [UpdateSatW-1:0] update_t;
  typedef logic signed [ShiftedW-1:0] shifted_t;
  typedef logic signed [ZRoundedW-1:0] z_rounded_t;

  typedef struct packed {
    logic signed [MulPartW-1:0] high;  // times the signed upper byte
    logic signed [MulPartW-1:0] low;   // times the unsigned lower byte
  } partial_t;

  typedef struct packed {
    logic resample;
    logic [TapW-1:0] index;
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

  // ISSUE TAGS
  tag_t issue_tag;
  logic [MacStages:1] mac_valid_q;
  logic [TapStages:1] tap_valid_q;
  tag_t mac_tag_q[1:MacStages];
  tag_t tap_tag_q[1:TapStages];

  assign issue_tag = '{
          resample: lane.mac_resample,
          index: lane.index,
          first: lane.first,
          last: lane.last
      };

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mac_valid_q <= '0;
      tap_valid_q <= '0;
    end else begin
      mac_valid_q <= {mac_valid_q[MacStages-1:1], lane.mac_issue};
      tap_valid_q <= {tap_valid_q[TapStages-1:1], lane.tap_issue};
    end
  end

  always_ff @(posedge clk_i) begin
    if (lane.mac_issue) begin
      mac_tag_q[1] <= issue_tag;
    end
    for (int stage = 2; stage <= MacStages; stage++) begin
      if (mac_valid_q[stage-1]) begin
        mac_tag_q[stage] <= mac_tag_q[stage-1];
      end
    end
    if (lane.tap_issue) begin
      tap_tag_q[1] <= issue_tag;
    end
    for (int stage = 2; stage <= TapStages; stage++) begin
      if (tap_valid_q[stage-1]) begin
        tap_tag_q[stage] <= tap_tag_q[stage-1];
      end
    end
  end

  // COEFFICIENT READS
  assign coef.h_read = lane.mac_issue && !lane.mac_resample;
  assign coef.h_tap  = lane.index[BeamTapW-1:0];
  assign coef.w_read = lane.tap_issue;
  assign coef.w_tap  = lane.index;

  // RESAMPLER COEFFICIENTS
  beam_coef_t [1:0] rs_coef_q;

  always_ff @(posedge clk_i) begin
    if (lane.mac_issue && lane.mac_resample) begin
      rs_coef_q[0] <= beam_coef_t'(lntl_bf_rs_pkg::RsTableEven[lane.rs_phase][lane.index[RsTapW-2:0]]);
      rs_coef_q[1] <= beam_coef_t'(lntl_bf_rs_pkg::RsTableOdd[lane.rs_phase][lane.index[RsTapW-2:0]]);
    end
  end

  // SHIFT DECODE
  // The shift holds for the whole pass, so its decode is registered ahead of the shift stage. A
  // right shift by t rounds as ((x >>> (t - 1)) + 1) >>> 1, which keeps the rounding add within
  // the product width.
  logic shift_right_q;
  logic [RightAmountW-1:0] right_amount_q;
  logic [LeftAmountW-1:0] left_amount_q;

  always_ff @(posedge clk_i) begin
    shift_right_q <= lane.shift > 0;
    if (lane.shift > step_shift_t'(2 ** RightAmountW)) begin
      right_amount_q <= '1;
    end else begin
      right_amount_q <= RightAmountW'(lane.shift - 1'b1);
    end
    if (lane.shift < -step_shift_t'(LeftAmountMax)) begin
      left_amount_q <= LeftAmountW'(LeftAmountMax);
    end else begin
      left_amount_q <= LeftAmountW'(-lane.shift);
    end
  end

  // MULTIPLIERS, FIRST STAGE
  // The first multiplier takes the front products of a beam or resampler issue and the update
  // of a tap, the second the rear products and the filter of a tap. A tap never meets a beam
  // or resampler issue in the lane, because the pass issues taps only after the resampler sum.
  logic mac_resample_low;
  mul_a_t mul1_a;
  sample_t mul1_b;
  mul_a_t mul2_a;
  sample_t mul2_b;
  logic mul1_en;
  logic mul2_en;
  partial_t partial1_q;
  partial_t partial2_q;
  sample_t b_filter;
  sample_t b_filter_q[TapMulHigh:TapFilterMulLow];
  fcoef_t filter_coef_q;

  assign mac_resample_low = mac_tag_q[MacMulLow].resample;
  assign mul1_en = mac_valid_q[MacMulLow] || tap_valid_q[TapMulLow];
  assign mul2_en = mac_valid_q[MacMulLow] || tap_valid_q[TapFilterMulLow];

  always_comb begin
    if (mac_valid_q[MacMulLow]) begin
      mul1_a = mac_resample_low ? mul_a_t'(rs_coef_q[0]) : mul_a_t'(coef.h_front);
      mul1_b = mac_resample_low ? lane.rs_data[0] : hist.x_front;
      mul2_a = mac_resample_low ? mul_a_t'(rs_coef_q[1]) : mul_a_t'(coef.h_rear);
      mul2_b = mac_resample_low ? lane.rs_data[1] : hist.x_rear;
    end else begin
      mul1_a = mul_a_t'(lane.step);
      mul1_b = hist.b_data;
      mul2_a = filter_coef_q;
      mul2_b = b_filter_q[TapFilterMulLow];
    end
  end

  always_ff @(posedge clk_i) begin
    if (mul1_en) begin
      partial1_q <= mul_split(mul1_a, mul1_b);
    end
    if (mul2_en) begin
      partial2_q <= mul_split(mul2_a, mul2_b);
    end
  end

  // MULTIPLIERS, SECOND STAGE
  product_t product1_q;
  product_t product2_q;

  always_ff @(posedge clk_i) begin
    if (mac_valid_q[MacMulHigh] || tap_valid_q[TapMulHigh]) begin
      product1_q <= mul_join(partial1_q);
    end
    if (mac_valid_q[MacMulHigh] || tap_valid_q[TapFilterMulHigh]) begin
      product2_q <= mul_join(partial2_q);
    end
  end

  // FILTER OPERAND
  // Tap k filters with b[n-k], which is the history read of tap k - 1, or b[n] for tap 0.
  sample_t b_previous_q;

  assign b_filter = tap_tag_q[TapMulLow].first ? lane.b_new : b_previous_q;

  always_ff @(posedge clk_i) begin
    if (tap_valid_q[TapMulLow]) begin
      b_previous_q <= hist.b_data;
      b_filter_q[TapMulHigh] <= b_filter;
    end
    for (int stage = TapMulHigh + 1; stage <= TapFilterMulLow; stage++) begin
      if (tap_valid_q[stage-1]) begin
        b_filter_q[stage] <= b_filter_q[stage-1];
      end
    end
  end

  // LEAK
  coef_t leak_q;
  coef_t coef_q;
  coef_t leaked_q;

  always_ff @(posedge clk_i) begin
    if (tap_valid_q[TapMulLow]) begin
      coef_q <= coef.w_data;
      if (lane.leak_shift == '0) begin
        leak_q <= '0;
      end else begin
        leak_q <= coef.w_data >>> lane.leak_shift;
      end
    end
  end

  // w - (w >>> s) lies within 32 bits for every s of 1 or more.
  always_ff @(posedge clk_i) begin
    if (tap_valid_q[TapMulHigh]) begin
      leaked_q <= coef_q - leak_q;
    end
  end

  coef_t leaked_hold_q[TapRound:TapSumLow];

  always_ff @(posedge clk_i) begin
    if (tap_valid_q[TapShift]) begin
      leaked_hold_q[TapRound] <= leaked_q;
    end
    for (int stage = TapRound + 1; stage <= TapSumLow; stage++) begin
      if (tap_valid_q[stage-1]) begin
        leaked_hold_q[stage] <= leaked_hold_q[stage-1];
      end
    end
  end

  // BARREL SHIFT
  shifted_t shifted_q;
  logic shifted_right_q;

  always_ff @(posedge clk_i) begin
    if (tap_valid_q[TapShift]) begin
      shifted_right_q <= shift_right_q;
      if (shift_right_q) begin
        shifted_q <= ShiftedW'($signed(product1_q[UpdateW-1:0]) >>> right_amount_q);
      end else begin
        shifted_q <= ShiftedW'($signed(product1_q[UpdateW-1:0])) <<< left_amount_q;
      end
    end
  end

  // ROUNDING AND CLAMP
  logic signed [UpdateW-1:0] rounded;
  update_t update;
  update_t update_q;

  assign rounded = shifted_q[UpdateW-1:0] + 1'b1;

  always_comb begin
    if (shifted_right_q) begin
      update = UpdateSatW'(rounded >>> 1);
    end else if (shifted_q[ShiftedW-1:UpdateSatW-1] == '0 ||
                 shifted_q[ShiftedW-1:UpdateSatW-1] == '1) begin
      update = shifted_q[UpdateSatW-1:0];
    end else begin
      update = {shifted_q[ShiftedW-1], {(UpdateSatW - 1) {!shifted_q[ShiftedW-1]}}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (tap_valid_q[TapRound]) begin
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
      .low_en_i (tap_valid_q[TapSumLow]),
      .high_en_i(tap_valid_q[TapSumHigh]),
      .sum_i    (SumW'(leaked_hold_q[TapSumLow])),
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
    if (tap_valid_q[TapSat]) begin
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
      sat_q <= tap_valid_q[TapSat] && (sum_high || sum_low);
    end
  end

  assign lane.update_sat = sat_q;

  // WRITE BACK
  assign coef.w_write = tap_valid_q[TapWrite];
  assign coef.w_write_tap = tap_tag_q[TapWrite].index;
  assign coef.w_write_data = coef_new_q;

  // FILTER COEFFICIENT
  // Rounding half up can carry a coefficient of 0x7FFFE000 or above to +2.0, which the clamp
  // holds at the largest Q2.16 value.
  logic signed [FilterCoefW:0] filter_rounded;

  assign filter_rounded = {coef_new_q[CoefW-1], coef_new_q[CoefW-1:FilterCoefShift]} +
      (FilterCoefW + 1)'(coef_new_q[FilterCoefShift-1]);

  always_ff @(posedge clk_i) begin
    if (tap_valid_q[TapWrite]) begin
      if (filter_rounded[FilterCoefW] != filter_rounded[FilterCoefW-1]) begin
        filter_coef_q <= {
          filter_rounded[FilterCoefW], {(FilterCoefW - 1) {!filter_rounded[FilterCoefW]}}
        };
      end else begin
        filter_coef_q <= filter_rounded[FilterCoefW-1:0];
      end
    end
  end

  // SUMS
  // Beam, resampler and filter share one sum in two halves. A beam or resampler issue adds both
  // of its products, a tap its filter product. The low half is held beside the high half, so a
  // group that follows the previous one back to back cannot disturb its result.
  logic acc_low_en;
  logic acc_low_first;
  logic signed [AccW-1:0] acc_addend_a;
  logic signed [AccW-1:0] acc_addend_b;
  logic acc_high_en;
  logic acc_high_first;
  logic [AccLowW-1:0] acc_low_q;
  logic [AccLowW-1:0] acc_low_hold_q;
  logic [AccHighW-1:0] acc_high_q;
  logic [1:0] acc_carry_q;
  logic [AccHighW-1:0] acc_addend_high_q;
  logic signed [AccW-1:0] acc;

  assign acc_low_en = mac_valid_q[MacAccLow] || tap_valid_q[TapAccLow];
  assign acc_low_first = mac_valid_q[MacAccLow] ? mac_tag_q[MacAccLow].first :
      tap_tag_q[TapAccLow].first;
  assign acc_addend_a = mac_valid_q[MacAccLow] ? AccW'(product1_q) : AccW'(product2_q);
  assign acc_addend_b = mac_valid_q[MacAccLow] ? AccW'(product2_q) : '0;
  assign acc_high_en = mac_valid_q[MacAccHigh] || tap_valid_q[TapAccHigh];
  assign acc_high_first = mac_valid_q[MacAccHigh] ? mac_tag_q[MacAccHigh].first :
      tap_tag_q[TapAccHigh].first;

  always_ff @(posedge clk_i) begin
    if (acc_low_en) begin
      {acc_carry_q, acc_low_q} <= (AccLowW + 2)'(acc_low_first ? '0 : acc_low_q) +
          (AccLowW + 2)'(acc_addend_a[AccLowW-1:0]) + (AccLowW + 2)'(acc_addend_b[AccLowW-1:0]);
      acc_addend_high_q <= acc_addend_a[AccW-1:AccLowW] + acc_addend_b[AccW-1:AccLowW];
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_high_en) begin
      acc_high_q <= (acc_high_first ? '0 : acc_high_q) + acc_addend_high_q + AccHighW'(acc_carry_q);
      acc_low_hold_q <= acc_low_q;
    end
  end

  assign acc = {acc_high_q, acc_low_hold_q};

  // BEAM AND RESAMPLER RESULT
  // y = sat16(rnd(sum, 14)) and v = sat16(rnd(sum, 15)), each rounded as
  // ((sum >>> (s - 1)) + 1) >>> 1.
  logic mac_result_en;
  logic signed [MacRoundedW-1:0] mac_half;
  logic signed [MacRoundedW-1:0] mac_rounded;
  logic mac_high;
  logic mac_low;
  logic mac_done_q;
  logic mac_done_resample_q;
  sample_t mac_result_q;
  logic mac_sat_q;

  assign mac_result_en = mac_valid_q[MacResult] && mac_tag_q[MacResult].last;
  assign mac_half = mac_tag_q[MacResult].resample ? MacRoundedW'(acc >>> (RsShift - 1)) :
      MacRoundedW'(acc >>> (BeamShift - 1));
  assign mac_rounded = (mac_half + MacRoundedW'(1)) >>> 1;
  assign mac_high = mac_rounded > MacRoundedW'(2 ** (SampleW - 1) - 1);
  assign mac_low = mac_rounded < -MacRoundedW'(2 ** (SampleW - 1));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mac_done_q <= 1'b0;
      mac_done_resample_q <= 1'b0;
      mac_result_q <= '0;
      mac_sat_q <= 1'b0;
    end else begin
      mac_done_q <= mac_result_en;
      if (mac_result_en) begin
        mac_done_resample_q <= mac_tag_q[MacResult].resample;
        if (mac_high) begin
          mac_result_q <= {1'b0, {(SampleW - 1) {1'b1}}};
        end else if (mac_low) begin
          mac_result_q <= {1'b1, {(SampleW - 1) {1'b0}}};
        end else begin
          mac_result_q <= mac_rounded[SampleW-1:0];
        end
        mac_sat_q <= mac_high || mac_low;
      end
    end
  end

  assign lane.mac_done = mac_done_q;
  assign lane.mac_done_resample = mac_done_resample_q;
  assign lane.mac_result = mac_result_q;
  assign lane.mac_sat = mac_sat_q;

  // Z
  // rnd(sum, 16) is taken as ((sum >>> 15) + 1) >>> 1, then subtracted from y_d.
  logic z_round_en;
  z_rounded_t z_rounded_q;
  logic signed [ZDiffW-1:0] z_diff;
  logic z_high;
  logic z_low;
  logic z_done_q;
  sample_t z_q;
  logic z_sat_q;

  assign z_round_en = tap_valid_q[TapOutRound] && tap_tag_q[TapOutRound].last;

  always_ff @(posedge clk_i) begin
    if (z_round_en) begin
      z_rounded_q <= (ZRoundedW'(acc >>> (AccShift - 1)) + ZRoundedW'(1)) >>> 1;
    end
  end

  assign z_diff = ZDiffW'(lane.y_delayed) - ZDiffW'(z_rounded_q);
  assign z_high = z_diff > ZDiffW'(2 ** (SampleW - 1) - 1);
  assign z_low  = z_diff < -ZDiffW'(2 ** (SampleW - 1));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      z_done_q <= 1'b0;
      z_q <= '0;
      z_sat_q <= 1'b0;
    end else begin
      z_done_q <= tap_valid_q[TapResult] && tap_tag_q[TapResult].last;
      if (tap_valid_q[TapResult] && tap_tag_q[TapResult].last) begin
        if (z_high) begin
          z_q <= {1'b0, {(SampleW - 1) {1'b1}}};
        end else if (z_low) begin
          z_q <= {1'b1, {(SampleW - 1) {1'b0}}};
        end else begin
          z_q <= z_diff[SampleW-1:0];
        end
        z_sat_q <= z_high || z_low;
      end
    end
  end

  assign lane.z_done = z_done_q;
  assign lane.z = z_q;
  assign lane.z_sat = z_sat_q;

endmodule
