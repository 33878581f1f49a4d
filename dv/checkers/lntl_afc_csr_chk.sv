// Assertions bound into the AFC register block.
module lntl_afc_csr_chk
  import lntl_afc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB
    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [ApbAddrW-1:0] paddr,
    input logic [ApbDataW-1:0] pwdata,
    input logic                pready,
    input logic                pslverr,
    input logic                irq_o,

    // SETTINGS
    input logic [  DelayW-1:0] delay,
    input logic [PrefillW-1:0] prefill,

    // HOST WINDOW
    input logic                  win_req,
    input logic                  win_write,
    input logic  [CoefAddrW-1:0] win_addr,
    input coef_t                 win_wdata,
    input logic                  win_done,
    input logic                  win_clearing
);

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
  // Past values count only from a cycle out of reset, so that a one-cycle reset never pairs them
  // with the state from before it.
  assign checks_on = running_q && reset_seen_q && rst_ni;

  // Reset from its second cycle, as the first still shows the state from before it, then the
  // clear walk.
  logic quiet;
  assign quiet = reset_seen_q && (!rst_ni && !running_q || rst_ni && win_clearing);

  // The register block ignores PADDR bits 1:0, so every compare takes the word address.
  localparam int unsigned ByteSelW = 2;  // PADDR bits inside a word

  logic access;
  logic [ApbAddrW-1:0] word_addr;
  logic coef_data;
  logic window_access;
  logic unused_bits;

  assign access = psel && penable;
  assign word_addr = {paddr[ApbAddrW-1:ByteSelW], ByteSelW'(0)};
  assign coef_data = word_addr == AddrCoefData;
  assign window_access = access && coef_data;
  assign unused_bits = ^paddr[ByteSelW-1:0];

  // RESET AND CLEAR
  a_no_pready_in_reset :
  assert property (@(posedge clk_i) quiet |-> !pready)
  else $error("PREADY high in reset or during the clear walk");

  a_no_irq_in_reset :
  assert property (@(posedge clk_i) quiet |-> !irq_o)
  else $error("irq_o high in reset or during the clear walk");

  a_no_window_in_reset :
  assert property (@(posedge clk_i) reset_seen_q && !rst_ni && !running_q |-> !win_req)
  else $error("window request in reset");

  a_known_outputs :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(
      {pready, pslverr, irq_o, win_req}
  ))
  else $error("unknown APB or window control");

  // APB
  a_slverr_in_access :
  assert property (@(posedge clk_i) disable iff (!checks_on) pslverr |-> access && pready)
  else $error("PSLVERR outside the end of an access");

  a_no_wait_state :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      access && !coef_data && !win_clearing |-> pready)
  else $error("register access outside COEF_DATA took a wait state");

  // SETTINGS
  a_delay_range :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      delay >= DelayW'(DelayMin) && delay <= DelayW'(DelayMax))
  else $error("DELAY holds a value outside 1 to 64");

  a_prefill_range :
  assert property (@(posedge clk_i) disable iff (!checks_on) prefill <= PrefillW'(PrefillMax))
  else $error("PREFILL holds a value above 64");

  // HOST WINDOW
  // served_q marks a window request that has had its done, done_seen_q a COEF_DATA access
  // whose window access has ended.
  logic                     win_held_q;
  logic [CoefAddrW+CoefW:0] win_request_q;
  logic                     served_q;
  logic                     done_seen_q;

  always_ff @(posedge clk_i) begin
    win_held_q    <= win_req && !win_done;
    win_request_q <= {win_write, win_addr, win_wdata};
    if (!rst_ni) begin
      served_q    <= 1'b0;
      done_seen_q <= 1'b0;
    end else begin
      served_q <= win_req && (served_q || win_done);
      if (access && pready) begin
        done_seen_q <= 1'b0;
      end else if (win_done) begin
        done_seen_q <= 1'b1;
      end
    end
  end

  a_window_held :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      past_valid_q && win_held_q |-> win_req && {win_write, win_addr, win_wdata} == win_request_q)
  else $error("window request dropped or changed before its done");

  a_window_dropped :
  assert property (@(posedge clk_i) disable iff (!checks_on) win_done |=> !win_req)
  else $error("window request still up the cycle after its done");

  a_window_low_after_reset :
  assert property (@(posedge clk_i) reset_seen_q && !running_q |-> !win_req)
  else $error("window request up in the cycle after a reset cycle");

  a_window_from_apb :
  assert property (@(posedge clk_i) disable iff (!checks_on) win_req && !served_q |-> window_access)
  else $error("window request outside a COEF_DATA access");

  a_window_write :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      win_req && !served_q |-> win_write == pwrite && (!pwrite || win_wdata == pwdata))
  else $error("window request differs from the APB transfer");

  a_window_before_pready :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      window_access && pready && !pslverr |-> done_seen_q || win_done)
  else $error("COEF_DATA access ended before its window access");

  // COVER
  c_window_wait :
  cover property (@(posedge clk_i) disable iff (!checks_on) window_access && !pready);
  c_slverr :
  cover property (@(posedge clk_i) disable iff (!checks_on) pslverr);

endmodule

bind lntl_afc_csr lntl_afc_csr_chk u_csr_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .pready      (pready),
    .pslverr     (pslverr),
    .irq_o       (irq_o),
    .delay       (regs.cfg.delay),
    .prefill     (regs.cfg.prefill),
    .win_req     (win.req),
    .win_write   (win.write),
    .win_addr    (win.addr),
    .win_wdata   (win.wdata),
    .win_done    (win.done),
    .win_clearing(win.clearing)
);
