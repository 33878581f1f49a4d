// Frame samples and packet queueing from the BF pass sequencer to the TX unit.
interface lntl_bf_txq_if;
  import lntl_bf_pkg::*;

  logic sample_valid;  // pass, pulse: y of this tick
  logic [FrameTickW-1:0] sample_pos;  // pass, n mod 32
  sample_t sample;  // pass
  logic queue;  // pass, pulse at the end of the pass of a frame's last tick
  seq_t queue_seq;  // pass, with queue
  logic queue_redundant;  // pass, with queue: CTRL.REDUNDANT of that tick

  modport pass(
      output sample_valid, output sample_pos, output sample, output queue, output queue_seq,
      output queue_redundant
  );
  modport tx(
      input sample_valid, input sample_pos, input sample, input queue, input queue_seq,
      input queue_redundant
  );
endinterface
