// Weight store: SECDED banks, the weight stream, write-backs, scrubber and loader.
module lntl_wmem
  import lntl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    lntl_wcmd_if.sink    cmd,
    lntl_slice_if.source wgt,
    lntl_slice_if.source gain,
    lntl_wctl_if.wmem    ctl,
    lntl_reg_if.wmem     regs,

    // WEIGHT LOAD, AXI4 READ
    output logic [   AxiIdW-1:0] m_axi_arid,
    output logic [ AxiAddrW-1:0] m_axi_araddr,
    output logic [  AxiLenW-1:0] m_axi_arlen,
    output logic [ AxiSizeW-1:0] m_axi_arsize,
    output logic [AxiBurstW-1:0] m_axi_arburst,
    output logic [AxiCacheW-1:0] m_axi_arcache,
    output logic [ AxiProtW-1:0] m_axi_arprot,
    output logic                 m_axi_arvalid,
    input  logic                 m_axi_arready,
    input  logic [   AxiIdW-1:0] m_axi_rid,
    input  logic [ AxiDataW-1:0] m_axi_rdata,
    input  logic [ AxiRespW-1:0] m_axi_rresp,
    input  logic                 m_axi_rlast,
    input  logic                 m_axi_rvalid,
    output logic                 m_axi_rready,

    lntl_abort_if.unit   abort,
    lntl_event_if.source events
);

  localparam int unsigned BankW = WgtLineW - BankAddrW;

  typedef logic [BankW-1:0] bank_t;

  logic read_valid;
  logic read_stream;
  wgt_line_t read_line;
  logic [WgtBanks-1:0] read_banks;

  // LOADER
  logic load_busy;
  logic load_done;
  logic load_ok;
  logic image_valid;  // last load completed with a matching CRC
  logic weights_valid;
  logic word_lost_q;  // uncorrectable word found since that load
  logic [31:0] crc_value;
  logic load_write;
  wgt_line_t load_line;
  logic [LineW-1:0] load_data;
  logic crc_fail;
  logic axi_error;
  wgt_line_t axi_error_line;
  logic [1:0] axi_error_word;
  logic stray;

  lntl_wmem_loader u_loader (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (ctl.load_start),
      .base_i         (regs.load_addr),
      .crc_expect_i   (regs.crc_expect),
      .busy_o         (load_busy),
      .done_o         (load_done),
      .ok_o           (load_ok),
      .weights_valid_o(image_valid),
      .crc_value_o    (crc_value),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .write_o        (load_write),
      .write_line_o   (load_line),
      .write_data_o   (load_data),
      .crc_fail_o     (crc_fail),
      .axi_error_o    (axi_error),
      .error_line_o   (axi_error_line),
      .error_word_o   (axi_error_word),
      .stray_o        (stray)
  );

  assign weights_valid = image_valid && !word_lost_q;
  assign ctl.weights_valid = weights_valid;
  assign ctl.load_done = load_done;
  assign ctl.load_ok = load_ok;
  assign regs.weights_valid = weights_valid;
  assign regs.load_busy = load_busy;
  assign regs.load_done = load_done;
  assign regs.load_ok = load_ok;
  assign regs.crc_value = crc_value;

  // STREAM
  logic stream_read;
  wgt_line_t stream_line;
  logic stream_resp;
  logic stream_take;
  logic slice_valid;
  wdest_e slice_dest;
  slice_t slice;
  logic slice_fin;
  logic slice_ready;
  logic [LineW-1:0] decoded_data;

  lntl_wmem_stream u_stream (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cmd_valid_i  (cmd.valid),
      .cmd_i        (cmd.cmd),
      .cmd_ready_o  (cmd.ready),
      .abort_i      (abort.abort),
      .hold_i       (load_busy),
      .idle_o       (abort.idle),
      .read_o       (stream_read),
      .read_line_o  (stream_line),
      .resp_valid_i (stream_resp),
      .resp_data_i  (decoded_data),
      .resp_take_o  (stream_take),
      .slice_valid_o(slice_valid),
      .slice_dest_o (slice_dest),
      .slice_o      (slice),
      .slice_fin_o  (slice_fin),
      .slice_ready_i(slice_ready)
  );

  // The store does not know row lengths, so last marks the end of a command, like fin.
  assign wgt.valid = slice_valid && (slice_dest == WdestMac);
  assign wgt.data = slice;
  assign wgt.last = slice_fin;
  assign wgt.fin = slice_fin;
  assign gain.valid = slice_valid && (slice_dest == WdestPost);
  assign gain.data = slice;
  assign gain.last = slice_fin;
  assign gain.fin = slice_fin;
  assign slice_ready = (slice_dest == WdestMac) ? wgt.ready : gain.ready;

  // WRITE-BACKS AND SCRUBBER
  logic wb_push;
  logic wb_drop;
  logic maint_access;
  logic maint_write;
  wgt_line_t maint_line;
  logic [LineW-1:0] maint_data;
  logic maint_grant;
  logic maint_resp;
  logic maint_waiting;
  logic scrub_op;
  logic [WordsPerLine-1:0] decoded_corrected;
  logic [WordsPerLine-1:0] decoded_uncorrectable;
  logic other_access;
  bank_t other_bank;

  lntl_wmem_scrub u_scrub (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .flush_i             (ctl.load_start),
      .wb_push_i           (wb_push),
      .wb_line_i           (read_line),
      .wb_drop_o           (wb_drop),
      .scrub_run_i         (weights_valid && regs.scrub_en),
      .scrub_interval_i    (regs.scrub_interval),
      .other_access_i      (other_access),
      .other_bank_i        (other_bank),
      .access_o            (maint_access),
      .access_write_o      (maint_write),
      .access_line_o       (maint_line),
      .write_data_o        (maint_data),
      .grant_i             (maint_grant),
      .resp_valid_i        (maint_resp),
      .resp_data_i         (decoded_data),
      .resp_corrected_i    (decoded_corrected),
      .resp_uncorrectable_i(decoded_uncorrectable),
      .waiting_o           (maint_waiting),
      .scrub_op_o          (scrub_op)
  );

  // STORE ACCESS
  // One access a cycle: a load write, else a stream read, else the engine.
  logic access_valid;
  logic access_write;
  wgt_line_t access_line;
  logic [LineW-1:0] access_data;
  logic [CheckW-1:0] access_check;
  logic access_is_stream;

  always_comb begin
    access_valid = 1'b0;
    access_write = 1'b0;
    access_line = '0;
    access_data = maint_data;
    access_is_stream = 1'b0;
    if (load_write) begin
      access_valid = 1'b1;
      access_write = 1'b1;
      access_line  = load_line;
      access_data  = load_data;
    end else if (stream_read) begin
      access_valid = 1'b1;
      access_line = stream_line;
      access_is_stream = 1'b1;
    end else if (maint_access) begin
      access_valid = 1'b1;
      access_write = maint_write;
      access_line  = maint_line;
    end
  end

  assign maint_grant = maint_access && !load_write && !stream_read;
  assign other_access = load_write || stream_read;
  assign other_bank = load_write ? load_line[WgtLineW-1:BankAddrW] :
      stream_line[WgtLineW-1:BankAddrW];

  for (genvar w = 0; w < WordsPerLine; w++) begin : g_encode
    lntl_secded_enc u_enc (
        .data_i (access_data[w*WordW+:WordW]),
        .check_o(access_check[w*WordCheckW+:WordCheckW])
    );
  end

  // STORE REQUEST REGISTER
  // Each bank group gets its own copy of the row, write enable and write data, so that no register
  // drives all 36 macros. The copies are kept apart in synthesis, which would otherwise merge them.
  localparam int unsigned BankGroups = 3;
  localparam int unsigned GroupBanks = WgtBanks / BankGroups;

  logic [WgtBanks-1:0] bank_req;
  logic [WgtBanks-1:0] store_req;
  logic store_read;
  logic store_stream;
  wgt_line_t store_line;
  (* keep *) logic [BankGroups-1:0] store_write;
  (* keep *) logic [BankAddrW-1:0] store_row[BankGroups];
  (* keep *) logic [EccLineW-1:0] store_wdata[BankGroups];

  for (genvar b = 0; b < WgtBanks; b++) begin : g_bank_req
    assign bank_req[b] = access_valid && (access_line[WgtLineW-1:BankAddrW] == BankW'(b));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      store_req    <= '0;
      store_read   <= 1'b0;
      store_stream <= 1'b0;
      store_line   <= '0;
      store_write  <= '0;
    end else begin
      store_req    <= bank_req;
      store_read   <= access_valid && !access_write;
      store_stream <= access_is_stream;
      store_line   <= access_line;
      store_write  <= {BankGroups{access_write}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (access_valid) begin
      for (int g = 0; g < BankGroups; g++) begin
        store_row[g]   <= access_line[BankAddrW-1:0];
        store_wdata[g] <= {access_check, access_data};
      end
    end
  end

  // BANKS
  logic [EccLineW-1:0] bank_rdata[WgtBanks];

  for (genvar b = 0; b < WgtBanks; b++) begin : g_bank
    lntl_ram_line u_ram (
        .clk_i  (clk_i),
        .req_i  (store_req[b]),
        .we_i   (store_write[b/GroupBanks]),
        .addr_i (store_row[b/GroupBanks]),
        .wdata_i(store_wdata[b/GroupBanks]),
        .rdata_o(bank_rdata[b])
    );
  end

  // READ TAG
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_valid  <= 1'b0;
      read_stream <= 1'b0;
      read_line   <= '0;
      read_banks  <= '0;
    end else begin
      read_valid  <= store_read;
      read_stream <= store_stream;
      read_line   <= store_line;
      read_banks  <= store_read ? store_req : '0;
    end
  end

  // DECODE
  // A line past the last bank reads as zero, which decodes clean.
  logic [EccLineW-1:0] read_ecc_line;

  always_comb begin
    read_ecc_line = '0;
    for (int b = 0; b < WgtBanks; b++) begin
      read_ecc_line |= bank_rdata[b] & {EccLineW{read_banks[b]}};
    end
  end

  for (genvar w = 0; w < WordsPerLine; w++) begin : g_decode
    lntl_secded_dec u_dec (
        .data_i         (read_ecc_line[w*WordW+:WordW]),
        .check_i        (read_ecc_line[LineW+w*WordCheckW+:WordCheckW]),
        .data_o         (decoded_data[w*WordW+:WordW]),
        .corrected_o    (decoded_corrected[w]),
        .uncorrectable_o(decoded_uncorrectable[w])
    );
  end

  assign stream_resp = read_valid && read_stream;
  assign maint_resp  = read_valid && !read_stream && maint_waiting;

  // READ OUTCOMES
  logic any_corrected;
  logic any_uncorrectable;
  logic [1:0] first_corrected;
  logic [1:0] first_uncorrectable;
  logic stream_ce;
  logic stream_ue;
  logic stream_ue_report;
  logic maint_ue;
  logic scrub_ce;
  logic scrub_ue;

  always_comb begin
    first_corrected = '0;
    first_uncorrectable = '0;
    for (int w = WordsPerLine - 1; w >= 0; w--) begin
      if (decoded_corrected[w]) begin
        first_corrected = 2'(w);
      end
      if (decoded_uncorrectable[w]) begin
        first_uncorrectable = 2'(w);
      end
    end
  end

  assign any_corrected = |decoded_corrected;
  assign any_uncorrectable = |decoded_uncorrectable;
  assign stream_ce = stream_take && any_corrected;
  assign stream_ue = stream_take && any_uncorrectable;
  assign maint_ue = maint_resp && any_uncorrectable;

  // A write-back re-read does not count its corrected word, because the stream already did. A
  // scrubbed line with an uncorrectable word is left as it is, so only that word is counted.
  assign scrub_ce = maint_resp && scrub_op && any_corrected && !any_uncorrectable;

  // UNCORRECTABLE WORD
  // The first uncorrectable word after a good load clears WEIGHTS_VALID, which also stops the
  // scrubber. Words found later in the same image are not reported, so the host sees one record
  // and one interrupt. The stream pulse to the sequencer is kept, because a network frame that
  // reads a bad word must still be aborted.
  assign stream_ue_report = stream_ue && weights_valid;
  assign scrub_ue = maint_ue && weights_valid;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      word_lost_q <= 1'b0;
    end else if (ctl.load_start) begin
      word_lost_q <= 1'b0;
    end else if (stream_ue || maint_ue) begin
      word_lost_q <= 1'b1;
    end
  end

  // A line with an uncorrectable word is not queued, because its re-read would fail too.
  assign wb_push = stream_ce && !any_uncorrectable && !load_busy && !ctl.load_start;

  // EVENTS
  logic [Events-1:0] inc;
  logic new_record;
  err_rec_t record;

  always_comb begin
    inc = '0;
    inc[EvWCe] = stream_ce || scrub_ce;
    inc[EvWUe] = stream_ue_report;
    inc[EvWScrubUe] = scrub_ue;
    inc[EvWWbDrop] = wb_drop;
    inc[EvCrcFail] = crc_fail;
    inc[EvAxiErr] = axi_error;
    inc[EvStrayR] = stray;
  end

  // one record a cycle, the most severe first
  always_comb begin
    new_record = 1'b1;
    record = '{
        kind: EvWUe,
        layer: '0,
        where: read_line,
        word: first_uncorrectable,
        seq: regs.frame_seq
    };
    if (stream_ue_report) begin
      record.kind = EvWUe;
    end else if (scrub_ue) begin
      record.kind = EvWScrubUe;
    end else if (axi_error) begin
      record.kind  = EvAxiErr;
      record.where = axi_error_line;
      record.word  = axi_error_word;
    end else if (crc_fail) begin
      record.kind  = EvCrcFail;
      record.where = '0;
      record.word  = '0;
    end else if (wb_drop) begin
      record.kind = EvWWbDrop;
      record.word = first_corrected;
    end else if (stream_ce || scrub_ce) begin
      record.kind = EvWCe;
      record.word = first_corrected;
    end else if (stray) begin
      record.kind  = EvStrayR;
      record.where = '0;
      record.word  = '0;
    end else begin
      new_record = 1'b0;
    end
  end

  // A cycle keeps at most one record, and none while the pending record waits. The rest are lost.
  logic [LogDropW-1:0] record_count;
  logic record_kept;
  logic [LogDropW-1:0] record_lost;

  assign record_count = LogDropW'($countones(inc));
  assign record_kept  = new_record && (!events.log_valid || events.log_ready);
  assign record_lost  = record_count - LogDropW'(record_kept);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      events.inc       <= '0;
      events.log_valid <= 1'b0;
      events.log_drop  <= '0;
    end else begin
      events.inc      <= inc;
      events.log_drop <= record_lost;
      if (events.log_valid && events.log_ready) begin
        events.log_valid <= 1'b0;
      end
      if (record_kept) begin
        events.log_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_kept) begin
      events.log_rec <= record;
    end
  end

  // ERROR PULSES
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctl.stream_ue <= 1'b0;
      ctl.scrub_ue  <= 1'b0;
    end else begin
      ctl.stream_ue <= stream_ue;
      ctl.scrub_ue  <= scrub_ue;
    end
  end

endmodule
