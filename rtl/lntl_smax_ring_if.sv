// Score ring and block records of the softmax, read by its value side.
interface lntl_smax_ring_if;
  import lntl_pkg::*;
  import lntl_smax_pkg::*;

  logic value_take;  // a value half-line is taken
  logic value_end;  // and it closes its block
  logic [EntryW-1:0] read_next;  // entry of the next value
  logic [RecordW-1:0] block_read;  // record of the block being read
  acc_t read_score;
  logic read_ok;
  record_t record;
  logic record_done;  // the block's running maximum is known

  modport score(
      input value_take,
      input value_end,
      input read_next,
      input block_read,
      output read_score,
      output read_ok,
      output record,
      output record_done
  );

  modport value(
      output value_take,
      output value_end,
      output read_next,
      output block_read,
      input read_score,
      input read_ok,
      input record,
      input record_done
  );
endinterface
