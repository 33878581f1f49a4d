// Assertions bound into the BF register block.
module lntl_bf_csr_chk
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB
    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [ApbAddrW-1:0] paddr,
    input logic                pready,
    input logic                pslverr,
    input logic                irq_o,

    // STATE
    input logic                               clearing,
    input logic                               tick,
    input logic                               link_en,
    input logic                               side,
    input logic  [  DelayW-1:0]               delay,
    input mode_e                              mode,
    input logic  [    IrqW-1:0]               irq_status,
    input logic  [    IrqW-1:0]               irq_enable,
    input logic  [Counters-1:0][CounterW-1:0] counts,

    // WAITING ACCESSES
    input logic waiting,
    input logic busy,
    input logic coef_req,
    input logic coef_ack,
    input logic propose_req,
    input logic propose_ack,
    input logic propose_refused
);

  localparam int unsigned ServeBound = 3;  // cycles from the end of a pass to PREADY
  localparam int unsigned ServeCountW = 3;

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

  // Reset from its second cycle, as the first still shows the state from before it, then the
  // clear walk.
  logic quiet;
  assign quiet = reset_seen_q && (!rst_ni && !running_q || rst_ni && clearing);

  logic access;
  logic held_access;
  logic [ApbAddrW-1:0] word_addr;

  assign access = psel && penable;
  assign word_addr = {paddr[ApbAddrW-1:2], 2'b00};

  // the byte address bits are ignored
  logic unused_bits;
  assign unused_bits = ^paddr[1:0];
  assign held_access = access && (word_addr == AddrCoefData || word_addr == AddrPropose && pwrite);

  // RESET AND CLEAR
  a_no_pready_in_reset :
  assert property (@(posedge clk_i) quiet |-> !pready)
  else $error("PREADY high in reset or during the clear walk");

  a_no_irq_in_reset :
  assert property (@(posedge clk_i) quiet |-> !irq_o)
  else $error("irq_o high in reset or during the clear walk");

  a_no_request_in_reset :
  assert property (@(posedge clk_i) quiet |-> !coef_req && !propose_req)
  else $error("coefficient or PROPOSE request in reset or during the clear walk");

  a_known_outputs :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(
      {pready, pslverr, irq_o, waiting, coef_req, propose_req}
  ))
  else $error("unknown APB, interrupt or request");

  // APB
  a_slverr_in_access :
  assert property (@(posedge clk_i) disable iff (!checks_on) pslverr |-> access && pready)
  else $error("PSLVERR outside the end of an access");

  a_no_wait_state :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      access && !held_access && !clearing |-> pready)
  else $error("register access outside COEF_DATA and PROPOSE took a wait state");

  // SETTINGS
  a_delay_range :
  assert property (@(posedge clk_i) disable iff (!checks_on) delay >= DelayW'(DelayMin))
  else $error("DELAY holds a value below 64");

  a_mode_legal :
  assert property (@(posedge clk_i) disable iff (!checks_on) mode != ModeReserved)
  else $error("SETTINGS holds MODE 3");

  a_side_fixed :
  assert property (@(posedge clk_i) disable iff (!checks_on) past_valid_q && $past(
      link_en
  ) && link_en |-> $stable(
      side
  ))
  else $error("SIDE changed while LINK_EN was set");

  // INTERRUPT
  a_irq_registered :
  assert property (@(posedge clk_i) disable iff (!checks_on) past_valid_q |-> irq_o == $past(
      |(irq_status & irq_enable)
  ))
  else $error("irq_o is not the registered OR of the enabled status bits");

  // COUNTERS
  for (genvar k = 0; k < Counters; k++) begin : g_count
    a_count_monotonic :
    assert property (@(posedge clk_i) disable iff (!checks_on) past_valid_q |-> counts[k] >= $past(
        counts[k]
    ))
    else $error("counter %0d went down", k);
  end

  // WAITING ACCESSES
  // serve_q counts the cycles that a waiting access has spent between passes.
  logic [ServeCountW-1:0] serve_q;
  logic asked_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      serve_q <= '0;
      asked_q <= 1'b0;
    end else begin
      if (!waiting || busy || tick || clearing || access && pready) begin
        serve_q <= '0;
      end else if (serve_q != '1) begin
        serve_q <= serve_q + 1'b1;
      end
      if (access && pready) begin
        asked_q <= 1'b0;
      end else if (coef_req || propose_req) begin
        asked_q <= 1'b1;
      end
    end
  end

  a_waiting_in_access :
  assert property (@(posedge clk_i) disable iff (!checks_on) waiting |-> held_access)
  else $error("waiting raised outside a COEF_DATA or PROPOSE access");

  a_request_between_passes :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      coef_req || propose_req |-> !busy && !tick && waiting)
  else $error("coefficient or PROPOSE request while a pass runs");

  a_request_once :
  assert property (@(posedge clk_i) disable iff (!checks_on) asked_q |-> !coef_req && !propose_req)
  else $error("second request in one access");

  a_request_one_kind :
  assert property (@(posedge clk_i) disable iff (!checks_on) !(coef_req && propose_req))
  else $error("coefficient and PROPOSE requests together");

  a_served_in_time :
  assert property (@(posedge clk_i) disable iff (!checks_on) serve_q <= ServeCountW'(ServeBound))
  else $error("waiting access not served within 3 cycles of the end of a pass");

  a_pready_after_answer :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      held_access && pready |-> coef_ack || propose_ack || propose_refused)
  else $error("COEF_DATA or PROPOSE access ended without its answer");

  // COVER
  c_coef_wait :
  cover property (@(posedge clk_i) disable iff (!checks_on)
      access && word_addr == AddrCoefData && busy);
  c_propose_refused :
  cover property (@(posedge clk_i) disable iff (!checks_on) propose_refused && pslverr);
  c_slverr :
  cover property (@(posedge clk_i) disable iff (!checks_on) pslverr);

endmodule

bind lntl_bf_csr lntl_bf_csr_chk u_csr_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pready         (pready),
    .pslverr        (pslverr),
    .irq_o          (irq_o),
    .clearing       (tick.clearing),
    .tick           (tick.tick),
    .link_en        (cfg.cfg.link_en),
    .side           (cfg.cfg.side),
    .delay          (cfg.cfg.delay),
    .mode           (cfg.cfg.settings.mode),
    .irq_status     (irq_status_q),
    .irq_enable     (irq_enable_q),
    .counts         (count_q),
    .waiting        (win.waiting),
    .busy           (win.busy),
    .coef_req       (coef_host.req),
    .coef_ack       (coef_host.ack),
    .propose_req    (agree.propose_req),
    .propose_ack    (agree.propose_ack),
    .propose_refused(agree.propose_refused)
);
