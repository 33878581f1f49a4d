// Valid/ready weight stream command for the weight store.
interface lntl_wcmd_if;
  import lntl_pkg::*;

  logic valid;
  logic ready;
  wcmd_t cmd;

  modport source(output valid, output cmd, input ready);
  modport sink(input valid, input cmd, output ready);
  modport monitor(input valid, input ready, input cmd);
endinterface
