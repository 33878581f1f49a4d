// Probe sample of the next tick, from the probe unit to the stream unit.
interface lntl_afc_probe_if;
  import lntl_afc_pkg::*;

  sample_t w;  // zero while EN or PROBE is clear
  logic ready;  // w is formed from the current settings, envelope and generator state

  modport probe(output w, output ready);
  modport io(input w, input ready);
endinterface
