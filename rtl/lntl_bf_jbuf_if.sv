// Ports of the BF jitter buffer: the RX commit, the resampler read, and freeing.
interface lntl_bf_jbuf_if;
  import lntl_bf_pkg::*;

  // commit, two adjacent slots, each written only while invalid
  logic write;  // rx
  slot_t write_slot;  // rx, even
  logic [1:0] write_mask;  // rx, the slots to write
  sample_t [1:0] write_data;  // rx, lower slot first
  logic [Slots-1:0] valid;  // jbuf, level

  // resampler read of two adjacent slots, data the cycle after
  logic read;  // pass
  slot_t read_slot;  // pass, any slot; the second is read_slot + 1 mod 256
  sample_t [1:0] read_data;  // jbuf
  logic [1:0] read_valid;  // jbuf

  // freeing
  logic advance;  // sync, pulse: free every slot below base that is not yet freed
  tick_t base;  // sync, with advance: the new window base W
  logic clear;  // sync, pulse: every slot invalid

  modport rx(output write, output write_slot, output write_mask, output write_data, input valid);
  modport pass(output read, output read_slot, input read_data, input read_valid);
  modport sync(output advance, output base, output clear);
  modport jbuf(
      input write, input write_slot, input write_mask, input write_data, output valid,
      input read, input read_slot, output read_data, output read_valid,
      input advance, input base, input clear
  );
endinterface
