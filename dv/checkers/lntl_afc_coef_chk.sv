// Assertions bound into the AFC coefficient banks.
module lntl_afc_coef_chk
  import lntl_afc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // LANE PORT
    input logic                 rd,
    input logic  [ChannelW-1:0] rd_channel,
    input tap_t                 rd_tap,
    input logic                 rd_snap,
    input coef_t                rd_data,
    input logic                 wr,
    input logic  [ChannelW-1:0] wr_channel,
    input tap_t                 wr_tap,
    input logic                 wr_live,
    input logic                 wr_snap,
    input coef_t                wr_data,

    // HOST PORT
    input logic                  host_req,
    input logic                  host_write,
    input logic  [CoefAddrW-1:0] host_addr,
    input coef_t                 host_wdata,
    input coef_t                 host_rdata,

    input logic clearing
);

  localparam int unsigned Words = 1 << CoefAddrW;
  localparam int unsigned ClearW = 9;
  localparam int unsigned ClearCycles = HistDepth;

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
      {rd, wr, host_req, clearing}
  ))
  else $error("unknown bank control");

  // CLEAR WALK
  logic [ClearW-1:0] clear_cycles_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      clear_cycles_q <= '0;
    end else if (clearing && clear_cycles_q != '1) begin
      clear_cycles_q <= clear_cycles_q + 1'b1;
    end
  end

  a_clear_after_reset :
  assert property (@(posedge clk_i) reset_seen_q && !rst_ni |=> clearing || !rst_ni)
  else $error("no clear walk after reset");

  a_clear_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on) clear_cycles_q <= ClearW'(ClearCycles))
  else $error("clear walk longer than 128 cycles");

  a_clear_once :
  assert property (@(posedge clk_i) disable iff (!checks_on) !clearing |=> !clearing)
  else $error("clear walk started again without a reset");

  a_no_access_in_clear :
  assert property (@(posedge clk_i) disable iff (!checks_on) clearing |-> !rd && !wr && !host_req)
  else $error("bank access during the clear walk");

  // PORT SHARING
  a_host_alone :
  assert property (@(posedge clk_i) disable iff (!checks_on) host_req |-> !rd && !wr)
  else $error("host and lane access the banks in one cycle");

  a_write_some_bank :
  assert property (@(posedge clk_i) disable iff (!checks_on) wr |-> wr_live || wr_snap)
  else $error("lane write to no bank");

  // SHADOW BANKS
  // Every word is zero after the walk. Reads return what the shadow held in the cycle of the
  // request.
  coef_t                 shadow_q        [Words];
  logic  [CoefAddrW-1:0] rd_addr;
  logic  [CoefAddrW-1:0] wr_live_addr;
  logic  [CoefAddrW-1:0] wr_snap_addr;
  logic                  rd_q;
  logic                  host_rd_q;
  coef_t                 rd_expected_q;
  coef_t                 host_expected_q;

  assign rd_addr      = {rd_snap, rd_channel, rd_tap};
  assign wr_live_addr = {1'b0, wr_channel, wr_tap};
  assign wr_snap_addr = {1'b1, wr_channel, wr_tap};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned word = 0; word < Words; word++) begin
        shadow_q[word] <= '0;
      end
      rd_q      <= 1'b0;
      host_rd_q <= 1'b0;
    end else begin
      if (wr && wr_live) begin
        shadow_q[wr_live_addr] <= wr_data;
      end
      if (wr && wr_snap) begin
        shadow_q[wr_snap_addr] <= wr_data;
      end
      if (host_req && host_write) begin
        shadow_q[host_addr] <= host_wdata;
      end
      rd_q      <= rd;
      host_rd_q <= host_req && !host_write;
    end
    rd_expected_q   <= shadow_q[rd_addr];
    host_expected_q <= shadow_q[host_addr];
  end

  a_lane_read :
  assert property (@(posedge clk_i) disable iff (!checks_on) rd_q |-> rd_data == rd_expected_q)
  else $error("lane read returned a value other than the last one written");

  a_host_read :
  assert property (@(posedge clk_i) disable iff (!checks_on) host_rd_q |-> host_rdata == host_expected_q)
  else $error("host read returned a value other than the last one written");

  // COVER
  c_write_both :
  cover property (@(posedge clk_i) disable iff (!checks_on) wr && wr_live && wr_snap);
  c_read_snap :
  cover property (@(posedge clk_i) disable iff (!checks_on) rd && rd_snap);
  c_host_snap_write :
  cover property (@(posedge clk_i) disable iff (!checks_on) host_req && host_write && host_addr[CoefAddrBank]);

endmodule

bind lntl_afc_coef lntl_afc_coef_chk u_coef_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .rd        (coef.rd),
    .rd_channel(coef.rd_channel),
    .rd_tap    (coef.rd_tap),
    .rd_snap   (coef.rd_snap),
    .rd_data   (coef.rd_data),
    .wr        (coef.wr),
    .wr_channel(coef.wr_channel),
    .wr_tap    (coef.wr_tap),
    .wr_live   (coef.wr_live),
    .wr_snap   (coef.wr_snap),
    .wr_data   (coef.wr_data),
    .host_req  (coef.host_req),
    .host_write(coef.host_write),
    .host_addr (coef.host_addr),
    .host_wdata(coef.host_wdata),
    .host_rdata(coef.host_rdata),
    .clearing  (coef.clearing)
);
