// Agreement state and its per-tick step, between the BF agreement unit and its users.
interface lntl_bf_agree_if;
  import lntl_bf_pkg::*;

  // per-tick step
  logic tick_req;  // pass, pulse: release of a held PROPOSE, then the apply point
  logic tick_done;  // agree, pulse

  // host proposal, served between passes
  logic propose_req;  // csr, pulse
  logic propose_ack;  // agree, pulse: the proposal is issued or held
  logic propose_refused;  // agree, pulse instead of propose_ack

  // state
  agree_fields_t own;  // agree, level: as the next header carries it
  logic pending_own;  // agree, level
  logic propose_held;  // agree, level
  epoch_t peer_active_epoch;  // agree, level: from the newest accepted packet
  epoch_t peer_pending_epoch;

  modport agree(
      input tick_req,
      input propose_req,
      output tick_done,
      output propose_ack,
      output propose_refused,
      output own,
      output pending_own,
      output propose_held,
      output peer_active_epoch,
      output peer_pending_epoch
  );
  modport pass(output tick_req, input tick_done, input own);
  modport csr(
      output propose_req,
      input propose_ack,
      input propose_refused,
      input own,
      input pending_own,
      input propose_held,
      input peer_active_epoch,
      input peer_pending_epoch
  );
  modport tx(input own);
endinterface
