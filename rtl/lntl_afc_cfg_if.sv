// Settings sampled at the last microphone transfer, from the AFC control unit.
interface lntl_afc_cfg_if;
  import lntl_afc_pkg::*;

  cfg_t cfg;  // changes in the cycle after a transfer and holds until the next

  modport ctl(output cfg);
  modport user(input cfg);
endinterface
