// Link transmitter of the binaural beamformer: frame buffers, packet assembly, CRC and TX stream.
module lntl_bf_tx
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // LINK, TX
    output logic [WordW-1:0] m_axis_link_tx_tdata,
    output logic             m_axis_link_tx_tvalid,
    input  logic             m_axis_link_tx_tready,
    output logic             m_axis_link_tx_tlast,

    lntl_bf_tick_if.observer tick,
    lntl_bf_cfg_if.unit      cfg,
    lntl_bf_sync_if.observer sync,
    lntl_bf_txq_if.tx        txq,
    lntl_bf_stamp_if.tx      stamp,
    lntl_bf_agree_if.tx      agree,
    lntl_bf_event_if.tx      events
);

  localparam int unsigned BodyWords = RedundantWords - 1;  // every word but the CRC
  localparam int unsigned PayloadBase = HeaderWords;
  localparam int unsigned CopyBase = HeaderWords + FrameWords;
  localparam int unsigned WordPrevTime = 2;
  localparam int unsigned WordSeqs = 3;
  localparam int unsigned PrevValidBit = 9;
  localparam int unsigned PacketBuffers = 2;  // packet buffers: one in progress, one waiting

  typedef logic [PacketWordW-1:0] word_index_t;
  typedef logic [WordW-1:0] word_t;
  typedef word_t [HeaderWords-1:0] header_words_t;

  // settings word with its reserved bits cleared
  function automatic word_t settings_word(input settings_t value);
    settings_t clean;
    clean = value;
    clean.reserved_hi = '0;
    clean.reserved_lo = 1'b0;
    return word_t'(clean);
  endfunction

  // FRAME BUFFERS
  // frame_q holds the newest sample of each frame position, before_q the one it replaced, so at the
  // end of a frame they hold the frame and the frame before it.
  sample_t frame_q[FrameTicks];
  sample_t before_q[FrameTicks];
  sample_t frame_d[FrameTicks];
  sample_t before_d[FrameTicks];

  // PACKET BUFFERS
  word_t slot_words_q[PacketBuffers][BodyWords];
  logic slot_redundant_q[PacketBuffers];
  seq_t slot_seq_q[PacketBuffers];
  header_words_t header_live;
  word_t [FrameWords-1:0] payload_live;
  word_t [FrameWords-1:0] copy_live;

  // SEND CONTROL
  logic sending_q;
  logic waiting_q;
  logic send_slot_q;
  logic fill_slot;
  word_index_t index_q;
  word_index_t last_index_q;
  word_index_t next_index;
  word_index_t start_last_index;
  logic handshake;
  logic last_handshake;
  logic free;
  logic start;

  // STREAM REGISTERS
  word_t tdata_q;
  logic tvalid_q;
  logic tlast_q;
  word_t start_word;
  word_t body_word;
  word_t next_word;
  logic load;

  // PREVIOUS PACKET, TAKEN AT THE OFFER
  seq_t prev_seq_q;
  time_t prev_tx_time_q;

  // CRC
  logic crc_absorb;
  word_t crc;

  // TIMESTAMP AND EVENTS
  logic sent_q;
  seq_t sent_seq_q;
  time_t sent_time_q;
  logic tx_packet_q;
  logic tx_replaced_q;

  // FRAME BUFFERS
  always_comb begin
    for (int p = 0; p < FrameTicks; p++) begin
      frame_d[p]  = frame_q[p];
      before_d[p] = before_q[p];
    end
    if (txq.sample_valid) begin
      frame_d[txq.sample_pos]  = txq.sample;
      before_d[txq.sample_pos] = frame_q[txq.sample_pos];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int p = 0; p < FrameTicks; p++) begin
        frame_q[p]  <= '0;
        before_q[p] <= '0;
      end
    end else if (txq.sample_valid) begin
      frame_q[txq.sample_pos]  <= txq.sample;
      before_q[txq.sample_pos] <= frame_q[txq.sample_pos];
    end
  end

  // HEADER AT THE QUEUE
  // The pass that queues the packet has ended its own work, so every level here is the state it
  // left. The PREV fields are zero here and filled in at the offer.
  always_comb begin
    format_word_t format;

    format = '0;
    format.version = VersionW'(Version);
    format.side = agree.own.side;
    format.fresh = agree.own.fresh;
    format.redundant = txq.queue_redundant;
    format.link_state = sync.link_state;
    format.echo_valid = stamp.echo_valid;
    format.pending_valid = agree.own.pending_valid;
    format.seq = txq.queue_seq;

    header_live = '0;
    header_live[0] = word_t'(format);
    header_live[1][DelayW-1:0] = cfg.cfg.delay;
    if (stamp.echo_valid) begin
      header_live[WordSeqs][WordW-1-:SeqW] = stamp.echo_seq;
      header_live[4] = stamp.echo_rx_time;
    end
    header_live[5] = settings_word(agree.own.active);
    header_live[6][EpochW-1:0] = agree.own.active_epoch;
    if (agree.own.pending_valid) begin
      header_live[1][WordW-1-:SeqW] = agree.own.pending_frame;
      header_live[6][WordW-1-:EpochW] = agree.own.pending_epoch;
      header_live[7] = settings_word(agree.own.pending);
    end
  end

  // two samples a word, the earlier one in the low half
  always_comb begin
    for (int j = 0; j < FrameWords; j++) begin
      payload_live[j] = {frame_d[2*j+1], frame_d[2*j]};
      copy_live[j] = {before_d[2*j+1], before_d[2*j]};
    end
  end

  // PACKET BUFFERS
  // A queued packet always goes into the buffer that is not being sent, and replaces the packet
  // that waits there.
  assign fill_slot = !send_slot_q;

  always_ff @(posedge clk_i) begin
    if (txq.queue) begin
      for (int w = 0; w < HeaderWords; w++) begin
        slot_words_q[fill_slot][w] <= header_live[w];
      end
      for (int j = 0; j < FrameWords; j++) begin
        slot_words_q[fill_slot][PayloadBase+j] <= payload_live[j];
        slot_words_q[fill_slot][CopyBase+j] <= copy_live[j];
      end
      slot_redundant_q[fill_slot] <= txq.queue_redundant;
      slot_seq_q[fill_slot] <= txq.queue_seq;
    end
  end

  // SEND CONTROL
  assign handshake = tvalid_q && m_axis_link_tx_tready;
  assign last_handshake = handshake && tlast_q;
  assign free = !sending_q || last_handshake;
  assign start = free && (waiting_q || txq.queue);
  assign next_index = index_q + 1'b1;
  assign load = start || (handshake && !tlast_q);

  always_comb begin
    logic redundant;
    redundant = txq.queue ? txq.queue_redundant : slot_redundant_q[fill_slot];
    start_last_index = redundant ? word_index_t'(RedundantWords - 1) :
        word_index_t'(PacketWords - 1);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sending_q <= 1'b0;
      waiting_q <= 1'b0;
      send_slot_q <= 1'b0;
      index_q <= '0;
      last_index_q <= '0;
    end else begin
      if (start) begin
        sending_q <= 1'b1;
        waiting_q <= 1'b0;
        send_slot_q <= fill_slot;
        index_q <= '0;
        last_index_q <= start_last_index;
      end else begin
        if (last_handshake) begin
          sending_q <= 1'b0;
        end
        if (txq.queue) begin
          waiting_q <= 1'b1;
        end
        if (handshake) begin
          index_q <= next_index;
        end
      end
    end
  end

  // NEXT WORD
  // The first word of a packet queued in this cycle is formed from the live header, because its
  // buffer is written at the same edge.
  always_comb begin
    start_word = txq.queue ? header_live[0] : slot_words_q[fill_slot][0];
    start_word[PrevValidBit] = stamp.prev_valid;
  end

  always_comb begin
    body_word = slot_words_q[send_slot_q][next_index];
    if (next_index == word_index_t'(WordPrevTime)) begin
      body_word = prev_tx_time_q;
    end
    if (next_index == word_index_t'(WordSeqs)) begin
      body_word[SeqW-1:0] = prev_seq_q;
    end
    if (next_index == last_index_q) begin
      body_word = crc;
    end
  end

  assign next_word = start ? start_word : body_word;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tvalid_q <= 1'b0;
      tlast_q  <= 1'b0;
    end else if (start) begin
      tvalid_q <= 1'b1;
      tlast_q  <= 1'b0;
    end else if (handshake) begin
      tvalid_q <= !tlast_q;
      tlast_q  <= next_index == last_index_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      tdata_q <= next_word;
    end
  end

  assign m_axis_link_tx_tdata  = tdata_q;
  assign m_axis_link_tx_tvalid = tvalid_q;
  assign m_axis_link_tx_tlast  = tlast_q;

  // PREVIOUS PACKET
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prev_seq_q <= '0;
      prev_tx_time_q <= '0;
    end else if (start) begin
      prev_seq_q <= stamp.prev_valid ? stamp.prev_seq : '0;
      prev_tx_time_q <= stamp.prev_valid ? stamp.prev_tx_time : '0;
    end
  end

  // CRC
  // Every word but the CRC is absorbed as it is loaded into the output register, so the CRC of the
  // body is ready when the last body word leaves.
  assign crc_absorb = start || (handshake && !tlast_q && next_index != last_index_q);

  lntl_bf_crc32 u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(start),
      .valid_i(crc_absorb),
      .data_i (next_word),
      .crc_o  (crc)
  );

  // TIMESTAMP AND EVENTS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sent_q <= 1'b0;
      tx_packet_q <= 1'b0;
      tx_replaced_q <= 1'b0;
    end else begin
      sent_q <= handshake && index_q == '0;
      tx_packet_q <= last_handshake;
      tx_replaced_q <= txq.queue && waiting_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (handshake && index_q == '0) begin
      sent_seq_q  <= slot_seq_q[send_slot_q];
      sent_time_q <= tick.now;
    end
  end

  assign stamp.sent = sent_q;
  assign stamp.sent_seq = sent_seq_q;
  assign stamp.sent_time = sent_time_q;
  assign events.tx_packet = tx_packet_q;
  assign events.tx_replaced = tx_replaced_q;

endmodule
