// Host coefficient window between the AFC register block and the control unit.
interface lntl_afc_win_if;
  import lntl_afc_pkg::*;

  logic req;  // csr: a COEF_DATA access waits, held until done
  logic write;
  logic [CoefAddrW-1:0] addr;
  coef_t wdata;
  logic done;  // ctl, pulse: the access completes in this cycle
  coef_t rdata;  // with done
  logic busy;  // ctl: a pass runs
  logic clearing;  // ctl: the storage clear after reset runs

  modport csr(
      output req, output write, output addr, output wdata,
      input done, input rdata, input busy, input clearing
  );
  modport ctl(
      input req, input write, input addr, input wdata,
      output done, output rdata, output busy, output clearing
  );
endinterface
