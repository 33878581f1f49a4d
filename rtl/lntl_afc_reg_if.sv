// Live register settings and host requests from the AFC register block.
interface lntl_afc_reg_if;
  import lntl_afc_pkg::*;

  cfg_t cfg;  // settings as the registers hold them now
  logic [Channels-1:0] restore_req;  // host restore requests not yet taken by a tick
  logic reseed;  // PROBE_SEED written since the last tick
  logic probe_write;  // pulse, PROBE_SEED, PROBE_RATIO, PROBE_MIN or PROBE_MAX written
  logic take;  // pulse, a tick took the settings; clears restore_req and reseed

  modport csr(output cfg, output restore_req, output reseed, output probe_write, input take);
  modport ctl(input cfg, input restore_req, input reseed, input probe_write, output take);
  modport user(input cfg, input restore_req, input reseed, input probe_write, input take);
endinterface
