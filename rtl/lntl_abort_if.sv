// Frame abort from the sequencer and the unit's idle status.
interface lntl_abort_if;
  logic abort;  // one-cycle pulse
  logic idle;  // no work in flight

  modport ctl(output abort, input idle);
  modport unit(input abort, output idle);
  modport monitor(input abort, input idle);
endinterface
