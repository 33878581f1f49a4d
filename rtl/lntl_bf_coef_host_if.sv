// Host port of the BF coefficient store, used by the register block between passes.
interface lntl_bf_coef_host_if;
  import lntl_bf_pkg::*;

  logic req;  // csr, pulse
  logic write;  // csr, with req
  logic [CoefAddrW-1:0] addr;  // csr, with req
  coef_t wdata;  // csr, with req; h takes bits 15:0
  logic ack;  // coef, pulse: within 2 cycles of req
  logic error;  // coef, with ack: address outside the three ranges
  coef_t rdata;  // coef, with ack; h sign-extended

  modport csr(output req, output write, output addr, output wdata, input ack, input error, input rdata);
  modport coef(input req, input write, input addr, input wdata, output ack, output error, output rdata);
endinterface
