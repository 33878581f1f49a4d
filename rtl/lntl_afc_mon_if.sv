// Divergence and snapshot decisions and the power averages from the AFC monitor.
interface lntl_afc_mon_if;
  import lntl_afc_pkg::*;

  logic [Channels-1:0] diverge;  // pulse: restore the channel in the next pass
  logic [Channels-1:0] snap;  // pulse: snapshot due in the next pass
  avg_t [Channels-1:0] py;
  avg_t [Channels-1:0] pe;

  modport mon(output diverge, output snap, output py, output pe);
  modport user(input diverge, input snap, input py, input pe);
endinterface
