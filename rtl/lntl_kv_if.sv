// Valid/ready stream of K or V half-lines with their slot tags.
interface lntl_kv_if;
  import lntl_pkg::*;

  logic valid;
  logic ready;
  slice_t data;
  kv_meta_t meta;

  modport source(output valid, output data, output meta, input ready);
  modport sink(input valid, input data, input meta, output ready);
  modport monitor(input valid, input ready, input data, input meta);
endinterface
