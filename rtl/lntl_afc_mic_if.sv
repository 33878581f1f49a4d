// Tick admission between the AFC stream unit and the control unit.
interface lntl_afc_mic_if;

  logic accept;  // ctl: no pass, clear or host window access stands in the way of a tick
  logic clearing;  // ctl: the storage clear after reset runs
  logic fire;  // io: s_axis_mic handshake in this cycle

  modport ctl(output accept, output clearing, input fire);
  modport io(input accept, input clearing, output fire);
endinterface
