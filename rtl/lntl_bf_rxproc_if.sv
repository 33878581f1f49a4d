// Packet processing step of a BF pass, between the pass sequencer and the RX unit.
interface lntl_bf_rxproc_if;
  logic req;  // pass, pulse: process the packets staged before this tick
  logic done;  // rx, pulse: every such packet processed

  modport pass(output req, input done);
  modport rx(input req, output done);
endinterface
