// Assertions bound into the BF jitter buffer.
module lntl_bf_jbuf_chk
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // COMMIT
    input logic                write,
    input slot_t               write_slot,
    input logic    [      1:0] write_mask,
    input sample_t [      1:0] write_data,
    input logic    [Slots-1:0] valid,

    // READ
    input logic          read,
    input slot_t         read_slot,
    input sample_t [1:0] read_data,
    input logic    [1:0] read_valid,

    // FREEING
    input logic  advance,
    input tick_t base,
    input logic  clear
);

  localparam int unsigned MaxFree = 2;  // slots freed by one step

  // The state before the first reset is random, so checks start there. The flag alone is
  // given a start value, because it must not come up set.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic running_q;
  logic checks_on;
  logic past_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end
    running_q <= rst_ni;
    past_valid_q <= checks_on && rst_ni;
  end

  // The checks are gated by a flop, because disable iff sees the values after the clock edge in
  // the simulator. Reset gates them as well, because Verilator takes them from before the edge.
  assign checks_on = running_q && reset_seen_q && rst_ni;

  // SLOTS OF ONE ACCESS
  slot_t write_next;
  slot_t read_next;
  logic [1:0] write_held;  // the two slots of a commit that are valid already

  assign write_next = write_slot + 1'b1;
  assign read_next  = read_slot + 1'b1;
  assign write_held = {valid[write_next], valid[write_slot]};

  // REQUESTS
  a_known_requests :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(
      {write, read, advance, clear}
  ))
  else $error("unknown jitter buffer request");

  a_write_even :
  assert property (@(posedge clk_i) disable iff (!checks_on) write |-> !write_slot[0])
  else $error("commit at an odd slot");

  // SHADOW OF THE SLOTS
  // The slot rules are applied again to a copy of the valid bits and the data. A commit writes
  // only the slots of its mask that are invalid. A free wins over a commit of the same slot in
  // one cycle, and a clear wins over both.
  logic [Slots-1:0] shadow_valid_q;
  sample_t shadow_data_q[Slots];
  logic base_known_q;
  tick_t base_q;
  tick_t moved;

  assign moved = base - base_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear) begin
      shadow_valid_q <= '0;
      base_known_q   <= 1'b0;
    end else begin
      if (write) begin
        for (int i = 0; i < 2; i++) begin
          if (write_mask[i] && !shadow_valid_q[write_slot+slot_t'(i)]) begin
            shadow_valid_q[write_slot+slot_t'(i)] <= 1'b1;
          end
        end
      end
      if (advance) begin
        base_known_q <= 1'b1;
        if (base_known_q) begin
          for (int i = 0; i < MaxFree; i++) begin
            if (tick_t'(i) < moved) begin
              shadow_valid_q[base_q[SlotW-1:0]+slot_t'(i)] <= 1'b0;
            end
          end
        end
      end
    end
    if (advance) begin
      base_q <= base;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write) begin
      for (int i = 0; i < 2; i++) begin
        if (write_mask[i] && !shadow_valid_q[write_slot+slot_t'(i)]) begin
          shadow_data_q[write_slot+slot_t'(i)] <= write_data[i];
        end
      end
    end
  end

  a_valid_shadow :
  assert property (@(posedge clk_i) disable iff (!checks_on) valid == shadow_valid_q)
  else $error("valid bits differ from the slot rules");

  a_free_step :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      advance && base_known_q |-> moved <= tick_t'(MaxFree))
  else $error("window base moved back or by more than 2 slots in one step");

  // READ
  logic read_q;
  logic [1:0] expected_valid_q;
  sample_t [1:0] expected_data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read;
    end
    if (read) begin
      expected_valid_q <= {shadow_valid_q[read_next], shadow_valid_q[read_slot]};
      expected_data_q  <= {shadow_data_q[read_next], shadow_data_q[read_slot]};
    end
  end

  a_read_valid :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && read_q |-> read_valid == expected_valid_q)
  else $error("read reports a slot valid or invalid against the slot rules");

  a_read_data_low :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && read_q && read_valid[0] |-> read_data[0] == expected_data_q[0])
  else $error("read of a valid slot returned another sample");

  a_read_data_high :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && read_q && read_valid[1] |-> read_data[1] == expected_data_q[1])
  else $error("read of a valid slot returned another sample");

  // COVER
  c_write_pair :
  cover property (@(posedge clk_i) disable iff (!checks_on) write && write_mask == 2'b11 && write_held == '0);
  c_write_refill :
  cover property (@(posedge clk_i) disable iff (!checks_on) write && write_mask != '0 && write_held != '0);
  c_free_two :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      advance && base_known_q && moved == tick_t'(MaxFree));
  c_read_invalid :
  cover property (@(posedge clk_i) disable iff (!checks_on) read_q && read_valid != 2'b11);
  c_read_wrap :
  cover property (@(posedge clk_i) disable iff (!checks_on) read && read_slot == slot_t'(Slots - 1));

endmodule

bind lntl_bf_jbuf lntl_bf_jbuf_chk u_jbuf_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .write     (jbuf.write),
    .write_slot(jbuf.write_slot),
    .write_mask(jbuf.write_mask),
    .write_data(jbuf.write_data),
    .valid     (jbuf.valid),
    .read      (jbuf.read),
    .read_slot (jbuf.read_slot),
    .read_data (jbuf.read_data),
    .read_valid(jbuf.read_valid),
    .advance   (jbuf.advance),
    .base      (jbuf.base),
    .clear     (jbuf.clear)
);
