// Assertions bound into the BF coefficient store.
module lntl_bf_coef_chk
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // LANE PORT
    input logic                      h_read,
    input logic       [BeamTapW-1:0] h_tap,
    input beam_coef_t                h_front,
    input beam_coef_t                h_rear,
    input logic                      w_read,
    input logic       [    TapW-1:0] w_tap,
    input coef_t                     w_data,
    input logic                      w_write,
    input logic       [    TapW-1:0] w_write_tap,
    input coef_t                     w_write_data,

    // HOST PORT
    input logic                  host_req,
    input logic                  host_write,
    input logic  [CoefAddrW-1:0] host_addr,
    input coef_t                 host_wdata,
    input logic                  host_ack,
    input logic                  host_error,
    input coef_t                 host_rdata,

    // STATE
    input logic clearing
);

  localparam int unsigned ClearBound = Taps + 1;  // cycles of the walk, counted from reset
  localparam int unsigned ClearCountW = 8;
  localparam logic [CoefAddrW-1:0] BeamEnd = CoefAddrBeamRear + CoefAddrW'(BeamTaps);
  localparam logic [CoefAddrW-1:0] AdaptiveEnd = CoefAddrAdaptive + CoefAddrW'(Taps);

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
      {h_read, w_read, w_write, host_req, host_ack}
  ))
  else $error("unknown coefficient control");

  // CLEAR WALK
  logic [ClearCountW-1:0] clear_cycles_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      clear_cycles_q <= '0;
    end else if (clearing && clear_cycles_q != '1) begin
      clear_cycles_q <= clear_cycles_q + 1'b1;
    end
  end

  a_clear_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      clear_cycles_q <= ClearCountW'(ClearBound))
  else $error("coefficient clear walk longer than 64 cycles");

  a_no_access_in_clear :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      clearing |-> !host_req && !h_read && !w_read && !w_write)
  else $error("coefficient accessed during its clear walk");

  // HOST AND LANE
  // The host is served between passes, so it never meets the lane.
  a_host_apart :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      host_req |-> !h_read && !w_read && !w_write)
  else $error("host access in the cycle of a lane access");

  a_ack_next :
  assert property (@(posedge clk_i) disable iff (!checks_on) host_req |=> host_ack)
  else $error("host request not acknowledged in the next cycle");

  a_ack_after_req :
  assert property (@(posedge clk_i) disable iff (!checks_on) host_ack |-> $past(host_req))
  else $error("acknowledge without a request");

  logic in_range;

  assign in_range = host_addr < BeamEnd || (host_addr >= CoefAddrAdaptive && host_addr < AdaptiveEnd);

  a_error_range :
  assert property (@(posedge clk_i) disable iff (!checks_on) host_req |=> host_error == !$past(
      in_range
  ))
  else $error("error flag differs from the address ranges");

  // SHADOW COEFFICIENTS
  // Host reads must return the last value written by the host or the lane, h sign-extended. The
  // clear walk leaves every coefficient at zero.
  beam_coef_t front_q[BeamTaps];
  beam_coef_t rear_q[BeamTaps];
  coef_t adaptive_q[Taps];
  logic read_q;
  coef_t expected_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clearing) begin
      for (int k = 0; k < BeamTaps; k++) begin
        front_q[k] <= '0;
        rear_q[k]  <= '0;
      end
      for (int k = 0; k < Taps; k++) begin
        adaptive_q[k] <= '0;
      end
    end else begin
      if (host_req && host_write && in_range) begin
        if (host_addr < CoefAddrBeamRear) begin
          front_q[host_addr[BeamTapW-1:0]] <= host_wdata[BeamCoefW-1:0];
        end else if (host_addr < BeamEnd) begin
          rear_q[host_addr[BeamTapW-1:0]] <= host_wdata[BeamCoefW-1:0];
        end else begin
          adaptive_q[host_addr[TapW-1:0]] <= host_wdata;
        end
      end
      if (w_write) begin
        adaptive_q[w_write_tap] <= w_write_data;
      end
    end
    read_q <= checks_on && host_req && !host_write && in_range;
    if (host_addr < CoefAddrBeamRear) begin
      expected_q <= coef_t'(front_q[host_addr[BeamTapW-1:0]]);
    end else if (host_addr < BeamEnd) begin
      expected_q <= coef_t'(rear_q[host_addr[BeamTapW-1:0]]);
    end else begin
      expected_q <= adaptive_q[host_addr[TapW-1:0]];
    end
  end

  a_host_read_data :
  assert property (@(posedge clk_i) disable iff (!checks_on) read_q |-> host_rdata == expected_q)
  else $error("host read returned other data than was last written");

  // Lane reads answer the cycle after, from the same arrays.
  logic h_read_q;
  logic [BeamTapW-1:0] h_tap_q;
  logic w_read_q;
  logic [TapW-1:0] w_tap_q;

  always_ff @(posedge clk_i) begin
    h_read_q <= checks_on && h_read;
    h_tap_q  <= h_tap;
    w_read_q <= checks_on && w_read;
    w_tap_q  <= w_tap;
  end

  a_lane_h_data :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      h_read_q |-> h_front == front_q[h_tap_q] && h_rear == rear_q[h_tap_q])
  else $error("fixed-beam read returned other data than was last written");

  a_lane_w_data :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      w_read_q |-> w_data == adaptive_q[w_tap_q])
  else $error("adaptive read returned other data than was last written");

  // COVER
  c_host_error :
  cover property (@(posedge clk_i) disable iff (!checks_on) host_ack && host_error);

endmodule

bind lntl_bf_coef lntl_bf_coef_chk u_coef_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .h_read      (coef.h_read),
    .h_tap       (coef.h_tap),
    .h_front     (coef.h_front),
    .h_rear      (coef.h_rear),
    .w_read      (coef.w_read),
    .w_tap       (coef.w_tap),
    .w_data      (coef.w_data),
    .w_write     (coef.w_write),
    .w_write_tap (coef.w_write_tap),
    .w_write_data(coef.w_write_data),
    .host_req    (host.req),
    .host_write  (host.write),
    .host_addr   (host.addr),
    .host_wdata  (host.wdata),
    .host_ack    (host.ack),
    .host_error  (host.error),
    .host_rdata  (host.rdata),
    .clearing    (clear_q)
);
