// Host accesses that wait for the end of a BF pass: COEF_DATA and PROPOSE.
interface lntl_bf_win_if;
  logic waiting;  // csr, level: an access waits and holds off the next tick
  logic busy;  // pass, level: a pass runs

  modport csr(output waiting, input busy);
  modport pass(input waiting, output busy);
  modport observer(input waiting, input busy);
endinterface
