// Frame control from the sequencer to post: mask slots, commands, completions and abort.
interface lntl_post_if;
  import lntl_pkg::*;
  import lntl_ctl_pkg::*;

  // DISPATCH
  logic reserve;  // pulse in the frame handshake, takes the next mask slot
  seq_t seq;  // with reserve
  logic slot_free;

  // COMMANDS
  logic cmd_valid;
  logic cmd_ready;
  post_cmd_t cmd;
  post_done_t done;  // one-cycle pulses

  // FRAME END AND ABORT
  logic handoff;  // pulse, the reserved slot goes to the output
  logic frame_abort;  // pulse
  logic idle;

  modport source(
      output reserve,
      output seq,
      output cmd_valid,
      output cmd,
      output handoff,
      output frame_abort,
      input slot_free,
      input cmd_ready,
      input done,
      input idle
  );

  modport sink(
      input reserve,
      input seq,
      input cmd_valid,
      input cmd,
      input handoff,
      input frame_abort,
      output slot_free,
      output cmd_ready,
      output done,
      output idle
  );

  modport monitor(
      input reserve,
      input seq,
      input cmd_valid,
      input cmd,
      input handoff,
      input frame_abort,
      input slot_free,
      input cmd_ready,
      input done,
      input idle
  );
endinterface
