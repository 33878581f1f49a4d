// Valid/ready stream of 16-byte operand slices.
interface lntl_slice_if;
  import lntl_pkg::*;

  logic valid;
  logic ready;
  slice_t data;
  logic last;  // last slice of a dot product (row)
  logic fin;  // last slice of the command

  modport source(output valid, output data, output last, output fin, input ready);
  modport sink(input valid, input data, input last, input fin, output ready);
  modport monitor(input valid, input ready, input data, input last, input fin);
endinterface
