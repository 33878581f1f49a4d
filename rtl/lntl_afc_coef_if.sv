// Coefficient bank ports: the lane during a pass, the host window between passes.
interface lntl_afc_coef_if;
  import lntl_afc_pkg::*;

  // LANE PORT
  logic rd;
  logic [ChannelW-1:0] rd_channel;
  tap_t rd_tap;
  logic rd_snap;  // read the snapshot bank
  coef_t rd_data;  // the cycle after rd
  logic wr;
  logic [ChannelW-1:0] wr_channel;
  tap_t wr_tap;
  logic wr_live;
  logic wr_snap;
  coef_t wr_data;

  // HOST PORT
  logic host_req;
  logic host_write;
  logic [CoefAddrW-1:0] host_addr;  // bank, channel, tap
  coef_t host_wdata;
  coef_t host_rdata;  // the cycle after host_req

  logic clearing;  // the clear after reset runs

  modport lane(
      output rd, output rd_channel, output rd_tap, output rd_snap, input rd_data,
      output wr, output wr_channel, output wr_tap, output wr_live, output wr_snap, output wr_data
  );
  modport host(
      output host_req, output host_write, output host_addr, output host_wdata, input host_rdata,
      input clearing
  );
  modport coef(
      input rd, input rd_channel, input rd_tap, input rd_snap, output rd_data,
      input wr, input wr_channel, input wr_tap, input wr_live, input wr_snap, input wr_data,
      input host_req, input host_write, input host_addr, input host_wdata, output host_rdata,
      output clearing
  );
endinterface
