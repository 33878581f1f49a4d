// Unmutated and mutated weight loaders side by side, with the invariant that ties their states.
module lntl_wmem_loader_miter
  import lntl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic              start_i,
    input logic [      31:0] base_i,
    input logic [      31:0] crc_expect_i,
    input logic              m_axi_arready,
    input logic [AxiIdW-1:0] m_axi_rid,
    input logic [ WordW-1:0] m_axi_rdata,
    input logic [       1:0] m_axi_rresp,
    input logic              m_axi_rlast,
    input logic              m_axi_rvalid
);

  // OUTPUTS
  typedef struct packed {
    logic              busy;
    logic              done;
    logic              ok;
    logic              weights_valid;
    logic [31:0]       crc_value;
    logic [AxiIdW-1:0] arid;
    logic [31:0]       araddr;
    logic [7:0]        arlen;
    logic [2:0]        arsize;
    logic [1:0]        arburst;
    logic [3:0]        arcache;
    logic [2:0]        arprot;
    logic              arvalid;
    logic              rready;
    logic              write;
    wgt_line_t         write_line;
    logic [LineW-1:0]  write_data;
    logic              crc_fail;
    logic              axi_error;
    wgt_line_t         error_line;
    logic [1:0]        error_word;
    logic              stray;
  } loader_out_t;

  loader_out_t gold_out;
  loader_out_t gate_out;

  lntl_wmem_loader_gold gold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .base_i         (base_i),
      .crc_expect_i   (crc_expect_i),
      .busy_o         (gold_out.busy),
      .done_o         (gold_out.done),
      .ok_o           (gold_out.ok),
      .weights_valid_o(gold_out.weights_valid),
      .crc_value_o    (gold_out.crc_value),
      .m_axi_arid     (gold_out.arid),
      .m_axi_araddr   (gold_out.araddr),
      .m_axi_arlen    (gold_out.arlen),
      .m_axi_arsize   (gold_out.arsize),
      .m_axi_arburst  (gold_out.arburst),
      .m_axi_arcache  (gold_out.arcache),
      .m_axi_arprot   (gold_out.arprot),
      .m_axi_arvalid  (gold_out.arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (gold_out.rready),
      .write_o        (gold_out.write),
      .write_line_o   (gold_out.write_line),
      .write_data_o   (gold_out.write_data),
      .crc_fail_o     (gold_out.crc_fail),
      .axi_error_o    (gold_out.axi_error),
      .error_line_o   (gold_out.error_line),
      .error_word_o   (gold_out.error_word),
      .stray_o        (gold_out.stray)
  );

  lntl_wmem_loader gate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .base_i         (base_i),
      .crc_expect_i   (crc_expect_i),
      .busy_o         (gate_out.busy),
      .done_o         (gate_out.done),
      .ok_o           (gate_out.ok),
      .weights_valid_o(gate_out.weights_valid),
      .crc_value_o    (gate_out.crc_value),
      .m_axi_arid     (gate_out.arid),
      .m_axi_araddr   (gate_out.araddr),
      .m_axi_arlen    (gate_out.arlen),
      .m_axi_arsize   (gate_out.arsize),
      .m_axi_arburst  (gate_out.arburst),
      .m_axi_arcache  (gate_out.arcache),
      .m_axi_arprot   (gate_out.arprot),
      .m_axi_arvalid  (gate_out.arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (gate_out.rready),
      .write_o        (gate_out.write),
      .write_line_o   (gate_out.write_line),
      .write_data_o   (gate_out.write_data),
      .crc_fail_o     (gate_out.crc_fail),
      .axi_error_o    (gate_out.axi_error),
      .error_line_o   (gate_out.error_line),
      .error_word_o   (gate_out.error_word),
      .stray_o        (gate_out.stray)
  );

  // EQUAL OUTPUTS
  always_comb begin
    assert (gold_out == gate_out);
  end

  // STRENGTHENING INVARIANT
  // The burst address may differ only once no beat is left to issue, because the next load
  // start writes it before it is read again. Every other register is equal.
  always_comb begin
    assert (gold.issue_left == gate.issue_left);
    assert (gold.issue_left == '0 || gold.next_addr == gate.next_addr);
    assert (gold.state == gate.state);
    assert (gold.restart == gate.restart);
    assert (gold.failed == gate.failed);
    assert (gold.base == gate.base);
    assert (gold.received == gate.received);
    assert (gold.outstanding == gate.outstanding);
    assert (gold.ar_valid == gate.ar_valid);
    assert (gold.ar_addr == gate.ar_addr);
    assert (gold.ar_len == gate.ar_len);
    assert (gold.beat_valid == gate.beat_valid);
    assert (gold.beat_ours == gate.beat_ours);
    assert (gold.beat_data == gate.beat_data);
    assert (gold.beat_error == gate.beat_error);
    assert (gold.beat_last == gate.beat_last);
    assert (gold.line_buffer[0] == gate.line_buffer[0]);
    assert (gold.line_buffer[1] == gate.line_buffer[1]);
    assert (gold.line_buffer[2] == gate.line_buffer[2]);
    assert (gold.u_crc.state == gate.u_crc.state);
  end

endmodule
