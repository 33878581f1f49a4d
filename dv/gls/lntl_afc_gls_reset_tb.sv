// Reset of the AFC netlist from an unknown state: the control outputs must be known and idle after reset.
module lntl_afc_gls_reset_tb;

  localparam realtime HalfPeriod = 0.938ns;  // 533 MHz
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned WalkCycles = 128;
  localparam int unsigned CheckCycles = 64;
  localparam int unsigned ReadBound = 8;
  localparam int unsigned Channels = 2;
  localparam int unsigned SampleW = 16;
  localparam int unsigned ApbAddrW = 12;
  localparam int unsigned ApbDataW = 32;
  localparam logic [ApbAddrW-1:0] AddrId = 12'h000;
  localparam logic [ApbDataW-1:0] IdValue = 32'h4146_0100;

  logic                        clk_i;
  logic                        rst_ni;

  // MICROPHONE STREAM
  logic [Channels*SampleW-1:0] s_axis_mic_tdata;
  logic                        s_axis_mic_tvalid;
  logic                        s_axis_mic_tready;

  // FORWARD STREAM
  logic [         SampleW-1:0] s_axis_fwd_tdata;
  logic                        s_axis_fwd_tvalid;
  logic                        s_axis_fwd_tready;

  // ERROR STREAM
  logic [Channels*SampleW-1:0] m_axis_err_tdata;
  logic                        m_axis_err_tvalid;
  logic                        m_axis_err_tready;

  // RECEIVER STREAM
  logic [         SampleW-1:0] m_axis_rcv_tdata;
  logic                        m_axis_rcv_tvalid;
  logic                        m_axis_rcv_tready;

  // CONTROL
  logic                        s_apb_psel;
  logic                        s_apb_penable;
  logic                        s_apb_pwrite;
  logic [        ApbAddrW-1:0] s_apb_paddr;
  logic [        ApbDataW-1:0] s_apb_pwdata;
  logic [                 3:0] s_apb_pstrb;
  logic [                 2:0] s_apb_pprot;
  logic [        ApbDataW-1:0] s_apb_prdata;
  logic                        s_apb_pready;
  logic                        s_apb_pslverr;
  logic                        irq_o;

  lntl_afc u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .s_axis_mic_tdata (s_axis_mic_tdata),
      .s_axis_mic_tvalid(s_axis_mic_tvalid),
      .s_axis_mic_tready(s_axis_mic_tready),
      .s_axis_fwd_tdata (s_axis_fwd_tdata),
      .s_axis_fwd_tvalid(s_axis_fwd_tvalid),
      .s_axis_fwd_tready(s_axis_fwd_tready),
      .m_axis_err_tdata (m_axis_err_tdata),
      .m_axis_err_tvalid(m_axis_err_tvalid),
      .m_axis_err_tready(m_axis_err_tready),
      .m_axis_rcv_tdata (m_axis_rcv_tdata),
      .m_axis_rcv_tvalid(m_axis_rcv_tvalid),
      .m_axis_rcv_tready(m_axis_rcv_tready),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .irq_o            (irq_o)
  );

  // CLOCK
  initial clk_i = 1'b0;
  always #(HalfPeriod) clk_i = ~clk_i;

  // CONTROL OUTPUTS
  logic [6:0] control;
  int unsigned failures;
  int unsigned start_unknown;

  assign control = {
    s_axis_mic_tready,
    s_axis_fwd_tready,
    m_axis_err_tvalid,
    m_axis_rcv_tvalid,
    s_apb_pready,
    s_apb_pslverr,
    irq_o
  };

  task automatic expect_known(input string phase, input int unsigned cycle);
    if ($isunknown(control)) begin
      failures++;
      $error(
          "%s cycle %0d: control outputs unknown: mic %b fwd %b err %b rcv %b pready %b pslverr %b irq %b",
          phase, cycle, s_axis_mic_tready, s_axis_fwd_tready, m_axis_err_tvalid, m_axis_rcv_tvalid,
          s_apb_pready, s_apb_pslverr, irq_o);
    end
  endtask

  function automatic int unsigned unknown_bits();
    logic [2*Channels*SampleW+2*SampleW+ApbDataW+7-1:0] outputs;
    int unsigned count;
    outputs = {
      s_axis_mic_tready,
      s_axis_fwd_tready,
      m_axis_err_tdata,
      m_axis_err_tvalid,
      m_axis_rcv_tdata,
      m_axis_rcv_tvalid,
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

  // The interface notes hold every TREADY, TVALID, PREADY and irq_o low in reset and through the
  // clear walk, and accept a transfer offered in the first cycle after it.
  task automatic expect_levels(input string phase, input int unsigned cycle,
                               input logic [6:0] levels);
    if (control !== levels) begin
      failures++;
      $error("%s cycle %0d: mic %b fwd %b err %b rcv %b pready %b pslverr %b irq %b, expected %b",
             phase, cycle, s_axis_mic_tready, s_axis_fwd_tready, m_axis_err_tvalid,
             m_axis_rcv_tvalid, s_apb_pready, s_apb_pslverr, irq_o, levels);
    end
  endtask

  // STIMULUS
  // Every input is driven to its idle level from time zero; only the state inside starts unknown.
  initial begin
    failures = 0;
    rst_ni = 1'b0;
    s_axis_mic_tdata = '0;
    s_axis_mic_tvalid = 1'b0;
    s_axis_fwd_tdata = '0;
    s_axis_fwd_tvalid = 1'b0;
    m_axis_err_tready = 1'b1;
    m_axis_rcv_tready = 1'b1;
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
    $display("before the first clock edge: %0d output bits unknown, control outputs %b",
             start_unknown, control);
    if (start_unknown == 0) begin
      failures++;
      $error(
          "no output bit is unknown before the first clock edge, so the state did not start at X");
    end

    repeat (ResetCycles) @(posedge clk_i);
    #(HalfPeriod / 2);
    expect_known("in reset", ResetCycles);
    expect_levels("in reset", ResetCycles, 7'b000_0000);
    rst_ni = 1'b1;

    // CLEAR WALK
    // The edge at the end of the walk is left open by one cycle, because the top-level tests measure
    // it exactly and this check only asks for known levels there.
    for (int unsigned cycle = 0; cycle < WalkCycles; cycle++) begin
      @(posedge clk_i);
      #(HalfPeriod / 2);
      expect_known("clear walk", cycle);
      if (cycle < WalkCycles - 1) begin
        expect_levels("clear walk", cycle, 7'b000_0000);
      end
    end

    // IDLE AFTER THE WALK
    // Both TREADY high, no TVALID, no transfer and no interrupt. With PSEL low the notes give PREADY
    // no level, so it is only required known.
    for (int unsigned cycle = 0; cycle < CheckCycles; cycle++) begin
      @(posedge clk_i);
      #(HalfPeriod / 2);
      expect_known("after the walk", cycle);
      expect_levels("after the walk", cycle, {4'b1100, s_apb_pready, 2'b00});
    end

    // ONE REGISTER READ
    // PREADY and the read data are sampled mid-cycle, ahead of the edge that ends the transfer.
    s_apb_psel  = 1'b1;
    s_apb_paddr = AddrId;
    @(posedge clk_i);
    #(HalfPeriod / 2);
    s_apb_penable = 1'b1;
    for (int unsigned cycle = 0; cycle <= ReadBound; cycle++) begin
      @(negedge clk_i);
      if (s_apb_pready === 1'b1) begin
        if (s_apb_prdata !== IdValue || s_apb_pslverr !== 1'b0) begin
          failures++;
          $error("ID read: prdata %h pslverr %b, expected %h and 0", s_apb_prdata, s_apb_pslverr,
                 IdValue);
        end
        break;
      end
      if (s_apb_pready !== 1'b0 || cycle == ReadBound) begin
        failures++;
        $error("ID read: pready %b in access cycle %0d", s_apb_pready, cycle);
        break;
      end
    end
    @(posedge clk_i);
    #(HalfPeriod / 2);
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;

    if (failures == 0) begin
      $display(
          "reset from X: %0d control outputs known and idle in every one of %0d cycles after the walk",
          $bits(control), CheckCycles);
    end else begin
      $error("reset from X: %0d failing checks", failures);
    end
    $finish;
  end

endmodule
