// Lane port of the BF coefficient store.
interface lntl_bf_coef_if;
  import lntl_bf_pkg::*;

  // FIXED BEAM
  logic h_read;
  logic [BeamTapW-1:0] h_tap;
  beam_coef_t h_front;  // the cycle after h_read
  beam_coef_t h_rear;

  // ADAPTIVE FILTER
  logic w_read;
  logic [TapW-1:0] w_tap;
  coef_t w_data;  // the cycle after w_read
  logic w_write;
  logic [TapW-1:0] w_write_tap;
  coef_t w_write_data;

  modport lane(
      output h_read,
      output h_tap,
      output w_read,
      output w_tap,
      output w_write,
      output w_write_tap,
      output w_write_data,
      input h_front,
      input h_rear,
      input w_data
  );
  modport coef(
      input h_read,
      input h_tap,
      input w_read,
      input w_tap,
      input w_write,
      input w_write_tap,
      input w_write_data,
      output h_front,
      output h_rear,
      output w_data
  );
endinterface
