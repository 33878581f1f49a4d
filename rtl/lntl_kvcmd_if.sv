// Valid/ready page command for the KV cache, with its idle status.
interface lntl_kvcmd_if;
  import lntl_pkg::*;

  logic valid;
  logic ready;
  kv_cmd_t cmd;
  logic busy;  // a command or the frame-end work is in progress

  modport source(output valid, output cmd, input ready, input busy);
  modport sink(input valid, input cmd, output ready, output busy);
  modport monitor(input valid, input ready, input cmd, input busy);
endinterface
