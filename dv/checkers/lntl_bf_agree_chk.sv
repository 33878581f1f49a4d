// Assertions bound into the BF settings agreement unit.
module lntl_bf_agree_chk
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // REQUESTS
    input logic tick_req,
    input logic tick_done,
    input logic propose_req,
    input logic propose_ack,
    input logic propose_refused,
    input logic adopt_valid,
    input logic adopt_done,

    // STATE
    input agree_fields_t own,
    input logic          pending_own,
    input logic          propose_held,

    // EVENTS
    input logic applied,
    input logic late_apply,
    input logic epoch_conflict,
    input logic proposal_lost
);

  localparam int unsigned DoneBound = 16;  // cycles from a request to its done
  localparam int unsigned CountW = 5;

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

  function automatic logic newer(input epoch_t a, input epoch_t b);
    epoch_t diff;
    diff = a - b;
    return (diff != '0 && !diff[EpochW-1]) || (diff == {1'b1, {(EpochW - 1) {1'b0}}} && a[EpochW-1]);
  endfunction

  // PREVIOUS CYCLE
  epoch_t active_epoch_q;
  settings_t active_q;
  logic fresh_q;
  logic pending_valid_q;
  logic held_q;

  always_ff @(posedge clk_i) begin
    active_epoch_q <= own.active_epoch;
    active_q <= own.active;
    fresh_q <= own.fresh;
    pending_valid_q <= own.pending_valid;
    held_q <= propose_held;
  end

  // REQUESTS AND THEIR DONES
  // Each request is answered once, within the bound, and no done comes without a request.
  logic [CountW-1:0] tick_open_q;
  logic [CountW-1:0] adopt_open_q;
  logic [CountW-1:0] propose_open_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tick_open_q <= '0;
      adopt_open_q <= '0;
      propose_open_q <= '0;
    end else begin
      tick_open_q <= tick_req ? CountW'(1) : tick_done ? '0 :
          (tick_open_q != '0) ? tick_open_q + 1'b1 : tick_open_q;
      adopt_open_q <= adopt_valid ? CountW'(1) : adopt_done ? '0 :
          (adopt_open_q != '0) ? adopt_open_q + 1'b1 : adopt_open_q;
      propose_open_q <= propose_req ? CountW'(1) : (propose_ack || propose_refused) ? '0 :
          (propose_open_q != '0) ? propose_open_q + 1'b1 : propose_open_q;
    end
  end

  a_known_handshakes :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(
      {
        tick_done,
        adopt_done,
        propose_ack,
        propose_refused,
        applied,
        own.pending_valid,
        propose_held
      }
  ))
  else $error("unknown agreement handshake or state");

  a_tick_done :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      (tick_done |-> tick_open_q != '0) and (tick_open_q <= CountW'(DoneBound)))
  else $error("tick_done without tick_req or later than 16 cycles");

  a_adopt_done :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      (adopt_done |-> adopt_open_q != '0) and (adopt_open_q <= CountW'(DoneBound)))
  else $error("adopt.done without adopt.valid or later than 16 cycles");

  a_propose_answer :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      ((propose_ack || propose_refused) |-> propose_open_q != '0 && !(propose_ack && propose_refused))
      and (propose_open_q <= CountW'(DoneBound)))
  else $error("PROPOSE answered twice, without a request or late");

  a_one_request_each :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      (tick_req |-> tick_open_q == '0) and (adopt_valid |-> adopt_open_q == '0) and
      (propose_req |-> propose_open_q == '0))
  else $error("a request while the same one is open");

  // PROPOSE
  a_ack_takes_effect :
  assert property (@(posedge clk_i) disable iff (!checks_on) propose_ack |-> propose_held || pending_own)
  else $error("PROPOSE acknowledged but neither held nor pending");

  a_ack_needs_room :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && propose_ack |-> !pending_valid_q && !held_q)
  else $error("PROPOSE taken while a pending or a held PROPOSE stood");

  // PENDING AND EPOCHS
  a_pending_own_valid :
  assert property (@(posedge clk_i) disable iff (!checks_on) pending_own |-> own.pending_valid)
  else $error("pending owner set without a pending");

  a_pending_ahead :
  assert property (@(posedge clk_i) disable iff (!checks_on) own.pending_valid |-> newer(
      own.pending_epoch, own.active_epoch
  ))
  else $error("pending epoch not newer than the active");

  a_active_forward :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && own.active_epoch != active_epoch_q && !fresh_q |->
      newer(
      own.active_epoch, active_epoch_q
  ))
  else $error("active epoch went back outside a reset");

  a_fresh_falls_only :
  assert property (@(posedge clk_i) disable iff (!checks_on) past_valid_q && own.fresh |-> fresh_q)
  else $error("FRESH set again outside a reset");

  a_fresh_keeps_reset :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      own.fresh |-> own.active_epoch == '0 && own.active == SettingsReset)
  else $error("FRESH with an active other than the reset value");

  // APPLIES
  // Every change of the active word is an apply, and an apply comes from a tick with a pending
  // or from an adoption.
  a_change_is_apply :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && (own.active_epoch != active_epoch_q || own.active != active_q) |->
      applied)
  else $error("active settings changed without an apply");

  a_apply_cause :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      applied |-> adopt_open_q != '0 || adopt_done || tick_open_q != '0 || tick_done)
  else $error("apply outside a tick step and an adoption");

  a_late_is_apply :
  assert property (@(posedge clk_i) disable iff (!checks_on) (late_apply || epoch_conflict) |-> applied)
  else $error("late apply or conflict counted without an apply");

  a_lost_cause :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      proposal_lost |-> adopt_open_q != '0 || adopt_done || tick_open_q != '0 || tick_done)
  else $error("PROPOSAL_LOST outside an adoption and a tick step");

  // COVER
  c_held :
  cover property (@(posedge clk_i) disable iff (!checks_on) propose_ack && propose_held);
  c_refused :
  cover property (@(posedge clk_i) disable iff (!checks_on) propose_refused);
  c_late :
  cover property (@(posedge clk_i) disable iff (!checks_on) late_apply);
  c_conflict :
  cover property (@(posedge clk_i) disable iff (!checks_on) epoch_conflict);
  c_lost :
  cover property (@(posedge clk_i) disable iff (!checks_on) proposal_lost);

endmodule

bind lntl_bf_agree lntl_bf_agree_chk u_agree_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .tick_req       (agree.tick_req),
    .tick_done      (agree.tick_done),
    .propose_req    (agree.propose_req),
    .propose_ack    (agree.propose_ack),
    .propose_refused(agree.propose_refused),
    .adopt_valid    (adopt.valid),
    .adopt_done     (adopt.done),
    .own            (agree.own),
    .pending_own    (agree.pending_own),
    .propose_held   (agree.propose_held),
    .applied        (events.applied),
    .late_apply     (events.late_apply),
    .epoch_conflict (events.epoch_conflict),
    .proposal_lost  (events.proposal_lost)
);
