// BF pass sequencer: the per-tick steps of the link units, the signal path, the mode and the output.
module lntl_bf_pass
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    lntl_bf_tick_if.pass   tick,
    lntl_bf_cfg_if.unit    cfg,
    lntl_bf_sync_if.pass   sync,
    lntl_bf_rxproc_if.pass rxproc,
    lntl_bf_agree_if.pass  agree,
    lntl_bf_jbuf_if.pass   jbuf,
    lntl_bf_txq_if.pass    txq,
    lntl_bf_win_if.pass    win,
    lntl_bf_event_if.pass  events,
    lntl_bf_lane_if.pass   lane,
    lntl_bf_hist_if.pass   hist
);

  localparam logic [TapW-1:0] LastBeamTap = TapW'(BeamTaps - 1);
  localparam logic [TapW-1:0] LastRsPair = TapW'(RsTaps / 2 - 1);
  localparam logic [TapW-1:0] LastTap = TapW'(Taps - 1);
  localparam logic [FrameTickW-1:0] LastFrameTick = FrameTickW'(FrameTicks - 1);
  localparam logic [FadeW-1:0] FadeEnd = FadeW'(FadeTicks);
  localparam int unsigned DiffW = SampleW + 1;

  typedef enum logic [2:0] {
    StepsIdle    = 3'd0,
    StepsLoop    = 3'd1,
    StepsPackets = 3'd2,
    StepsCheck   = 3'd3,
    StepsAgree   = 3'd4
  } steps_e;

  typedef enum logic [2:0] {
    IssueIdle      = 3'd0,
    IssueBeam      = 3'd1,
    IssueWaitSteps = 3'd2,
    IssueResample  = 3'd3,
    IssueWaitB     = 3'd4,
    IssueTaps      = 3'd5
  } issue_e;

  // TICK
  // The registers of a tick are sampled at its transfer.
  logic busy_q;
  logic start_q;
  logic [FrameTickW+SeqW-1:0] index_q;  // n modulo 2^21, the frame position and SEQ
  sample_t x_front_q;
  logic link_en_q;
  logic redundant_q;
  logic [DelayW-1:0] delay_q;
  logic [DeltaW-1:0] delta_q;
  logic pass_done;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      start_q     <= 1'b0;
      link_en_q   <= CfgReset.link_en;
      redundant_q <= CfgReset.redundant;
      delay_q     <= CfgReset.delay;
      delta_q     <= CfgReset.delta;
    end else begin
      start_q <= tick.tick;
      if (tick.tick) begin
        busy_q      <= 1'b1;
        link_en_q   <= cfg.cfg.link_en;
        redundant_q <= cfg.cfg.redundant;
        delay_q     <= cfg.cfg.delay;
        delta_q     <= cfg.cfg.delta;
      end else if (pass_done) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tick.tick) begin
      index_q   <= tick.index[FrameTickW+SeqW-1:0];
      x_front_q <= tick.x_front;
    end
  end

  // Admission waits for a low busy and a low waiting, so the transfer itself is kept out of busy
  // to avoid a loop through the stream unit.
  assign win.busy = busy_q;
  assign events.busy = busy_q;

  assign hist.x_write = tick.tick;
  assign hist.x_write_front = tick.x_front;
  assign hist.x_write_rear = tick.x_rear;

  // PER-TICK STEPS
  // Loop step, staged packets, silence check and agreement, each started when the one before
  // is done. A done may come in the cycle of its request.
  steps_e steps_q;
  logic steps_enter_q;
  logic steps_done_q;  // pulse, the settings and link state of the tick are ready
  logic steps_ready_q;  // level, from steps_done_q to the next transfer
  mode_e mode_q;
  logic adapt_q;
  logic [MuShiftW-1:0] mu_shift_q;
  logic [LeakShiftW-1:0] leak_shift_q;
  logic [EtaW-1:0] eta_q;
  logic link_locked_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      steps_q <= StepsIdle;
      steps_enter_q <= 1'b0;
      steps_done_q <= 1'b0;
      steps_ready_q <= 1'b0;
      mode_q <= SettingsReset.mode;
      adapt_q <= SettingsReset.adapt;
      mu_shift_q <= SettingsReset.mu_shift;
      leak_shift_q <= SettingsReset.leak_shift;
      eta_q <= SettingsReset.eta;
      link_locked_q <= 1'b0;
    end else begin
      steps_enter_q <= 1'b0;
      steps_done_q  <= 1'b0;
      if (tick.tick) begin
        steps_ready_q <= 1'b0;
      end else if (steps_done_q) begin
        steps_ready_q <= 1'b1;
      end
      unique case (steps_q)
        StepsIdle: begin
          if (tick.tick) begin
            steps_q <= StepsLoop;
            steps_enter_q <= 1'b1;
          end
        end
        StepsLoop: begin
          if (sync.step_done) begin
            steps_q <= StepsPackets;
            steps_enter_q <= 1'b1;
          end
        end
        StepsPackets: begin
          if (rxproc.done) begin
            steps_q <= StepsCheck;
            steps_enter_q <= 1'b1;
          end
        end
        StepsCheck: begin
          if (sync.check_done) begin
            steps_q <= StepsAgree;
            steps_enter_q <= 1'b1;
          end
        end
        StepsAgree: begin
          if (agree.tick_done) begin
            steps_q <= StepsIdle;
            steps_done_q <= 1'b1;
            mode_q <= agree.own.active.mode;
            adapt_q <= agree.own.active.adapt;
            mu_shift_q <= agree.own.active.mu_shift;
            leak_shift_q <= agree.own.active.leak_shift;
            eta_q <= agree.own.active.eta;
            link_locked_q <= sync.link_state == LinkLocked;
          end
        end
        default: steps_q <= StepsIdle;
      endcase
    end
  end

  assign sync.step_req = steps_q == StepsLoop && steps_enter_q;
  assign rxproc.req = steps_q == StepsPackets && steps_enter_q;
  assign sync.check_req = steps_q == StepsCheck && steps_enter_q;
  assign agree.tick_req = steps_q == StepsAgree && steps_enter_q;

  // EFFECTIVE MODE AND FADE
  // Binaural falls back to local unless the link is locked. The reserved mode is taken as local.
  mode_e effective_mode;
  mode_e fade_from_q;
  mode_e fade_to_q;
  logic [FadeW-1:0] fade_step_q;

  always_comb begin
    unique case (mode_q)
      ModeBinaural: effective_mode = link_locked_q ? ModeBinaural : ModeLocal;
      ModeBypass: effective_mode = ModeBypass;
      default: effective_mode = ModeLocal;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fade_from_q <= ModeLocal;
      fade_to_q   <= ModeLocal;
      fade_step_q <= FadeEnd;
    end else if (steps_done_q) begin
      if (effective_mode != fade_to_q) begin
        fade_from_q <= fade_to_q;
        fade_to_q   <= effective_mode;
        fade_step_q <= FadeW'(1);
      end else if (fade_step_q != FadeEnd) begin
        fade_step_q <= fade_step_q + 1'b1;
      end
    end
  end

  assign events.effective_mode = fade_to_q;
  assign events.fading = fade_step_q != FadeEnd;

  // LANE ISSUE
  // Beam taps from the cycle after the transfer, then the resampler pairs once the per-tick
  // steps are done, then the adaptive taps once b[n] is known.
  issue_e issue_q;
  logic [TapW-1:0] count_q;
  logic b_ready_q;
  logic issue_mac;
  logic issue_resample;
  logic issue_tap;
  logic issue_last;

  assign issue_resample = issue_q == IssueResample;
  assign issue_mac = issue_q == IssueBeam || issue_resample;
  assign issue_tap = issue_q == IssueTaps;

  always_comb begin
    unique case (issue_q)
      IssueBeam: issue_last = count_q == LastBeamTap;
      IssueResample: issue_last = count_q == LastRsPair;
      IssueTaps: issue_last = count_q == LastTap;
      default: issue_last = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issue_q <= IssueIdle;
      count_q <= '0;
    end else if (tick.tick) begin
      issue_q <= IssueBeam;
      count_q <= '0;
    end else begin
      unique case (issue_q)
        IssueBeam: begin
          count_q <= count_q + 1'b1;
          if (issue_last) begin
            issue_q <= IssueWaitSteps;
            count_q <= '0;
          end
        end
        IssueWaitSteps: begin
          if (steps_ready_q || steps_done_q) begin
            issue_q <= IssueResample;
          end
        end
        IssueResample: begin
          count_q <= count_q + 1'b1;
          if (issue_last) begin
            issue_q <= IssueWaitB;
            count_q <= '0;
          end
        end
        IssueWaitB: begin
          if (b_ready_q) begin
            issue_q <= IssueTaps;
          end
        end
        IssueTaps: begin
          count_q <= count_q + 1'b1;
          if (issue_last) begin
            issue_q <= IssueIdle;
            count_q <= '0;
          end
        end
        default: issue_q <= IssueIdle;
      endcase
    end
  end

  assign lane.mac_issue = issue_mac;
  assign lane.mac_resample = issue_resample;
  assign lane.tap_issue = issue_tap;
  assign lane.index = count_q;
  assign lane.first = (issue_mac || issue_tap) && count_q == '0;
  assign lane.last = issue_last;

  assign hist.x_read = issue_q == IssueBeam;
  assign hist.x_tap = count_q[BeamTapW-1:0];
  assign hist.b_read = issue_tap;
  assign hist.b_tap = count_q;

  // RESAMPLER READS
  // Pair j reads the slots W + 2j and W + 2j + 1, with W = I - 3.
  logic resample_data_q;
  logic all_valid_q;

  assign jbuf.read = issue_resample;
  assign jbuf.read_slot = slot_t'(sync.rho_int) - slot_t'(RsLead) + slot_t'({count_q, 1'b0});
  assign lane.rs_phase = sync.rho_phase;
  assign lane.rs_data = jbuf.read_data;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      resample_data_q <= 1'b0;
      all_valid_q <= 1'b0;
    end else begin
      resample_data_q <= issue_resample;
      if (issue_resample && count_q == '0) begin
        all_valid_q <= 1'b1;
      end else if (resample_data_q) begin
        all_valid_q <= all_valid_q && (&jbuf.read_valid);
      end
    end
  end

  // DELAY STORE
  // y_d[n] and x_d[n] are read in the cycle after the transfer, y[n] and x_f[n] are written
  // once the beam sum is done.
  logic store_data_q;
  sample_t y_delayed_q;
  sample_t x_delayed_q;

  assign hist.store_read  = start_q;
  assign hist.store_delay = delay_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      store_data_q <= 1'b0;
    end else begin
      store_data_q <= start_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (store_data_q) begin
      y_delayed_q <= hist.store_y;
      x_delayed_q <= hist.store_x;
    end
  end

  // FIXED BEAM
  logic beam_done;
  logic y_ready_q;
  sample_t y_q;

  assign beam_done = lane.mac_done && !lane.mac_done_resample;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      y_ready_q <= 1'b0;
    end else begin
      y_ready_q <= beam_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beam_done) begin
      y_q <= lane.mac_result;
    end
  end

  assign hist.store_write = y_ready_q;
  assign hist.store_write_y = y_q;
  assign hist.store_write_x = x_front_q;

  assign txq.sample_valid = y_ready_q;
  assign txq.sample_pos = index_q[FrameTickW-1:0];
  assign txq.sample = y_q;

  // B
  // b[n] = sat16(y_d[n] - v[n]) when v[n] is valid, else zero with the valid flag clear.
  logic v_done;
  logic v_valid;
  logic signed [DiffW-1:0] b_diff;
  logic b_high;
  logic b_low;
  sample_t b_q;
  logic b_valid_q;
  logic concealed_q;

  assign v_done  = lane.mac_done && lane.mac_done_resample;
  assign v_valid = link_locked_q && all_valid_q;
  assign b_diff  = DiffW'(y_delayed_q) - DiffW'(lane.mac_result);
  assign b_high  = b_diff > DiffW'(2 ** (SampleW - 1) - 1);
  assign b_low   = b_diff < -DiffW'(2 ** (SampleW - 1));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_ready_q   <= 1'b0;
      concealed_q <= 1'b0;
    end else begin
      b_ready_q   <= v_done;
      concealed_q <= v_done && link_locked_q && !all_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v_done) begin
      b_valid_q <= v_valid;
      if (!v_valid) begin
        b_q <= '0;
      end else if (b_high) begin
        b_q <= {1'b0, {(SampleW - 1) {1'b1}}};
      end else if (b_low) begin
        b_q <= {1'b1, {(SampleW - 1) {1'b0}}};
      end else begin
        b_q <= b_diff[SampleW-1:0];
      end
    end
  end

  assign events.concealed = concealed_q;

  // B HISTORY WRITE
  // b[n] replaces b[n-64] in the cycle after the last tap read it.
  logic b_write_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_write_q <= 1'b0;
    end else begin
      b_write_q <= issue_tap && issue_last;
    end
  end

  assign hist.b_write = b_write_q;
  assign hist.b_write_valid = b_valid_q;
  assign hist.b_write_data = b_q;

  // STEP
  step_t step;
  step_shift_t step_shift;
  logic [LeakShiftW-1:0] step_leak_shift;
  logic step_allow;

  // The leak belongs to the step, so it takes LEAK_SHIFT of the tick that formed the step.
  assign lane.step = step;
  assign lane.shift = step_shift;
  assign lane.leak_shift = step_leak_shift;
  assign lane.b_new = b_q;
  assign lane.y_delayed = y_delayed_q;

  assign step_allow = adapt_q && fade_to_q == ModeBinaural && hist.b_invalid == '0;

  lntl_bf_pass_step u_step (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .power_start_i   (b_ready_q),
      .b_new_i         (b_q),
      .b_old_i         (hist.b_oldest),
      .delta_i         (delta_q),
      .mantissa_start_i(lane.z_done),
      .z_i             (lane.z),
      .mu_shift_i      (mu_shift_q),
      .leak_shift_i    (leak_shift_q),
      .allow_i         (step_allow),
      .step_o          (step),
      .shift_o         (step_shift),
      .leak_shift_o    (step_leak_shift)
  );

  // OUTPUT
  logic out_push;
  logic out_sat;

  lntl_bf_pass_out u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (lane.z_done),
      .z_i        (lane.z),
      .y_delayed_i(y_delayed_q),
      .x_delayed_i(x_delayed_q),
      .eta_i      (eta_q),
      .to_mode_i  (fade_to_q),
      .from_mode_i(fade_from_q),
      .fade_step_i(fade_step_q),
      .push_o     (out_push),
      .sample_o   (tick.out_sample),
      .sat_o      (out_sat)
  );

  assign tick.out_push = out_push;

  // SATURATION
  // A tick counts once when y, a valid v, b, z or o saturated.
  logic sat_any_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || tick.tick) begin
      sat_any_q <= 1'b0;
    end else if ((beam_done && lane.mac_sat) || (v_done && v_valid && (lane.mac_sat || b_high ||
                                                                       b_low)) ||
                 (lane.z_done && lane.z_sat)) begin
      sat_any_q <= 1'b1;
    end
  end

  assign events.sat_update = lane.update_sat;
  assign events.sat_output = pass_done && (sat_any_q || out_sat);

  // END OF PASS
  // The step of the next pass is formed three cycles before the output, so the pass ends with
  // the push.
  assign pass_done = out_push;
  assign tick.pass_done = pass_done;

  assign txq.queue = pass_done && link_en_q && index_q[FrameTickW-1:0] == LastFrameTick;
  assign txq.queue_seq = index_q[FrameTickW+SeqW-1:FrameTickW];
  assign txq.queue_redundant = redundant_q;

endmodule
