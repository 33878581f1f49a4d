// Assertions bound into the AFC control unit.
module lntl_afc_ctl_chk
  import lntl_afc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // REGISTERS AND SETTINGS
    input cfg_t                live_cfg,
    input logic [Channels-1:0] restore_req,
    input logic                take,
    input cfg_t                cfg,

    // TICK ADMISSION
    input logic                   mic_accept,
    input logic                   mic_clearing,
    input logic                   mic_fire,
    input logic                   tick_valid,
    input sample_t [Channels-1:0] tick_e,
    input power_t                 est_pw,
    input logic    [Channels-1:0] mon_diverge,
    input logic    [Channels-1:0] mon_snap,

    // PASS
    input step_t       [Channels-1:0] pass_step,
    input step_shift_t                pass_shift,
    input logic        [Channels-1:0] pass_restore,
    input logic        [Channels-1:0] pass_snap,
    input logic                       pass_issue,
    input logic        [ChannelW-1:0] pass_channel,
    input tap_t                       pass_tap,
    input logic                       pass_first,
    input logic                       pass_last,
    input logic                       pass_done,
    input logic                       hist_rd,
    input tap_t                       hist_tap,
    input logic                       hist_clearing,

    // HOST WINDOW
    input logic                  host_req,
    input logic                  host_write,
    input logic  [CoefAddrW-1:0] host_addr,
    input coef_t                 host_wdata,
    input coef_t                 host_rdata,
    input logic                  coef_clearing,
    input logic                  win_req,
    input logic                  win_write,
    input logic  [CoefAddrW-1:0] win_addr,
    input coef_t                 win_wdata,
    input logic                  win_done,
    input coef_t                 win_rdata,
    input logic                  win_busy,
    input logic                  win_clearing
);

  localparam int unsigned AgeW = 9;
  localparam int unsigned Pairs = Channels * Taps;
  localparam int unsigned PairW = ChannelW + TapW;
  localparam int unsigned WaitW = 3;
  localparam int unsigned ServeBound = 1;  // cycles a window request waits between passes
  localparam int unsigned PassDone = 20 + Channels * Taps;  // cycles from a transfer to its done
  localparam int unsigned StepProductW = SampleW + RecipW + 2;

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

  // Reset from its second cycle, as the first still shows the state from before it, then the
  // clear walk.
  logic quiet;
  assign quiet = reset_seen_q && (!rst_ni && !running_q || rst_ni && mic_clearing);

  // RESET AND CLEAR
  a_no_accept_in_reset :
  assert property (@(posedge clk_i) quiet |-> !mic_accept)
  else $error("ticks admitted in reset or during the clear walk");

  a_clear_views_agree :
  assert property (@(posedge clk_i) disable iff (!checks_on) mic_clearing == win_clearing)
  else $error("the clear walk seen differently by the stream and the window");

  a_no_accept_in_storage_clear :
  assert property (@(posedge clk_i) disable iff (!checks_on) hist_clearing || coef_clearing |-> !mic_accept)
  else $error("ticks admitted while a store still clears");

  a_no_pass_in_clear :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      mic_clearing || hist_clearing || coef_clearing |-> !pass_issue && !hist_rd && !host_req)
  else $error("storage accessed during the clear walk");

  a_known_controls :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(
      {
        mic_accept,
        mic_clearing,
        take,
        pass_issue,
        pass_first,
        pass_last,
        hist_rd,
        host_req,
        win_done
      }
  ))
  else $error("unknown control output");

  // SETTINGS
  cfg_t live_cfg_q;
  cfg_t cfg_q;
  logic fire_q;

  always_ff @(posedge clk_i) begin
    live_cfg_q <= live_cfg;
    cfg_q      <= cfg;
    fire_q     <= mic_fire;
  end

  a_take_with_fire :
  assert property (@(posedge clk_i) disable iff (!checks_on) take |-> mic_fire)
  else $error("regs.take without a microphone transfer");

  a_fire_takes :
  assert property (@(posedge clk_i) disable iff (!checks_on) mic_fire |-> take)
  else $error("microphone transfer without regs.take");

  a_cfg_sampled :
  assert property (@(posedge clk_i) disable iff (!checks_on) past_valid_q && fire_q |-> cfg == live_cfg_q)
  else $error("settings after a transfer differ from the registers at the transfer");

  a_cfg_held :
  assert property (@(posedge clk_i) disable iff (!checks_on) past_valid_q && !fire_q |-> cfg == cfg_q)
  else $error("settings changed between transfers");

  // PASS TIMING
  // busy_q runs from the cycle after a transfer to the done of its pass, pass_on_q from the
  // first issue to the done.
  logic            busy_q;
  logic            pass_on_q;
  logic            issued_q;
  logic [AgeW-1:0] age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      pass_on_q <= 1'b0;
      issued_q  <= 1'b0;
      age_q     <= '0;
    end else begin
      if (mic_fire) begin
        busy_q   <= 1'b1;
        issued_q <= 1'b0;
        age_q    <= AgeW'(1);
      end else if (pass_done) begin
        busy_q <= 1'b0;
      end else if (busy_q && age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
      if (pass_issue && pass_first) begin
        pass_on_q <= 1'b1;
        issued_q  <= 1'b1;
      end else if (pass_done) begin
        pass_on_q <= 1'b0;
      end
    end
  end

  a_fire_accepted :
  assert property (@(posedge clk_i) disable iff (!checks_on) mic_fire |-> mic_accept)
  else $error("microphone transfer without admission");

  a_fire_not_busy :
  assert property (@(posedge clk_i) disable iff (!checks_on) mic_fire |-> !busy_q || pass_done)
  else $error("microphone transfer while a pass runs");

  a_no_accept_in_pass :
  assert property (@(posedge clk_i) disable iff (!checks_on) busy_q |-> !mic_accept)
  else $error("ticks admitted while a pass runs");

  a_pass_length :
  assert property (@(posedge clk_i) disable iff (!checks_on) pass_done |-> age_q == AgeW'(PassDone))
  else $error("pass done away from cycle 148 after its transfer");

  a_pass_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on) busy_q |-> age_q <= AgeW'(PassBound))
  else $error("pass not done within 256 cycles of its transfer");

  a_done_for_fire :
  assert property (@(posedge clk_i) disable iff (!checks_on) pass_done |-> busy_q && issued_q)
  else $error("pass done without a transfer or an issue");

  a_one_pass_per_fire :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      pass_issue && pass_first |-> busy_q && !issued_q && !pass_on_q)
  else $error("pass started without a transfer, twice for one, or over a running pass");

  a_issue_in_pass :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      pass_issue && !pass_first |-> pass_on_q)
  else $error("pass issue outside a pass");

  a_busy_seen :
  assert property (@(posedge clk_i) disable iff (!checks_on) pass_issue |-> win_busy)
  else $error("win.busy low during a pass issue");

  // ISSUE ORDER
  // Pairs go out back to back in tap-major order, pair index {tap, channel}.
  logic             in_run_q;
  logic [PairW-1:0] next_pair_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_run_q    <= 1'b0;
      next_pair_q <= '0;
    end else begin
      in_run_q <= pass_issue && !pass_last;
      if (pass_issue) begin
        next_pair_q <= (pass_first ? '0 : next_pair_q) + 1'b1;
      end
    end
  end

  a_issue_back_to_back :
  assert property (@(posedge clk_i) disable iff (!checks_on) in_run_q |-> pass_issue && !pass_first)
  else $error("gap or new first pair inside the issue of a pass");

  a_issue_order :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      pass_issue |-> {pass_tap, pass_channel} == (pass_first ? '0 : next_pair_q))
  else $error("pairs not issued in tap-major order");

  a_last_pair :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      pass_issue |-> pass_last == ({pass_tap, pass_channel} == PairW'(Pairs - 1)))
  else $error("last flag not on the last pair");

  a_hist_with_issue :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      hist_rd == pass_issue && (!pass_issue || hist_tap == pass_tap))
  else $error("history read not aligned with the pass issue");

  // RESTORE AND SNAPSHOT REQUESTS
  // A divergence or snapshot decided after tick n belongs to the pass of tick n+1, a host
  // restore to the pass of the tick that takes it.
  logic [Channels-1:0] restore_next_q;
  logic [Channels-1:0] snap_next_q;
  logic [Channels-1:0] restore_due_q;
  logic [Channels-1:0] snap_due_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      restore_next_q <= '0;
      snap_next_q    <= '0;
      restore_due_q  <= '0;
      snap_due_q     <= '0;
    end else if (mic_fire) begin
      restore_due_q  <= restore_next_q | mon_diverge | restore_req;
      snap_due_q     <= snap_next_q | mon_snap;
      restore_next_q <= '0;
      snap_next_q    <= '0;
    end else begin
      restore_next_q <= restore_next_q | mon_diverge;
      snap_next_q    <= snap_next_q | mon_snap;
    end
  end

  a_restore_flags :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      pass_issue && pass_first |-> pass_restore == restore_due_q)
  else $error("pass restore flags differ from the divergences and host requests");

  a_snap_flags :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      pass_issue && pass_first |-> (pass_snap & ~pass_restore) == (snap_due_q & ~restore_due_q))
  else $error("pass snapshot flags differ from the monitor's decisions");

  // STEP
  // The step is formed again here from the tick's e and the P_w of the last pass.
  sample_t [Channels-1:0] tick_e_q;
  power_t                 pw_q;

  always_ff @(posedge clk_i) begin
    if (tick_valid) begin
      tick_e_q <= tick_e;
      pw_q     <= est_pw;
    end
  end

  function automatic logic [RecipW-1:0] recip(input logic [RecipIndexW-1:0] index);
    int unsigned divisor;
    divisor = 129 + 2 * int'(index);
    return RecipW'((2 * (1 << 23) + divisor) / (2 * divisor));
  endfunction

  logic        [            DenW-1:0] den;
  int unsigned                        lead;
  logic        [DenW+RecipIndexW-1:0] den_wide;
  logic        [     RecipIndexW-1:0] index;
  logic        [          RecipW-1:0] recip_value;
  int                                 shift_full;
  step_shift_t                        shift_expected;
  logic                               adapt_on;

  always_comb begin
    den  = DenW'(pw_q) + DenW'(cfg.delta == '0 ? DeltaW'(1) : cfg.delta);
    lead = 0;
    for (int unsigned b = 0; b < DenW; b++) begin
      if (den[b]) begin
        lead = b;
      end
    end
    den_wide       = (DenW + RecipIndexW)'(den) << RecipIndexW;
    index          = RecipIndexW'(den_wide >> lead);
    recip_value    = recip(index);
    shift_full     = int'(cfg.mu_shift) + int'(lead) - int'(StepBias);
    shift_expected = StepShiftW'(shift_full > StepShiftMax ? StepShiftMax : shift_full);
  end

  assign adapt_on = cfg.en && cfg.probe && cfg.adapt;

  logic [Channels-1:0] step_right;
  logic [Channels-1:0] step_zero;

  for (genvar c = 0; c < Channels; c++) begin : g_step
    logic signed [StepProductW-1:0] product;
    logic signed [StepProductW-1:0] rounded;
    logic signed [StepProductW-1:0] expected;
    assign product = StepProductW'(tick_e_q[c]) * $signed({2'b00, recip_value});
    assign rounded = (product + StepProductW'(1 << (StepScale - 1))) >>> StepScale;
    assign expected = adapt_on && !restore_due_q[c] ? rounded : '0;
    assign step_right[c] = StepProductW'(pass_step[c]) == expected;
    assign step_zero[c] = expected == '0;
  end

  a_step :
  assert property (@(posedge clk_i) disable iff (!checks_on) pass_issue && pass_first |-> step_right == '1)
  else $error("step mantissa differs from the rule");

  a_shift :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      pass_issue && pass_first && step_zero != '1 |-> pass_shift == shift_expected)
  else $error("step shift differs from the rule");

  // HOST WINDOW
  // served_q marks a window request that has had its done, sent_q one whose bank access has
  // gone out. read_q holds the data of that access.
  logic served_q;
  logic sent_q;
  logic host_read_q;
  coef_t read_q;
  coef_t read_now;
  logic [WaitW-1:0] wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      served_q    <= 1'b0;
      sent_q      <= 1'b0;
      host_read_q <= 1'b0;
      wait_q      <= '0;
    end else begin
      served_q    <= win_req && (served_q || win_done);
      sent_q      <= win_req && !win_done && (sent_q || host_req);
      host_read_q <= host_req && !host_write;
      if (win_req && !served_q && !win_done && !busy_q && !mic_clearing) begin
        wait_q <= wait_q == '1 ? wait_q : wait_q + 1'b1;
      end else if (!win_req || win_done) begin
        wait_q <= '0;
      end
    end
    if (host_read_q) begin
      read_q <= host_rdata;
    end
  end

  assign read_now = host_read_q ? host_rdata : read_q;

  a_host_between_passes :
  assert property (@(posedge clk_i) disable iff (!checks_on) host_req |-> !pass_on_q && !pass_issue)
  else $error("host bank access during a pass");

  a_host_outside_pass :
  assert property (@(posedge clk_i) disable iff (!checks_on) host_req |-> !busy_q && !mic_fire)
  else $error("host bank access between a transfer and the done of its pass");

  a_host_requested :
  assert property (@(posedge clk_i) disable iff (!checks_on) host_req |-> win_req && !served_q && !sent_q)
  else $error("host bank access without a waiting window request, or twice for one");

  a_host_matches :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      host_req |-> host_write == win_write && host_addr == win_addr
      && (!win_write || host_wdata == win_wdata))
  else $error("host bank access differs from the window request");

  a_done_requested :
  assert property (@(posedge clk_i) disable iff (!checks_on) win_done |-> win_req && !served_q)
  else $error("win.done without a request, or twice for one");

  a_done_after_access :
  assert property (@(posedge clk_i) disable iff (!checks_on) win_done |-> sent_q || host_req)
  else $error("win.done before the bank access");

  a_read_data :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      win_done && !win_write |-> sent_q && win_rdata == read_now)
  else $error("window read data differs from the bank read");

  a_window_first :
  assert property (@(posedge clk_i) disable iff (!checks_on) win_req && !served_q |-> !mic_fire)
  else $error("microphone transfer while a window access waits");

  a_no_fire_with_request :
  assert property (@(posedge clk_i) disable iff (!checks_on) win_req |-> !mic_fire)
  else $error("microphone transfer while a window request is up");

  a_window_served :
  assert property (@(posedge clk_i) disable iff (!checks_on) wait_q <= WaitW'(ServeBound))
  else $error("window access waited more than a cycle between passes");

  // COVER
  c_restore_both :
  cover property (@(posedge clk_i) disable iff (!checks_on) pass_issue && pass_first && pass_restore == '1);
  c_restore_and_snap :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      pass_issue && pass_first && (pass_restore & pass_snap) != '0);
  c_window_at_done :
  cover property (@(posedge clk_i) disable iff (!checks_on) pass_done && win_req);
  c_shift_left :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      pass_issue && pass_first && pass_step != '0 && pass_shift < 0);

endmodule

bind lntl_afc_ctl lntl_afc_ctl_chk u_ctl_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .live_cfg     (regs.cfg),
    .restore_req  (regs.restore_req),
    .take         (regs.take),
    .cfg          (cfg.cfg),
    .mic_accept   (mic.accept),
    .mic_clearing (mic.clearing),
    .mic_fire     (mic.fire),
    .tick_valid   (tick.valid),
    .tick_e       (tick.e),
    .est_pw       (est.pw),
    .mon_diverge  (mon.diverge),
    .mon_snap     (mon.snap),
    .pass_step    (pass.step),
    .pass_shift   (pass.shift),
    .pass_restore (pass.restore),
    .pass_snap    (pass.snap),
    .pass_issue   (pass.issue),
    .pass_channel (pass.channel),
    .pass_tap     (pass.tap),
    .pass_first   (pass.first),
    .pass_last    (pass.last),
    .pass_done    (pass.done),
    .hist_rd      (hist.rd),
    .hist_tap     (hist.tap),
    .hist_clearing(hist.clearing),
    .host_req     (coef.host_req),
    .host_write   (coef.host_write),
    .host_addr    (coef.host_addr),
    .host_wdata   (coef.host_wdata),
    .host_rdata   (coef.host_rdata),
    .coef_clearing(coef.clearing),
    .win_req      (win.req),
    .win_write    (win.write),
    .win_addr     (win.addr),
    .win_wdata    (win.wdata),
    .win_done     (win.done),
    .win_rdata    (win.rdata),
    .win_busy     (win.busy),
    .win_clearing (win.clearing)
);
