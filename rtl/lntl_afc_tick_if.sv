// Samples of one tick from the AFC stream unit, the cycle after the microphone transfer.
interface lntl_afc_tick_if;
  import lntl_afc_pkg::*;

  logic valid;  // pulse
  sample_t [Channels-1:0] y;
  sample_t [Channels-1:0] e;
  sample_t g;
  sample_t u;
  sample_t w;
  logic underrun;  // with valid
  logic clip;  // with valid, e or u saturated
  logic prefill;  // level, the forward path waits for its prefill
  logic [FwdCountW-1:0] fwd_level;  // level, samples in the forward FIFO

  modport io(
      output valid, output y, output e, output g, output u, output w,
      output underrun, output clip, output prefill, output fwd_level
  );
  modport user(
      input valid, input y, input e, input g, input u, input w,
      input underrun, input clip, input prefill, input fwd_level
  );
endinterface
