// Error events of one unit: counter increments and error log records.
interface lntl_event_if;
  import lntl_pkg::*;

  logic [Events-1:0] inc;  // one-cycle pulses, one bit per event kind
  logic log_valid;
  logic log_ready;
  err_rec_t log_rec;
  logic [LogDropW-1:0] log_drop;  // records lost in the unit this cycle

  modport source(output inc, output log_valid, output log_rec, output log_drop, input log_ready);
  modport sink(input inc, input log_valid, input log_rec, input log_drop, output log_ready);
  modport monitor(input inc, input log_valid, input log_ready, input log_rec, input log_drop);
endinterface
