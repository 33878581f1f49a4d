// Testbench shell of the top level: the clock runs in the simulator and cocotb drives the ports.
module lntl_attn_tb
  import lntl_pkg::*;
();

  localparam realtime HalfPeriod = 0.938ns;  // 533 MHz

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

  // CLOCK
  // A clock driven from Python costs two callbacks a cycle, which more than doubled the run time of the
  // top-level tests.
  initial clk_i = 1'b0;
  always #(HalfPeriod) clk_i = ~clk_i;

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

endmodule
