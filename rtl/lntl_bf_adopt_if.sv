// Agreement fields of accepted packets, from the BF RX unit to the agreement unit.
interface lntl_bf_adopt_if;
  import lntl_bf_pkg::*;

  logic valid;  // rx, pulse
  agree_fields_t peer;  // rx, with valid
  logic confirm;  // rx, with valid: the packet echoes a packet sent since this side's reset
  logic done;  // agree, pulse: the fields are taken

  modport rx(output valid, output peer, output confirm, input done);
  modport agree(input valid, input peer, input confirm, output done);
endinterface
