// Register fields from the CSR block to the units and status back.
interface lntl_reg_if;
  import lntl_pkg::*;

  // CONTROL
  logic flush_req;  // pulse, host flush for the next frame accepted
  logic load_req;  // pulse, weight load request
  logic [DeadlineW-1:0] deadline;  // cycles from dispatch
  logic [31:0] load_addr;
  logic [31:0] crc_expect;
  logic scrub_en;
  logic [15:0] scrub_interval;  // idle cycles between scrub reads

  // STATUS
  logic weights_valid;
  logic load_busy;
  logic load_done;  // pulse
  logic load_ok;  // with load_done: CRC matched and no read error
  logic [31:0] crc_value;
  logic bypass;
  logic frame_busy;
  logic frame_done;  // pulse, a mask slot was written
  logic frame_fallback;  // with frame_done
  logic [DeadlineW-1:0] lat_last;
  logic [DeadlineW-1:0] lat_worst;
  logic [31:0] mac_busy_cycles;
  logic [31:0] phase_cycles;
  logic [31:0] frames;
  seq_t frame_seq;  // sequence number of the frame in flight or the last one

  modport csr(
      output flush_req,
      output load_req,
      output deadline,
      output load_addr,
      output crc_expect,
      output scrub_en,
      output scrub_interval,
      input weights_valid,
      input load_busy,
      input load_done,
      input load_ok,
      input crc_value,
      input bypass,
      input frame_busy,
      input frame_done,
      input frame_fallback,
      input lat_last,
      input lat_worst,
      input mac_busy_cycles,
      input phase_cycles,
      input frames,
      input frame_seq
  );

  modport ingress(input flush_req);

  modport seq(
      input load_req,
      input deadline,
      output bypass,
      output frame_busy,
      output frame_done,
      output frame_fallback,
      output lat_last,
      output lat_worst,
      output mac_busy_cycles,
      output phase_cycles,
      output frames,
      output frame_seq
  );

  modport wmem(
      input load_addr,
      input crc_expect,
      input scrub_en,
      input scrub_interval,
      output weights_valid,
      output load_busy,
      output load_done,
      output load_ok,
      output crc_value,
      input frame_seq
  );
endinterface
