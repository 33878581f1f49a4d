// Valid/ready transfer of the frame's own key and value vectors for one layer.
interface lntl_kvwr_if;
  import lntl_pkg::*;

  logic valid;
  logic ready;
  logic [1:0] layer;
  vec_t key;
  vec_t value;

  modport source(output valid, output layer, output key, output value, input ready);
  modport sink(input valid, input layer, input key, input value, output ready);
  modport monitor(input valid, input ready, input layer, input key, input value);
endinterface
