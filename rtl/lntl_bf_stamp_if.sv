// TX timestamps and the echo fields of outgoing headers, between the BF TX and sync units.
interface lntl_bf_stamp_if;
  import lntl_bf_pkg::*;

  logic sent;  // tx, pulse: the first word of a packet left
  seq_t sent_seq;  // tx, with sent
  time_t sent_time;  // tx, with sent
  logic prev_valid;  // sync, level: the last packet whose first word left
  seq_t prev_seq;
  time_t prev_tx_time;
  logic echo_valid;  // sync, level: the packet that was newest before the newest accepted one
  seq_t echo_seq;
  time_t echo_rx_time;

  modport tx(
      output sent, output sent_seq, output sent_time,
      input prev_valid, input prev_seq, input prev_tx_time, input echo_valid, input echo_seq,
      input echo_rx_time
  );
  modport sync(
      input sent, input sent_seq, input sent_time,
      output prev_valid, output prev_seq, output prev_tx_time, output echo_valid, output echo_seq,
      output echo_rx_time
  );
endinterface
