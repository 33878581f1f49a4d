// Assertions bound into the BF lane.
module lntl_bf_lane_chk
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ISSUE
    input logic                         mac_issue,
    input logic                         mac_resample,
    input logic                         tap_issue,
    input logic        [      TapW-1:0] index,
    input logic                         first,
    input logic                         last,
    input logic        [  RsPhaseW-1:0] rs_phase,
    input step_t                        step,
    input step_shift_t                  shift,
    input logic        [LeakShiftW-1:0] leak_shift,
    input sample_t                      b_new,
    input sample_t                      y_delayed,

    // RESULTS
    input logic mac_done,
    input logic update_sat,
    input logic z_done,

    // COEFFICIENT PORT
    input logic                h_read,
    input logic [BeamTapW-1:0] h_tap,
    input logic                w_read,
    input logic [    TapW-1:0] w_tap,
    input logic                w_write,
    input logic [    TapW-1:0] w_write_tap
);

  localparam int unsigned WriteDelay = 8;  // cycles from the read of a tap to its write back
  localparam int unsigned MacBound = 8;  // cycles from the last issue of a sum to its result
  localparam int unsigned TapBound = 16;  // cycles from the last tap issue to z
  localparam int unsigned RsPairs = RsTaps / 2;
  localparam int unsigned AgeW = 6;

  // The state before the first reset is random, so checks start there. The flag alone is
  // given a start value, because it must not come up set.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic running_q;
  logic checks_on;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end
    running_q <= rst_ni;
  end

  // The checks are gated by a flop, because disable iff sees the values after the clock edge in
  // the simulator. Reset gates them as well, because Verilator takes them from before the edge.
  assign checks_on = running_q && reset_seen_q && rst_ni;

  a_known_controls :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(
      {mac_issue, tap_issue, mac_done, update_sat, z_done, h_read, w_read, w_write}
  ))
  else $error("unknown lane control");

  a_one_kind :
  assert property (@(posedge clk_i) disable iff (!checks_on) !(mac_issue && tap_issue))
  else $error("sum and tap issued in one cycle");

  // GROUPS
  // A group runs from its first issue to its result. A resampler sum may follow a beam sum back
  // to back, but sums and taps never share the lane.
  logic [1:0] mac_pending_q;
  logic mac_group_q;
  logic tap_group_q;
  logic mac_resample_q;
  logic [TapW:0] issued_q;
  logic [AgeW-1:0] age_q;  // cycles since the last issue of the group
  logic issuing_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mac_pending_q <= '0;
      mac_group_q <= 1'b0;
      tap_group_q <= 1'b0;
      mac_resample_q <= 1'b0;
      issued_q <= '0;
      age_q <= '0;
      issuing_q <= 1'b0;
    end else begin
      mac_pending_q <= mac_pending_q + 2'(mac_issue && first) - 2'(mac_done);
      if ((mac_issue || tap_issue) && first) begin
        mac_group_q <= mac_issue;
        tap_group_q <= tap_issue;
        mac_resample_q <= mac_resample;
        issued_q <= (TapW + 1)'(1);
        issuing_q <= !last;
        age_q <= '0;
      end else begin
        if (mac_issue || tap_issue) begin
          issued_q <= issued_q + 1'b1;
          issuing_q <= !last;
          age_q <= '0;
        end else if (age_q != '1) begin
          age_q <= age_q + 1'b1;
        end
        if (mac_done && mac_pending_q == 2'd1) begin
          mac_group_q <= 1'b0;
        end
        if (z_done) begin
          tap_group_q <= 1'b0;
        end
      end
    end
  end

  a_first_after_result :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      (mac_issue || tap_issue) && first |-> !issuing_q && mac_pending_q <= 2'd1 &&
      (!tap_group_q || z_done))
  else $error("group started before the previous one was done");

  a_tap_after_sums :
  assert property (@(posedge clk_i) disable iff (!checks_on) tap_issue |-> mac_pending_q == '0)
  else $error("tap issued while a sum is in the lane");

  a_sum_after_taps :
  assert property (@(posedge clk_i) disable iff (!checks_on) mac_issue |-> !tap_group_q)
  else $error("sum issued while taps are in the lane");

  a_index_order :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      (mac_issue || tap_issue) && !first |-> issuing_q && index == issued_q[TapW-1:0] &&
      (mac_issue ? mac_group_q && mac_resample == mac_resample_q : tap_group_q))
  else $error("issue out of order or without a first");

  a_first_index :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      (mac_issue || tap_issue) && first |-> index == '0)
  else $error("group does not start at index 0");

  a_last_index :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      mac_issue || tap_issue |-> last == (index == (tap_issue ? TapW'(Taps - 1) :
      mac_resample ? TapW'(RsPairs - 1) : TapW'(BeamTaps - 1))))
  else $error("last flag away from the last index of its group");

  a_mac_result_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      mac_group_q && !issuing_q |-> age_q <= AgeW'(MacBound))
  else $error("sum result later than 8 cycles after its last issue");

  a_tap_result_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      tap_group_q && !issuing_q |-> age_q <= AgeW'(TapBound))
  else $error("z later than 16 cycles after the last tap issue");

  a_mac_done_in_group :
  assert property (@(posedge clk_i) disable iff (!checks_on) mac_done |-> mac_pending_q != '0)
  else $error("sum result without a group");

  a_z_done_in_group :
  assert property (@(posedge clk_i) disable iff (!checks_on) z_done |-> tap_group_q && !issuing_q)
  else $error("z without a tap group");

  a_update_sat_in_group :
  assert property (@(posedge clk_i) disable iff (!checks_on) update_sat |-> tap_group_q)
  else $error("update saturation outside a tap group");

  // OPERANDS
  logic [StepW+StepShiftW+LeakShiftW+2*SampleW-1:0] tap_operands;
  logic [StepW+StepShiftW+LeakShiftW+2*SampleW-1:0] tap_operands_q;
  logic [RsPhaseW-1:0] rs_phase_q;

  assign tap_operands = {step, shift, leak_shift, b_new, y_delayed};

  always_ff @(posedge clk_i) begin
    tap_operands_q <= tap_operands;
    rs_phase_q <= rs_phase;
  end

  a_tap_operands_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      tap_group_q && !(tap_issue && first) |-> tap_operands == tap_operands_q)
  else $error("step, shift, leak, b[n] or y_d changed during the taps");

  a_phase_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      mac_issue && mac_resample && !first |-> rs_phase == rs_phase_q)
  else $error("resampler phase changed during its sum");

  // COEFFICIENT PORT
  a_h_read :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      h_read == (mac_issue && !mac_resample) && (!h_read || h_tap == index[BeamTapW-1:0]))
  else $error("fixed-beam read away from its issue");

  a_w_read :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      w_read == tap_issue && (!w_read || w_tap == index))
  else $error("adaptive read away from its issue");

  a_write_back :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      w_read |-> ##WriteDelay w_write && w_write_tap == $past(
      w_tap, WriteDelay
  ))
  else $error("tap not written back 8 cycles after its read");

  a_write_after_read :
  assert property (@(posedge clk_i) disable iff (!checks_on) w_write |-> $past(
      w_read, WriteDelay
  ) && $past(
      w_tap, WriteDelay
  ) == w_write_tap)
  else $error("tap written without its read 8 cycles before");

  // COVER
  c_back_to_back :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      mac_issue && !mac_resample && last ##1 mac_issue && mac_resample && first);
  c_update_sat :
  cover property (@(posedge clk_i) disable iff (!checks_on) update_sat);
  c_left_shift :
  cover property (@(posedge clk_i) disable iff (!checks_on) tap_issue && first && shift < 0);

endmodule

bind lntl_bf_lane lntl_bf_lane_chk u_lane_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .mac_issue   (lane.mac_issue),
    .mac_resample(lane.mac_resample),
    .tap_issue   (lane.tap_issue),
    .index       (lane.index),
    .first       (lane.first),
    .last        (lane.last),
    .rs_phase    (lane.rs_phase),
    .step        (lane.step),
    .shift       (lane.shift),
    .leak_shift  (lane.leak_shift),
    .b_new       (lane.b_new),
    .y_delayed   (lane.y_delayed),
    .mac_done    (lane.mac_done),
    .update_sat  (lane.update_sat),
    .z_done      (lane.z_done),
    .h_read      (coef.h_read),
    .h_tap       (coef.h_tap),
    .w_read      (coef.w_read),
    .w_tap       (coef.w_tap),
    .w_write     (coef.w_write),
    .w_write_tap (coef.w_write_tap)
);
