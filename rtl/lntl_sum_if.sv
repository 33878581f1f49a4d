// Valid/ready stream of MAC results: the linear sum, its LNS8 code and the operand tag.
interface lntl_sum_if;
  import lntl_pkg::*;

  logic valid;
  logic ready;
  acc_t sum;
  lns8_t code;  // sum converted to LNS8 with saturation
  kv_meta_t meta;  // K tag in a score pass, zero otherwise
  logic fin;  // last result of the command

  modport source(output valid, output sum, output code, output meta, output fin, input ready);
  modport sink(input valid, input sum, input code, input meta, input fin, output ready);
  modport monitor(input valid, input ready, input sum, input code, input meta, input fin);
endinterface
