// Assertions bound into the AFC lane.
module lntl_afc_lane_chk
  import lntl_afc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // PASS
    input step_t       [Channels-1:0] step,
    input step_shift_t                shift,
    input logic        [Channels-1:0] restore,
    input logic        [Channels-1:0] snap,
    input logic                       issue,
    input logic        [ChannelW-1:0] channel,
    input tap_t                       tap,
    input logic                       first,
    input logic                       last,
    input logic                       done,

    // HISTORY DATA
    input sample_t w_power,

    // BANKS
    input logic                rd,
    input logic [ChannelW-1:0] rd_channel,
    input tap_t                rd_tap,
    input logic                rd_snap,
    input logic                wr,
    input logic [ChannelW-1:0] wr_channel,
    input tap_t                wr_tap,
    input logic                wr_live,
    input logic                wr_snap,

    // RESULTS
    input sample_t [Channels-1:0] yhat,
    input power_t                 pw
);

  localparam int unsigned Pairs = Channels * Taps;
  localparam int unsigned PairW = ChannelW + TapW;
  localparam int unsigned CountW = PairW + 1;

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
  // Past values count only from a cycle out of reset, so that a one-cycle reset never pairs them
  // with the state from before it.
  assign checks_on = running_q && reset_seen_q && rst_ni;

  a_known_controls :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(
      {issue, first, last, done, rd, wr}
  ))
  else $error("unknown pass or bank control");

  // ISSUE ORDER
  // pass_on_q runs from the first issue to the done. Every pair must be issued once, and
  // read and written once.
  logic              pass_on_q;
  logic [CountW-1:0] issued_q;
  logic [CountW-1:0] read_q;
  logic [CountW-1:0] written_q;
  logic [ Pairs-1:0] issue_seen_q;
  logic [ Pairs-1:0] read_seen_q;
  logic [ Pairs-1:0] write_seen_q;
  logic [ PairW-1:0] issue_pair;
  logic [ PairW-1:0] read_pair;
  logic [ PairW-1:0] write_pair;
  logic              start;

  assign issue_pair = {channel, tap};
  assign read_pair  = {rd_channel, rd_tap};
  assign write_pair = {wr_channel, wr_tap};
  assign start      = issue && first;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pass_on_q    <= 1'b0;
      issued_q     <= '0;
      read_q       <= '0;
      written_q    <= '0;
      issue_seen_q <= '0;
      read_seen_q  <= '0;
      write_seen_q <= '0;
    end else begin
      if (start) begin
        pass_on_q    <= 1'b1;
        issued_q     <= CountW'(1);
        issue_seen_q <= Pairs'(1) << issue_pair;
        read_q       <= CountW'(rd);
        read_seen_q  <= rd ? Pairs'(1) << read_pair : '0;
        written_q    <= '0;
        write_seen_q <= '0;
      end else begin
        if (done) begin
          pass_on_q <= 1'b0;
        end
        if (issue) begin
          issued_q <= issued_q + 1'b1;
          issue_seen_q[issue_pair] <= 1'b1;
        end
        if (rd) begin
          read_q <= read_q + 1'b1;
          read_seen_q[read_pair] <= 1'b1;
        end
        if (wr) begin
          written_q <= written_q + 1'b1;
          write_seen_q[write_pair] <= 1'b1;
        end
      end
    end
  end

  a_start_after_done :
  assert property (@(posedge clk_i) disable iff (!checks_on) start |-> !pass_on_q || done)
  else $error("pass started before the previous one was done");

  a_issue_in_pass :
  assert property (@(posedge clk_i) disable iff (!checks_on) issue && !first |-> pass_on_q)
  else $error("pass issue without a first pair");

  a_first_flag :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      issue && pass_on_q |-> !first || issued_q == CountW'(Pairs))
  else $error("first flag inside a pass");

  a_last_flag :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      issue |-> last == (start ? Pairs == 1 : issued_q == CountW'(Pairs - 1)))
  else $error("last flag not on the 128th pair");

  a_issue_count :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      issue && !first |-> issued_q < CountW'(Pairs))
  else $error("more than 128 issues in a pass");

  a_issue_once :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      issue && !first |-> !issue_seen_q[issue_pair])
  else $error("(channel, tap) pair issued twice in a pass");

  a_done_after_all :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      done |-> pass_on_q && issued_q == CountW'(Pairs) && issue_seen_q == '1)
  else $error("pass done before all 128 pairs were issued");

  a_done_pulse :
  assert property (@(posedge clk_i) disable iff (!checks_on) done |=> !done)
  else $error("pass done longer than one cycle");

  logic [Channels*StepW+StepShiftW+2*Channels-1:0] command;
  logic [Channels*StepW+StepShiftW+2*Channels-1:0] command_q;
  assign command = {step, shift, restore, snap};

  always_ff @(posedge clk_i) begin
    command_q <= command;
  end

  a_command_stable :
  assert property (@(posedge clk_i) disable iff (!checks_on) pass_on_q && !start |-> command == command_q)
  else $error("step, shift, restore or snapshot flags changed during a pass");

  // BANK ACCESS
  a_read_in_pass :
  assert property (@(posedge clk_i) disable iff (!checks_on) rd |-> pass_on_q || start)
  else $error("coefficient read outside a pass");

  a_write_in_pass :
  assert property (@(posedge clk_i) disable iff (!checks_on) wr |-> pass_on_q)
  else $error("coefficient write outside a pass");

  a_read_once :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      rd && !start |-> !read_seen_q[read_pair] && read_q < CountW'(Pairs))
  else $error("coefficient read twice in a pass");

  a_write_once :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      wr |-> !write_seen_q[write_pair] && written_q < CountW'(Pairs))
  else $error("coefficient written twice in a pass");

  a_write_after_read :
  assert property (@(posedge clk_i) disable iff (!checks_on) wr |-> read_seen_q[write_pair])
  else $error("coefficient written before it was read");

  a_done_all_written :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      done |-> written_q + CountW'(wr) == CountW'(Pairs))
  else $error("pass done before all 128 coefficients were written");

  a_read_bank :
  assert property (@(posedge clk_i) disable iff (!checks_on) rd |-> rd_snap == restore[rd_channel])
  else $error("coefficient read from the wrong bank");

  a_write_live :
  assert property (@(posedge clk_i) disable iff (!checks_on) wr |-> wr_live)
  else $error("pass write skips the live bank");

  a_write_snap :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      wr |-> (snap[wr_channel] ? wr_snap || restore[wr_channel] : !wr_snap))
  else $error("snapshot bank write differs from the snapshot flag");

  // P_W
  // History data arrives the cycle after the issue. The sum of w^2 over the channel 0 pairs
  // is the P_w the lane must report after the done.
  logic                        issue_q;
  logic        [ ChannelW-1:0] channel_q;
  logic                        done_q;
  power_t                      pw_sum_q;
  power_t                      pw_result_q;
  logic signed [2*SampleW-1:0] w_wide;
  logic signed [2*SampleW-1:0] square;

  assign w_wide = (2 * SampleW)'(w_power);
  assign square = w_wide * w_wide;

  always_ff @(posedge clk_i) begin
    issue_q   <= issue;
    channel_q <= channel;
    if (!rst_ni) begin
      done_q      <= 1'b0;
      pw_sum_q    <= '0;
      pw_result_q <= '0;
    end else begin
      done_q <= done;
      if (start) begin
        pw_sum_q <= '0;
      end else if (issue_q && channel_q == '0) begin
        pw_sum_q <= pw_sum_q + PowerW'($unsigned(square));
      end
      if (done_q) begin
        pw_result_q <= pw_sum_q;
      end
    end
  end

  a_pw_sum :
  assert property (@(posedge clk_i) disable iff (!checks_on) done_q |-> pw == pw_sum_q)
  else $error("P_w differs from the sum of squares of the window the pass read");

  a_pw_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && !pass_on_q && !done_q |-> pw == pw_result_q)
  else $error("P_w changed outside a pass");

  sample_t [Channels-1:0] yhat_q;

  always_ff @(posedge clk_i) begin
    yhat_q <= yhat;
  end

  a_yhat_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && !pass_on_q && !done_q |-> yhat == yhat_q)
  else $error("yhat changed outside a pass");

  // RESET
  logic in_reset_q;

  always_ff @(posedge clk_i) begin
    in_reset_q <= !rst_ni;
  end

  a_results_reset :
  assert property (@(posedge clk_i) disable iff (!checks_on) in_reset_q |-> pw == '0 && yhat == '0)
  else $error("yhat or P_w not zero after reset");

  // COVER
  c_channel_major :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      start && channel == '0 ##1 issue && channel == '0);
  c_tap_major :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      start && channel == '0 ##1 issue && channel == 1'b1);
  c_restore_with_snap :
  cover property (@(posedge clk_i) disable iff (!checks_on) start && (restore & snap) != '0);

endmodule

bind lntl_afc_lane lntl_afc_lane_chk u_lane_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .step      (pass.step),
    .shift     (pass.shift),
    .restore   (pass.restore),
    .snap      (pass.snap),
    .issue     (pass.issue),
    .channel   (pass.channel),
    .tap       (pass.tap),
    .first     (pass.first),
    .last      (pass.last),
    .done      (pass.done),
    .w_power   (hist.w_power),
    .rd        (coef.rd),
    .rd_channel(coef.rd_channel),
    .rd_tap    (coef.rd_tap),
    .rd_snap   (coef.rd_snap),
    .wr        (coef.wr),
    .wr_channel(coef.wr_channel),
    .wr_tap    (coef.wr_tap),
    .wr_live   (coef.wr_live),
    .wr_snap   (coef.wr_snap),
    .yhat      (est.yhat),
    .pw        (est.pw)
);
