// BF jitter buffer: 256 remote samples with valid bits, two-slot commit and read, freeing and clear.
module lntl_bf_jbuf
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    lntl_bf_jbuf_if.jbuf jbuf
);

  localparam int unsigned PairW = SlotW - 1;  // word address of a bank
  localparam int unsigned BankDepth = Slots / 2;
  localparam int unsigned MaxFree = 2;  // slots passed by one step

  typedef logic [PairW-1:0] pair_t;

  logic [Slots-1:0] valid_q;

  // COMMIT
  // A slot is written only while invalid, so a valid sample is never replaced.
  slot_t write_odd;
  logic [1:0] write_enable;

  assign write_odd = {jbuf.write_slot[SlotW-1:1], 1'b1};
  assign write_enable[0] = jbuf.write && jbuf.write_mask[0] && !valid_q[jbuf.write_slot];
  assign write_enable[1] = jbuf.write && jbuf.write_mask[1] && !valid_q[write_odd];

  // STORAGE
  // Even slots sit in one bank and odd slots in the other, so that both commit slots and both
  // read slots reach different banks in one cycle.
  slot_t read_next;
  pair_t even_addr;
  sample_t [0:0] even_data;
  sample_t [0:0] odd_data;

  assign read_next = jbuf.read_slot + 1'b1;
  assign even_addr = jbuf.read_slot[0] ? read_next[SlotW-1:1] : jbuf.read_slot[SlotW-1:1];

  lntl_ram_reg #(
      .Width(SampleW),
      .Depth(BankDepth),
      .Reads(1)
  ) u_even (
      .clk_i  (clk_i),
      .we_i   (write_enable[0]),
      .waddr_i(jbuf.write_slot[SlotW-1:1]),
      .wdata_i(jbuf.write_data[0]),
      .re_i   (jbuf.read),
      .raddr_i(even_addr),
      .rdata_o(even_data)
  );

  lntl_ram_reg #(
      .Width(SampleW),
      .Depth(BankDepth),
      .Reads(1)
  ) u_odd (
      .clk_i  (clk_i),
      .we_i   (write_enable[1]),
      .waddr_i(jbuf.write_slot[SlotW-1:1]),
      .wdata_i(jbuf.write_data[1]),
      .re_i   (jbuf.read),
      .raddr_i(jbuf.read_slot[SlotW-1:1]),
      .rdata_o(odd_data)
  );

  // READ
  logic odd_first_q;
  logic [1:0] read_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      odd_first_q  <= 1'b0;
      read_valid_q <= '0;
    end else if (jbuf.read) begin
      odd_first_q  <= jbuf.read_slot[0];
      read_valid_q <= {valid_q[read_next], valid_q[jbuf.read_slot]};
    end
  end

  assign jbuf.read_data[0] = odd_first_q ? odd_data[0] : even_data[0];
  assign jbuf.read_data[1] = odd_first_q ? even_data[0] : odd_data[0];
  assign jbuf.read_valid   = read_valid_q;

  // FREEING
  // The first step after a clear only sets the base. A later step passes at most two slots, and
  // one that would pass more clears the whole buffer, so that no stale sample stays valid.
  logic base_known_q;
  tick_t base_q;
  tick_t moved;
  logic [Slots-1:0] free_mask;
  logic free_all;

  assign moved = jbuf.base - base_q;
  assign free_all = jbuf.advance && base_known_q && moved > tick_t'(MaxFree);

  always_comb begin
    free_mask = '0;
    if (jbuf.advance && base_known_q) begin
      for (int i = 0; i < MaxFree; i++) begin
        if (tick_t'(i) < moved) begin
          free_mask[base_q[SlotW-1:0]+slot_t'(i)] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || jbuf.clear) begin
      base_known_q <= 1'b0;
    end else if (jbuf.advance) begin
      base_known_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (jbuf.advance) begin
      base_q <= jbuf.base;
    end
  end

  // VALID BITS
  // A free wins over a commit of the same slot in one cycle, which leaves the slot invalid.
  logic [Slots-1:0] write_mask;

  always_comb begin
    write_mask = '0;
    write_mask[jbuf.write_slot] = write_enable[0];
    write_mask[write_odd] = write_enable[1];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || jbuf.clear || free_all) begin
      valid_q <= '0;
    end else begin
      valid_q <= (valid_q | write_mask) & ~free_mask;
    end
  end

  assign jbuf.valid = valid_q;

endmodule
