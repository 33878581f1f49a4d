// Register settings from the BF register block to the units.
interface lntl_bf_cfg_if;
  import lntl_bf_pkg::*;

  cfg_t cfg;  // csr, level: the registers as written
  logic tick_count_write;  // csr, pulse: a host write of TICK_COUNT
  tick_t tick_count_data;  // csr, with tick_count_write

  modport csr(output cfg, output tick_count_write, output tick_count_data);
  modport unit(input cfg, input tick_count_write, input tick_count_data);
endinterface
