// Delay store and history accesses of a BF pass: requests from the pass, data to the pass and lane.
interface lntl_bf_hist_if;
  import lntl_bf_pkg::*;

  // MICROPHONE HISTORIES
  logic x_write;  // pass, with the tick
  sample_t x_write_front;
  sample_t x_write_rear;
  logic x_read;  // pass
  logic [BeamTapW-1:0] x_tap;  // with x_read: k of x[n-k]
  sample_t x_front;  // hist, the cycle after x_read
  sample_t x_rear;

  // DELAY STORE
  // One port: a pass reads it once and writes it once, in different cycles.
  logic store_read;  // pass
  logic [DelayW-1:0] store_delay;  // with store_read: D
  sample_t store_y;  // hist, the cycle after store_read: y[n-D]
  sample_t store_x;  // x_f[n-D]
  logic store_write;  // pass
  sample_t store_write_y;  // with store_write: y[n]
  sample_t store_write_x;  // x_f[n]

  // B HISTORY
  logic b_read;  // pass
  logic [TapW-1:0] b_tap;  // with b_read: k of b[n-1-k]
  sample_t b_data;  // hist, the cycle after b_read
  logic b_write;  // pass, after the last b_read of a pass
  logic b_write_valid;
  sample_t b_write_data;  // zero when not valid
  sample_t b_oldest;  // hist, level: the entry the next b_write replaces, b[n-64]
  logic [TapW:0] b_invalid;  // hist, level: entries with the valid flag clear

  modport pass(
      output x_write,
      output x_write_front,
      output x_write_rear,
      output x_read,
      output x_tap,
      output store_read,
      output store_delay,
      output store_write,
      output store_write_y,
      output store_write_x,
      output b_read,
      output b_tap,
      output b_write,
      output b_write_valid,
      output b_write_data,
      input store_y,
      input store_x,
      input b_oldest,
      input b_invalid
  );
  modport lane(input x_front, input x_rear, input b_data);
  modport hist(
      input x_write,
      input x_write_front,
      input x_write_rear,
      input x_read,
      input x_tap,
      input store_read,
      input store_delay,
      input store_write,
      input store_write_y,
      input store_write_x,
      input b_read,
      input b_tap,
      input b_write,
      input b_write_valid,
      input b_write_data,
      output x_front,
      output x_rear,
      output store_y,
      output store_x,
      output b_data,
      output b_oldest,
      output b_invalid
  );
endinterface
