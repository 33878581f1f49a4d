// Timestamps and measurements of accepted packets, between the BF RX and sync units.
interface lntl_bf_meas_if;
  import lntl_bf_pkg::*;

  // one accepted packet
  logic valid;  // rx, pulse
  logic newer;  // rx, with valid: newer than every packet accepted before
  seq_t seq;
  time_t rx_time;
  logic prev_valid;
  seq_t prev_seq;
  time_t prev_tx_time;
  logic echo_valid;
  seq_t echo_seq;
  time_t echo_rx_time;
  logic done;  // sync, pulse: loop and tables updated
  logic snap;  // sync, with done: this packet made the snap
  logic echo_match;  // sync, with done: ECHO_SEQ matched a valid TX table entry
  logic restart;  // rx, pulse: a restart confirmed, enter LOST

  // state for the restart check and the window
  tick_t theta_int;  // sync, level
  tick_t latency_int;  // sync, level
  logic lost;  // sync, pulse: LOST entered, or the link switched off

  modport rx(
      output valid, output newer, output seq, output rx_time, output prev_valid, output prev_seq,
      output prev_tx_time, output echo_valid, output echo_seq, output echo_rx_time,
      output restart,
      input done, input snap, input echo_match, input theta_int, input latency_int, input lost
  );
  modport sync(
      input valid, input newer, input seq, input rx_time, input prev_valid, input prev_seq,
      input prev_tx_time, input echo_valid, input echo_seq, input echo_rx_time,
      input restart,
      output done, output snap, output echo_match, output theta_int, output latency_int, output lost
  );
endinterface
