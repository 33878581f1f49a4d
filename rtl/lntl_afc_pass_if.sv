// Pass commands from the AFC control unit to the lane.
interface lntl_afc_pass_if;
  import lntl_afc_pkg::*;

  // held from the first issue of a pass to its done
  step_t [Channels-1:0] step;  // step mantissa, zero for a channel without update
  step_shift_t shift;  // right shift of mantissa times w, negative for a left shift
  logic [Channels-1:0] restore;  // read the snapshot bank, no update, write the live bank
  logic [Channels-1:0] snap;  // write the updated coefficient to both banks

  // one (channel, tap) pair a cycle
  logic issue;
  logic [ChannelW-1:0] channel;
  tap_t tap;
  logic first;  // first pair of the pass
  logic last;  // last pair of the pass

  logic done;  // lane, pulse: the last coefficient of the pass is written

  modport ctl(
      output step, output shift, output restore, output snap,
      output issue, output channel, output tap, output first, output last,
      input done
  );
  modport lane(
      input step, input shift, input restore, input snap,
      input issue, input channel, input tap, input first, input last,
      output done
  );
endinterface
