// Unit bench top for lntl_kvpage: flat signals around the unit's interfaces.
module tb_kvpage
  import lntl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // PAGE COMMANDS
    input  logic            cmd_valid,
    output logic            cmd_ready,
    input  logic [     1:0] cmd_op,
    input  logic [SeqW-1:0] cmd_seq,
    input  logic            cmd_flush,
    input  logic [     1:0] cmd_layer,
    output logic            cmd_busy,

    // OWN KEY AND VALUE
    input  logic            kvwr_valid,
    output logic            kvwr_ready,
    input  logic [     1:0] kvwr_layer,
    input  logic [VecW-1:0] kvwr_key,
    input  logic [VecW-1:0] kvwr_value,

    // K STREAM
    output logic              key_valid,
    input  logic              key_ready,
    output logic [SliceW-1:0] key_data,
    output logic [       1:0] key_head,
    output logic [ SlotW-1:0] key_slot,
    output logic              key_ok,
    output logic              key_own,
    output logic              key_block_last,
    output logic              key_pass_last,

    // V STREAM
    output logic              value_valid,
    input  logic              value_ready,
    output logic [SliceW-1:0] value_data,
    output logic [       1:0] value_head,
    output logic [ SlotW-1:0] value_slot,
    output logic              value_ok,
    output logic              value_own,
    output logic              value_block_last,
    output logic              value_pass_last,

    // ABORT AND STATUS
    input  logic abort_pulse,
    output logic idle,

    // EVENTS
    output logic [  Events-1:0] ev_inc,
    output logic                ev_log_valid,
    input  logic                ev_log_ready,
    output logic [         3:0] ev_kind,
    output logic [         1:0] ev_layer,
    output logic [        12:0] ev_where,
    output logic [         1:0] ev_word,
    output logic [    SeqW-1:0] ev_seq,
    output logic [LogDropW-1:0] ev_log_drop,

    // RAM ACCESS, K BANKS THEN V BANKS
    output logic [2*KvBanks-1:0] ram_req,
    output logic [2*KvBanks-1:0] ram_we,
    output logic [2*KvBanks*BankAddrW-1:0] ram_addr
);

  lntl_kvcmd_if kv_cmd ();
  lntl_kvwr_if kvwr ();
  lntl_kv_if key ();
  lntl_kv_if value ();
  lntl_abort_if abort_if ();
  lntl_event_if events ();

  // COMMANDS
  assign kv_cmd.valid = cmd_valid;
  assign kv_cmd.cmd.op = kv_op_e'(cmd_op);
  assign kv_cmd.cmd.seq = cmd_seq;
  assign kv_cmd.cmd.flush = cmd_flush;
  assign kv_cmd.cmd.layer = cmd_layer;
  assign cmd_ready = kv_cmd.ready;
  assign cmd_busy = kv_cmd.busy;

  assign kvwr.valid = kvwr_valid;
  assign kvwr.layer = kvwr_layer;
  assign kvwr.key = kvwr_key;
  assign kvwr.value = kvwr_value;
  assign kvwr_ready = kvwr.ready;

  // STREAMS
  assign key.ready = key_ready;
  assign key_valid = key.valid;
  assign key_data = key.data;
  assign key_head = key.meta.head;
  assign key_slot = key.meta.slot;
  assign key_ok = key.meta.ok;
  assign key_own = key.meta.own;
  assign key_block_last = key.meta.block_last;
  assign key_pass_last = key.meta.pass_last;

  assign value.ready = value_ready;
  assign value_valid = value.valid;
  assign value_data = value.data;
  assign value_head = value.meta.head;
  assign value_slot = value.meta.slot;
  assign value_ok = value.meta.ok;
  assign value_own = value.meta.own;
  assign value_block_last = value.meta.block_last;
  assign value_pass_last = value.meta.pass_last;

  assign abort_if.abort = abort_pulse;
  assign idle = abort_if.idle;

  // EVENTS
  assign ev_inc = events.inc;
  assign ev_log_valid = events.log_valid;
  assign events.log_ready = ev_log_ready;
  assign ev_kind = events.log_rec.kind;
  assign ev_layer = events.log_rec.layer;
  assign ev_where = events.log_rec.where;
  assign ev_word = events.log_rec.word;
  assign ev_seq = events.log_rec.seq;
  assign ev_log_drop = events.log_drop;

  // RAM PORTS OF EVERY BANK
  for (genvar b = 0; b < KvBanks; b++) begin : g_ram_probe
    assign ram_req[b] = u_kvpage.g_kbank[b].u_ram.req_i;
    assign ram_we[b] = u_kvpage.g_kbank[b].u_ram.we_i;
    assign ram_addr[BankAddrW*b+:BankAddrW] = u_kvpage.g_kbank[b].u_ram.addr_i;
    assign ram_req[KvBanks+b] = u_kvpage.g_vbank[b].u_ram.req_i;
    assign ram_we[KvBanks+b] = u_kvpage.g_vbank[b].u_ram.we_i;
    assign ram_addr[BankAddrW*(KvBanks+b)+:BankAddrW] = u_kvpage.g_vbank[b].u_ram.addr_i;
  end

  lntl_kvpage u_kvpage (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .cmd   (kv_cmd),
      .kvwr  (kvwr),
      .key   (key),
      .value (value),
      .abort (abort_if),
      .events(events)
  );

endmodule
