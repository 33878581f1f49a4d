// Assertions bound into the offset loop of the BF sync unit.
module lntl_bf_sync_loop_chk
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // SETTINGS
    input logic [    GainW-1:0] kp_acq,
    input logic [    GainW-1:0] ki_acq,
    input logic [    GainW-1:0] kp,
    input logic [    GainW-1:0] ki,
    input logic [AcqCountW-1:0] acq_count,

    // LINK STATE
    input logic locked,
    input logic unsnap,

    // MEASUREMENT STAGES
    input logic                  gear_stage,   // m after the increment is valid
    input logic                  shift_stage,  // the gains of the gear are applied
    input logic                  count_stage,  // m and the run are written
    input logic                  snap,
    input logic                  feed,
    input logic [MeasCountW-1:0] count_next,
    input logic [     GainW-1:0] kp_used,
    input logic [     GainW-1:0] ki_used,

    // COUNTS
    input logic [MeasCountW-1:0] count,
    input logic [      RunW-1:0] run
);

  localparam logic [MeasCountW-1:0] CountMax = '1;
  localparam logic [RunW-1:0] RunFull = RunW'(LockRun);

  // The state before the first reset is random, so checks start there. The flag alone is
  // given a start value, because it must not come up set.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic running_q;
  logic checks_on;
  logic past_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end
    running_q <= rst_ni;
    past_valid_q <= checks_on && rst_ni;
  end

  // The checks are gated by a flop, because disable iff sees the values after the clock edge in
  // the simulator. Reset gates them as well, because Verilator takes them from before the edge.
  assign checks_on = running_q && reset_seen_q && rst_ni;

  // REFERENCE GEAR
  // The gear is the count of bounds that m passes, and the steps are summed as integers.
  int unsigned gear_sum;
  int unsigned kp_sum;
  int unsigned ki_sum;
  logic [GainW-1:0] kp_expected;
  logic [GainW-1:0] ki_expected;

  always_comb begin
    gear_sum = 0;
    if (int'(count_next) > int'(acq_count) / 8) begin
      gear_sum++;
    end
    if (int'(count_next) > int'(acq_count) / 4) begin
      gear_sum++;
    end
    if (int'(count_next) > int'(acq_count) / 2) begin
      gear_sum++;
    end
    kp_sum = int'(kp_acq) + gear_sum * KpGearStep;
    ki_sum = int'(ki_acq) + gear_sum * KiGearStep;
    if (gear_sum == 0) begin
      kp_expected = kp_acq;
      ki_expected = ki_acq;
    end else if (gear_sum == 3) begin
      kp_expected = kp;
      ki_expected = ki;
    end else begin
      kp_expected = (kp_sum < int'(kp)) ? GainW'(kp_sum) : kp;
      ki_expected = (ki_sum < int'(ki)) ? GainW'(ki_sum) : ki;
    end
  end

  // SAMPLED PER MEASUREMENT
  logic [GainW-1:0] kp_expected_q;
  logic [GainW-1:0] ki_expected_q;
  logic [AcqCountW-1:0] acq_taken_q;
  gear_e gear_q;

  always_ff @(posedge clk_i) begin
    if (gear_stage) begin
      kp_expected_q <= kp_expected;
      ki_expected_q <= ki_expected;
      acq_taken_q <= acq_count;
      gear_q <= gear_e'(gear_sum);
    end
  end

  // PREVIOUS CYCLE
  logic locked_q;
  logic [MeasCountW-1:0] count_q;
  logic [RunW-1:0] run_q;
  logic cleared_q;

  always_ff @(posedge clk_i) begin
    locked_q  <= locked;
    count_q   <= count;
    run_q     <= run;
    cleared_q <= unsnap || (count_stage && snap);
  end

  // GAINS
  a_gear_gains :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      shift_stage && feed |-> kp_used == kp_expected_q && ki_used == ki_expected_q)
  else $error("loop gains differ from the gear of m against ACQ_COUNT");

  // LOCK
  a_lock_condition :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && locked && !locked_q |-> count >= acq_taken_q && run == RunFull)
  else $error("LOCKED entered before m >= ACQ_COUNT and a run of 16");

  a_lock_in_tracking :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && locked && !locked_q |-> gear_q == GearTrack)
  else $error("LOCKED entered on a measurement below the tracking gears");

  // COUNTS
  a_count_step :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && count != count_q |->
      (cleared_q && count == '0) || (count_q != CountMax && count == count_q + 1'b1))
  else $error("m moved other than by one, wrapped, or was cleared outside a snap, LOST or OFF");

  a_run_step :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && run != run_q |-> run == '0 || (run_q != RunFull && run == run_q + 1'b1))
  else $error("in-tolerance run moved other than by one or to zero, or passed 16");

  a_run_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on) run <= RunFull)
  else $error("in-tolerance run above 16");

  // COVER
  for (genvar g = 0; g <= int'(GearTrack); g++) begin : g_gear
    c_gear :
    cover property (@(posedge clk_i) disable iff (!checks_on)
        shift_stage && feed && gear_q == gear_e'(g));
  end

  c_gear_capped :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      shift_stage && feed && (gear_q == GearFirst || gear_q == GearSecond) &&
      (kp_used == kp || ki_used == ki));
  c_lock_at_count :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && locked && !locked_q && count == acq_taken_q);
  c_count_full :
  cover property (@(posedge clk_i) disable iff (!checks_on) count == CountMax);

endmodule

bind lntl_bf_sync_loop lntl_bf_sync_loop_chk u_sync_loop_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .kp_acq     (kp_acq_i),
    .ki_acq     (ki_acq_i),
    .kp         (kp_i),
    .ki         (ki_i),
    .acq_count  (acq_count_i),
    .locked     (locked_i),
    .unsnap     (unsnap_i),
    .gear_stage (meas_q[4]),
    .shift_stage(meas_q[5]),
    .count_stage(meas_q[6]),
    .snap       (snap_q),
    .feed       (feed_q),
    .count_next (count_next_q),
    .kp_used    (kp_used_q),
    .ki_used    (ki_used_q),
    .count      (count_q),
    .run        (run_q)
);
