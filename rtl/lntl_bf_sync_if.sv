// Per-tick steps of the loop and link state between the BF pass sequencer and the sync unit.
interface lntl_bf_sync_if;
  import lntl_bf_pkg::*;

  logic step_req;  // pass, pulse: loop step and rho of this tick
  logic step_done;  // sync, pulse
  logic check_req;  // pass, pulse: silence count and LINK_TIMEOUT, after the packets
  logic check_done;  // sync, pulse
  tick_t rho_int;  // sync, level: I of the last step
  logic [RsPhaseW-1:0] rho_phase;  // sync, level: upper 6 bits of the fraction
  link_state_e link_state;  // sync, level
  logic snapped;  // sync, level

  modport pass(
      output step_req, output check_req,
      input step_done, input check_done, input rho_int, input rho_phase, input link_state,
      input snapped
  );
  modport sync(
      input step_req, input check_req,
      output step_done, output check_done, output rho_int, output rho_phase, output link_state,
      output snapped
  );
  modport observer(input rho_int, input rho_phase, input link_state, input snapped);
endinterface
