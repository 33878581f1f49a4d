// Agreement fields of accepted packets, from the BF RX unit to the agreement unit.
interface lntl_bf_adopt_if;
  import lntl_bf_pkg::*;

  logic valid;  // rx, pulse
  agree_fields_t peer;  // rx, with valid
  logic done;  // agree, pulse: the fields are taken

  modport rx(output valid, output peer, input done);
  modport agree(input valid, input peer, output done);
endinterface
