// Receiver and probe histories of the AFC, written once per tick and read by tap during a pass.
module lntl_afc_hist
  import lntl_afc_pkg::*;
#(
    parameter int unsigned HistEntries = HistDepth  // fewer in the formal harnesses
) (
    input logic clk_i,
    input logic rst_ni,

    lntl_afc_tick_if.user tick,
    lntl_afc_cfg_if.user  cfg,
    lntl_afc_hist_if.hist hist
);

  localparam int unsigned WReads = 2;
  localparam int unsigned WReadUpdate = 0;
  localparam int unsigned WReadPower = 1;
  localparam int unsigned PositionW = $clog2(HistEntries);
  localparam logic [PositionW-1:0] LastPosition = PositionW'(HistEntries - 1);

  typedef logic [PositionW-1:0] position_t;

  // WRITE POSITION AND CLEAR WALK
  // One pointer serves both. The walk ends on the wrap from the last position to zero, which is
  // the write position of tick 0.
  position_t position_q;
  logic clear_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      position_q <= '0;
      clear_q    <= 1'b1;
    end else if (clear_q) begin
      position_q <= position_q + 1'b1;
      if (position_q == LastPosition) begin
        clear_q <= 1'b0;
      end
    end else if (tick.valid) begin
      position_q <= position_q + 1'b1;
    end
  end

  assign hist.clearing = !rst_ni || clear_q;

  // WRITE PORT
  logic write_en;
  sample_t write_u;
  sample_t write_w;

  assign write_en = rst_ni && (clear_q || tick.valid);
  assign write_u  = clear_q ? '0 : tick.u;
  assign write_w  = clear_q ? '0 : tick.w;

  // READ ADDRESSES
  // The latest tick n sits one below the write position, so u[n+1-D-k] and w[n+1-D-k] share
  // an address and w[n-D-k] is one older.
  position_t read_current;
  position_t read_older;

  assign read_current = position_q - PositionW'(cfg.cfg.delay) - PositionW'(hist.tap);
  assign read_older   = read_current - 1'b1;

  // ARRAYS
  logic [WReads-1:0] w_read_en;
  logic [WReads-1:0][PositionW-1:0] w_read_addr;
  logic [WReads-1:0][SampleW-1:0] w_read_data;

  assign w_read_en = {WReads{hist.rd}};
  assign w_read_addr[WReadUpdate] = read_older;
  assign w_read_addr[WReadPower] = read_current;

  lntl_ram_reg #(
      .Width(SampleW),
      .Depth(HistEntries),
      .Reads(1)
  ) u_u_ram (
      .clk_i  (clk_i),
      .we_i   (write_en),
      .waddr_i(position_q),
      .wdata_i(write_u),
      .re_i   (hist.rd),
      .raddr_i(read_current),
      .rdata_o(hist.u)
  );

  lntl_ram_reg #(
      .Width(SampleW),
      .Depth(HistEntries),
      .Reads(WReads)
  ) u_w_ram (
      .clk_i  (clk_i),
      .we_i   (write_en),
      .waddr_i(position_q),
      .wdata_i(write_w),
      .re_i   (w_read_en),
      .raddr_i(w_read_addr),
      .rdata_o(w_read_data)
  );

  assign hist.w_update = w_read_data[WReadUpdate];
  assign hist.w_power  = w_read_data[WReadPower];

endmodule
