// Live and snapshot coefficient banks of both AFC channels, shared by the lane and the host window.
module lntl_afc_coef
  import lntl_afc_pkg::*;
#(
    parameter int unsigned NumTaps = Taps  // fewer in the formal harnesses
) (
    input logic clk_i,
    input logic rst_ni,

    lntl_afc_coef_if.coef coef
);

  localparam int unsigned BankSelW = 1 + ChannelW;  // snapshot flag above the channel
  localparam int unsigned Banks = 2 * Channels;
  localparam int unsigned TapAddrW = $clog2(NumTaps);
  localparam logic [TapW-1:0] LastTap = TapW'(NumTaps - 1);

  typedef logic [BankSelW-1:0] bank_sel_t;

  // CLEAR WALK
  tap_t clear_tap_q;
  logic clear_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      clear_tap_q <= '0;
      clear_q     <= 1'b1;
    end else if (clear_q) begin
      clear_tap_q <= clear_tap_q + 1'b1;
      if (clear_tap_q == LastTap) begin
        clear_q <= 1'b0;
      end
    end
  end

  assign coef.clearing = !rst_ni || clear_q;

  // PORT MUX
  // The control unit keeps the host port idle during a pass, so the host simply takes
  // precedence whenever it asks.
  logic host_read;
  logic host_write;
  bank_sel_t host_bank;
  tap_t host_tap;

  assign host_read  = coef.host_req && !coef.host_write;
  assign host_write = coef.host_req && coef.host_write;
  assign host_bank  = {coef.host_addr[CoefAddrBank], coef.host_addr[CoefAddrChannel]};
  assign host_tap   = coef.host_addr[TapW-1:0];

  logic read_en;
  bank_sel_t read_bank;
  tap_t read_tap;

  assign read_en   = host_read || coef.rd;
  assign read_bank = coef.host_req ? host_bank : {coef.rd_snap, coef.rd_channel};
  assign read_tap  = coef.host_req ? host_tap : coef.rd_tap;

  tap_t  write_tap;
  coef_t write_data;

  always_comb begin
    if (clear_q) begin
      write_tap  = clear_tap_q;
      write_data = '0;
    end else if (host_write) begin
      write_tap  = host_tap;
      write_data = coef.host_wdata;
    end else begin
      write_tap  = coef.wr_tap;
      write_data = coef.wr_data;
    end
  end

  // BANKS
  logic  [Banks-1:0] write_en;
  logic  [Banks-1:0] bank_read_en;
  coef_t [Banks-1:0] bank_data;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    localparam bank_sel_t Sel = BankSelW'(bank);
    localparam bit Snapshot = Sel[BankSelW-1];

    logic lane_write;

    assign lane_write = coef.wr && (coef.wr_channel == Sel[ChannelW-1:0]) &&
        (Snapshot ? coef.wr_snap : coef.wr_live);
    assign write_en[bank] = rst_ni && (clear_q || (host_write && host_bank == Sel) ||
        (!coef.host_req && lane_write));
    assign bank_read_en[bank] = read_en && (read_bank == Sel);

    lntl_ram_reg #(
        .Width(CoefW),
        .Depth(NumTaps),
        .Reads(1)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (write_en[bank]),
        .waddr_i(write_tap[TapAddrW-1:0]),
        .wdata_i(write_data),
        .re_i   (bank_read_en[bank]),
        .raddr_i(read_tap[TapAddrW-1:0]),
        .rdata_o(bank_data[bank])
    );
  end

  // READ DATA
  bank_sel_t read_bank_q;

  always_ff @(posedge clk_i) begin
    if (read_en) begin
      read_bank_q <= read_bank;
    end
  end

  assign coef.rd_data    = bank_data[read_bank_q];
  assign coef.host_rdata = bank_data[read_bank_q];

endmodule
