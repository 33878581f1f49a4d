// Flat ports around lntl_csr for the equivalence proofs of its mutants.
module lntl_csr_flat
  import lntl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready_late,  // PREADY one cycle late
    output logic        pslverr,
    output logic        irq_o,

    // CONTROL OUT
    output logic                 flush_req_o,
    output logic                 load_req_o,
    output logic [DeadlineW-1:0] deadline_o,
    output logic [         31:0] load_addr_o,
    output logic [         31:0] crc_expect_o,
    output logic                 scrub_en_o,
    output logic [         15:0] scrub_interval_o,

    // STATUS IN
    input logic                 weights_valid_i,
    input logic                 load_busy_i,
    input logic                 load_done_i,
    input logic                 load_ok_i,
    input logic [         31:0] crc_value_i,
    input logic                 bypass_i,
    input logic                 frame_busy_i,
    input logic                 frame_done_i,
    input logic                 frame_fallback_i,
    input logic [DeadlineW-1:0] lat_last_i,
    input logic [DeadlineW-1:0] lat_worst_i,
    input logic [         31:0] mac_busy_cycles_i,
    input logic [         31:0] phase_cycles_i,
    input logic [         31:0] frames_i,
    input seq_t                 frame_seq_i,

    // EVENTS: INGRESS, SEQUENCER, KV CACHE, WEIGHT STORE
    input  logic     [3:0][  Events-1:0] ev_inc_i,
    input  logic     [3:0]               ev_log_valid_i,
    output logic     [3:0]               ev_log_ready_o,
    input  err_rec_t [3:0]               ev_log_rec_i,
    input  logic     [3:0][LogDropW-1:0] ev_log_drop_i
);

  // The proof compares PREADY a cycle late, which shows every cycle of it, so that the net
  // inside the unit does not take the port's name and stay free in the partitions.
  logic pready;

  always_ff @(posedge clk_i) begin
    pready_late <= pready;
  end

  lntl_reg_if regs ();
  lntl_event_if events[4] ();

  assign flush_req_o = regs.flush_req;
  assign load_req_o = regs.load_req;
  assign deadline_o = regs.deadline;
  assign load_addr_o = regs.load_addr;
  assign crc_expect_o = regs.crc_expect;
  assign scrub_en_o = regs.scrub_en;
  assign scrub_interval_o = regs.scrub_interval;

  assign regs.weights_valid = weights_valid_i;
  assign regs.load_busy = load_busy_i;
  assign regs.load_done = load_done_i;
  assign regs.load_ok = load_ok_i;
  assign regs.crc_value = crc_value_i;
  assign regs.bypass = bypass_i;
  assign regs.frame_busy = frame_busy_i;
  assign regs.frame_done = frame_done_i;
  assign regs.frame_fallback = frame_fallback_i;
  assign regs.lat_last = lat_last_i;
  assign regs.lat_worst = lat_worst_i;
  assign regs.mac_busy_cycles = mac_busy_cycles_i;
  assign regs.phase_cycles = phase_cycles_i;
  assign regs.frames = frames_i;
  assign regs.frame_seq = frame_seq_i;

  for (genvar u = 0; u < 4; u++) begin : g_event
    assign events[u].inc = ev_inc_i[u];
    assign events[u].log_valid = ev_log_valid_i[u];
    assign ev_log_ready_o[u] = events[u].log_ready;
    assign events[u].log_rec = ev_log_rec_i[u];
    assign events[u].log_drop = ev_log_drop_i[u];
  end

  lntl_csr u_csr (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .regs      (regs),
      .ev_ingress(events[0]),
      .ev_seq    (events[1]),
      .ev_kv     (events[2]),
      .ev_wmem   (events[3]),
      .irq_o     (irq_o)
  );

endmodule
