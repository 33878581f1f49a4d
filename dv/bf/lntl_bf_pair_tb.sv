// Two Lintel-BF instances on one clock, with separate resets and the link ports brought out for the link model.
module lntl_bf_pair_tb (
    input logic clk_i,

    // LEFT EAR
    input logic left_rst_ni,

    // LEFT, MICROPHONE STREAM
    input  logic [31:0] left_s_axis_mic_tdata,
    input  logic        left_s_axis_mic_tvalid,
    output logic        left_s_axis_mic_tready,

    // LEFT, OUTPUT STREAM
    output logic [15:0] left_m_axis_out_tdata,
    output logic        left_m_axis_out_tvalid,
    input  logic        left_m_axis_out_tready,

    // LEFT, LINK, TX
    output logic [31:0] left_m_axis_link_tx_tdata,
    output logic        left_m_axis_link_tx_tvalid,
    input  logic        left_m_axis_link_tx_tready,
    output logic        left_m_axis_link_tx_tlast,

    // LEFT, LINK, RX
    input  logic [31:0] left_s_axis_link_rx_tdata,
    input  logic        left_s_axis_link_rx_tvalid,
    output logic        left_s_axis_link_rx_tready,
    input  logic        left_s_axis_link_rx_tlast,

    // LEFT, CONTROL, APB4
    input  logic        left_s_apb_psel,
    input  logic        left_s_apb_penable,
    input  logic        left_s_apb_pwrite,
    input  logic [11:0] left_s_apb_paddr,
    input  logic [31:0] left_s_apb_pwdata,
    input  logic [3:0]  left_s_apb_pstrb,
    input  logic [2:0]  left_s_apb_pprot,
    output logic [31:0] left_s_apb_prdata,
    output logic        left_s_apb_pready,
    output logic        left_s_apb_pslverr,
    output logic        left_irq_o,

    // RIGHT EAR
    input logic right_rst_ni,

    // RIGHT, MICROPHONE STREAM
    input  logic [31:0] right_s_axis_mic_tdata,
    input  logic        right_s_axis_mic_tvalid,
    output logic        right_s_axis_mic_tready,

    // RIGHT, OUTPUT STREAM
    output logic [15:0] right_m_axis_out_tdata,
    output logic        right_m_axis_out_tvalid,
    input  logic        right_m_axis_out_tready,

    // RIGHT, LINK, TX
    output logic [31:0] right_m_axis_link_tx_tdata,
    output logic        right_m_axis_link_tx_tvalid,
    input  logic        right_m_axis_link_tx_tready,
    output logic        right_m_axis_link_tx_tlast,

    // RIGHT, LINK, RX
    input  logic [31:0] right_s_axis_link_rx_tdata,
    input  logic        right_s_axis_link_rx_tvalid,
    output logic        right_s_axis_link_rx_tready,
    input  logic        right_s_axis_link_rx_tlast,

    // RIGHT, CONTROL, APB4
    input  logic        right_s_apb_psel,
    input  logic        right_s_apb_penable,
    input  logic        right_s_apb_pwrite,
    input  logic [11:0] right_s_apb_paddr,
    input  logic [31:0] right_s_apb_pwdata,
    input  logic [3:0]  right_s_apb_pstrb,
    input  logic [2:0]  right_s_apb_pprot,
    output logic [31:0] right_s_apb_prdata,
    output logic        right_s_apb_pready,
    output logic        right_s_apb_pslverr,
    output logic        right_irq_o
);

  lntl_bf u_left (
      .clk_i                (clk_i),
      .rst_ni               (left_rst_ni),
      .s_axis_mic_tdata     (left_s_axis_mic_tdata),
      .s_axis_mic_tvalid    (left_s_axis_mic_tvalid),
      .s_axis_mic_tready    (left_s_axis_mic_tready),
      .m_axis_out_tdata     (left_m_axis_out_tdata),
      .m_axis_out_tvalid    (left_m_axis_out_tvalid),
      .m_axis_out_tready    (left_m_axis_out_tready),
      .m_axis_link_tx_tdata (left_m_axis_link_tx_tdata),
      .m_axis_link_tx_tvalid(left_m_axis_link_tx_tvalid),
      .m_axis_link_tx_tready(left_m_axis_link_tx_tready),
      .m_axis_link_tx_tlast (left_m_axis_link_tx_tlast),
      .s_axis_link_rx_tdata (left_s_axis_link_rx_tdata),
      .s_axis_link_rx_tvalid(left_s_axis_link_rx_tvalid),
      .s_axis_link_rx_tready(left_s_axis_link_rx_tready),
      .s_axis_link_rx_tlast (left_s_axis_link_rx_tlast),
      .s_apb_psel           (left_s_apb_psel),
      .s_apb_penable        (left_s_apb_penable),
      .s_apb_pwrite         (left_s_apb_pwrite),
      .s_apb_paddr          (left_s_apb_paddr),
      .s_apb_pwdata         (left_s_apb_pwdata),
      .s_apb_pstrb          (left_s_apb_pstrb),
      .s_apb_pprot          (left_s_apb_pprot),
      .s_apb_prdata         (left_s_apb_prdata),
      .s_apb_pready         (left_s_apb_pready),
      .s_apb_pslverr        (left_s_apb_pslverr),
      .irq_o                (left_irq_o)
  );

  lntl_bf u_right (
      .clk_i                (clk_i),
      .rst_ni               (right_rst_ni),
      .s_axis_mic_tdata     (right_s_axis_mic_tdata),
      .s_axis_mic_tvalid    (right_s_axis_mic_tvalid),
      .s_axis_mic_tready    (right_s_axis_mic_tready),
      .m_axis_out_tdata     (right_m_axis_out_tdata),
      .m_axis_out_tvalid    (right_m_axis_out_tvalid),
      .m_axis_out_tready    (right_m_axis_out_tready),
      .m_axis_link_tx_tdata (right_m_axis_link_tx_tdata),
      .m_axis_link_tx_tvalid(right_m_axis_link_tx_tvalid),
      .m_axis_link_tx_tready(right_m_axis_link_tx_tready),
      .m_axis_link_tx_tlast (right_m_axis_link_tx_tlast),
      .s_axis_link_rx_tdata (right_s_axis_link_rx_tdata),
      .s_axis_link_rx_tvalid(right_s_axis_link_rx_tvalid),
      .s_axis_link_rx_tready(right_s_axis_link_rx_tready),
      .s_axis_link_rx_tlast (right_s_axis_link_rx_tlast),
      .s_apb_psel           (right_s_apb_psel),
      .s_apb_penable        (right_s_apb_penable),
      .s_apb_pwrite         (right_s_apb_pwrite),
      .s_apb_paddr          (right_s_apb_paddr),
      .s_apb_pwdata         (right_s_apb_pwdata),
      .s_apb_pstrb          (right_s_apb_pstrb),
      .s_apb_pprot          (right_s_apb_pprot),
      .s_apb_prdata         (right_s_apb_prdata),
      .s_apb_pready         (right_s_apb_pready),
      .s_apb_pslverr        (right_s_apb_pslverr),
      .irq_o                (right_irq_o)
  );

endmodule
