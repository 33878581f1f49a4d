// Delay store, microphone histories and b history of the BF.
module lntl_bf_hist
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    lntl_bf_tick_if.observer tick,
    lntl_bf_hist_if.hist     hist
);

  localparam int unsigned MicW = 2 * SampleW;  // x_r above x_f
  localparam int unsigned BReads = 2;
  localparam int unsigned BReadTap = 0;
  localparam int unsigned BReadOldest = 1;

  // Every array is written with zeros by the clear walk of the delay store, which covers all of
  // their entries, so a position not written since reset reads as zero.

  // DELAY STORE
  // y sits in the low half of a word and x_f in the high half.
  logic [StorePtrW-1:0] store_ptr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      store_ptr_q <= '0;
    end else if (hist.store_write && !tick.clearing) begin
      store_ptr_q <= store_ptr_q + 1'b1;
    end
  end

  logic store_req;
  logic store_we;
  logic [StorePtrW-1:0] store_addr;
  logic [2*SampleW-1:0] store_wdata;
  logic [2*SampleW-1:0] store_rdata;

  always_comb begin
    store_req = rst_ni && (tick.clearing || hist.store_write || hist.store_read);
    store_we  = tick.clearing || hist.store_write;
    if (tick.clearing) begin
      store_addr  = tick.clear_slot;
      store_wdata = '0;
    end else if (hist.store_write) begin
      store_addr  = store_ptr_q;
      store_wdata = {hist.store_write_x, hist.store_write_y};
    end else begin
      store_addr  = store_ptr_q - StorePtrW'(hist.store_delay);
      store_wdata = '0;
    end
  end

  lntl_ram_256x32 u_store (
      .clk_i  (clk_i),
      .req_i  (store_req),
      .we_i   (store_we),
      .addr_i (store_addr),
      .wdata_i(store_wdata),
      .rdata_o(store_rdata)
  );

  assign hist.store_y = store_rdata[SampleW-1:0];
  assign hist.store_x = store_rdata[2*SampleW-1:SampleW];

  // MICROPHONE HISTORIES
  // x[n] is written in the cycle of the transfer, so the pointer then names x[n+1] and x[n-k]
  // sits k + 1 below it.
  logic [BeamTapW-1:0] x_ptr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      x_ptr_q <= '0;
    end else if (hist.x_write && !tick.clearing) begin
      x_ptr_q <= x_ptr_q + 1'b1;
    end
  end

  logic x_we;
  logic [BeamTapW-1:0] x_write_addr;
  logic [MicW-1:0] x_wdata;
  logic [BeamTapW-1:0] x_read_addr;
  logic [MicW-1:0] x_rdata;

  assign x_we = rst_ni && (tick.clearing || hist.x_write);
  assign x_write_addr = tick.clearing ? tick.clear_slot[BeamTapW-1:0] : x_ptr_q;
  assign x_wdata = tick.clearing ? '0 : {hist.x_write_rear, hist.x_write_front};
  assign x_read_addr = x_ptr_q - BeamTapW'(1) - hist.x_tap;

  lntl_ram_reg #(
      .Width(MicW),
      .Depth(BeamTaps),
      .Reads(1)
  ) u_mic (
      .clk_i  (clk_i),
      .we_i   (x_we),
      .waddr_i(x_write_addr),
      .wdata_i(x_wdata),
      .re_i   (hist.x_read),
      .raddr_i(x_read_addr),
      .rdata_o(x_rdata)
  );

  assign hist.x_front = x_rdata[SampleW-1:0];
  assign hist.x_rear  = x_rdata[MicW-1:SampleW];

  // B HISTORY
  // Before the write of b[n] the pointer names b[n-64], and b[n-1-k] sits k + 1 below it. The
  // second read port follows the pointer, so the leaving entry is ready for P_b.
  logic [TapW-1:0] b_ptr_q;
  logic [Taps-1:0] b_valid_q;
  logic [  TapW:0] b_invalid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_ptr_q     <= '0;
      b_valid_q   <= '0;
      b_invalid_q <= (TapW + 1)'(Taps);
    end else if (hist.b_write && !tick.clearing) begin
      b_ptr_q <= b_ptr_q + 1'b1;
      b_valid_q[b_ptr_q] <= hist.b_write_valid;
      b_invalid_q <= b_invalid_q + (TapW + 1)'(!hist.b_write_valid) -
          (TapW + 1)'(!b_valid_q[b_ptr_q]);
    end
  end

  logic b_we;
  logic [TapW-1:0] b_write_addr;
  sample_t b_wdata;
  logic [BReads-1:0] b_read_en;
  logic [BReads-1:0][TapW-1:0] b_read_addr;
  logic [BReads-1:0][SampleW-1:0] b_rdata;

  assign b_we = rst_ni && (tick.clearing || hist.b_write);
  assign b_write_addr = tick.clearing ? tick.clear_slot[TapW-1:0] : b_ptr_q;
  assign b_wdata = (tick.clearing || !hist.b_write_valid) ? '0 : hist.b_write_data;
  assign b_read_en[BReadTap] = hist.b_read;
  assign b_read_en[BReadOldest] = 1'b1;
  assign b_read_addr[BReadTap] = b_ptr_q - TapW'(1) - hist.b_tap;
  assign b_read_addr[BReadOldest] = b_ptr_q;

  lntl_ram_reg #(
      .Width(SampleW),
      .Depth(Taps),
      .Reads(BReads)
  ) u_b (
      .clk_i  (clk_i),
      .we_i   (b_we),
      .waddr_i(b_write_addr),
      .wdata_i(b_wdata),
      .re_i   (b_read_en),
      .raddr_i(b_read_addr),
      .rdata_o(b_rdata)
  );

  assign hist.b_data = b_rdata[BReadTap];
  assign hist.b_oldest = b_rdata[BReadOldest];
  assign hist.b_invalid = b_invalid_q;

endmodule
