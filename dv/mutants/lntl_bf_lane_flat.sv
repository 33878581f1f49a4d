// Flat ports around the BF lane for the equivalence proofs of its mutants.
module lntl_bf_lane_flat
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                         lane_mac_issue_i,
    input  logic                         lane_mac_resample_i,
    input  logic                         lane_tap_issue_i,
    input  logic        [      TapW-1:0] lane_index_i,
    input  logic                         lane_first_i,
    input  logic                         lane_last_i,
    input  logic        [  RsPhaseW-1:0] lane_rs_phase_i,
    input  sample_t     [           1:0] lane_rs_data_i,
    input  step_t                        lane_step_i,
    input  step_shift_t                  lane_shift_i,
    input  logic        [LeakShiftW-1:0] lane_leak_shift_i,
    input  sample_t                      lane_b_new_i,
    input  sample_t                      lane_y_delayed_i,
    output logic                         lane_mac_done_o,
    output logic                         lane_mac_done_resample_o,
    output sample_t                      lane_mac_result_o,
    output logic                         lane_mac_sat_o,
    output logic                         lane_update_sat_o,
    output logic                         lane_z_done_o,
    output sample_t                      lane_z_o,
    output logic                         lane_z_sat_o,

    input sample_t hist_x_front_i,
    input sample_t hist_x_rear_i,
    input sample_t hist_b_data_i,

    output logic                      coef_h_read_o,
    output logic       [BeamTapW-1:0] coef_h_tap_o,
    input  beam_coef_t                coef_h_front_i,
    input  beam_coef_t                coef_h_rear_i,
    output logic                      coef_w_read_o,
    output logic       [    TapW-1:0] coef_w_tap_o,
    input  coef_t                     coef_w_data_i,
    output logic                      coef_w_write_o,
    output logic       [    TapW-1:0] coef_w_write_tap_o,
    output coef_t                     coef_w_write_data_o
);

  lntl_bf_lane_if lane ();
  lntl_bf_hist_if hist ();
  lntl_bf_coef_if coef ();

  // LANE COMMANDS AND RESULTS
  assign lane.mac_issue = lane_mac_issue_i;
  assign lane.mac_resample = lane_mac_resample_i;
  assign lane.tap_issue = lane_tap_issue_i;
  assign lane.index = lane_index_i;
  assign lane.first = lane_first_i;
  assign lane.last = lane_last_i;
  assign lane.rs_phase = lane_rs_phase_i;
  assign lane.rs_data = lane_rs_data_i;
  assign lane.step = lane_step_i;
  assign lane.shift = lane_shift_i;
  assign lane.leak_shift = lane_leak_shift_i;
  assign lane.b_new = lane_b_new_i;
  assign lane.y_delayed = lane_y_delayed_i;
  assign lane_mac_done_o = lane.mac_done;
  assign lane_mac_done_resample_o = lane.mac_done_resample;
  assign lane_mac_result_o = lane.mac_result;
  assign lane_mac_sat_o = lane.mac_sat;
  assign lane_update_sat_o = lane.update_sat;
  assign lane_z_done_o = lane.z_done;
  assign lane_z_o = lane.z;
  assign lane_z_sat_o = lane.z_sat;

  // HISTORY DATA
  assign hist.x_front = hist_x_front_i;
  assign hist.x_rear = hist_x_rear_i;
  assign hist.b_data = hist_b_data_i;

  // COEFFICIENT PORT
  assign coef_h_read_o = coef.h_read;
  assign coef_h_tap_o = coef.h_tap;
  assign coef.h_front = coef_h_front_i;
  assign coef.h_rear = coef_h_rear_i;
  assign coef_w_read_o = coef.w_read;
  assign coef_w_tap_o = coef.w_tap;
  assign coef.w_data = coef_w_data_i;
  assign coef_w_write_o = coef.w_write;
  assign coef_w_write_tap_o = coef.w_write_tap;
  assign coef_w_write_data_o = coef.w_write_data;

  lntl_bf_lane u_lane (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .lane  (lane),
      .hist  (hist),
      .coef  (coef)
  );

endmodule
