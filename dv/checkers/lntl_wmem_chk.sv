// Assertions bound into the weight store.
module lntl_wmem_chk
  import lntl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4 READ
    input logic [AxiIdW-1:0] arid,
    input logic [      31:0] araddr,
    input logic [       7:0] arlen,
    input logic [       2:0] arsize,
    input logic [       1:0] arburst,
    input logic [       3:0] arcache,
    input logic [       2:0] arprot,
    input logic              arvalid,
    input logic              arready,
    input logic              rready,

    // STREAM
    input logic   cmd_valid,
    input logic   cmd_ready,
    input wcmd_t  cmd,
    input logic   wgt_valid,
    input logic   wgt_ready,
    input slice_t wgt_data,
    input logic   wgt_last,
    input logic   wgt_fin,
    input logic   gain_valid,
    input logic   gain_ready,
    input slice_t gain_data,
    input logic   gain_last,
    input logic   gain_fin,
    input logic   abort,
    input logic   idle,
    input logic   weights_valid,
    input logic   image_valid,
    input logic   ue_found,
    input logic   ue_report,

    // EVENTS
    input logic     log_valid,
    input logic     log_ready,
    input err_rec_t log_rec,

    // STORE ACCESS
    input logic                     load_busy,
    input logic                     load_write,
    input wgt_line_t                load_line,
    input logic                     stream_read,
    input logic                     maint_grant,
    input logic                     maint_access,
    input wgt_line_t                maint_line,
    input logic                     scrub_op,
    input logic      [WgtBanks-1:0] store_req,

    // QUEUES
    input logic       cmd_push,
    input logic       cmd_pop,
    input logic [1:0] cmd_count,
    input logic       prefetch_push,
    input logic       prefetch_pop,
    input logic [1:0] prefetch_count,
    input logic       wb_push,
    input logic       wb_pop,
    input logic [2:0] wb_count,
    input logic [2:0] outstanding
);

  localparam int unsigned CmdDepth = 2;
  localparam int unsigned PrefetchLines = 3;
  localparam int unsigned WbDepth = 4;
  localparam int unsigned MaxBursts = 4;
  localparam logic [12:0] PageBytes = 13'h1000;

  // The state before the first reset is random, so checks start there. The flag alone is
  // given a start value, because it must not come up set.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic checks_on;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end
  end

  assign checks_on = rst_ni && reset_seen_q;

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !arvalid && !rready);

  a_rready_out_of_reset :
  assert property (@(posedge clk_i) disable iff (!reset_seen_q) rst_ni |-> rready);

  // AR CHANNEL
  logic [43:0] ar_payload;
  logic [43:0] ar_payload_before;
  logic ar_held;

  assign ar_payload = {araddr, arlen, arid};

  always_ff @(posedge clk_i) begin
    ar_held <= rst_ni && arvalid && !arready;
    ar_payload_before <= ar_payload;
  end

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!checks_on) ar_held |-> arvalid && ar_payload == ar_payload_before);

  a_ar_fixed_fields :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      arvalid |-> arid == '0 && arsize == 3'd3 && arburst == 2'b01 && arcache == 4'b0011 &&
      arprot == 3'b000);

  a_ar_whole_lines :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      arvalid |-> araddr[4:0] == '0 && arlen[1:0] == 2'd3);

  a_ar_no_4k_crossing :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      arvalid |-> ({1'b0, araddr[11:0]} + {2'b00, arlen, 3'b000} + 13'd8) <= PageBytes);

  a_bursts_bounded :
  assert property (@(posedge clk_i) disable iff (!checks_on) outstanding <= 3'(MaxBursts));

  // SLICE HANDSHAKES
  logic [SliceW+1:0] wgt_payload;
  logic [SliceW+1:0] gain_payload;
  logic [SliceW+1:0] wgt_payload_before;
  logic [SliceW+1:0] gain_payload_before;
  wcmd_t cmd_before;
  err_rec_t log_rec_before;
  logic wgt_held;
  logic gain_held;
  logic cmd_held;
  logic log_held;

  assign wgt_payload  = {wgt_data, wgt_last, wgt_fin};
  assign gain_payload = {gain_data, gain_last, gain_fin};

  // an abort may withdraw a pending slice or command
  always_ff @(posedge clk_i) begin
    wgt_held <= rst_ni && wgt_valid && !wgt_ready && !abort;
    gain_held <= rst_ni && gain_valid && !gain_ready && !abort;
    cmd_held <= rst_ni && cmd_valid && !cmd_ready && !abort;
    log_held <= rst_ni && log_valid && !log_ready;
    wgt_payload_before <= wgt_payload;
    gain_payload_before <= gain_payload;
    cmd_before <= cmd;
    log_rec_before <= log_rec;
  end

  a_wgt_stable :
  assert property (@(posedge clk_i) disable iff (!checks_on) wgt_held |-> wgt_valid && wgt_payload == wgt_payload_before);

  a_gain_stable :
  assert property (@(posedge clk_i) disable iff (!checks_on) gain_held |-> gain_valid && gain_payload == gain_payload_before);

  a_one_destination :
  assert property (@(posedge clk_i) disable iff (!checks_on) !(wgt_valid && gain_valid));

  a_cmd_stable :
  assert property (@(posedge clk_i) disable iff (!checks_on) cmd_held && !abort |-> cmd_valid && cmd == cmd_before);

  // A frame that was dispatched with valid weights keeps streaming after an uncorrectable word
  // clears them, so the stream is checked against the loaded image.
  a_no_stream_without_weights :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      stream_read || wgt_valid || gain_valid |-> image_valid);

  a_weights_valid_needs_image :
  assert property (@(posedge clk_i) disable iff (!checks_on) weights_valid |-> image_valid);

  a_ue_clears_weights_valid :
  assert property (@(posedge clk_i) disable iff (!checks_on) ue_found |=> !weights_valid);

  a_ue_reported_while_valid :
  assert property (@(posedge clk_i) disable iff (!checks_on) ue_report |-> weights_valid);

  // STORE ACCESS
  a_one_access :
  assert property (@(posedge clk_i) disable iff (!checks_on) $onehot0(
      {load_write, stream_read, maint_grant}
  ));

  a_one_bank_request :
  assert property (@(posedge clk_i) disable iff (!checks_on) $onehot0(store_req));

  a_no_stream_during_load :
  assert property (@(posedge clk_i) disable iff (!checks_on) stream_read |-> !load_busy);

  a_stream_every_second_cycle :
  assert property (@(posedge clk_i) disable iff (!checks_on) stream_read |=> !stream_read);

  a_load_in_image :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      load_write |-> load_line < WgtLineW'(WgtImageLines));

  a_scrub_in_image :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      maint_access && scrub_op |-> maint_line < WgtLineW'(WgtImageLines));

  // QUEUE BOUNDS
  a_cmd_push_room :
  assert property (@(posedge clk_i) disable iff (!checks_on) cmd_push |-> cmd_count < 2'(CmdDepth));

  a_cmd_pop_data :
  assert property (@(posedge clk_i) disable iff (!checks_on) cmd_pop |-> cmd_count != '0);

  a_prefetch_push_room :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      prefetch_push |-> prefetch_count < 2'(PrefetchLines));

  a_prefetch_pop_data :
  assert property (@(posedge clk_i) disable iff (!checks_on) prefetch_pop |-> prefetch_count != '0);

  a_wb_push_room :
  assert property (@(posedge clk_i) disable iff (!checks_on) wb_push |-> wb_count < 3'(WbDepth));

  a_wb_pop_data :
  assert property (@(posedge clk_i) disable iff (!checks_on) wb_pop |-> wb_count != '0);

  a_queue_bounds :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      cmd_count <= 2'(CmdDepth) && prefetch_count <= 2'(PrefetchLines) &&
      wb_count <= 3'(WbDepth));

  // EVENT LOG
  a_log_stable :
  assert property (@(posedge clk_i) disable iff (!checks_on) log_held |-> log_valid && log_rec == log_rec_before);

  // COVER
  c_back_to_back_commands :
  cover property (@(posedge clk_i) disable iff (!checks_on) cmd_pop && prefetch_push);

  c_write_back_queue_full :
  cover property (@(posedge clk_i) disable iff (!checks_on) wb_count == 3'(WbDepth));

  c_stream_blocks_engine :
  cover property (@(posedge clk_i) disable iff (!checks_on) maint_access && stream_read);

  c_abort_with_stream :
  cover property (@(posedge clk_i) disable iff (!checks_on) abort && !idle);

  // DRAIN BOUND
  // The command queue, the reads in flight and the prefetch FIFO are cleared by the abort.
  // Write-backs and the scrubber are not part of idle and use only free bank cycles.
  localparam int unsigned DrainBound = 1;
  localparam int unsigned DrainW = $clog2(DrainBound + 2);

  logic drain_q;
  logic [DrainW-1:0] drain_cycles_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      drain_q <= 1'b0;
      drain_cycles_q <= '0;
    end else if (abort) begin
      drain_q <= 1'b1;
      drain_cycles_q <= DrainW'(1);
    end else if (drain_q && idle) begin
      drain_q <= 1'b0;
    end else if (drain_q && drain_cycles_q <= DrainW'(DrainBound)) begin
      drain_cycles_q <= drain_cycles_q + 1'b1;
    end
  end

  a_drain_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      drain_q && !idle |-> drain_cycles_q < DrainW'(DrainBound))
  else $error("weight stream not idle within %0d cycles of an abort", DrainBound);

  // An abort comes only in a network frame, and a load keeps the engine in bypass, so the
  // drain never waits for AXI read data.
  a_no_load_in_abort :
  assert property (@(posedge clk_i) disable iff (!checks_on) abort |-> !load_busy)
  else $error("abort while a weight load runs");

endmodule

bind lntl_wmem lntl_wmem_chk u_wmem_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .arid          (m_axi_arid),
    .araddr        (m_axi_araddr),
    .arlen         (m_axi_arlen),
    .arsize        (m_axi_arsize),
    .arburst       (m_axi_arburst),
    .arcache       (m_axi_arcache),
    .arprot        (m_axi_arprot),
    .arvalid       (m_axi_arvalid),
    .arready       (m_axi_arready),
    .rready        (m_axi_rready),
    .cmd_valid     (cmd.valid),
    .cmd_ready     (cmd.ready),
    .cmd           (cmd.cmd),
    .wgt_valid     (wgt.valid),
    .wgt_ready     (wgt.ready),
    .wgt_data      (wgt.data),
    .wgt_last      (wgt.last),
    .wgt_fin       (wgt.fin),
    .gain_valid    (gain.valid),
    .gain_ready    (gain.ready),
    .gain_data     (gain.data),
    .gain_last     (gain.last),
    .gain_fin      (gain.fin),
    .abort         (abort.abort),
    .idle          (abort.idle),
    .weights_valid (ctl.weights_valid),
    .image_valid   (image_valid),
    .ue_found      (stream_ue || maint_ue),
    .ue_report     (stream_ue_report || scrub_ue),
    .log_valid     (events.log_valid),
    .log_ready     (events.log_ready),
    .log_rec       (events.log_rec),
    .load_busy     (load_busy),
    .load_write    (load_write),
    .load_line     (load_line),
    .stream_read   (stream_read),
    .maint_grant   (maint_grant),
    .maint_access  (maint_access),
    .maint_line    (maint_line),
    .scrub_op      (scrub_op),
    .store_req     (store_req),
    .cmd_push      (u_stream.cmd_push),
    .cmd_pop       (u_stream.cmd_pop),
    .cmd_count     (u_stream.cmd_count),
    .prefetch_push (u_stream.prefetch_push),
    .prefetch_pop  (u_stream.prefetch_pop),
    .prefetch_count(u_stream.prefetch_count),
    .wb_push       (u_scrub.u_wb_queue.push_i),
    .wb_pop        (u_scrub.wb_pop),
    .wb_count      (u_scrub.wb_count),
    .outstanding   (u_loader.outstanding)
);
