// Results of the last pass from the AFC lane.
interface lntl_afc_est_if;
  import lntl_afc_pkg::*;

  sample_t [Channels-1:0] yhat;  // feedback estimate for the next tick
  power_t pw;  // P_w of the next tick's update window
  logic sat;  // pulse, a coefficient update saturated

  modport lane(output yhat, output pw, output sat);
  modport user(input yhat, input pw, input sat);
endinterface
