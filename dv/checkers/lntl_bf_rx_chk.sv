// Assertions bound into the BF link receiver.
module lntl_bf_rx_chk
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // LINK, RX
    input logic tvalid,
    input logic tready,
    input logic tlast,

    // UNIT LINKS
    input logic clearing,
    input logic tick,
    input logic proc_req,
    input logic proc_done,
    input logic bad_length,
    input logic bad_crc,
    input logic bad_version,

    // STAGING
    input logic [1:0] full,
    input logic [1:0] eligible,
    input logic       packet_good,

    // COMMIT
    input logic                   write,
    input logic                   commit_buffer,
    input logic [PacketWordW-1:0] commit_word,    // staging word of the pair loaded now
    input logic                   processing
);

  localparam int unsigned Buffers = 2;
  localparam int unsigned StageWords = 64;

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

  // RESET AND CLEAR
  a_no_tready_in_reset :
  assert property (@(posedge clk_i) quiet |-> !tready)
  else $error("RX TREADY high in reset or during the clear walk");

  a_known_outputs :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(
      {tready, proc_done, bad_length, bad_crc, bad_version, write}
  ))
  else $error("unknown RX control");

  // STREAM
  a_tready_low_only_full :
  assert property (@(posedge clk_i) disable iff (!checks_on) !clearing && !tready |-> &full)
  else $error("RX TREADY low with a staging buffer free");

  a_tready_low_when_full :
  assert property (@(posedge clk_i) disable iff (!checks_on) &full |-> !tready)
  else $error("RX TREADY high with both staging buffers full");

  // CHECKS
  a_one_check_event :
  assert property (@(posedge clk_i) disable iff (!checks_on) $onehot0(
      {bad_length, bad_crc, bad_version}
  ))
  else $error("an RX packet counted for two checks");

  a_check_at_last :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && (bad_length || bad_crc || bad_version) |-> $past(
      tvalid && tready && tlast
  ))
  else $error("RX check event without a last word");

  a_good_at_last :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      packet_good |-> tvalid && tready && tlast)
  else $error("RX packet staged without its last word");

  // PROCESSING
  a_eligible_full :
  assert property (@(posedge clk_i) disable iff (!checks_on) (eligible & ~full) == '0)
  else $error("RX packet eligible without a staged packet");

  a_done_after_req :
  assert property (@(posedge clk_i) disable iff (!checks_on) proc_done |-> processing)
  else $error("rxproc.done without a request");

  a_req_idle :
  assert property (@(posedge clk_i) disable iff (!checks_on) proc_req |-> !processing)
  else $error("rxproc.req while the packets of the last one are processed");

  // COMMIT
  // A pair is committed only from a staged packet, which passed its CRC, and each staging word
  // is written at most once while its packet stays staged.
  logic [StageWords-1:0] written_q[Buffers];
  // A write carries the pair loaded in the cycle before, from the buffer and its state then.
  logic [PacketWordW-1:0] word_q;
  logic buffer_q;
  logic staged_q;

  always_ff @(posedge clk_i) begin
    word_q   <= commit_word;
    buffer_q <= commit_buffer;
    staged_q <= full[commit_buffer];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int b = 0; b < Buffers; b++) begin
        written_q[b] <= '0;
      end
    end else begin
      for (int b = 0; b < Buffers; b++) begin
        if (!full[b]) begin
          written_q[b] <= '0;
        end else if (write && buffer_q == 1'(b)) begin
          written_q[b][word_q] <= 1'b1;
        end
      end
    end
  end

  a_commit_from_good :
  assert property (@(posedge clk_i) disable iff (!checks_on) write |-> staged_q)
  else $error("jitter buffer written from a packet that did not pass its checks");

  a_commit_once :
  assert property (@(posedge clk_i) disable iff (!checks_on) write |-> !written_q[buffer_q][word_q])
  else $error("payload word committed twice");

  a_commit_in_pass :
  assert property (@(posedge clk_i) disable iff (!checks_on) write |-> processing)
  else $error("jitter buffer written outside the packet step of a pass");

  // COVER
  c_both_full :
  cover property (@(posedge clk_i) disable iff (!checks_on) &full && tvalid);
  c_two_eligible :
  cover property (@(posedge clk_i) disable iff (!checks_on) &eligible && proc_req);
  c_bad_length :
  cover property (@(posedge clk_i) disable iff (!checks_on) bad_length);
  c_tick_at_last :
  cover property (@(posedge clk_i) disable iff (!checks_on) packet_good && tick);

endmodule

bind lntl_bf_rx lntl_bf_rx_chk u_rx_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .tvalid       (s_axis_link_rx_tvalid),
    .tready       (s_axis_link_rx_tready),
    .tlast        (s_axis_link_rx_tlast),
    .clearing     (tick.clearing),
    .tick         (tick.tick),
    .proc_req     (rxproc.req),
    .proc_done    (rxproc.done),
    .bad_length   (events.rx_bad_length),
    .bad_crc      (events.rx_bad_crc),
    .bad_version  (events.rx_bad_version),
    .full         (full_q),
    .eligible     (eligible_q),
    .packet_good  (packet_good),
    .write        (jbuf.write),
    .commit_buffer(proc_buffer_q),
    .commit_word  (commit_word),
    .processing   (proc_q != ProcIdle)
);
