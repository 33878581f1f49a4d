// Assertions bound into the BF delay store and histories.
module lntl_bf_hist_chk
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CLEAR WALK
    input logic                 clearing,
    input logic [StorePtrW-1:0] clear_slot,

    // PASS ACCESSES
    input logic                 x_write,
    input logic                 x_read,
    input logic                 store_read,
    input logic    [DelayW-1:0] store_delay,
    input sample_t              store_y,
    input sample_t              store_x,
    input logic                 store_write,
    input sample_t              store_write_y,
    input sample_t              store_write_x,
    input logic                 b_read,
    input logic                 b_write,
    input logic    [    TapW:0] b_invalid,

    // STATE
    input logic [     Taps-1:0] b_valid,
    input logic [StorePtrW-1:0] store_ptr
);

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

  a_known_controls :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(
      {clearing, x_write, x_read, store_read, store_write, b_read, b_write}
  ))
  else $error("unknown history control");

  // CLEAR WALK
  a_no_access_in_clear :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      clearing |-> !x_write && !x_read && !store_read && !store_write && !b_read && !b_write)
  else $error("history accessed during the clear walk");

  a_clear_walk_order :
  assert property (@(posedge clk_i) disable iff (!checks_on) past_valid_q && clearing && $past(
      clearing
  ) |-> clear_slot == $past(
      clear_slot
  ) + 1'b1)
  else $error("clear walk skips a delay store entry");

  // PORTS
  a_store_one_access :
  assert property (@(posedge clk_i) disable iff (!checks_on) !(store_read && store_write))
  else $error("delay store read and written in one cycle");

  a_x_one_access :
  assert property (@(posedge clk_i) disable iff (!checks_on) !(x_read && x_write))
  else $error("microphone history read and written in one cycle");

  a_b_one_access :
  assert property (@(posedge clk_i) disable iff (!checks_on) !(b_read && b_write))
  else $error("b history read and written in one cycle");

  a_store_delay_range :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      store_read |-> store_delay >= DelayW'(DelayMin))
  else $error("delay store read with D below 64");

  // B VALID COUNT
  a_invalid_count :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      b_invalid == (TapW + 1)'(Taps - $countones(
      b_valid
  )))
  else $error("count of invalid b entries differs from the valid flags");

  // SHADOW DELAY STORE
  // Entries the checker has not seen written since reset are cleared by the walk and read zero.
  logic [2*SampleW-1:0] shadow_q[StoreDepth];
  logic [StorePtrW-1:0] shadow_ptr_q;
  logic read_q;
  logic [2*SampleW-1:0] expected_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clearing) begin
      shadow_ptr_q <= '0;
    end else if (store_write) begin
      shadow_q[shadow_ptr_q] <= {store_write_x, store_write_y};
      shadow_ptr_q <= shadow_ptr_q + 1'b1;
    end
    if (clearing) begin
      shadow_q[clear_slot] <= '0;
    end
    read_q <= checks_on && store_read;
    expected_q <= shadow_q[shadow_ptr_q-StorePtrW'(store_delay)];
  end

  a_store_pointer :
  assert property (@(posedge clk_i) disable iff (!checks_on) store_ptr == shadow_ptr_q)
  else $error("delay store pointer moved without a write");

  a_store_data :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      read_q |-> {store_x, store_y} == expected_q)
  else $error("delay store returned other data than was written D entries back");

  // COVER
  c_store_wrap :
  cover property (@(posedge clk_i) disable iff (!checks_on) store_write && store_ptr == '1);
  c_all_valid :
  cover property (@(posedge clk_i) disable iff (!checks_on) b_invalid == '0);

endmodule

bind lntl_bf_hist lntl_bf_hist_chk u_hist_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clearing     (tick.clearing),
    .clear_slot   (tick.clear_slot),
    .x_write      (hist.x_write),
    .x_read       (hist.x_read),
    .store_read   (hist.store_read),
    .store_delay  (hist.store_delay),
    .store_y      (hist.store_y),
    .store_x      (hist.store_x),
    .store_write  (hist.store_write),
    .store_write_y(hist.store_write_y),
    .store_write_x(hist.store_write_x),
    .b_read       (hist.b_read),
    .b_write      (hist.b_write),
    .b_invalid    (hist.b_invalid),
    .b_valid      (b_valid_q),
    .store_ptr    (store_ptr_q)
);
