// Commands and results between the BF pass sequencer and the lane.
interface lntl_bf_lane_if;
  import lntl_bf_pkg::*;

  // ISSUE
  // One fixed-beam tap or resampler tap pair a cycle (mac_issue), or one adaptive tap a cycle
  // (tap_issue), never both in one cycle.
  logic mac_issue;
  logic mac_resample;  // with mac_issue: resampler pair, else fixed-beam tap
  logic tap_issue;
  logic [TapW-1:0] index;  // beam tap, resampler pair or adaptive tap
  logic first;  // first issue of its group
  logic last;  // last issue of its group

  // OPERANDS
  logic [RsPhaseW-1:0] rs_phase;  // held through the resampler issue
  sample_t [1:0] rs_data;  // the cycle after a resampler issue, lower slot first
  step_t step;  // held through the tap issue: mantissa of s[n-1]
  step_shift_t shift;  // right shift of the update, negative for a left shift
  logic [LeakShiftW-1:0] leak_shift;  // zero for no leak
  sample_t b_new;  // b[n], held through the tap issue
  sample_t y_delayed;  // y_d[n], held through the tap issue

  // RESULTS
  logic mac_done;  // lane, pulse
  logic mac_done_resample;  // with mac_done: v, else y
  sample_t mac_result;  // with mac_done
  logic mac_sat;  // with mac_done
  logic update_sat;  // lane, pulse: one adaptive tap saturated
  logic z_done;  // lane, pulse
  sample_t z;  // with z_done
  logic z_sat;  // with z_done

  modport pass(
      output mac_issue,
      output mac_resample,
      output tap_issue,
      output index,
      output first,
      output last,
      output rs_phase,
      output rs_data,
      output step,
      output shift,
      output leak_shift,
      output b_new,
      output y_delayed,
      input mac_done,
      input mac_done_resample,
      input mac_result,
      input mac_sat,
      input update_sat,
      input z_done,
      input z,
      input z_sat
  );
  modport lane(
      input mac_issue,
      input mac_resample,
      input tap_issue,
      input index,
      input first,
      input last,
      input rs_phase,
      input rs_data,
      input step,
      input shift,
      input leak_shift,
      input b_new,
      input y_delayed,
      output mac_done,
      output mac_done_resample,
      output mac_result,
      output mac_sat,
      output update_sat,
      output z_done,
      output z,
      output z_sat
  );
endinterface
