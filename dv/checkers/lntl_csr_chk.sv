// Assertions bound into the register block.
module lntl_csr_chk
  import lntl_pkg::*;
#(
    parameter int unsigned Units = 4,
    parameter int unsigned LogDepth = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,

    // INTERRUPT
    input logic       irq_o,
    input logic [4:0] irq_status,
    input logic [4:0] irq_enable,

    // CONTROL PULSES
    input logic load_req,
    input logic flush_req,

    // COUNTERS
    input logic [31:0] count      [Events],
    input logic        count_high [Events],
    input logic        count_write,
    input logic [31:0] lost,
    input logic        lost_high,
    input logic        lost_write,

    // LOG
    input logic     [Units-1:0] log_req,
    input logic     [Units-1:0] log_grant,
    input err_rec_t             log_rec  [Units],
    input logic                 push,
    input logic                 pop,
    input logic     [      4:0] log_count
);

  localparam int unsigned LostIncW = $clog2(Units * (2 ** LogDropW - 1) + 2);
  localparam int unsigned IncW = $clog2(Units + 1);

  logic [4:0] count_next;
  logic past_valid_q;  // the previous cycle was out of reset

  assign count_next = log_count + 5'(push) - 5'(pop);

  always_ff @(posedge clk_i) begin
    past_valid_q <= rst_ni;
  end

  // The state before the first reset is random, so checks start there. The flag alone is
  // given a start value, because it must not come up set.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic checks_on;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reset_seen_q <= 1'b1;
    end
  end

  assign checks_on = rst_ni && reset_seen_q;

  // RESET
  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !pready)
  else $error("PREADY high in reset");

  a_known_outputs :
  assert property (@(posedge clk_i) disable iff (!checks_on) !$isunknown(
      {pready, pslverr, irq_o, load_req, flush_req, log_grant}
  ))
  else $error("unknown control output");

  // APB
  // The first three properties check the requester in the testbench.
  a_apb_access_follows_setup :
  assert property (@(posedge clk_i) disable iff (!checks_on) psel && !penable |=> psel && penable)
  else $error("APB setup phase not followed by an access phase");

  a_apb_stable :
  assert property (@(posedge clk_i) disable iff (!checks_on) psel && !(penable && pready) |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else $error("APB request changed during a transfer");

  a_apb_ends :
  assert property (@(posedge clk_i) disable iff (!checks_on) psel && penable && pready |=> !penable)
  else $error("APB access phase continued after PREADY");

  a_slverr_in_access :
  assert property (@(posedge clk_i) disable iff (!checks_on) pslverr |-> psel && penable && pready)
  else $error("PSLVERR outside an access phase");

  a_read_data_known :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      psel && penable && !pwrite |-> !$isunknown(
      prdata
  ))
  else $error("unknown read data");

  // INTERRUPT
  a_irq_level :
  assert property (@(posedge clk_i) disable iff (!checks_on) irq_o == |(irq_status & irq_enable))
  else $error("irq_o differs from status and enable");

  // CONTROL PULSES
  a_load_pulse :
  assert property (@(posedge clk_i) disable iff (!checks_on) load_req |=> !load_req)
  else $error("load request longer than one cycle");

  a_flush_pulse :
  assert property (@(posedge clk_i) disable iff (!checks_on) flush_req |=> !flush_req)
  else $error("flush request longer than one cycle");

  // COUNTERS
  // Previous values are kept in flops because Verilator 5.052 mixed up $past
  // and $stable of different generate blocks.
  for (genvar k = 0; k < Events; k++) begin : g_count
    logic [31:0] value;
    logic [31:0] value_q;
    logic cleared;
    logic cleared_q;
    assign value   = count[k];
    assign cleared = count_write && paddr[5:2] == 4'(k);

    always_ff @(posedge clk_i) begin
      value_q   <= value;
      cleared_q <= cleared;
    end

    a_saturate :
    assert property (@(posedge clk_i) disable iff (!checks_on) value == '1 && !cleared |=> value == '1)
    else $error("counter %0d left saturation", k);

    a_no_wrap :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        past_valid_q && !cleared_q |-> value >= value_q)
    else $error("counter %0d decreased without a write", k);

    a_high_flag :
    assert property (@(posedge clk_i) disable iff (!checks_on) count_high[k] == &value[31:IncW])
    else $error("counter %0d saturation flag differs from its upper bits", k);
  end

  a_lost_high_flag :
  assert property (@(posedge clk_i) disable iff (!checks_on) lost_high == &lost[31:LostIncW])
  else $error("lost-record saturation flag differs from its upper bits");

  a_lost_saturate :
  assert property (@(posedge clk_i) disable iff (!checks_on) lost == '1 && !lost_write |=> lost == '1)
  else $error("lost-record counter left saturation");

  a_lost_no_wrap :
  assert property (@(posedge clk_i) disable iff (!checks_on) !lost_write |=> lost >= $past(lost))
  else $error("lost-record counter decreased without a write");

  // LOG
  a_grant_one :
  assert property (@(posedge clk_i) disable iff (!checks_on) $onehot0(log_grant))
  else $error("several log grants in one cycle");

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!checks_on) (log_grant & ~log_req) == '0)
  else $error("log grant without a request");

  a_grant_some :
  assert property (@(posedge clk_i) disable iff (!checks_on) log_req != '0 |-> log_grant != '0)
  else $error("log request left without a grant");

  for (genvar u = 0; u < Units; u++) begin : g_unit
    err_rec_t record;
    err_rec_t record_q;
    logic waiting_q;
    assign record = log_rec[u];

    always_ff @(posedge clk_i) begin
      record_q  <= record;
      waiting_q <= log_req[u] && !log_grant[u];
    end

    a_unit_holds :
    assert property (@(posedge clk_i) disable iff (!checks_on)
        past_valid_q && waiting_q |-> log_req[u] && record == record_q)
    else $error("unit %0d dropped or changed a waiting record", u);
  end

  a_log_bound :
  assert property (@(posedge clk_i) disable iff (!checks_on) log_count <= 5'(LogDepth))
  else $error("log count above its depth");

  a_log_no_overflow :
  assert property (@(posedge clk_i) disable iff (!checks_on)
      log_count == 5'(LogDepth) && !pop |-> !push)
  else $error("push into a full log");

  a_log_no_underflow :
  assert property (@(posedge clk_i) disable iff (!checks_on) pop |-> log_count != '0)
  else $error("pop from an empty log");

  a_log_count :
  assert property (@(posedge clk_i) disable iff (!checks_on) 1'b1 |=> log_count == $past(
      count_next
  ))
  else $error("log count does not follow pushes and pops");

  // COVER
  c_log_full :
  cover property (@(posedge clk_i) disable iff (!checks_on) log_count == 5'(LogDepth));
  c_push_pop :
  cover property (@(posedge clk_i) disable iff (!checks_on) push && pop);
  c_many_units :
  cover property (@(posedge clk_i) disable iff (!checks_on) $countones(log_req) > 1);
  c_slverr :
  cover property (@(posedge clk_i) disable iff (!checks_on) pslverr);

endmodule

bind lntl_csr lntl_csr_chk u_csr_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .psel       (psel),
    .penable    (penable),
    .pwrite     (pwrite),
    .paddr      (paddr),
    .pwdata     (pwdata),
    .pstrb      (pstrb),
    .prdata     (prdata),
    .pready     (pready),
    .pslverr    (pslverr),
    .irq_o      (irq_o),
    .irq_status (irq_status_q),
    .irq_enable (irq_enable_q),
    .load_req   (regs.load_req),
    .flush_req  (regs.flush_req),
    .count      (count_q),
    .count_high (count_high_q),
    .count_write(count_write),
    .lost       (log_lost),
    .lost_high  (u_log.lost_high_q),
    .lost_write (lost_write),
    .log_req    (log_req),
    .log_grant  (log_grant),
    .log_rec    (log_rec),
    .push       (u_log.push),
    .pop        (u_log.pop),
    .log_count  (log_count)
);
