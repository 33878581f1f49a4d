// Counter events, interrupt events and status from the BF units to the register block.
interface lntl_bf_event_if;
  import lntl_bf_pkg::*;

  // io
  logic tick;  // pulse, one count each unless stated

  // tx
  logic tx_packet;
  logic tx_replaced;

  // rx
  logic rx_packet;
  logic rx_bad_crc;
  logic rx_bad_length;
  logic rx_bad_version;
  logic rx_duplicate;
  logic rx_late;
  logic rx_reordered;
  logic rx_lost;  // counts lost_frames
  seq_t lost_frames;
  logic rx_refilled;
  logic d_mismatch;  // interrupt event

  // sync
  logic restart;
  logic link_loss;
  logic outlier;
  logic link_lost;  // interrupt event, with link_loss
  logic peer_restart;  // interrupt event, with restart
  link_state_e link_state;  // level
  logic snapped;  // level
  theta_t theta;  // level
  eps_t epsilon;  // level
  logic [LatencyW-1:0] latency;  // level

  // agree
  logic epoch_conflict;
  logic late_apply;
  logic proposal_lost;  // interrupt event
  logic applied;  // interrupt event

  // pass
  logic concealed;
  logic sat_update;
  logic sat_output;
  mode_e effective_mode;  // level
  logic fading;  // level
  logic busy;  // level

  modport io(output tick);
  modport tx(output tx_packet, output tx_replaced);
  modport rx(
      output rx_packet, output rx_bad_crc, output rx_bad_length, output rx_bad_version,
      output rx_duplicate, output rx_late, output rx_reordered, output rx_lost, output lost_frames,
      output rx_refilled, output d_mismatch
  );
  modport sync(
      output restart, output link_loss, output outlier, output link_lost, output peer_restart,
      output link_state, output snapped, output theta, output epsilon, output latency
  );
  modport agree(output epoch_conflict, output late_apply, output proposal_lost, output applied);
  modport pass(
      output concealed, output sat_update, output sat_output, output effective_mode, output fading,
      output busy
  );
  modport csr(
      input tick, input tx_packet, input tx_replaced, input rx_packet, input rx_bad_crc,
      input rx_bad_length, input rx_bad_version, input rx_duplicate, input rx_late,
      input rx_reordered, input rx_lost, input lost_frames, input rx_refilled, input d_mismatch,
      input restart, input link_loss, input outlier, input link_lost, input peer_restart,
      input link_state, input snapped, input theta, input epsilon, input latency,
      input epoch_conflict, input late_apply, input proposal_lost, input applied, input concealed,
      input sat_update, input sat_output, input effective_mode, input fading, input busy
  );
endinterface
