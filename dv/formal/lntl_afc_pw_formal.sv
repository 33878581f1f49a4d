// Formal harness of the AFC lane's probe power, with the history and bank data left free.
module lntl_afc_pw_formal
  import lntl_afc_pkg::*;
#(
    parameter  int unsigned NumTaps = Taps,
    localparam int unsigned Pairs   = Channels * NumTaps,
    localparam int unsigned PairW   = ChannelW + TapW
) (
    input logic clk_i,
    input logic rst_ni,

    // free inputs
    input logic                       start_i,     // issue a pass once the previous one is done
    input step_t       [Channels-1:0] step_i,
    input step_shift_t                shift_i,
    input logic        [Channels-1:0] restore_i,
    input logic        [Channels-1:0] snap_i,
    input sample_t                    u_i,
    input sample_t                    w_update_i,
    input sample_t                    w_power_i,
    input coef_t                      coef_i,
    input logic        [ SquareW-1:0] square_i
);

  lntl_afc_pass_if pass ();
  lntl_afc_hist_if hist ();
  lntl_afc_coef_if coef ();
  lntl_afc_est_if est ();

  lntl_afc_lane u_lane (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .pass  (pass),
      .hist  (hist),
      .coef  (coef),
      .est   (est)
  );

  assign hist.u = u_i;
  assign hist.w_update = w_update_i;
  assign hist.w_power = w_power_i;
  assign coef.rd_data = coef_i;

  // ISSUE
  // The pairs of a pass go out back to back in tap-major order, and a pass starts only after
  // the done of the one before, as the control unit's proof shows.
  logic started_q = 1'b0;
  logic issuing_q;
  logic pass_on_q;
  logic [PairW-1:0] pair_q;
  logic start;

  assign start = start_i && !pass_on_q;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (started_q || !rst_ni);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issuing_q <= 1'b0;
      pass_on_q <= 1'b0;
      pair_q <= '0;
    end else begin
      if (start) begin
        issuing_q <= 1'b1;
        pass_on_q <= 1'b1;
        pair_q <= '0;
      end else if (issuing_q) begin
        pair_q <= pair_q + 1'b1;
        if (pair_q == PairW'(Pairs - 1)) begin
          issuing_q <= 1'b0;
        end
      end
      if (pass.done) begin
        pass_on_q <= 1'b0;
      end
    end
  end

  assign pass.step = step_i;
  assign pass.shift = shift_i;
  assign pass.restore = restore_i;
  assign pass.snap = snap_i;
  assign pass.issue = issuing_q;
  assign pass.channel = pair_q[ChannelW-1:0];
  assign pass.tap = pair_q[PairW-1:ChannelW];
  assign pass.first = issuing_q && pair_q == '0;
  assign pass.last = issuing_q && pair_q == PairW'(Pairs - 1);

  // REFERENCE SUM
  // The w of a pair arrives the cycle after its issue. The sum is kept two cycles later, where
  // the lane adds its square, so that the induction can compare the two.
  localparam int unsigned Delay = 3;

  logic [Delay:1] valid_q;
  logic [Delay:1] channel_zero_q;
  logic [Delay:1] first_q;
  sample_t w_q[2:Delay];
  logic [SquareW-1:0] square;
  power_t sum_q;
  logic seen_first_q;
  logic done_q;

`ifdef ASSUME_SQUARE
  // the square task proves the lane's square equal to w^2, so here it stands in for the product
  assign square = square_i;
`else
  assign square = SquareW'($unsigned((2 * SampleW)'(w_q[Delay]) * (2 * SampleW)'(w_q[Delay])));
`endif

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
      seen_first_q <= 1'b0;
      done_q <= 1'b0;
      sum_q <= '0;
    end else begin
      valid_q <= {valid_q[Delay-1:1], pass.issue};
      done_q  <= pass.done;
      if (valid_q[Delay] && channel_zero_q[Delay]) begin
        sum_q <= (first_q[Delay] ? '0 : sum_q) + PowerW'(square);
        if (first_q[Delay]) begin
          seen_first_q <= 1'b1;
        end
      end
    end
    channel_zero_q <= {channel_zero_q[Delay-1:1], pass.channel == '0};
    first_q <= {first_q[Delay-1:1], pass.first};
    w_q[2] <= hist.w_power;
    w_q[3] <= w_q[2];
  end

  // LANE STATE
  localparam int unsigned LowW = PowerW / 2;
  localparam int unsigned StagePower = 3;
  localparam int unsigned StageHigh = 4;
  localparam int unsigned LaneStages = 13;

  logic high_pending;
  logic [PowerW-LowW-1:0] high_base;
  power_t lane_sum;

  assign high_pending = u_lane.valid_q[StageHigh] && u_lane.tag_q[StageHigh].channel == '0;
  assign high_base = u_lane.tag_q[StageHigh].first ? '0 : u_lane.power_high_q;
  assign lane_sum = high_pending ?
      {high_base + (PowerW - LowW)'(u_lane.power_square_high_q) +
       (PowerW - LowW)'(u_lane.power_carry_q), u_lane.power_low_q} :
      {u_lane.power_high_q, u_lane.power_low_q};

  // PROPERTIES
  always_comb begin
    if (started_q && rst_ni) begin
`ifdef ASSUME_SQUARE
      assume (!valid_q[Delay] || u_lane.square_q == square);
`else
      assert (!valid_q[Delay] || u_lane.square_q == square);
`endif
`ifdef CHECK_SUM
      // P_w after a pass is the sum of squares of the w the lane took with its channel 0 pairs
      assert (!done_q || est.pw == sum_q);

      assert (!issuing_q || pass_on_q);
      assert (pass_on_q || u_lane.valid_q == '0);
      assert (valid_q == u_lane.valid_q[Delay:1]);
      assert (!(u_lane.valid_q[StagePower] && u_lane.valid_q[StageHigh] &&
                u_lane.tag_q[StagePower].channel == u_lane.tag_q[StageHigh].channel));
      assert (u_lane.valid_q[LaneStages:StageHigh] == '0 || seen_first_q);
      assert (!seen_first_q || lane_sum == sum_q);
`endif
    end
  end

  // COVER
  always_comb begin
    if (started_q && rst_ni) begin
      cover (done_q && est.pw != '0);
    end
  end

endmodule
