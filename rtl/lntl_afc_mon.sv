// AFC monitor: power averages, divergence detection and snapshot decisions per channel.
module lntl_afc_mon
  import lntl_afc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    lntl_afc_tick_if.user tick,
    lntl_afc_cfg_if.user  cfg,
    lntl_afc_mon_if.mon   mon
);

  localparam int unsigned CompareW = AvgW + 2 ** DivShiftW - 1;  // Py scaled by 2^DIV_SHIFT
  localparam int unsigned CompareLowW = CompareW / 2;
  localparam int unsigned IntervalW = SnapIntervalW;
  localparam logic [IntervalW-1:0] IntervalMax = '1;

  // AVERAGES
  avg_t [Channels-1:0] py;
  avg_t [Channels-1:0] pe;
  logic [Channels-1:0] py_done;
  logic [Channels-1:0] pe_done;
  logic [Channels-1:0] diverge;
  logic averages_done;

  for (genvar c = 0; c < Channels; c++) begin : g_channel
    lntl_afc_mon_power u_py (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .start_i    (tick.valid),
        .x_i        (tick.y[c]),
        .shift_i    (cfg.cfg.pow_shift),
        .set_i      (1'b0),
        .set_value_i('0),
        .average_o  (py[c]),
        .done_o     (py_done[c])
    );

    // divergence sets Pe to Py
    lntl_afc_mon_power u_pe (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .start_i    (tick.valid),
        .x_i        (tick.e[c]),
        .shift_i    (cfg.cfg.pow_shift),
        .set_i      (diverge[c]),
        .set_value_i(py[c]),
        .average_o  (pe[c]),
        .done_o     (pe_done[c])
    );
  end

  assign averages_done = &{py_done, pe_done};
  assign mon.py = py;
  assign mon.pe = pe;

  // COMPARISONS
  // Pe > Py 2^DIV_SHIFT is up to 38 bits wide, so its halves are compared apart and joined in
  // the next stage.
  logic compare_valid_q;
  logic [Channels-1:0] high_greater_q;
  logic [Channels-1:0] high_equal_q;
  logic [Channels-1:0] low_greater_q;
  logic [Channels-1:0] above_floor_q;
  logic [Channels-1:0] pe_within_q;  // Pe <= Py

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
    end else begin
      compare_valid_q <= averages_done;
    end
  end

  logic [CompareW-1:0] pe_wide  [Channels];
  logic [CompareW-1:0] py_scaled[Channels];

  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      pe_wide[c]   = CompareW'(pe[c]);
      py_scaled[c] = CompareW'(py[c]) << cfg.cfg.div_shift;
    end
  end

  always_ff @(posedge clk_i) begin
    if (averages_done) begin
      for (int c = 0; c < Channels; c++) begin
        high_greater_q[c] <= pe_wide[c][CompareW-1:CompareLowW] >
            py_scaled[c][CompareW-1:CompareLowW];
        high_equal_q[c] <= pe_wide[c][CompareW-1:CompareLowW] ==
            py_scaled[c][CompareW-1:CompareLowW];
        low_greater_q[c] <= pe_wide[c][CompareLowW-1:0] > py_scaled[c][CompareLowW-1:0];
        above_floor_q[c] <= py[c] > cfg.cfg.div_floor;
        pe_within_q[c] <= pe[c] <= py[c];
      end
    end
  end

  // DIVERGENCE
  logic [Channels-1:0] condition;
  logic [DivHoldW-1:0] hold_limit;
  logic [DivHoldW-1:0] hold_q[Channels];
  logic [DivHoldW-1:0] hold_next[Channels];

  assign condition  = (high_greater_q | (high_equal_q & low_greater_q)) & above_floor_q;
  assign hold_limit = (cfg.cfg.div_hold == '0) ? DivHoldW'(1) : cfg.cfg.div_hold;

  // A hold count stays below the limit it was last compared with, so the increment cannot wrap.
  always_comb begin
    for (int c = 0; c < Channels; c++) begin
      hold_next[c] = hold_q[c] + 1'b1;
      diverge[c]   = compare_valid_q && condition[c] && hold_next[c] >= hold_limit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int c = 0; c < Channels; c++) begin
        hold_q[c] <= '0;
      end
    end else if (compare_valid_q) begin
      for (int c = 0; c < Channels; c++) begin
        hold_q[c] <= (condition[c] && !diverge[c]) ? hold_next[c] : '0;
      end
    end
  end

  // SNAPSHOT INTERVALS
  // A diverged channel is not clean, so Pe <= Py from before the divergence rule decides.
  logic [IntervalW-1:0] interval_q;
  logic [IntervalW-1:0] interval_next;
  logic interval_end;
  logic [Channels-1:0] clean_q;
  logic [Channels-1:0] clean;
  logic [Channels-1:0] snap;

  assign interval_next = (interval_q == IntervalMax) ? interval_q : interval_q + 1'b1;
  assign interval_end = cfg.cfg.snap_interval != '0 && interval_next >= cfg.cfg.snap_interval;
  assign clean = clean_q & ~condition;
  assign snap = (compare_valid_q && interval_end && cfg.cfg.en && cfg.cfg.adapt) ?
      (clean & pe_within_q) : '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      interval_q <= '0;
      clean_q <= '1;
    end else if (compare_valid_q) begin
      interval_q <= interval_end ? '0 : interval_next;
      clean_q <= interval_end ? '1 : clean;
    end
  end

  // DECISIONS
  logic [Channels-1:0] diverge_q;
  logic [Channels-1:0] snap_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      diverge_q <= '0;
      snap_q <= '0;
    end else begin
      diverge_q <= diverge;
      snap_q <= snap;
    end
  end

  assign mon.diverge = diverge_q;
  assign mon.snap = snap_q;

endmodule
