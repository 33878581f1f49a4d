// Fixed-beam and adaptive coefficients of the BF, shared by the lane and the host window.
module lntl_bf_coef
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    lntl_bf_coef_if.coef      coef,
    lntl_bf_coef_host_if.coef host
);

  localparam logic [TapW-1:0] LastTap = TapW'(Taps - 1);

  typedef enum logic [1:0] {
    AreaFront    = 2'd0,
    AreaRear     = 2'd1,
    AreaAdaptive = 2'd2,
    AreaNone     = 2'd3
  } area_e;

  // CLEAR WALK
  // Every array is cleared after reset in 64 cycles, inside the 256-cycle walk of the delay
  // store, so neither a pass nor a host access can meet it.
  logic [TapW-1:0] clear_tap_q;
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

  // HOST DECODE
  area_e host_area;

  always_comb begin
    if (host.addr[CoefAddrW-1:TapW] == CoefAddrAdaptive[CoefAddrW-1:TapW]) begin
      host_area = AreaAdaptive;
    end else if (host.addr[CoefAddrW-1:BeamTapW] == CoefAddrBeamFront[CoefAddrW-1:BeamTapW]) begin
      host_area = AreaFront;
    end else if (host.addr[CoefAddrW-1:BeamTapW] == CoefAddrBeamRear[CoefAddrW-1:BeamTapW]) begin
      host_area = AreaRear;
    end else begin
      host_area = AreaNone;
    end
  end

  logic host_read;
  logic host_write;
  logic [TapW-1:0] host_tap;

  assign host_read  = host.req && !host.write && host_area != AreaNone;
  assign host_write = host.req && host.write && host_area != AreaNone;
  assign host_tap   = host.addr[TapW-1:0];

  // FIXED-BEAM ARRAYS
  // The host never meets a pass, so it simply takes the shared ports when it asks.
  logic [BeamTapW-1:0] h_write_tap;
  beam_coef_t h_write_data;
  logic h_front_write;
  logic h_rear_write;
  logic h_front_read;
  logic h_rear_read;
  logic [BeamTapW-1:0] h_read_tap;

  assign h_write_tap = clear_q ? clear_tap_q[BeamTapW-1:0] : host_tap[BeamTapW-1:0];
  assign h_write_data = clear_q ? '0 : host.wdata[BeamCoefW-1:0];
  assign h_front_write = rst_ni && (clear_q || (host_write && host_area == AreaFront));
  assign h_rear_write = rst_ni && (clear_q || (host_write && host_area == AreaRear));
  assign h_front_read = coef.h_read || (host_read && host_area == AreaFront);
  assign h_rear_read = coef.h_read || (host_read && host_area == AreaRear);
  assign h_read_tap = host.req ? host_tap[BeamTapW-1:0] : coef.h_tap;

  lntl_ram_reg #(
      .Width(BeamCoefW),
      .Depth(BeamTaps),
      .Reads(1)
  ) u_front (
      .clk_i  (clk_i),
      .we_i   (h_front_write),
      .waddr_i(h_write_tap),
      .wdata_i(h_write_data),
      .re_i   (h_front_read),
      .raddr_i(h_read_tap),
      .rdata_o(coef.h_front)
  );

  lntl_ram_reg #(
      .Width(BeamCoefW),
      .Depth(BeamTaps),
      .Reads(1)
  ) u_rear (
      .clk_i  (clk_i),
      .we_i   (h_rear_write),
      .waddr_i(h_write_tap),
      .wdata_i(h_write_data),
      .re_i   (h_rear_read),
      .raddr_i(h_read_tap),
      .rdata_o(coef.h_rear)
  );

  // ADAPTIVE ARRAY
  logic w_write;
  logic [TapW-1:0] w_write_tap;
  coef_t w_write_data;
  logic w_read;
  logic [TapW-1:0] w_read_tap;

  always_comb begin
    if (clear_q) begin
      w_write_tap  = clear_tap_q;
      w_write_data = '0;
    end else if (host_write) begin
      w_write_tap  = host_tap;
      w_write_data = host.wdata;
    end else begin
      w_write_tap  = coef.w_write_tap;
      w_write_data = coef.w_write_data;
    end
  end

  assign w_write = rst_ni && (clear_q || (host_write && host_area == AreaAdaptive) ||
      (!host.req && coef.w_write));
  assign w_read = coef.w_read || (host_read && host_area == AreaAdaptive);
  assign w_read_tap = host.req ? host_tap : coef.w_tap;

  lntl_ram_reg #(
      .Width(CoefW),
      .Depth(Taps),
      .Reads(1)
  ) u_adaptive (
      .clk_i  (clk_i),
      .we_i   (w_write),
      .waddr_i(w_write_tap),
      .wdata_i(w_write_data),
      .re_i   (w_read),
      .raddr_i(w_read_tap),
      .rdata_o(coef.w_data)
  );

  // HOST RESPONSE
  // Every request is answered in the next cycle. An address outside the three ranges has no
  // effect and returns zero with the error flag.
  logic  ack_q;
  area_e area_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ack_q  <= 1'b0;
      area_q <= AreaNone;
    end else begin
      ack_q <= host.req;
      if (host.req) begin
        area_q <= host_area;
      end
    end
  end

  always_comb begin
    unique case (area_q)
      AreaFront: host.rdata = coef_t'(coef.h_front);
      AreaRear: host.rdata = coef_t'(coef.h_rear);
      AreaAdaptive: host.rdata = coef.w_data;
      default: host.rdata = '0;
    endcase
  end

  assign host.ack   = ack_q;
  assign host.error = ack_q && area_q == AreaNone;

endmodule
