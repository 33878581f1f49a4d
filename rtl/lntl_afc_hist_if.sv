// History reads of a pass: request from the control unit, data to the lane.
interface lntl_afc_hist_if;
  import lntl_afc_pkg::*;

  logic rd;  // with the pass issue
  tap_t tap;
  sample_t u;  // the cycle after rd: u[n+1-D-k]
  sample_t w_update;  // w[n-D-k]
  sample_t w_power;  // w[n+1-D-k]
  logic clearing;  // the clear after reset runs

  modport ctl(output rd, output tap, input clearing);
  modport hist(input rd, input tap, output u, output w_update, output w_power, output clearing);
  modport lane(input u, input w_update, input w_power);
endinterface
