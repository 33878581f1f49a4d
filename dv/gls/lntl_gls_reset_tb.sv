// Reset from an unknown state: the control outputs of the netlist must be known once reset is released.
module lntl_gls_reset_tb;

  localparam realtime HalfPeriod = 0.938ns;  // 533 MHz
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned CheckCycles = 64;
  localparam int unsigned AxiIdW = 4;

  logic              clk_i;
  logic              rst_ni;

  // FEATURE STREAM
  logic [     127:0] s_axis_feat_tdata;
  logic [      15:0] s_axis_feat_tuser;
  logic              s_axis_feat_tlast;
  logic              s_axis_feat_tvalid;
  logic              s_axis_feat_tready;

  // MASK STREAM
  logic [     127:0] m_axis_mask_tdata;
  logic [      16:0] m_axis_mask_tuser;
  logic              m_axis_mask_tlast;
  logic              m_axis_mask_tvalid;
  logic              m_axis_mask_tready;

  // WEIGHT LOAD
  logic [AxiIdW-1:0] m_axi_arid;
  logic [      31:0] m_axi_araddr;
  logic [       7:0] m_axi_arlen;
  logic [       2:0] m_axi_arsize;
  logic [       1:0] m_axi_arburst;
  logic [       3:0] m_axi_arcache;
  logic [       2:0] m_axi_arprot;
  logic              m_axi_arvalid;
  logic              m_axi_arready;
  logic [AxiIdW-1:0] m_axi_rid;
  logic [      63:0] m_axi_rdata;
  logic [       1:0] m_axi_rresp;
  logic              m_axi_rlast;
  logic              m_axi_rvalid;
  logic              m_axi_rready;

  // CONTROL
  logic              s_apb_psel;
  logic              s_apb_penable;
  logic              s_apb_pwrite;
  logic [      11:0] s_apb_paddr;
  logic [      31:0] s_apb_pwdata;
  logic [       3:0] s_apb_pstrb;
  logic [       2:0] s_apb_pprot;
  logic [      31:0] s_apb_prdata;
  logic              s_apb_pready;
  logic              s_apb_pslverr;
  logic              irq_o;

  lntl_attn u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .s_axis_feat_tdata (s_axis_feat_tdata),
      .s_axis_feat_tuser (s_axis_feat_tuser),
      .s_axis_feat_tlast (s_axis_feat_tlast),
      .s_axis_feat_tvalid(s_axis_feat_tvalid),
      .s_axis_feat_tready(s_axis_feat_tready),
      .m_axis_mask_tdata (m_axis_mask_tdata),
      .m_axis_mask_tuser (m_axis_mask_tuser),
      .m_axis_mask_tlast (m_axis_mask_tlast),
      .m_axis_mask_tvalid(m_axis_mask_tvalid),
      .m_axis_mask_tready(m_axis_mask_tready),
      .m_axi_arid        (m_axi_arid),
      .m_axi_araddr      (m_axi_araddr),
      .m_axi_arlen       (m_axi_arlen),
      .m_axi_arsize      (m_axi_arsize),
      .m_axi_arburst     (m_axi_arburst),
      .m_axi_arcache     (m_axi_arcache),
      .m_axi_arprot      (m_axi_arprot),
      .m_axi_arvalid     (m_axi_arvalid),
      .m_axi_arready     (m_axi_arready),
      .m_axi_rid         (m_axi_rid),
      .m_axi_rdata       (m_axi_rdata),
      .m_axi_rresp       (m_axi_rresp),
      .m_axi_rlast       (m_axi_rlast),
      .m_axi_rvalid      (m_axi_rvalid),
      .m_axi_rready      (m_axi_rready),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_pprot       (s_apb_pprot),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pready      (s_apb_pready),
      .s_apb_pslverr     (s_apb_pslverr),
      .irq_o             (irq_o)
  );

  // CLOCK
  initial clk_i = 1'b0;
  always #(HalfPeriod) clk_i = ~clk_i;

  // CONTROL OUTPUTS
  logic [6:0] control;
  int unsigned failures;
  int unsigned start_unknown;

  assign control = {
    s_axis_feat_tready,
    m_axis_mask_tvalid,
    m_axi_arvalid,
    m_axi_rready,
    s_apb_pready,
    s_apb_pslverr,
    irq_o
  };

  task automatic expect_known(input string phase, input int unsigned cycle);
    if ($isunknown(control)) begin
      failures++;
      $error("%s cycle %0d: control outputs unknown: tready %b tvalid %b arvalid %b rready %b pready %b pslverr %b irq %b",
             phase, cycle, s_axis_feat_tready, m_axis_mask_tvalid, m_axi_arvalid, m_axi_rready,
             s_apb_pready, s_apb_pslverr, irq_o);
    end
  endtask

  function automatic int unsigned unknown_bits();
    logic [511:0] outputs;
    int unsigned count;
    outputs = {
      s_axis_feat_tready,
      m_axis_mask_tdata,
      m_axis_mask_tuser,
      m_axis_mask_tlast,
      m_axis_mask_tvalid,
      m_axi_arid,
      m_axi_araddr,
      m_axi_arlen,
      m_axi_arsize,
      m_axi_arburst,
      m_axi_arcache,
      m_axi_arprot,
      m_axi_arvalid,
      m_axi_rready,
      s_apb_prdata,
      s_apb_pready,
      s_apb_pslverr,
      irq_o
    };
    count = 0;
    for (int index = 0; index < $bits(outputs); index++) begin
      count += int'($isunknown(outputs[index]));
    end
    return count;
  endfunction

  // The interface specification gives these levels for an idle block after reset.
  task automatic expect_idle(input int unsigned cycle);
    if (s_axis_feat_tready !== 1'b1 || m_axis_mask_tvalid !== 1'b0 || m_axi_arvalid !== 1'b0
        || m_axi_rready !== 1'b1 || irq_o !== 1'b0) begin
      failures++;
      $error("after reset cycle %0d: tready %b tvalid %b arvalid %b rready %b irq %b, expected 1 0 0 1 0",
             cycle, s_axis_feat_tready, m_axis_mask_tvalid, m_axi_arvalid, m_axi_rready, irq_o);
    end
  endtask

  // STIMULUS
  // Every input is driven to its idle level from time zero; only the state inside starts unknown.
  initial begin
    failures = 0;
    rst_ni = 1'b0;
    s_axis_feat_tdata = '0;
    s_axis_feat_tuser = '0;
    s_axis_feat_tlast = 1'b0;
    s_axis_feat_tvalid = 1'b0;
    m_axis_mask_tready = 1'b1;
    m_axi_arready = 1'b0;
    m_axi_rid = '0;
    m_axi_rdata = '0;
    m_axi_rresp = '0;
    m_axi_rlast = 1'b0;
    m_axi_rvalid = 1'b0;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_paddr = '0;
    s_apb_pwdata = '0;
    s_apb_pstrb = '0;
    s_apb_pprot = '0;

    // The run must start from X, or the check below proves nothing.
    #(HalfPeriod / 2);
    start_unknown = unknown_bits();
    $display("before the first clock edge: %0d output bits unknown, control outputs %b", start_unknown,
             control);
    if (start_unknown == 0) begin
      failures++;
      $error("no output bit is unknown before the first clock edge, so the state did not start at X");
    end

    repeat (ResetCycles) @(posedge clk_i);
    #(HalfPeriod / 2);
    expect_known("in reset", ResetCycles);
    rst_ni = 1'b1;

    for (int unsigned cycle = 0; cycle < CheckCycles; cycle++) begin
      @(posedge clk_i);
      #(HalfPeriod / 2);
      expect_known("after reset", cycle);
      expect_idle(cycle);
    end

    if (failures == 0) begin
      $display("reset from X: %0d control outputs known and idle in every one of %0d cycles after reset",
               $bits(control), CheckCycles);
    end else begin
      $error("reset from X: %0d failing checks", failures);
    end
    $finish;
  end

endmodule
