// Valid/ready transfer of one head's attention output slice.
interface lntl_ovec_if;
  import lntl_pkg::*;

  logic valid;
  logic ready;
  logic [1:0] head;
  slice_t data;

  modport source(output valid, output head, output data, input ready);
  modport sink(input valid, input head, input data, output ready);
  modport monitor(input valid, input ready, input head, input data);
endinterface
