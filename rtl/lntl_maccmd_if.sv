// Valid/ready command queue entry for the MAC.
interface lntl_maccmd_if;
  import lntl_pkg::*;

  logic valid;
  logic ready;
  mac_cmd_t cmd;

  modport source(output valid, output cmd, input ready);
  modport sink(input valid, input cmd, output ready);
  modport monitor(input valid, input ready, input cmd);
endinterface
