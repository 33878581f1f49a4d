// Assertions bound into the BF link transmitter.
module lntl_bf_tx_chk
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // LINK, TX
    input logic [WordW-1:0] tdata,
    input logic             tvalid,
    input logic             tready,
    input logic             tlast,

    // UNIT LINKS
    input logic clearing,
    input logic queue,
    input logic sent,
    input logic tx_packet,
    input logic tx_replaced,

    // STATE
    input logic sending,
    input logic waiting
);

  localparam int unsigned RedundantBit = 6;
  localparam logic [WordW-1:0] Poly = 32'hEDB8_8320;

  // reference CRC, one word at a time
  function automatic logic [WordW-1:0] crc_step(input logic [WordW-1:0] state,
                                                input logic [WordW-1:0] data);
    logic [WordW-1:0] next;
    next = state;
    for (int i = 0; i < WordW; i++) begin
      next = (next >> 1) ^ ((next[0] ^ data[i]) ? Poly : '0);
    end
    return next;
  endfunction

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
  assign checks_on = running_q && reset_seen_q && rst_ni;

  // Reset from its second cycle, as the first still shows the state from before it, then the
  // clear walk.
  logic quiet;
  assign quiet = reset_seen_q && (!rst_ni && !running_q || rst_ni && clearing);

  // PACKET TRACKING
  // word_q counts the words of the packet that have left, crc_q is the reference CRC over them.
  logic handshake;
  logic [PacketWordW-1:0] word_q;
  logic redundant_q;
  logic redundant;
  logic [PacketWordW-1:0] last_word;
  logic [WordW-1:0] crc_q;
  logic [WordW-1:0] crc_base;

  assign handshake = tvalid && tready;
  assign redundant = word_q == '0 ? tdata[RedundantBit] : redundant_q;
  assign last_word = redundant ? PacketWordW'(RedundantWords - 1) : PacketWordW'(PacketWords - 1);
  assign crc_base  = word_q == '0 ? '1 : crc_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      word_q <= '0;
      redundant_q <= 1'b0;
      crc_q <= '1;
    end else if (handshake) begin
      word_q <= tlast ? '0 : word_q + 1'b1;
      redundant_q <= redundant;
      crc_q <= crc_step(crc_base, tdata);
    end
  end

  // RESET AND CLEAR
  a_no_tvalid_in_reset :
  assert property (@(posedge clk_i) quiet |-> !tvalid)
  else $error("TX TVALID high in reset or during the clear walk");

  a_known_outputs :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(
      {tvalid, sent, tx_packet, tx_replaced}
  ))
  else $error("unknown TX control");

  a_known_data :
  assert property (@(posedge clk_i) disable iff (!checks_on) tvalid |-> !$isunknown({tdata, tlast}))
  else $error("unknown TX TDATA or TLAST while TVALID");

  // STREAM
  a_stable :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ))
  else $error("TX TVALID, TDATA or TLAST changed before the transfer");

  a_last_where_due :
  assert property (@(posedge clk_i) disable iff (!checks_on) tvalid |-> tlast == (word_q == last_word))
  else $error("TX TLAST not on word 25 or 41 of its packet");

  a_crc_word :
  assert property (@(posedge clk_i) disable iff (!checks_on) tvalid && tlast |-> tdata == ~crc_q)
  else $error("TX CRC word differs from the CRC of the words before it");

  a_version :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      tvalid && word_q == '0 |-> tdata[VersionW-1:0] == VersionW'(Version))
  else $error("TX packet with a version other than 1");

  // EVENTS
  a_sent_at_first :
  assert property (@(posedge clk_i) disable iff (!checks_on) past_valid_q |-> sent == $past(
      handshake && word_q == '0
  ))
  else $error("TX timestamp not the cycle after the first word left");

  a_packet_at_last :
  assert property (@(posedge clk_i) disable iff (!checks_on) past_valid_q |-> tx_packet == $past(
      handshake && tlast
  ))
  else $error("TX packet count not the cycle after the last word left");

  a_replaced_waiting :
  assert property (@(posedge clk_i) disable iff (!checks_on) past_valid_q |-> tx_replaced == $past(
      queue && waiting
  ))
  else $error("TX replacement counted without a waiting packet");

  // STATE
  a_waiting_behind :
  assert property (@(posedge clk_i) disable iff (!checks_on) waiting |-> sending)
  else $error("a packet waits while none is in progress");

  a_valid_while_sending :
  assert property (@(posedge clk_i) disable iff (!checks_on) tvalid == sending)
  else $error("TX TVALID differs from a packet in progress");

  a_offer_after_queue :
  assert property (@(posedge clk_i) disable iff (!checks_on) queue && !sending |=> tvalid)
  else $error("queued packet not offered in the next cycle");

  // COVER
  c_stall :
  cover property (@(posedge clk_i) disable iff (!checks_on) tvalid && !tready);
  c_replace :
  cover property (@(posedge clk_i) disable iff (!checks_on) queue && waiting);
  c_back_to_back :
  cover property (@(posedge clk_i) disable iff (!checks_on) handshake && tlast && waiting);

endmodule

bind lntl_bf_tx lntl_bf_tx_chk u_tx_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .tdata      (m_axis_link_tx_tdata),
    .tvalid     (m_axis_link_tx_tvalid),
    .tready     (m_axis_link_tx_tready),
    .tlast      (m_axis_link_tx_tlast),
    .clearing   (tick.clearing),
    .queue      (txq.queue),
    .sent       (stamp.sent),
    .tx_packet  (events.tx_packet),
    .tx_replaced(events.tx_replaced),
    .sending    (sending_q),
    .waiting    (waiting_q)
);
