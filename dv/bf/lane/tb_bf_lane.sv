// Unit bench top for the BF lane with its coefficient store and histories.
module tb_bf_lane
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // LANE ISSUE
    input logic                  mac_issue,
    input logic                  mac_resample,
    input logic                  tap_issue,
    input logic [      TapW-1:0] index,
    input logic                  first,
    input logic                  last,
    input logic [  RsPhaseW-1:0] rs_phase,
    input logic [   SampleW-1:0] rs_data0,
    input logic [   SampleW-1:0] rs_data1,
    input logic [     StepW-1:0] step,
    input logic [StepShiftW-1:0] shift,
    input logic [LeakShiftW-1:0] leak_shift,
    input logic [   SampleW-1:0] b_new,
    input logic [   SampleW-1:0] y_delayed,

    // LANE RESULTS
    output logic               mac_done,
    output logic               mac_done_resample,
    output logic [SampleW-1:0] mac_result,
    output logic               mac_sat,
    output logic               update_sat,
    output logic               z_done,
    output logic [SampleW-1:0] z,
    output logic               z_sat,

    // HISTORY WRITES
    input  logic                 x_write,
    input  logic [  SampleW-1:0] x_write_front,
    input  logic [  SampleW-1:0] x_write_rear,
    input  logic                 b_write,
    input  logic                 b_write_valid,
    input  logic [  SampleW-1:0] b_write_data,
    output logic [  SampleW-1:0] b_oldest,
    output logic [       TapW:0] b_invalid,
    input  logic                 store_read,
    input  logic [   DelayW-1:0] store_delay,
    input  logic                 store_write,
    input  logic [  SampleW-1:0] store_write_y,
    input  logic [  SampleW-1:0] store_write_x,
    output logic [  SampleW-1:0] store_y,
    output logic [  SampleW-1:0] store_x,
    input  logic                 clearing,
    input  logic [StorePtrW-1:0] clear_slot,

    // HOST PORT
    input  logic                 host_req,
    input  logic                 host_write,
    input  logic [CoefAddrW-1:0] host_addr,
    input  logic [    CoefW-1:0] host_wdata,
    output logic                 host_ack,
    output logic                 host_error,
    output logic [    CoefW-1:0] host_rdata
);

  lntl_bf_lane_if lane ();
  lntl_bf_hist_if hist ();
  lntl_bf_coef_if coef ();
  lntl_bf_tick_if tick ();
  lntl_bf_coef_host_if host ();

  // LANE
  assign lane.mac_issue = mac_issue;
  assign lane.mac_resample = mac_resample;
  assign lane.tap_issue = tap_issue;
  assign lane.index = index;
  assign lane.first = first;
  assign lane.last = last;
  assign lane.rs_phase = rs_phase;
  assign lane.rs_data[0] = rs_data0;
  assign lane.rs_data[1] = rs_data1;
  assign lane.step = step;
  assign lane.shift = shift;
  assign lane.leak_shift = leak_shift;
  assign lane.b_new = b_new;
  assign lane.y_delayed = y_delayed;
  assign mac_done = lane.mac_done;
  assign mac_done_resample = lane.mac_done_resample;
  assign mac_result = lane.mac_result;
  assign mac_sat = lane.mac_sat;
  assign update_sat = lane.update_sat;
  assign z_done = lane.z_done;
  assign z = lane.z;
  assign z_sat = lane.z_sat;

  // HISTORIES
  // The pass issues the history reads with the lane issue.
  assign hist.x_write = x_write;
  assign hist.x_write_front = x_write_front;
  assign hist.x_write_rear = x_write_rear;
  assign hist.x_read = mac_issue && !mac_resample;
  assign hist.x_tap = index[BeamTapW-1:0];
  assign hist.b_read = tap_issue;
  assign hist.b_tap = index;
  assign hist.b_write = b_write;
  assign hist.b_write_valid = b_write_valid;
  assign hist.b_write_data = b_write_data;
  assign hist.store_read = store_read;
  assign hist.store_delay = store_delay;
  assign hist.store_write = store_write;
  assign hist.store_write_y = store_write_y;
  assign hist.store_write_x = store_write_x;
  assign b_oldest = hist.b_oldest;
  assign b_invalid = hist.b_invalid;
  assign store_y = hist.store_y;
  assign store_x = hist.store_x;

  assign tick.tick = 1'b0;
  assign tick.index = '0;
  assign tick.x_front = '0;
  assign tick.x_rear = '0;
  assign tick.now = '0;
  assign tick.next_index = '0;
  assign tick.clearing = clearing;
  assign tick.clear_slot = clear_slot;
  assign tick.pass_done = 1'b0;
  assign tick.out_push = 1'b0;
  assign tick.out_sample = '0;

  // HOST PORT
  assign host.req = host_req;
  assign host.write = host_write;
  assign host.addr = host_addr;
  assign host.wdata = host_wdata;
  assign host_ack = host.ack;
  assign host_error = host.error;
  assign host_rdata = host.rdata;

  lntl_bf_lane u_lane (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .lane  (lane),
      .hist  (hist),
      .coef  (coef)
  );

  lntl_bf_hist u_hist (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .tick  (tick),
      .hist  (hist)
  );

  lntl_bf_coef u_coef (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .coef  (coef),
      .host  (host)
  );

endmodule
