// Tick, time base and output samples between the BF stream unit and the other units.
interface lntl_bf_tick_if;
  import lntl_bf_pkg::*;

  logic tick;  // io, pulse in the cycle of the microphone transfer
  tick_t index;  // io, with tick: the tick index n
  sample_t x_front;  // io, with tick
  sample_t x_rear;  // io, with tick
  time_t now;  // io, level: local time of this cycle, a transfer in this cycle included
  tick_t next_index;  // io, level: TICK_COUNT
  logic clearing;  // io, level: reset clear walk runs
  logic [StorePtrW-1:0] clear_slot;  // io, with clearing: the delay store entry cleared now
  logic pass_done;  // pass, pulse: the pass has ended, its output pushed
  logic out_push;  // pass, pulse
  sample_t out_sample;  // pass, with out_push

  modport io(
      output tick, output index, output x_front, output x_rear, output now, output next_index,
      output clearing, output clear_slot,
      input pass_done, input out_push, input out_sample
  );
  modport pass(
      input tick, input index, input x_front, input x_rear, input now, input next_index,
      input clearing, input clear_slot,
      output pass_done, output out_push, output out_sample
  );
  modport observer(
      input tick, input index, input now, input next_index, input clearing, input clear_slot
  );
endinterface
