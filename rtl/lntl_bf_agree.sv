// BF settings agreement: active and pending settings, epochs, adoption, proposals and apply points.
module lntl_bf_agree
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    lntl_bf_tick_if.observer tick,
    lntl_bf_cfg_if.unit      cfg,
    lntl_bf_sync_if.observer sync,
    lntl_bf_adopt_if.agree   adopt,
    lntl_bf_agree_if.agree   agree,
    lntl_bf_event_if.agree   events
);

  localparam int unsigned WaitW = TimeoutW;  // frame starts a held PROPOSE has waited
  localparam logic [WaitW-1:0] WaitMax = '1;
  localparam int unsigned SpanBit = 13;  // a PROPOSE is refused 2^13 counters ahead of the peer

  typedef logic [EpochCountW-1:0] counter_t;

  // Total order of distinct epochs: serial on 16 bits, and at exactly half the space the epoch
  // with bit 15 set is the newer.
  function automatic logic newer(input epoch_t a, input epoch_t b);
    epoch_t diff;
    diff = a - b;
    return (diff != '0 && !diff[EpochW-1]) || (diff == {1'b1, {(EpochW - 1) {1'b0}}} && a[EpochW-1]);
  endfunction

  function automatic counter_t counter_of(input epoch_t epoch);
    return counter_t'(epoch >> 1);
  endfunction

  // "T or later": the frame lies less than half the space past T
  function automatic logic due(input seq_t frame, input seq_t apply_frame);
    seq_t diff;
    diff = frame - apply_frame;
    return !diff[SeqW-1];
  endfunction

  // STATE
  epoch_t active_epoch_q;
  settings_t active_q;
  logic fresh_q;
  logic pending_valid_q;
  epoch_t pending_epoch_q;
  settings_t pending_q;
  seq_t pending_frame_q;
  logic pending_own_q;
  logic confirmed_q;
  logic held_q;
  settings_t held_settings_q;
  logic [WaitW-1:0] held_wait_q;
  counter_t peer_counter_q;
  epoch_t peer_active_epoch_q;
  epoch_t peer_pending_epoch_q;

  // OPERATIONS
  // The tick step, the adoption of a packet and a PROPOSE run one at a time over a few cycles,
  // each step on the registers the step before left. Requests that meet are taken in the order
  // tick, adoption, PROPOSE, which is the order the agreement rules give.
  typedef enum logic [3:0] {
    OpIdle,
    OpTickRelease,
    OpTickApply,
    OpFreshTake,
    OpPeerActive,
    OpPeerPending,
    OpConfirm,
    OpPropose
  } op_e;

  op_e  op_q;
  logic tick_wait_q;
  logic adopt_wait_q;
  logic propose_wait_q;
  logic idle;

  // the peer's fields that the rules read
  typedef struct packed {
    logic fresh;
    settings_t active;
    epoch_t active_epoch;
    logic pending_valid;
    epoch_t pending_epoch;
    settings_t pending;
    seq_t pending_frame;
  } peer_t;

  peer_t peer_q;
  logic  confirm_q;

  assign idle = op_q == OpIdle;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tick_wait_q <= 1'b0;
      adopt_wait_q <= 1'b0;
      propose_wait_q <= 1'b0;
    end else begin
      if (agree.tick_req) begin
        tick_wait_q <= 1'b1;
      end else if (idle && tick_wait_q) begin
        tick_wait_q <= 1'b0;
      end
      if (adopt.valid) begin
        adopt_wait_q <= 1'b1;
      end else if (idle && !tick_wait_q && adopt_wait_q) begin
        adopt_wait_q <= 1'b0;
      end
      if (agree.propose_req) begin
        propose_wait_q <= 1'b1;
      end else if (idle && !tick_wait_q && !adopt_wait_q && propose_wait_q) begin
        propose_wait_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (adopt.valid) begin
      peer_q <= '{
          fresh: adopt.peer.fresh,
          active: adopt.peer.active,
          active_epoch: adopt.peer.active_epoch,
          pending_valid: adopt.peer.pending_valid,
          pending_epoch: adopt.peer.pending_epoch,
          pending: adopt.peer.pending,
          pending_frame: adopt.peer.pending_frame
      };
      confirm_q <= adopt.confirm;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      op_q <= OpIdle;
    end else begin
      unique case (op_q)
        OpIdle: begin
          if (tick_wait_q) begin
            op_q <= OpTickRelease;
          end else if (adopt_wait_q) begin
            op_q <= OpFreshTake;
          end else if (propose_wait_q) begin
            op_q <= OpPropose;
          end
        end
        OpTickRelease: op_q <= OpTickApply;
        OpFreshTake: op_q <= OpPeerActive;
        OpPeerActive: op_q <= OpPeerPending;
        OpPeerPending: op_q <= OpConfirm;
        default: op_q <= OpIdle;
      endcase
    end
  end

  // TICK INDEX
  tick_t index_q;
  seq_t  delayed_frame_q;
  seq_t  read_frame;
  logic  frame_start;

  always_ff @(posedge clk_i) begin
    if (tick.tick) begin
      index_q <= tick.index;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_q == OpTickRelease) begin
      delayed_frame_q <= seq_t'((index_q - tick_t'(cfg.cfg.delay)) >> FrameTickW);
    end
  end

  assign frame_start = index_q[FrameTickW-1:0] == '0;
  assign read_frame  = seq_t'(sync.rho_int >> FrameTickW);

  // ISSUE OF A PROPOSAL
  // counter of the active plus one with the own side bit, applied LEAD frames after the frame now
  epoch_t issue_epoch;
  seq_t   issue_frame;

  assign issue_epoch = {counter_of(active_epoch_q) + 1'b1, cfg.cfg.side};
  assign issue_frame = seq_t'(tick.next_index >> FrameTickW) + seq_t'(cfg.cfg.lead);

  // TICK: RELEASE AFTER THE WAIT, THEN THE APPLY POINT
  logic [WaitW-1:0] wait_next;
  logic [TimeoutW-1:0] timeout;
  logic release_wait;
  logic apply_due;

  assign wait_next = (frame_start && held_wait_q != WaitMax) ? held_wait_q + 1'b1 : held_wait_q;
  assign timeout = (cfg.cfg.link_timeout == '0) ? TimeoutW'(1) : cfg.cfg.link_timeout;
  assign release_wait = held_q && wait_next >= timeout;

  always_comb begin
    apply_due = 1'b0;
    if (pending_valid_q) begin
      if (pending_own_q) begin
        apply_due = due(delayed_frame_q, pending_frame_q);
      end else begin
        apply_due = sync.link_state != LinkLocked || due(read_frame, pending_frame_q);
      end
    end
  end

  // ADOPTION
  // Each step compares against the registers as the step before left them.
  logic   peer_active_same;
  logic   peer_active_newer;
  logic   peer_active_owned;
  logic   pending_stays;
  logic   peer_pending_newer;
  logic   peer_pending_crossing;
  logic   peer_pending_owned;
  epoch_t peer_newest;

  assign peer_active_same = peer_q.active_epoch == active_epoch_q;
  assign peer_active_newer = newer(
      peer_q.active_epoch, active_epoch_q
  ) && (!pending_valid_q || newer(
      peer_q.active_epoch, pending_epoch_q
  ));
  assign peer_active_owned = peer_q.active_epoch[0] == cfg.cfg.side;
  assign pending_stays = newer(pending_epoch_q, peer_q.active_epoch);

  assign peer_pending_newer = newer(
      peer_q.pending_epoch, active_epoch_q
  ) && (!pending_valid_q || newer(
      peer_q.pending_epoch, pending_epoch_q
  ));
  assign peer_pending_crossing = counter_of(peer_q.pending_epoch) == counter_of(pending_epoch_q);
  assign peer_pending_owned = peer_q.pending_epoch[0] == cfg.cfg.side;

  assign peer_newest = (peer_q.pending_valid && newer(
      peer_q.pending_epoch, peer_q.active_epoch
  )) ? peer_q.pending_epoch : peer_q.active_epoch;

  // PROPOSE
  counter_t ahead;
  logic propose_refused;
  logic propose_holds;

  assign ahead = counter_of(active_epoch_q) - peer_counter_q;
  assign propose_refused = pending_valid_q || held_q || (!ahead[EpochCountW-1] && ahead[SpanBit]);
  assign propose_holds = cfg.cfg.link_en && !confirmed_q;

  // REGISTER UPDATES
  logic applied;
  logic late_apply;
  logic epoch_conflict;
  logic proposal_lost;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_epoch_q <= '0;
      active_q <= SettingsReset;
      fresh_q <= 1'b1;
      pending_valid_q <= 1'b0;
      pending_epoch_q <= '0;
      pending_q <= SettingsReset;
      pending_frame_q <= '0;
      pending_own_q <= 1'b0;
      confirmed_q <= 1'b0;
      held_q <= 1'b0;
      held_settings_q <= SettingsReset;
      held_wait_q <= '0;
      peer_counter_q <= '0;
      peer_active_epoch_q <= '0;
      peer_pending_epoch_q <= '0;
    end else begin
      unique case (op_q)
        OpTickRelease: begin
          held_wait_q <= held_q ? wait_next : '0;
          if (release_wait) begin
            held_q <= 1'b0;
            if (!pending_valid_q) begin
              pending_valid_q <= 1'b1;
              pending_epoch_q <= issue_epoch;
              pending_q <= held_settings_q;
              pending_frame_q <= issue_frame;
              pending_own_q <= 1'b1;
            end
          end
        end

        OpTickApply: begin
          if (apply_due) begin
            active_epoch_q <= pending_epoch_q;
            active_q <= pending_q;
            fresh_q <= 1'b0;
            pending_valid_q <= 1'b0;
          end
        end

        OpFreshTake: begin
          peer_active_epoch_q  <= peer_q.active_epoch;
          peer_pending_epoch_q <= peer_q.pending_epoch;
          if (!peer_q.fresh && fresh_q) begin
            active_epoch_q <= peer_q.active_epoch;
            active_q <= peer_q.active;
            fresh_q <= 1'b0;
            if (pending_valid_q && !pending_stays) begin
              pending_valid_q <= 1'b0;
            end
          end
        end

        OpPeerActive: begin
          if (!peer_q.fresh) begin
            if (peer_active_same) begin
              if (peer_q.active != active_q && !peer_active_owned) begin
                active_q <= peer_q.active;
                fresh_q  <= 1'b0;
              end
            end else if (peer_active_newer) begin
              active_epoch_q <= peer_q.active_epoch;
              active_q <= peer_q.active;
              fresh_q <= 1'b0;
              pending_valid_q <= 1'b0;
            end else if (pending_valid_q && peer_q.active_epoch == pending_epoch_q &&
                         peer_q.active != pending_q && !peer_active_owned) begin
              pending_q <= peer_q.active;
            end
          end
        end

        OpPeerPending: begin
          if (peer_q.pending_valid) begin
            if (peer_pending_newer) begin
              if (pending_valid_q && !peer_pending_crossing) begin
                active_epoch_q <= pending_epoch_q;
                active_q <= pending_q;
                fresh_q <= 1'b0;
              end
              pending_valid_q <= 1'b1;
              pending_epoch_q <= peer_q.pending_epoch;
              pending_q <= peer_q.pending;
              pending_frame_q <= peer_q.pending_frame;
              pending_own_q <= 1'b0;
            end else if (pending_valid_q && peer_q.pending_epoch == pending_epoch_q &&
                         peer_q.pending != pending_q && !peer_pending_owned) begin
              pending_q <= peer_q.pending;
            end
          end
        end

        OpConfirm: begin
          if (!peer_q.fresh) begin
            peer_counter_q <= counter_of(peer_newest);
          end
          if (confirm_q) begin
            confirmed_q <= 1'b1;
            if (held_q) begin
              held_q <= 1'b0;
              if (!pending_valid_q) begin
                pending_valid_q <= 1'b1;
                pending_epoch_q <= issue_epoch;
                pending_q <= held_settings_q;
                pending_frame_q <= issue_frame;
                pending_own_q <= 1'b1;
              end
            end
          end
        end

        OpPropose: begin
          if (!propose_refused) begin
            if (propose_holds) begin
              held_q <= 1'b1;
              held_settings_q <= cfg.cfg.settings;
              held_wait_q <= '0;
            end else begin
              pending_valid_q <= 1'b1;
              pending_epoch_q <= issue_epoch;
              pending_q <= cfg.cfg.settings;
              pending_frame_q <= issue_frame;
              pending_own_q <= 1'b1;
            end
          end
        end

        default: ;
      endcase
    end
  end

  // EVENTS OF THE STEP
  always_comb begin
    applied = 1'b0;
    late_apply = 1'b0;
    epoch_conflict = 1'b0;
    proposal_lost = 1'b0;
    unique case (op_q)
      OpTickRelease: proposal_lost = release_wait && pending_valid_q;
      OpTickApply: applied = apply_due;
      OpFreshTake: applied = !peer_q.fresh && fresh_q;
      OpPeerActive: begin
        if (!peer_q.fresh) begin
          if (peer_active_same) begin
            applied = peer_q.active != active_q && !peer_active_owned;
            epoch_conflict = applied;
          end else if (peer_active_newer) begin
            applied = 1'b1;
            late_apply = 1'b1;
          end
        end
      end
      OpPeerPending: begin
        if (peer_q.pending_valid && peer_pending_newer && pending_valid_q) begin
          applied = !peer_pending_crossing;
          late_apply = !peer_pending_crossing;
          proposal_lost = peer_pending_crossing && pending_own_q;
        end
      end
      OpConfirm: proposal_lost = confirm_q && held_q && pending_valid_q;
      default: ;
    endcase
  end

  // RESULTS
  logic tick_done_q;
  logic adopt_done_q;
  logic ack_q;
  logic refused_q;
  logic applied_q;
  logic late_apply_q;
  logic epoch_conflict_q;
  logic proposal_lost_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tick_done_q <= 1'b0;
      adopt_done_q <= 1'b0;
      ack_q <= 1'b0;
      refused_q <= 1'b0;
      applied_q <= 1'b0;
      late_apply_q <= 1'b0;
      epoch_conflict_q <= 1'b0;
      proposal_lost_q <= 1'b0;
    end else begin
      tick_done_q <= op_q == OpTickApply;
      adopt_done_q <= op_q == OpConfirm;
      ack_q <= op_q == OpPropose && !propose_refused;
      refused_q <= op_q == OpPropose && propose_refused;
      applied_q <= applied;
      late_apply_q <= late_apply;
      epoch_conflict_q <= epoch_conflict;
      proposal_lost_q <= proposal_lost;
    end
  end

  assign agree.tick_done = tick_done_q;
  assign adopt.done = adopt_done_q;
  assign agree.propose_ack = ack_q;
  assign agree.propose_refused = refused_q;

  assign events.applied = applied_q;
  assign events.late_apply = late_apply_q;
  assign events.epoch_conflict = epoch_conflict_q;
  assign events.proposal_lost = proposal_lost_q;

  // STATE AS THE NEXT HEADER CARRIES IT
  always_comb begin
    agree.own = '0;
    agree.own.fresh = fresh_q;
    agree.own.side = cfg.cfg.side;
    agree.own.active = active_q;
    agree.own.active_epoch = active_epoch_q;
    agree.own.pending_valid = pending_valid_q;
    if (pending_valid_q) begin
      agree.own.pending_epoch = pending_epoch_q;
      agree.own.pending = pending_q;
      agree.own.pending_frame = pending_frame_q;
    end
  end

  assign agree.pending_own = pending_valid_q && pending_own_q;
  assign agree.propose_held = held_q;
  assign agree.peer_active_epoch = peer_active_epoch_q;
  assign agree.peer_pending_epoch = peer_pending_epoch_q;

endmodule
