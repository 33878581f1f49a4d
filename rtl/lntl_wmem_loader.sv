// AXI4 read manager that loads the weight image into the store and checks its CRC-32.
module lntl_wmem_loader
  import lntl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CONTROL
    input  logic        start_i,
    input  logic [31:0] base_i,
    input  logic [31:0] crc_expect_i,
    output logic        busy_o,
    output logic        done_o,           // pulse
    output logic        ok_o,             // result of the last load, valid with done_o
    output logic        weights_valid_o,
    output logic [31:0] crc_value_o,

    // AXI4 READ
    output logic [AxiIdW-1:0] m_axi_arid,
    output logic [      31:0] m_axi_araddr,
    output logic [       7:0] m_axi_arlen,
    output logic [       2:0] m_axi_arsize,
    output logic [       1:0] m_axi_arburst,
    output logic [       3:0] m_axi_arcache,
    output logic [       2:0] m_axi_arprot,
    output logic              m_axi_arvalid,
    input  logic              m_axi_arready,
    input  logic [AxiIdW-1:0] m_axi_rid,
    input  logic [ WordW-1:0] m_axi_rdata,
    input  logic [       1:0] m_axi_rresp,
    input  logic              m_axi_rlast,
    input  logic              m_axi_rvalid,
    output logic              m_axi_rready,

    // LINE WRITES
    output logic                  write_o,
    output wgt_line_t             write_line_o,
    output logic      [LineW-1:0] write_data_o,

    // EVENTS
    output logic            crc_fail_o,
    output logic            axi_error_o,
    output wgt_line_t       error_line_o,
    output logic      [1:0] error_word_o,
    output logic            stray_o
);

  localparam int unsigned BeatBytes = WordW / 8;
  localparam int unsigned ImageBeats = WgtImageBytes / BeatBytes;  // 17,480
  localparam int unsigned BeatCountW = $clog2(ImageBeats + 1);
  localparam int unsigned MaxBursts = 4;
  localparam int unsigned BurstCountW = $clog2(MaxBursts + 1);
  localparam int unsigned MaxBurstBeats = 256;
  localparam int unsigned PageBeats = 4096 / BeatBytes;
  localparam int unsigned PageBeatW = $clog2(PageBeats + 1);
  localparam int unsigned LineAlignW = 5;  // 32-byte lines
  localparam logic [AxiIdW-1:0] LoadId = '0;
  localparam logic [2:0] BeatSize = 3'd3;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] LoadCache = 4'b0011;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [2:0] LoadProt = 3'b000;

  typedef enum logic [1:0] {
    LoadIdle,
    LoadRun,
    LoadDrain,
    LoadCheck
  } load_state_e;

  load_state_e state;
  logic restart;
  logic failed;
  logic [31:LineAlignW] base;
  logic [31:0] next_addr;
  logic [BeatCountW-1:0] issue_left;
  logic [BeatCountW-1:0] received;
  logic [BurstCountW-1:0] outstanding;

  logic ar_valid;
  logic [31:0] ar_addr;
  logic [7:0] ar_len;

  logic beat_valid;
  logic beat_ours;
  logic [WordW-1:0] beat_data;
  logic beat_error;
  logic beat_last;
  logic [WordW-1:0] line_buffer[WordsPerLine-1];

  logic [31:0] crc;
  logic init;

  // low address bits ignored
  logic unused_base;
  assign unused_base  = ^base_i[LineAlignW-1:0];

  // R BEAT REGISTER
  // RREADY is low only in reset. Line writes have the store to themselves while a load runs, so
  // the loader never stalls R.
  assign m_axi_rready = rst_ni;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= m_axi_rvalid && m_axi_rready;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid && m_axi_rready) begin
      beat_ours  <= m_axi_rid == LoadId;
      beat_data  <= m_axi_rdata;
      beat_error <= m_axi_rresp != RespOkay;
      beat_last  <= m_axi_rlast;
    end
  end

  // BEAT CLASSES
  logic beat_expected;
  logic beat_stray;
  logic beat_used;
  logic burst_done;
  logic image_done;

  // A beat with no burst outstanding, or with a foreign ID, is stray.
  assign beat_expected = beat_valid && beat_ours && (outstanding != '0);
  assign beat_stray = beat_valid && !beat_expected;
  assign beat_used = beat_expected && (state == LoadRun) && !beat_error;
  assign burst_done = beat_expected && beat_last;
  assign image_done = beat_used && (received == BeatCountW'(ImageBeats - 1));

  // BURST SIZE
  logic [PageBeatW-1:0] to_page;
  logic [BeatCountW-1:0] burst_beats;
  logic issue;

  assign to_page = PageBeatW'(PageBeats) - PageBeatW'(next_addr[11:3]);

  always_comb begin
    burst_beats = BeatCountW'(MaxBurstBeats);
    if (BeatCountW'(to_page) < burst_beats) begin
      burst_beats = BeatCountW'(to_page);
    end
    if (issue_left < burst_beats) begin
      burst_beats = issue_left;
    end
  end

  // A burst never crosses 4 KiB, so the page number steps only when a burst ends on the
  // boundary. Only the 9-bit beat offset is added, which keeps the carry out of the upper bits.
  logic page_end;
  logic [31:12] next_page;
  logic [11:3] next_offset;

  assign page_end = (to_page <= PageBeatW'(MaxBurstBeats)) && (issue_left >= BeatCountW'(to_page));
  assign next_page = page_end ? next_addr[31:12] + 1'b1 : next_addr[31:12];
  assign next_offset = page_end ? '0 : next_addr[11:3] + burst_beats[8:0];

  assign issue = (state == LoadRun) && (issue_left != '0) &&
      (outstanding < BurstCountW'(MaxBursts)) && (!ar_valid || m_axi_arready);

  // AR CHANNEL
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ar_valid <= 1'b0;
    end else if (issue) begin
      ar_valid <= 1'b1;
    end else if (m_axi_arready) begin
      ar_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      ar_addr <= next_addr;
      ar_len  <= 8'(burst_beats - 1'b1);
    end
  end

  assign m_axi_arid = LoadId;
  assign m_axi_araddr = ar_addr;
  assign m_axi_arlen = ar_len;
  assign m_axi_arsize = BeatSize;
  assign m_axi_arburst = BurstIncr;
  assign m_axi_arcache = LoadCache;
  assign m_axi_arprot = LoadProt;
  assign m_axi_arvalid = rst_ni && ar_valid;

  // BURST AND BEAT COUNTS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      outstanding <= '0;
    end else if (issue && !burst_done) begin
      outstanding <= outstanding + 1'b1;
    end else if (burst_done && !issue) begin
      outstanding <= outstanding - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      next_addr  <= '0;
      issue_left <= '0;
      received   <= '0;
    end else if (init) begin
      next_addr  <= {base, LineAlignW'(0)};
      issue_left <= BeatCountW'(ImageBeats);
      received   <= '0;
    end else begin
      if (issue) begin
        next_addr  <= {next_page, next_offset, 3'b000};
        issue_left <= issue_left - burst_beats;
      end
      if (beat_used) begin
        received <= received + 1'b1;
      end
    end
  end

  // LOAD STATE
  // Every burst ended but the image is not complete: a burst was cut short by an early RLAST.
  logic short_image;
  logic read_fault;

  assign short_image = (issue_left == '0) && (outstanding == '0);
  assign read_fault = (beat_expected && beat_error) || short_image;
  assign init = (state == LoadDrain) && restart && (outstanding == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state   <= LoadIdle;
      restart <= 1'b0;
      failed  <= 1'b0;
      base    <= '0;
    end else if (start_i) begin
      state   <= LoadDrain;
      restart <= 1'b1;
      base    <= base_i[31:LineAlignW];
    end else begin
      unique case (state)
        LoadRun: begin
          if (read_fault) begin
            state  <= LoadDrain;
            failed <= 1'b1;
          end else if (image_done) begin
            state <= LoadCheck;
          end
        end
        LoadDrain: begin
          if (outstanding == '0) begin
            if (restart) begin
              state   <= LoadRun;
              restart <= 1'b0;
              failed  <= 1'b0;
            end else begin
              state <= LoadCheck;
            end
          end
        end
        LoadCheck: state <= LoadIdle;
        default:   state <= LoadIdle;
      endcase
    end
  end

  // FIRST READ ERROR
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      error_line_o <= '0;
      error_word_o <= '0;
    end else if ((state == LoadRun) && read_fault) begin
      error_line_o <= received[BeatCountW-1:2];
      error_word_o <= received[1:0];
    end
  end

  // LINE ASSEMBLY
  always_ff @(posedge clk_i) begin
    if (beat_used && (received[1:0] != 2'd3)) begin
      line_buffer[received[1:0]] <= beat_data;
    end
  end

  assign write_o = beat_used && (received[1:0] == 2'd3);
  assign write_line_o = received[BeatCountW-1:2];
  assign write_data_o = {beat_data, line_buffer[2], line_buffer[1], line_buffer[0]};

  // CRC
  lntl_crc32 u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(init),
      .valid_i(beat_used),
      .data_i (beat_data),
      .crc_o  (crc)
  );

  // RESULT
  logic check;
  logic crc_match;

  assign check = (state == LoadCheck) && !start_i;
  assign crc_match = crc == crc_expect_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_o          <= 1'b0;
      ok_o            <= 1'b0;
      weights_valid_o <= 1'b0;
      crc_value_o     <= '0;
      crc_fail_o      <= 1'b0;
      axi_error_o     <= 1'b0;
      stray_o         <= 1'b0;
    end else begin
      done_o      <= check;
      crc_fail_o  <= check && !failed && !crc_match;
      axi_error_o <= check && failed;
      stray_o     <= beat_stray;
      if (start_i) begin
        weights_valid_o <= 1'b0;
      end else if (check) begin
        ok_o            <= !failed && crc_match;
        weights_valid_o <= !failed && crc_match;
        crc_value_o     <= crc;
      end
    end
  end

  assign busy_o = state != LoadIdle;

endmodule
