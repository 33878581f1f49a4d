// Offset loop of the BF sync unit: theta and epsilon, the per-tick step with rho, and the measurement.
module lntl_bf_sync_loop
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // SETTINGS
    input logic [   DelayW-1:0] delay_i,
    input logic [    GainW-1:0] kp_acq_i,
    input logic [    GainW-1:0] ki_acq_i,
    input logic [    GainW-1:0] kp_i,
    input logic [    GainW-1:0] ki_i,
    input logic [AcqCountW-1:0] acq_count_i,
    input logic [     TolW-1:0] lock_tol_i,
    input logic [     TolW-1:0] unlock_tol_i,

    // LINK STATE
    input logic acquiring_i,
    input logic locked_i,
    input logic unsnap_i,  // LOST or the link switched off
    output logic snapped_o,

    // STEP
    input  logic                 step_i,
    input  tick_t                index_i,      // n of the pass
    output logic                 step_done_o,
    output logic                 advance_o,    // with step_done_o while snapped
    output tick_t                base_o,       // with advance_o: W = I - 3
    output tick_t                rho_int_o,
    output logic  [RsPhaseW-1:0] rho_phase_o,

    // MEASUREMENT
    input logic meas_i,
    input logic complete_i,  // with meas_i: both table entries found
    input time_t rx_prev_i,  // own RX time of PREV_SEQ
    input time_t prev_tx_i,  // PREV_TX_TIME
    input time_t echo_rx_i,  // ECHO_RX_TIME
    input time_t tx_echo_i,  // own TX time of ECHO_SEQ
    output logic meas_done_o,
    output logic snap_o,  // with meas_done_o
    output logic lock_o,  // with meas_done_o: LOCKED reached
    output logic outlier_o,  // with meas_done_o
    output logic lose_o,  // with meas_done_o: the fourth outlier in a row

    // ESTIMATES
    output theta_t                theta_o,
    output eps_t                  epsilon_o,
    output logic   [LatencyW-1:0] latency_o
);

  localparam int unsigned HalfW = ThetaW / 2;  // theta adds are split in two 24-bit halves
  localparam int unsigned DiffW = TimeW + 1;  // exact difference and sum of a and b
  localparam int unsigned MeasShift = ThetaW - DiffW;  // theta_meas = (a - b) 2^15
  localparam int unsigned IncW = ThetaW + EpsStepShift;  // e 2^8
  localparam int unsigned IncClampW = EpsW + 2;  // increment clamped to +-2^24
  localparam int unsigned RoundW = EpsW - EpsStepShift;  // rnd(epsilon, 8)
  localparam int unsigned TolHighW = TolW + 1;
  localparam int unsigned StepStages = 5;
  localparam int unsigned MeasStages = 9;
  localparam logic [MeasCountW-1:0] CountMax = '1;
  localparam logic [RunW-1:0] RunFull = RunW'(LockRun);
  localparam int unsigned OutlierW = 3;
  localparam logic [OutlierW-1:0] OutlierLast = OutlierW'(OutlierLimit);
  localparam tick_t WindowLead = tick_t'(RsLead);

  typedef logic [HalfW-1:0] half_t;
  typedef logic signed [DiffW-1:0] diff_t;
  typedef logic signed [IncW-1:0] inc_t;
  typedef logic signed [IncClampW-1:0] inc_clamp_t;
  typedef logic [GainW:0] gain_sum_t;

  // STATE
  theta_t theta_q;
  eps_t eps_q;
  logic [LatencyW-1:0] latency_q;
  logic snapped_q;
  logic [MeasCountW-1:0] count_q;  // m
  logic [RunW-1:0] run_q;  // in-tolerance run
  logic [OutlierW-1:0] outliers_q;  // outlier run

  // STAGE VALIDS
  logic [StepStages:1] step_q;
  logic [MeasStages:1] meas_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step_q <= '0;
      meas_q <= '0;
    end else begin
      step_q <= {step_q[StepStages-1:1], step_i};
      meas_q <= {meas_q[MeasStages-1:1], meas_i};
    end
  end

  // STEP 1: ROUNDED RATE AND DELAYED INDEX
  logic step_on_q;
  logic signed [EpsW-1:0] eps_round_q;
  tick_t delayed_q;  // n - D
  tick_t delayed_base_q;  // n - D - 3

  always_ff @(posedge clk_i) begin
    if (!rst_ni || unsnap_i) begin
      step_on_q <= 1'b0;
    end else if (step_q[1]) begin
      step_on_q <= snapped_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_q[1]) begin
      eps_round_q <= eps_q + EpsW'(1 << (EpsStepShift - 1));
      delayed_q <= index_i - tick_t'(delay_i);
      delayed_base_q <= index_i - (tick_t'(delay_i) + WindowLead);
    end
  end

  // STEP 2: THETA, LOW HALF
  logic signed [RoundW-1:0] eps_step;
  theta_t eps_step_wide;
  half_t step_low_q;
  logic step_carry_q;

  assign eps_step = RoundW'(eps_round_q >>> EpsStepShift);
  assign eps_step_wide = theta_t'(ThetaW'(signed'(eps_step)));

  always_ff @(posedge clk_i) begin
    if (step_q[2]) begin
      {step_carry_q, step_low_q} <= (HalfW + 1)'(theta_q[HalfW-1:0]) +
          (HalfW + 1)'(eps_step_wide[HalfW-1:0]);
    end
  end

  // STEP 3: THETA, HIGH HALF, AND THE FRACTION OF RHO
  logic [RsPhaseW-1:0] rho_frac_phase_q;
  logic rho_borrow_q;

  always_ff @(posedge clk_i) begin
    if (step_q[3]) begin
      rho_frac_phase_q <= RsPhaseW'(half_t'(-step_low_q) >> (HalfW - RsPhaseW));
      rho_borrow_q <= step_low_q != '0;
    end
  end

  // STEP 4: INTEGER PART OF RHO AND THE WINDOW BASE
  tick_t rho_int_q;
  logic [RsPhaseW-1:0] rho_phase_q;
  tick_t base_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rho_int_q   <= '0;
      rho_phase_q <= '0;
    end else if (step_q[4] && step_on_q) begin
      rho_int_q   <= delayed_q - theta_q[ThetaW-1:HalfW] - tick_t'(rho_borrow_q);
      rho_phase_q <= rho_frac_phase_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_q[4]) begin
      base_q <= delayed_base_q - theta_q[ThetaW-1:HalfW] - tick_t'(rho_borrow_q);
    end
  end

  assign step_done_o = step_q[5];
  assign advance_o = step_q[5] && step_on_q;
  assign base_o = base_q;
  assign rho_int_o = rho_int_q;
  assign rho_phase_o = rho_phase_q;

  // MEASUREMENT 0: OPERANDS
  logic  snap_q;
  logic  feed_q;
  time_t rx_prev_q;
  time_t prev_tx_q;
  time_t echo_rx_q;
  time_t tx_echo_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || unsnap_i) begin
      snap_q <= 1'b0;
      feed_q <= 1'b0;
    end else if (meas_i) begin
      snap_q <= complete_i && acquiring_i && !snapped_q;
      feed_q <= complete_i && snapped_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (meas_i) begin
      rx_prev_q <= rx_prev_i;
      prev_tx_q <= prev_tx_i;
      echo_rx_q <= echo_rx_i;
      tx_echo_q <= tx_echo_i;
    end
  end

  // MEASUREMENT 1: FORWARD AND BACKWARD SAMPLES
  time_t a_q;
  time_t b_q;

  always_ff @(posedge clk_i) begin
    if (meas_q[1]) begin
      a_q <= rx_prev_q - prev_tx_q;
      b_q <= echo_rx_q - tx_echo_q;
    end
  end

  // MEASUREMENT 2: EXACT DIFFERENCE AND SUM
  diff_t diff_q;
  logic [LatencyW-1:0] half_sum_q;

  always_ff @(posedge clk_i) begin
    if (meas_q[2]) begin
      diff_q <= DiffW'(signed'(a_q)) - DiffW'(signed'(b_q));
      half_sum_q <= LatencyW'((DiffW'(signed'(a_q)) + DiffW'(signed'(b_q))) >>> 1);
    end
  end

  // MEASUREMENT 3: SNAP, LATENCY AND THE LOW HALF OF E
  theta_t theta_meas;
  half_t error_low_q;
  logic error_borrow_q;
  logic [MeasCountW-1:0] count_next_q;

  assign theta_meas = {diff_q, {MeasShift{1'b0}}};

  always_ff @(posedge clk_i) begin
    if (meas_q[3]) begin
      {error_borrow_q, error_low_q} <= (HalfW + 1)'(theta_meas[HalfW-1:0]) -
          (HalfW + 1)'(theta_q[HalfW-1:0]);
      count_next_q <= (count_q == CountMax) ? count_q : count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      latency_q <= '0;
    end else if (meas_q[3] && (snap_q || feed_q)) begin
      latency_q <= half_sum_q;
    end
  end

  // MEASUREMENT 4: E AND THE GEAR
  // The step is added on one more bit, so that a base near the top is capped instead of wrapping.
  function automatic logic [GainW-1:0] capped(input logic [GainW-1:0] base, input gain_sum_t step,
                                              input logic [GainW-1:0] cap);
    gain_sum_t sum;
    sum = {1'b0, base} + step;
    return (sum < {1'b0, cap}) ? sum[GainW-1:0] : cap;
  endfunction

  theta_t error_q;
  logic above_first;
  logic above_second;
  logic above_track;
  gear_e gear;
  logic [GainW-1:0] kp_gear;
  logic [GainW-1:0] ki_gear;
  logic [GainW-1:0] kp_used_q;
  logic [GainW-1:0] ki_used_q;
  logic acq_done_q;  // m >= ACQ_COUNT

  // The bounds nest, so the highest one passed gives the gear.
  assign above_first  = count_next_q > (acq_count_i >> GearFirstShift);
  assign above_second = count_next_q > (acq_count_i >> GearSecondShift);
  assign above_track  = count_next_q > (acq_count_i >> GearTrackShift);

  always_comb begin
    if (above_track) begin
      gear = GearTrack;
    end else if (above_second) begin
      gear = GearSecond;
    end else if (above_first) begin
      gear = GearFirst;
    end else begin
      gear = GearAcquire;
    end
  end

  always_comb begin
    unique case (gear)
      GearAcquire: begin
        kp_gear = kp_acq_i;
        ki_gear = ki_acq_i;
      end
      GearFirst: begin
        kp_gear = capped(kp_acq_i, gain_sum_t'(KpGearStep), kp_i);
        ki_gear = capped(ki_acq_i, gain_sum_t'(KiGearStep), ki_i);
      end
      GearSecond: begin
        kp_gear = capped(kp_acq_i, gain_sum_t'(2 * KpGearStep), kp_i);
        ki_gear = capped(ki_acq_i, gain_sum_t'(2 * KiGearStep), ki_i);
      end
      GearTrack: begin
        kp_gear = kp_i;
        ki_gear = ki_i;
      end
    endcase
  end

  // The gains and ACQ_COUNT are taken once, here, so that a host write during the measurement
  // cannot give it the gains of one value and the lock check of another.
  always_ff @(posedge clk_i) begin
    if (meas_q[4]) begin
      error_q <= {
        theta_meas[ThetaW-1:HalfW] - theta_q[ThetaW-1:HalfW] - half_t'(error_borrow_q), error_low_q
      };
      kp_used_q <= kp_gear;
      ki_used_q <= ki_gear;
      acq_done_q <= count_next_q >= acq_count_i;
    end
  end

  // MEASUREMENT 5: TOLERANCES AND SHIFTS
  // |e| is compared with TOL 2^16 on the bits above 2^16, because the bound has no lower bits.
  // A negative e lies below -TOL 2^16 exactly when its bits 31:16 lie below 2^16 - TOL.
  function automatic logic beyond(input theta_t error, input logic [TolW-1:0] tol);
    logic upper_zero;
    logic upper_ones;
    logic [TolW-1:0] middle;
    logic [TolW-1:0] lower;
    upper_zero = error[ThetaW-1:TimeW] == '0;
    upper_ones = error[ThetaW-1:TimeW] == '1;
    middle = error[TimeW-1:TolW];
    lower = error[TolW-1:0];
    if (!error[ThetaW-1]) begin
      return !upper_zero || middle > tol || (middle == tol && lower != '0);
    end
    return !upper_ones || TolHighW'(middle) < (TolHighW'(1 << TolW) - TolHighW'(tol));
  endfunction

  logic   beyond_unlock_q;
  logic   beyond_lock_q;
  theta_t corr_raw_q;
  inc_t   inc_raw_q;

  always_ff @(posedge clk_i) begin
    if (meas_q[5]) begin
      beyond_unlock_q <= beyond(error_q, unlock_tol_i);
      beyond_lock_q <= beyond(error_q, lock_tol_i);
      corr_raw_q <= theta_t'(signed'(error_q) >>> kp_used_q);
      inc_raw_q <= inc_t'(signed'({error_q, {EpsStepShift{1'b0}}}) >>> ki_used_q);
    end
  end

  // MEASUREMENT 6: CLAMPS AND DECISIONS
  logic corr_high;
  logic corr_low;
  logic inc_high;
  logic inc_low;
  logic signed [EpsW-1:0] corr_clamped;
  inc_clamp_t inc_clamped;
  logic outlier;
  logic fed;
  logic [RunW-1:0] run_next;
  logic [OutlierW-1:0] outliers_next;

  assign corr_high = !corr_raw_q[ThetaW-1] && (corr_raw_q[ThetaW-2:EpsW-1] != '0 ||
      (corr_raw_q[EpsW-2] && corr_raw_q[EpsW-3:0] != '0));
  assign corr_low = corr_raw_q[ThetaW-1] && corr_raw_q[ThetaW-2:EpsW-2] != '1;
  assign corr_clamped = corr_high ? CorrLimit[EpsW-1:0] :
      corr_low ? -CorrLimit[EpsW-1:0] : corr_raw_q[EpsW-1:0];

  assign inc_high = !inc_raw_q[IncW-1] && (inc_raw_q[IncW-2:IncClampW-1] != '0 ||
      (inc_raw_q[IncClampW-2] && inc_raw_q[IncClampW-3:0] != '0));
  assign inc_low = inc_raw_q[IncW-1] && inc_raw_q[IncW-2:IncClampW-2] != '1;
  assign inc_clamped = inc_high ? inc_clamp_t'(1 << (IncClampW - 2)) :
      inc_low ? -inc_clamp_t'(1 << (IncClampW - 2)) : inc_raw_q[IncClampW-1:0];

  assign outlier = feed_q && locked_i && beyond_unlock_q;
  assign fed = feed_q && !outlier;
  always_comb begin
    run_next = run_q;
    if (fed) begin
      run_next = beyond_lock_q ? '0 : (run_q == RunFull) ? run_q : run_q + 1'b1;
    end
  end

  assign outliers_next = outlier ? outliers_q + 1'b1 : '0;

  logic fed_q;
  logic outlier_q;
  logic lock_q;
  logic lose_q;
  logic signed [EpsW-1:0] corr_q;
  inc_clamp_t inc_q;

  // LOST or OFF within a measurement cancels what is left of it.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || unsnap_i) begin
      fed_q <= 1'b0;
      outlier_q <= 1'b0;
      lock_q <= 1'b0;
      lose_q <= 1'b0;
    end else if (meas_q[6]) begin
      fed_q <= fed;
      outlier_q <= outlier;
      lock_q <= fed && acquiring_i && acq_done_q && run_next == RunFull;
      lose_q <= outlier && outliers_next == OutlierLast;
    end
  end

  always_ff @(posedge clk_i) begin
    if (meas_q[6]) begin
      corr_q <= corr_clamped;
      inc_q  <= inc_clamped;
    end
  end

  // MEASUREMENT 7: THETA LOW HALF AND EPSILON SUM
  half_t corr_low_sum_q;
  logic corr_carry_q;
  inc_clamp_t eps_sum_q;
  theta_t corr_wide;

  assign corr_wide = theta_t'(ThetaW'(corr_q));

  always_ff @(posedge clk_i) begin
    if (meas_q[7]) begin
      {corr_carry_q, corr_low_sum_q} <= (HalfW + 1)'(theta_q[HalfW-1:0]) +
          (HalfW + 1)'(corr_wide[HalfW-1:0]);
      eps_sum_q <= IncClampW'(eps_q) + inc_q;
    end
  end

  // MEASUREMENT 8: EPSILON CLAMP
  logic eps_high;
  logic eps_low;
  eps_t eps_clamped;

  assign eps_high = !eps_sum_q[IncClampW-1] && (eps_sum_q[IncClampW-2:EpsW-1] != '0 ||
      (eps_sum_q[EpsW-2] && eps_sum_q[EpsW-3:0] != '0));
  assign eps_low = eps_sum_q[IncClampW-1] && eps_sum_q[IncClampW-2:EpsW-2] != '1;
  assign eps_clamped = eps_high ? EpsLimit : eps_low ? -EpsLimit : eps_sum_q[EpsW-1:0];

  // THETA AND EPSILON
  // theta is written whole, so that a host read never sees one half updated.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      theta_q <= '0;
      eps_q   <= '0;
    end else if (step_q[3] && step_on_q) begin
      theta_q <= {
        theta_q[ThetaW-1:HalfW] + eps_step_wide[ThetaW-1:HalfW] + half_t'(step_carry_q), step_low_q
      };
    end else if (meas_q[3] && snap_q) begin
      theta_q <= theta_meas;
    end else if (meas_q[8] && fed_q) begin
      theta_q <= {
        theta_q[ThetaW-1:HalfW] + corr_wide[ThetaW-1:HalfW] + half_t'(corr_carry_q), corr_low_sum_q
      };
      eps_q <= eps_clamped;
    end
  end

  // COUNTS AND SNAPPED
  always_ff @(posedge clk_i) begin
    if (!rst_ni || unsnap_i) begin
      snapped_q <= 1'b0;
      count_q <= '0;
      run_q <= '0;
      outliers_q <= '0;
    end else if (meas_q[6]) begin
      if (snap_q) begin
        snapped_q <= 1'b1;
        count_q <= '0;
        run_q <= '0;
        outliers_q <= '0;
      end else if (feed_q) begin
        count_q <= count_next_q;
        run_q <= run_next;
        outliers_q <= outliers_next;
      end
    end
  end

  // RESULT
  logic snap_done_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || unsnap_i) begin
      snap_done_q <= 1'b0;
    end else if (meas_q[6]) begin
      snap_done_q <= snap_q;
    end
  end

  assign meas_done_o = meas_q[9];
  assign snap_o = snap_done_q;
  assign lock_o = lock_q;
  assign outlier_o = outlier_q;
  assign lose_o = lose_q;
  assign snapped_o = snapped_q;
  assign theta_o = theta_q;
  assign epsilon_o = eps_q;
  assign latency_o = latency_q;

endmodule
