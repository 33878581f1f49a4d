// Link receiver of the binaural beamformer: staging, packet checks and packet processing.
module lntl_bf_rx
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // LINK, RX
    input  logic [WordW-1:0] s_axis_link_rx_tdata,
    input  logic             s_axis_link_rx_tvalid,
    output logic             s_axis_link_rx_tready,
    input  logic             s_axis_link_rx_tlast,

    lntl_bf_tick_if.observer tick,
    lntl_bf_cfg_if.unit      cfg,
    lntl_bf_sync_if.observer sync,
    lntl_bf_rxproc_if.rx     rxproc,
    lntl_bf_meas_if.rx       meas,
    lntl_bf_adopt_if.rx      adopt,
    lntl_bf_jbuf_if.rx       jbuf,
    lntl_bf_event_if.rx      events
);

  localparam int unsigned Buffers = 2;
  localparam int unsigned CountW = PacketWordW;  // words of the packet so far, held at 42
  localparam int unsigned RedundantBit = 6;

  typedef logic [WordW-1:0] word_t;
  typedef logic [CountW-1:0] count_t;

  // HEADER WORDS
  function automatic header_t parse_header(input word_t [HeaderWords-1:0] words);
    header_t header;
    header.format = format_word_t'(words[0]);
    header.delay = words[1][DelayW-1:0];
    header.pending_frame = words[1][WordW-1-:SeqW];
    header.prev_tx_time = words[2];
    header.prev_seq = words[3][SeqW-1:0];
    header.echo_seq = words[3][WordW-1-:SeqW];
    header.echo_rx_time = words[4];
    header.active = settings_t'(words[5][SettingsW-1:0]);
    header.active_epoch = words[6][EpochW-1:0];
    header.pending_epoch = words[6][WordW-1-:EpochW];
    header.pending = settings_t'(words[7][SettingsW-1:0]);
    return header;
  endfunction

  // RECEIVE
  logic take;
  logic first_word;
  logic in_packet_q;
  logic write_buffer_q;
  logic write_buffer;
  count_t count_q;
  logic redundant_q;
  logic [VersionW-1:0] version_q;

  // CHECKS
  word_t crc;
  logic length_ok;
  logic crc_ok;
  logic version_ok;
  logic packet_end;
  logic packet_good;
  logic bad_length_q;
  logic bad_crc_q;
  logic bad_version_q;

  // STAGING BUFFERS
  word_t stage_q[Buffers][RedundantWords];
  time_t rx_time_q[Buffers];
  logic [Buffers-1:0] full_q;
  logic [Buffers-1:0] eligible_q;
  logic older_q;  // the buffer whose packet arrived first
  logic [Buffers-1:0] release_buffer;

  // PROCESSING
  typedef enum logic [2:0] {
    ProcIdle,
    ProcPick,
    ProcClass,
    ProcMeas,
    ProcAdopt,
    ProcWait,
    ProcRelease
  } proc_e;

  typedef enum logic [2:0] {
    ClassInOrder,
    ClassGap,
    ClassDuplicate,
    ClassLate,
    ClassReordered
  } class_e;

  localparam int unsigned OffsetW = SeqW + FrameTickW;  // remote ticks from W to a frame start
  localparam int unsigned RestartSpanW = SeqW;
  localparam int unsigned FrameSlotW = SlotW - FrameTickW;  // frames in the jitter buffer
  localparam logic [FrameTickW-1:0] LeadTicks = FrameTickW'(RsLead);
  localparam int unsigned WindowLastStart = Slots - FrameTicks;  // 224

  typedef logic signed [OffsetW-1:0] offset_t;

  proc_e proc_q;
  logic proc_buffer_q;
  logic [Buffers-1:0] proc_left;
  logic proc_pick;
  logic proc_done;
  logic proc_end;
  word_t [HeaderWords-1:0] header_words;
  header_t header_q;
  time_t time_q;

  // LINK STATE OF THE RECEIVER
  logic last_valid_q;  // L holds an accepted packet
  seq_t last_seq_q;
  logic nonfresh_q;  // a packet with FRESH clear was accepted
  logic suspect_q;
  logic made_snap_q;  // a packet of this pass made the snap
  logic forget;

  // PICK STAGE
  seq_t pick_seq;
  time_t pick_time;
  tick_t expected;
  seq_t expected_q;  // k_exp + 1, low 16 bits
  seq_t distance_q;
  seq_t delta_q;
  seq_t delta_less_q;
  logic lead_borrow;
  logic [FrameTickW-1:0] offset_low;

  // CLASS STAGE
  logic link_off;
  logic newer;
  logic fresh_restart;
  seq_t restart_distance;
  logic frame_restart;
  logic candidate;
  logic accept;
  logic confirm_restart;
  class_e packet_class;
  offset_t own_offset;
  logic own_below;
  logic own_inside;
  logic [FrameSlotW-1:0] own_frame;
  logic [FrameTicks-1:0] own_valid;
  logic own_full;
  logic commit_ok;
  logic own_writes;
  logic own_late;

  // PER PACKET
  logic newer_q;
  logic commit_q;
  logic abort_q;
  logic own_late_q;
  logic echo_match_q;
  logic meas_valid_q;
  logic restart_q;
  logic adopt_valid_q;

  // EVENTS
  logic rx_packet_q;
  logic duplicate_q;
  logic late_q;
  logic reordered_q;
  logic lost_q;
  seq_t lost_frames_q;
  logic refilled_q;
  logic d_mismatch_q;

  // COMMIT
  logic commit_start;
  logic commit_busy;
  logic commit_ending;
  logic commit_idle;
  logic commit_refilled;

  // RECEIVE
  // A packet goes into a free buffer chosen at its first word. Words past the 41st are taken and
  // dropped, and the length check then fails.
  assign s_axis_link_rx_tready = rst_ni && !tick.clearing && !(&full_q);
  assign take = s_axis_link_rx_tvalid && s_axis_link_rx_tready;
  assign first_word = take && !in_packet_q;
  assign write_buffer = in_packet_q ? write_buffer_q : full_q[0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
      write_buffer_q <= 1'b0;
      count_q <= '0;
      redundant_q <= 1'b0;
      version_q <= '0;
    end else if (take) begin
      in_packet_q <= !s_axis_link_rx_tlast;
      write_buffer_q <= write_buffer;
      if (s_axis_link_rx_tlast) begin
        count_q <= '0;
      end else if (count_q <= count_t'(RedundantWords)) begin
        count_q <= count_q + 1'b1;
      end
      if (first_word) begin
        redundant_q <= s_axis_link_rx_tdata[RedundantBit];
        version_q   <= s_axis_link_rx_tdata[VersionW-1:0];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && count_q < count_t'(RedundantWords)) begin
      stage_q[write_buffer][count_q] <= s_axis_link_rx_tdata;
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_word) begin
      rx_time_q[write_buffer] <= tick.now;
    end
  end

  // CHECKS
  // The CRC register holds the value of the words before the one taken, so the last word is
  // compared with it as it arrives. The length is checked first, then the CRC, then the version.
  lntl_bf_crc32 u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(first_word),
      .valid_i(take),
      .data_i (s_axis_link_rx_tdata),
      .crc_o  (crc)
  );

  assign packet_end = take && s_axis_link_rx_tlast;
  assign length_ok = !first_word &&
      count_q == count_t'(redundant_q ? RedundantWords - 1 : PacketWords - 1);
  assign crc_ok = s_axis_link_rx_tdata == crc;
  assign version_ok = version_q == VersionW'(Version);
  assign packet_good = packet_end && length_ok && crc_ok && version_ok;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bad_length_q  <= 1'b0;
      bad_crc_q     <= 1'b0;
      bad_version_q <= 1'b0;
    end else begin
      bad_length_q  <= packet_end && !length_ok;
      bad_crc_q     <= packet_end && length_ok && !crc_ok;
      bad_version_q <= packet_end && length_ok && crc_ok && !version_ok;
    end
  end

  assign events.rx_bad_length  = bad_length_q;
  assign events.rx_bad_crc     = bad_crc_q;
  assign events.rx_bad_version = bad_version_q;

  // STAGED PACKETS
  // The packets complete when a tick is taken are the ones its pass processes, so a packet whose
  // last word arrives in the cycle of the transfer waits for the next tick.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      full_q <= '0;
      eligible_q <= '0;
      older_q <= 1'b0;
    end else begin
      for (int b = 0; b < Buffers; b++) begin
        if (release_buffer[b]) begin
          full_q[b] <= 1'b0;
        end else if (packet_good && write_buffer == 1'(b)) begin
          full_q[b] <= 1'b1;
        end
        if (release_buffer[b]) begin
          eligible_q[b] <= 1'b0;
        end else if (tick.tick) begin
          eligible_q[b] <= full_q[b];
        end
      end
      if (packet_good) begin
        older_q <= full_q[!write_buffer] && !release_buffer[!write_buffer] ? !write_buffer :
            write_buffer;
      end
    end
  end

  // PROCESSING
  // Eligible packets are taken oldest first, each through its checks, its measurement and
  // agreement fields, and its commit. The commit runs beside the measurement, because while the
  // loop is snapped a measurement can only end it through LOST, which clears the jitter buffer
  // and aborts the commit. Its late and refill counts wait for the measurement for that reason.
  assign proc_left = eligible_q;
  assign proc_pick = proc_left[older_q] ? older_q : !older_q;
  assign proc_done = proc_q == ProcPick && proc_left == '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      proc_q <= ProcIdle;
    end else begin
      case (proc_q)
        ProcIdle: begin
          if (rxproc.req) begin
            proc_q <= ProcPick;
          end
        end
        ProcPick:  proc_q <= proc_left != '0 ? ProcClass : ProcIdle;
        ProcClass: proc_q <= accept ? ProcMeas : ProcRelease;
        ProcMeas: begin
          if (meas.done) begin
            proc_q <= newer_q ? ProcAdopt : ProcWait;
          end
        end
        ProcAdopt: begin
          if (adopt.done) begin
            proc_q <= ProcWait;
          end
        end
        ProcWait: begin
          if (commit_idle) begin
            proc_q <= ProcPick;
          end
        end
        default:   proc_q <= ProcPick;
      endcase
    end
  end

  // A dropped packet waits a cycle in ProcRelease, so that the LOST of a confirmed restart has
  // cleared L before the next packet is classed.
  assign proc_end = proc_q == ProcRelease || (proc_q == ProcWait && commit_idle);

  always_comb begin
    release_buffer = '0;
    if (proc_end) begin
      release_buffer[proc_buffer_q] = 1'b1;
    end
  end

  assign rxproc.done = proc_done;

  // HEADER AND CHECK STAGE
  // The expected frame, the distance to L and the frame's place against the window W = I - 3
  // are formed as the packet is picked. The frame starts 32 delta - I[4:0] + 3 ticks after W,
  // with delta = SEQ - I[20:5], so the offset is delta or delta - 1 above a 5-bit low part.
  always_comb begin
    for (int w = 0; w < HeaderWords; w++) begin
      header_words[w] = stage_q[proc_pick][w];
    end
  end

  assign pick_seq = header_words[0][WordW-1-:SeqW];
  assign pick_time = rx_time_q[proc_pick];
  assign expected = pick_time[TimeW-1-:TickW] - meas.theta_int - meas.latency_int;
  assign lead_borrow = sync.rho_int[FrameTickW-1:0] > LeadTicks;
  assign offset_low = LeadTicks - sync.rho_int[FrameTickW-1:0];

  // only the frame bits of the expected tick are compared
  logic unused_expected;
  assign unused_expected = ^{expected[TickW-1:FrameTickW+SeqW], expected[FrameTickW-1:0]};

  always_ff @(posedge clk_i) begin
    if (proc_q == ProcPick) begin
      proc_buffer_q <= proc_pick;
      header_q <= parse_header(header_words);
      time_q <= pick_time;
      expected_q <= expected[FrameTickW+:SeqW];
      distance_q <= pick_seq - last_seq_q;
      delta_q <= pick_seq - sync.rho_int[FrameTickW+:SeqW];
      delta_less_q <= pick_seq + ~sync.rho_int[FrameTickW+:SeqW];
    end
  end

  // CLASS STAGE
  assign link_off = sync.link_state == LinkOff;
  assign newer = !last_valid_q || (distance_q != '0 && !distance_q[SeqW-1]);

  // restart check
  assign restart_distance = header_q.format.seq - expected_q + 1'b1;
  assign frame_restart = sync.snapped && ($signed(
      restart_distance
  ) > $signed(
      RestartSpanW'(RestartSpan)
  ) || $signed(
      restart_distance
  ) < -$signed(
      RestartSpanW'(RestartSpan)
  ));
  assign fresh_restart = header_q.format.fresh && newer && nonfresh_q;
  assign candidate = frame_restart || fresh_restart;
  assign accept = !link_off && !candidate;
  assign confirm_restart = !link_off && candidate && suspect_q;

  // the own frame against the window
  assign own_offset = offset_t'({lead_borrow ? delta_less_q : delta_q, offset_low});
  assign own_below = own_offset < 0;
  assign own_inside = !own_below && own_offset <= offset_t'(WindowLastStart);
  assign own_frame = sync.rho_int[FrameTickW+:FrameSlotW] + delta_q[FrameSlotW-1:0];

  always_comb begin
    for (int i = 0; i < FrameTicks; i++) begin
      own_valid[i] = jbuf.valid[{own_frame, FrameTickW'(i)}];
    end
  end

  assign own_full = &own_valid;

  always_comb begin
    if (!last_valid_q || distance_q == SeqW'(1)) begin
      packet_class = ClassInOrder;
    end else if (distance_q == '0) begin
      packet_class = ClassDuplicate;
    end else if (!distance_q[SeqW-1]) begin
      packet_class = ClassGap;
    end else if (own_below || !sync.snapped || made_snap_q) begin
      packet_class = ClassLate;
    end else if (own_full) begin
      packet_class = ClassDuplicate;
    end else begin
      packet_class = ClassReordered;
    end
  end

  // A packet that follows the snap of an earlier packet of this pass is not committed.
  assign commit_ok = accept && sync.snapped && !made_snap_q;
  assign own_writes = packet_class == ClassInOrder || packet_class == ClassGap ||
      packet_class == ClassReordered;
  assign own_late = own_writes && !own_inside;
  assign commit_start = proc_q == ProcClass && commit_ok;

  // RECEIVER STATE
  // L, the FRESH history and the suspect flag are forgotten on LOST and while the link is off.
  assign forget = meas.lost || link_off;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || forget) begin
      last_valid_q <= 1'b0;
      last_seq_q <= '0;
      nonfresh_q <= 1'b0;
      suspect_q <= 1'b0;
    end else if (proc_q == ProcClass) begin
      if (accept) begin
        suspect_q  <= 1'b0;
        nonfresh_q <= nonfresh_q || !header_q.format.fresh;
        if (newer) begin
          last_valid_q <= 1'b1;
          last_seq_q   <= header_q.format.seq;
        end
      end else if (candidate) begin
        suspect_q <= !suspect_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || rxproc.req) begin
      made_snap_q <= 1'b0;
    end else if (meas.done && meas.snap) begin
      made_snap_q <= 1'b1;
    end
  end

  // PER PACKET
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      newer_q <= 1'b0;
      commit_q <= 1'b0;
      abort_q <= 1'b0;
      own_late_q <= 1'b0;
      echo_match_q <= 1'b0;
    end else begin
      if (proc_q == ProcClass) begin
        newer_q <= newer;
        commit_q <= commit_ok;
        abort_q <= 1'b0;
        own_late_q <= commit_ok && own_late;
      end else if (meas.lost) begin
        abort_q <= 1'b1;
      end
      if (proc_q == ProcMeas && meas.done) begin
        echo_match_q <= meas.echo_match;
      end
    end
  end

  // MEASUREMENT AND AGREEMENT
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      meas_valid_q <= 1'b0;
      restart_q <= 1'b0;
      adopt_valid_q <= 1'b0;
    end else begin
      meas_valid_q <= proc_q == ProcClass && accept;
      restart_q <= proc_q == ProcClass && confirm_restart;
      adopt_valid_q <= proc_q == ProcMeas && meas.done && newer_q;
    end
  end

  assign meas.valid = meas_valid_q;
  assign meas.newer = newer_q;
  assign meas.seq = header_q.format.seq;
  assign meas.rx_time = time_q;
  assign meas.prev_valid = header_q.format.prev_valid;
  assign meas.prev_seq = header_q.prev_seq;
  assign meas.prev_tx_time = header_q.prev_tx_time;
  assign meas.echo_valid = header_q.format.echo_valid;
  assign meas.echo_seq = header_q.echo_seq;
  assign meas.echo_rx_time = header_q.echo_rx_time;
  assign meas.restart = restart_q;

  always_comb begin
    adopt.peer = '0;
    adopt.peer.fresh = header_q.format.fresh;
    adopt.peer.side = header_q.format.side;
    adopt.peer.active = header_q.active;
    adopt.peer.active_epoch = header_q.active_epoch;
    adopt.peer.pending_valid = header_q.format.pending_valid;
    adopt.peer.pending_epoch = header_q.pending_epoch;
    adopt.peer.pending = header_q.pending;
    adopt.peer.pending_frame = header_q.pending_frame;
  end

  assign adopt.valid   = adopt_valid_q;
  assign adopt.confirm = echo_match_q;

  // COMMIT
  logic [PacketWordW-1:0] commit_word;
  logic commit_write;

  lntl_bf_rx_commit #(
      .OffsetW(OffsetW)
  ) u_commit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (commit_start),
      .own_i        (own_writes && own_inside && !own_full),
      .copy_i       (header_q.format.redundant),
      .own_frame_i  (own_frame),
      .copy_offset_i(own_offset - offset_t'(FrameTicks)),
      .abort_i      (meas.lost),
      .word_index_o (commit_word),
      .word_i       (stage_q[proc_buffer_q][commit_word]),
      .busy_o       (commit_busy),
      .ending_o     (commit_ending),
      .refilled_o   (commit_refilled),
      .valid_i      (jbuf.valid),
      .write_o      (commit_write),
      .slot_o       (jbuf.write_slot),
      .mask_o       (jbuf.write_mask),
      .data_o       (jbuf.write_data)
  );

  // The next packet may be picked in the last cycle of a commit, which no longer reads its
  // staging buffer.
  assign commit_idle = !commit_busy || commit_ending;

  // a write meeting the clear is dropped with the rest of the commit
  assign jbuf.write  = commit_write && !meas.lost;

  // EVENTS
  // The class counts are made when the packet is accepted, the late frame and the refill once the
  // commit has ended without an abort.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rx_packet_q <= 1'b0;
      duplicate_q <= 1'b0;
      late_q <= 1'b0;
      reordered_q <= 1'b0;
      lost_q <= 1'b0;
      lost_frames_q <= '0;
      refilled_q <= 1'b0;
      d_mismatch_q <= 1'b0;
    end else begin
      rx_packet_q <= proc_q == ProcClass && accept;
      d_mismatch_q <= proc_q == ProcClass && accept && header_q.delay != cfg.cfg.delay;
      duplicate_q <= proc_q == ProcClass && accept && packet_class == ClassDuplicate;
      reordered_q <= proc_q == ProcClass && accept && packet_class == ClassReordered;
      lost_q <= proc_q == ProcClass && accept && packet_class == ClassGap;
      lost_frames_q <= distance_q - 1'b1;
      late_q <= proc_q == ProcClass && accept && packet_class == ClassLate ||
          proc_q == ProcWait && commit_idle && commit_q && !abort_q && own_late_q;
      refilled_q <= proc_q == ProcWait && commit_idle && commit_q && !abort_q && commit_refilled;
    end
  end

  assign events.rx_packet = rx_packet_q;
  assign events.rx_duplicate = duplicate_q;
  assign events.rx_late = late_q;
  assign events.rx_reordered = reordered_q;
  assign events.rx_lost = lost_q;
  assign events.lost_frames = lost_frames_q;
  assign events.rx_refilled = refilled_q;
  assign events.d_mismatch = d_mismatch_q;

endmodule
