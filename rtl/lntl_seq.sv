// Frame sequencer: dispatch, the layer microprogram, the deadline watchdog, abort and bypass.
module lntl_seq
  import lntl_pkg::*;
  import lntl_ctl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    lntl_frame_if.sink    frame,
    lntl_post_if.source   post_ctl,
    lntl_maccmd_if.source mac_cmd,
    lntl_wcmd_if.source   wgt_cmd,
    lntl_kvcmd_if.source  kv_cmd,
    lntl_wctl_if.seq      wgt_ctl,

    lntl_abort_if.ctl abort_mac,
    lntl_abort_if.ctl abort_smax,
    lntl_abort_if.ctl abort_kv,
    lntl_abort_if.ctl abort_wmem,

    input logic mac_active_i,

    lntl_reg_if.seq      regs,
    lntl_event_if.source events
);

  typedef enum logic [1:0] {
    SeqIdle,
    SeqRun,
    SeqAbort,
    SeqDrain
  } seq_state_e;

  localparam logic [1:0] LastLayer = 2'(Layers - 1);
  localparam logic [DeadlineW-1:0] ElapsedMax = '1;

  seq_state_e state_q;
  pc_t pc_q;
  pc_t pc_next;
  pc_t fetch_pc;
  step_t step_q;
  step_t fetched;
  logic [1:0] layer_q;
  wgt_line_t layer_base_q;

  logic network_q;  // the frame runs the network
  logic aborted_q;
  logic begun_q;  // KvBegin accepted
  logic ue_seen_q;
  logic deadline_cause_q;
  post_done_t ready_q;  // vectors complete in this frame
  post_done_t clear;
  seq_t seq_q;
  logic flush_q;

  logic [FadeW-1:0] fade_count_q;  // network frames since bypass
  logic [FadeW-1:0] fade_q;  // this frame's fade-in index
  logic bypass_q;
  logic bypass_pending_q;  // scrubber found an uncorrectable word
  logic load_pending_q;
  logic load_active_q;
  logic [DeadlineW-1:0] elapsed_q;
  logic [DeadlineW-1:0] deadline_q;  // sampled at dispatch

  logic running;
  logic watching;
  logic expired;
  logic abort_now;
  logic wait_ok;
  logic issue;
  logic offering;
  logic step_fire;
  logic end_fire;
  logic dispatch;
  logic network_next;
  logic load_start;
  logic all_idle;

  // PROGRAM FETCH
  always_comb begin
    if (pc_q == PcBegin) begin
      pc_next = (network_q && !aborted_q) ? PcNetwork : PcFallback;
    end else if (step_q.layer_end && layer_q != LastLayer) begin
      pc_next = PcLayer;
    end else begin
      pc_next = pc_q + 1'b1;
    end
  end

  always_comb begin
    unique case (state_q)
      SeqIdle:  fetch_pc = PcBegin;
      SeqDrain: fetch_pc = begun_q ? PcFallback : PcBegin;
      default:  fetch_pc = pc_next;
    endcase
  end

  lntl_seq_prog u_prog (
      .pc_i  (fetch_pc),
      .step_o(fetched)
  );

  // STEP ISSUE
  always_comb begin
    unique case (step_q.wait_on)
      WaitX: wait_ok = ready_q.x;
      WaitH: wait_ok = ready_q.h;
      WaitQ: wait_ok = ready_q.q;
      WaitKv: wait_ok = ready_q.k && ready_q.v;
      WaitO: wait_ok = ready_q.o;
      WaitU: wait_ok = ready_q.u;
      WaitZ: wait_ok = ready_q.z;
      WaitKvwr: wait_ok = ready_q.kvwr;
      WaitMask: wait_ok = ready_q.mask;
      default: wait_ok = 1'b1;
    endcase
  end

  // An offer stays up through the abort cycle and drops after it, so that a receiver
  // only sees a command withdrawn once it has seen the abort. The KV cache does not
  // gate its ready with the abort, so its offer drops in the abort cycle itself.
  assign running = state_q == SeqRun;
  assign issue = running && wait_ok;
  assign offering = (running || state_q == SeqAbort) && wait_ok;

  assign wgt_cmd.valid = offering && step_q.unit == StepWgt;
  assign wgt_cmd.cmd.line = step_q.line + (step_q.in_layer ? layer_base_q : '0);
  assign wgt_cmd.cmd.count = step_q.count;
  assign wgt_cmd.cmd.dest = step_q.wdest;

  assign mac_cmd.valid = offering && step_q.unit == StepMac;
  assign mac_cmd.cmd = step_q.mac;

  assign post_ctl.cmd_valid = offering && step_q.unit == StepPost;
  always_comb begin
    post_ctl.cmd = step_q.post;
    post_ctl.cmd.layer = layer_q;
    post_ctl.cmd.fade = fade_q;
  end

  assign kv_cmd.valid = issue && (step_q.unit == StepKvBegin || step_q.unit == StepKvPass ||
                                  (step_q.unit == StepEnd && begun_q));
  always_comb begin
    kv_cmd.cmd.seq   = seq_q;
    kv_cmd.cmd.flush = flush_q;
    kv_cmd.cmd.layer = layer_q;
    unique case (step_q.unit)
      StepKvBegin: kv_cmd.cmd.op = KvBegin;
      StepKvPass: kv_cmd.cmd.op = KvPass;
      default: kv_cmd.cmd.op = (network_q && !aborted_q) ? KvCommit : KvSkip;
    endcase
  end

  always_comb begin
    unique case (step_q.unit)
      StepWgt:  step_fire = issue && wgt_cmd.ready;
      StepMac:  step_fire = issue && mac_cmd.ready;
      StepPost: step_fire = issue && post_ctl.cmd_ready;
      StepEnd:  step_fire = issue && (!begun_q || kv_cmd.ready);
      default:  step_fire = issue && kv_cmd.ready;
    endcase
  end

  assign end_fire = step_fire && step_q.unit == StepEnd;

  // Each producer clears the flag of the vector it rewrites when it is issued.
  always_comb begin
    clear = '0;
    if (step_fire && step_q.unit == StepPost) begin
      unique case (step_q.post.op)
        PostDest: begin
          unique case (step_q.post.dest)
            DestXSet, DestXAdd: clear.x = 1'b1;
            DestQ: clear.q = 1'b1;
            DestK: clear.k = 1'b1;
            DestV: clear.v = 1'b1;
            DestU: clear.u = 1'b1;
            default: clear.z = 1'b1;
          endcase
        end
        PostNorm: clear.h = 1'b1;
        PostKvwr: clear.kvwr = 1'b1;
        PostMask: clear.mask = 1'b1;
        default:  clear = '0;
      endcase
    end
    if (step_fire && step_q.unit == StepKvPass) begin
      clear.o = 1'b1;
    end
  end

  // DISPATCH AND LOAD START
  assign frame.ready = state_q == SeqIdle && post_ctl.slot_free && !load_pending_q;
  assign dispatch = frame.valid && frame.ready;
  assign network_next = !bypass_q && !bypass_pending_q && wgt_ctl.weights_valid;
  assign load_start = state_q == SeqIdle && load_pending_q;

  assign post_ctl.reserve = dispatch;
  assign post_ctl.seq = frame.desc.seq;
  assign post_ctl.handoff = end_fire;
  assign wgt_ctl.load_start = load_start;

  // WATCHDOG
  // A commit in the expiry cycle wins, so the frame ends normally.
  assign watching = running && network_q && !aborted_q;
  assign expired = elapsed_q >= deadline_q;
  assign abort_now = watching && (expired || ue_seen_q || wgt_ctl.stream_ue) && !end_fire;

  assign all_idle = abort_mac.idle && abort_smax.idle && abort_kv.idle && !kv_cmd.busy &&
      abort_wmem.idle && post_ctl.idle;

  assign abort_mac.abort = state_q == SeqAbort;
  assign abort_smax.abort = state_q == SeqAbort;
  assign abort_kv.abort = state_q == SeqAbort;
  assign abort_wmem.abort = state_q == SeqAbort;
  assign post_ctl.frame_abort = state_q == SeqAbort;

  // FRAME STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= SeqIdle;
      pc_q <= PcBegin;
      step_q <= '0;
      layer_q <= '0;
      layer_base_q <= '0;
      network_q <= 1'b0;
      aborted_q <= 1'b0;
      begun_q <= 1'b0;
      ue_seen_q <= 1'b0;
      deadline_cause_q <= 1'b0;
      ready_q <= '0;
      seq_q <= '0;
      flush_q <= 1'b0;
      fade_q <= '0;
      elapsed_q <= '0;
      deadline_q <= '0;
    end else begin
      if (state_q != SeqIdle && elapsed_q != ElapsedMax) begin
        elapsed_q <= elapsed_q + 1'b1;
      end
      if (step_fire && step_q.unit == StepKvBegin) begin
        begun_q <= 1'b1;
      end
      if (watching && wgt_ctl.stream_ue) begin
        ue_seen_q <= 1'b1;
      end
      ready_q <= (ready_q & ~clear) | post_ctl.done;

      unique case (state_q)
        SeqIdle: begin
          if (dispatch) begin
            state_q <= SeqRun;
            pc_q <= PcBegin;
            step_q <= fetched;
            layer_q <= '0;
            layer_base_q <= wgt_line_t'(LayerBase);
            network_q <= network_next;
            aborted_q <= 1'b0;
            begun_q <= 1'b0;
            ue_seen_q <= 1'b0;
            ready_q <= '0;
            seq_q <= frame.desc.seq;
            flush_q <= frame.desc.flush;
            fade_q <= (fade_count_q >= FadeFull) ? FadeFull : fade_count_q + 1'b1;
            elapsed_q <= DeadlineW'(1);
            deadline_q <= regs.deadline;
          end
        end
        SeqRun: begin
          if (abort_now) begin
            state_q <= SeqAbort;
            deadline_cause_q <= expired;
          end else if (end_fire) begin
            state_q <= SeqIdle;
          end else if (step_fire) begin
            pc_q   <= pc_next;
            step_q <= fetched;
            if (step_q.layer_end && layer_q != LastLayer) begin
              layer_q <= layer_q + 1'b1;
              layer_base_q <= layer_base_q + wgt_line_t'(LayerLines);
            end
          end
        end
        SeqAbort: begin
          state_q <= SeqDrain;
          ready_q <= '0;
        end
        default: begin
          ready_q <= '0;
          // A begin that the KV cache had not taken yet is issued now, so the frame
          // still ages the pages and applies its flush.
          if (all_idle) begin
            state_q <= SeqRun;
            pc_q <= fetch_pc;
            step_q <= fetched;
            aborted_q <= 1'b1;
          end
        end
      endcase
    end
  end

  // BYPASS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bypass_q <= 1'b1;
      bypass_pending_q <= 1'b0;
      load_pending_q <= 1'b0;
      load_active_q <= 1'b0;
      fade_count_q <= '0;
    end else begin
      if (load_start) begin
        bypass_q <= 1'b1;
      end else if (state_q == SeqAbort) begin
        bypass_q <= 1'b1;
      end else if (dispatch && bypass_pending_q) begin
        bypass_q <= 1'b1;
      end else if (wgt_ctl.load_done) begin
        bypass_q <= !wgt_ctl.load_ok;
      end

      // A word reported while a load runs belongs to the image being replaced.
      if (load_start) begin
        bypass_pending_q <= 1'b0;
      end else if (!load_active_q && (wgt_ctl.scrub_ue || (wgt_ctl.stream_ue && !watching))) begin
        bypass_pending_q <= 1'b1;
      end else if (dispatch) begin
        bypass_pending_q <= 1'b0;
      end

      // A request while a load is pending or running is ignored.
      if (load_start) begin
        load_pending_q <= 1'b0;
      end else if (regs.load_req && !load_active_q) begin
        load_pending_q <= 1'b1;
      end
      if (load_start) begin
        load_active_q <= 1'b1;
      end else if (wgt_ctl.load_done) begin
        load_active_q <= 1'b0;
      end

      if (bypass_q) begin
        fade_count_q <= '0;
      end else if (end_fire && network_q && !aborted_q) begin
        fade_count_q <= fade_q;
      end
    end
  end

  // PERFORMANCE COUNTERS
  logic phase_q;
  logic frame_done_q;
  logic frame_fallback_q;
  logic [DeadlineW-1:0] lat_last_q;
  logic [DeadlineW-1:0] lat_worst_q;
  logic mac_active_q;
  logic [31:0] mac_busy_q;
  logic [31:0] phase_cycles_q;
  logic [31:0] frames_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      phase_q <= 1'b0;
      frame_done_q <= 1'b0;
      frame_fallback_q <= 1'b0;
      lat_last_q <= '0;
      lat_worst_q <= '0;
      mac_active_q <= 1'b0;
      mac_busy_q <= '0;
      phase_cycles_q <= '0;
      frames_q <= '0;
    end else begin
      if (dispatch) begin
        phase_q <= network_next;
      end else if (post_ctl.done.z || state_q == SeqAbort) begin
        phase_q <= 1'b0;
      end
      phase_cycles_q <= phase_cycles_q + 32'(phase_q);
      // The MAC busy bit is counted a cycle late to keep the reset gating of the
      // handshake out of the add. The count over a frame is unchanged.
      mac_active_q <= mac_active_i;
      mac_busy_q <= mac_busy_q + 32'(mac_active_q);

      frame_done_q <= end_fire;
      if (end_fire) begin
        frame_fallback_q <= !network_q || aborted_q;
        lat_last_q <= elapsed_q;
        if (elapsed_q > lat_worst_q) begin
          lat_worst_q <= elapsed_q;
        end
        frames_q <= frames_q + 1'b1;
      end
    end
  end

  assign regs.bypass = bypass_q;
  assign regs.frame_busy = state_q != SeqIdle;
  assign regs.frame_done = frame_done_q;
  assign regs.frame_fallback = frame_fallback_q;
  assign regs.lat_last = lat_last_q;
  assign regs.lat_worst = lat_worst_q;
  assign regs.mac_busy_cycles = mac_busy_q;
  assign regs.phase_cycles = phase_cycles_q;
  assign regs.frames = frames_q;
  assign regs.frame_seq = seq_q;

  // DEADLINE EVENT
  // One record is held until the log takes it, and a later one is dropped while it waits.
  logic log_valid_q;
  err_rec_t log_rec_q;
  logic deadline_event;

  assign deadline_event = state_q == SeqAbort && deadline_cause_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      log_valid_q <= 1'b0;
      log_rec_q   <= '0;
    end else begin
      if (log_valid_q && events.log_ready) begin
        log_valid_q <= 1'b0;
      end
      if (deadline_event && !(log_valid_q && !events.log_ready)) begin
        log_valid_q <= 1'b1;
        log_rec_q.kind <= EvDeadline;
        log_rec_q.layer <= layer_q;
        log_rec_q.where <= 13'(pc_q);
        log_rec_q.word <= '0;
        log_rec_q.seq <= seq_q;
      end
    end
  end

  always_comb begin
    events.inc = '0;
    events.inc[EvDeadline] = deadline_event;
  end
  assign events.log_drop  = LogDropW'(deadline_event && log_valid_q && !events.log_ready);
  assign events.log_valid = log_valid_q;
  assign events.log_rec   = log_rec_q;

endmodule
