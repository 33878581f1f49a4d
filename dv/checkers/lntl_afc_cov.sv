// Cover points of the AFC test plan, bound into the top level.
module lntl_afc_cov
  import lntl_afc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // PORTS
    input logic mic_tvalid,
    input logic err_tready,
    input logic rcv_tready,
    input logic psel,
    input logic pwrite,
    input logic pslverr,

    // STREAM UNIT
    input logic                                mic_fire,
    input logic                                prefill,
    input logic                                fwd_take,
    input logic                                fwd_underrun,
    input logic [Channels-1:0]                 e_clip,
    input logic [Channels-1:0][SampleW+1:0]    e_wide,
    input logic                                u_clip,
    input logic [SampleW+1:0]                  u_wide,
    input logic [$clog2(OutDepth+1)-1:0]       err_count,
    input logic [$clog2(OutDepth+1)-1:0]       rcv_count,

    // SETTINGS
    input cfg_t live_cfg,
    input cfg_t cfg,

    // CONTROL AND HOST WINDOW
    input logic busy,
    input logic pass_first,
    input logic pass_done,
    input logic win_req,
    input logic win_write,
    input logic serve,

    // LANE
    input logic  sat_stage,
    input logic  sum_high,
    input logic  sum_low,
    input logic  write_stage,
    input coef_t coef_new,

    // MONITOR
    input logic                compare_valid,
    input logic                interval_end,
    input logic [Channels-1:0] diverge,

    // REGISTERS
    input logic mapped,
    input logic writable
);

  localparam coef_t FilterCarry = 32'h7FFF_E000;  // smallest coefficient that rounds to +2.0

  // The state before the first reset is random, so covers start there. The flag alone is given a
  // start value, because it must not come up set.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic checks_on;
  logic in_reset_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end
    in_reset_q <= !rst_ni;
  end

  assign checks_on = rst_ni && reset_seen_q;

  // TICK HISTORY
  // A tick is offered in a burst when TVALID stayed high from the previous transfer on, so that
  // only the block held it.
  logic ticked_q;
  logic offered_q;
  logic left_prefill_q;
  logic running_take_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ticked_q <= 1'b0;
      offered_q <= 1'b0;
      left_prefill_q <= 1'b0;
      running_take_q <= 1'b0;
    end else if (mic_fire) begin
      ticked_q <= 1'b1;
      offered_q <= 1'b1;
      left_prefill_q <= prefill && fwd_take;
      running_take_q <= !prefill && fwd_take;
    end else if (!mic_tvalid) begin
      offered_q <= 1'b0;
    end
  end

  // BULK DELAY
  c_delay_min :
  cover property (@(posedge clk_i) disable iff (!checks_on) pass_first && cfg.delay == DelayW'(DelayMin));

  c_delay_max :
  cover property (@(posedge clk_i) disable iff (!checks_on) pass_first && cfg.delay == DelayW'(DelayMax));

  // UNDERRUNS
  c_underrun_after_prefill :
  cover property (@(posedge clk_i) disable iff (!checks_on) mic_fire && fwd_underrun && left_prefill_q);

  c_underrun_in_burst :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      mic_fire && fwd_underrun && offered_q && running_take_q);

  // DIVERGENCE AND SNAPSHOTS
  c_diverge_both :
  cover property (@(posedge clk_i) disable iff (!checks_on) &diverge);

  c_snapshot_at_divergence :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      compare_valid && interval_end && cfg.en && cfg.adapt && |diverge);

  // HOST WINDOW AT THE EDGES OF A PASS
  logic pass_done_q;

  always_ff @(posedge clk_i) begin
    pass_done_q <= rst_ni && pass_done;
  end

  c_window_write_at_pass_end :
  cover property (@(posedge clk_i) disable iff (!checks_on) pass_done && win_req && win_write);

  c_window_read_after_pass :
  cover property (@(posedge clk_i) disable iff (!checks_on) pass_done_q && serve && !win_write);

  // MODE CHANGES
  // The tick takes the live settings, so a change shows against the ones of the previous tick.
  logic mid_stream;

  assign mid_stream = mic_fire && ticked_q;

  c_en_rise :
  cover property (@(posedge clk_i) disable iff (!checks_on) mid_stream && live_cfg.en && !cfg.en);

  c_en_fall :
  cover property (@(posedge clk_i) disable iff (!checks_on) mid_stream && !live_cfg.en && cfg.en);

  c_probe_rise :
  cover property (@(posedge clk_i) disable iff (!checks_on) mid_stream && live_cfg.probe && !cfg.probe);

  c_probe_fall :
  cover property (@(posedge clk_i) disable iff (!checks_on) mid_stream && !live_cfg.probe && cfg.probe);

  c_adapt_rise :
  cover property (@(posedge clk_i) disable iff (!checks_on) mid_stream && live_cfg.adapt && !cfg.adapt);

  c_adapt_fall :
  cover property (@(posedge clk_i) disable iff (!checks_on) mid_stream && !live_cfg.adapt && cfg.adapt);

  // BACKPRESSURE
  c_outputs_stalled :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      err_count == OutDepth && rcv_count == OutDepth && !err_tready && !rcv_tready && mic_tvalid);

  // SATURATION
  c_sat_e_high :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      mic_fire && (e_clip[0] && !e_wide[0][SampleW+1] || e_clip[1] && !e_wide[1][SampleW+1]));

  c_sat_e_low :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      mic_fire && (e_clip[0] && e_wide[0][SampleW+1] || e_clip[1] && e_wide[1][SampleW+1]));

  c_sat_u_high :
  cover property (@(posedge clk_i) disable iff (!checks_on) mic_fire && u_clip && !u_wide[SampleW+1]);

  c_sat_u_low :
  cover property (@(posedge clk_i) disable iff (!checks_on) mic_fire && u_clip && u_wide[SampleW+1]);

  c_sat_coef_high :
  cover property (@(posedge clk_i) disable iff (!checks_on) sat_stage && sum_high);

  c_sat_coef_low :
  cover property (@(posedge clk_i) disable iff (!checks_on) sat_stage && sum_low);

  c_filter_coef_carry :
  cover property (@(posedge clk_i) disable iff (!checks_on) write_stage && coef_new == FilterCarry);

  c_delta_zero :
  cover property (@(posedge clk_i) disable iff (!checks_on) pass_first && cfg.delta == '0);

  // RESET
  // The registers still hold their state in the first cycle of reset.
  c_reset_in_pass :
  cover property (@(posedge clk_i) reset_seen_q && !in_reset_q && !rst_ni && busy);

  c_apb_after_reset :
  cover property (@(posedge clk_i) disable iff (!checks_on) in_reset_q && psel);

  // REGISTER ERRORS
  c_pslverr_unmapped :
  cover property (@(posedge clk_i) disable iff (!checks_on) pslverr && !mapped);

  c_pslverr_read_only :
  cover property (@(posedge clk_i) disable iff (!checks_on) pslverr && pwrite && mapped && !writable);

endmodule

bind lntl_afc lntl_afc_cov u_afc_cov (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .mic_tvalid   (s_axis_mic_tvalid),
    .err_tready   (m_axis_err_tready),
    .rcv_tready   (m_axis_rcv_tready),
    .psel         (s_apb_psel),
    .pwrite       (s_apb_pwrite),
    .pslverr      (s_apb_pslverr),
    .mic_fire     (mic.fire),
    .prefill      (u_io.prefill_q),
    .fwd_take     (u_io.fwd_take),
    .fwd_underrun (u_io.fwd_underrun),
    .e_clip       (u_io.e_clip),
    .e_wide       (u_io.e_wide),
    .u_clip       (u_io.u_clip),
    .u_wide       (u_io.u_wide),
    .err_count    (u_io.err_count),
    .rcv_count    (u_io.rcv_count),
    .live_cfg     (regs.cfg),
    .cfg          (cfg.cfg),
    .busy         (win.busy),
    .pass_first   (pass.first),
    .pass_done    (pass.done),
    .win_req      (win.req),
    .win_write    (win.write),
    .serve        (u_ctl.serve),
    .sat_stage    (u_lane.valid_q[7]),
    .sum_high     (u_lane.sum_high),
    .sum_low      (u_lane.sum_low),
    .write_stage  (u_lane.valid_q[8]),
    .coef_new     (u_lane.coef_new_q),
    .compare_valid(u_mon.compare_valid_q),
    .interval_end (u_mon.interval_end),
    .diverge      (u_mon.diverge),
    .mapped       (u_csr.mapped),
    .writable     (u_csr.writable)
);
