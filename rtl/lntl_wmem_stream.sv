// Weight stream reader: command queue, line reads, prefetch FIFO and slice output.
module lntl_wmem_stream
  import lntl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // COMMANDS
    input  logic  cmd_valid_i,
    input  wcmd_t cmd_i,
    output logic  cmd_ready_o,

    // CONTROL
    input  logic abort_i,
    input  logic hold_i,   // a load owns the store
    output logic idle_o,

    // LINE READS
    output logic                  read_o,
    output wgt_line_t             read_line_o,
    input  logic                  resp_valid_i,  // decoded line of the read issued two cycles ago
    input  logic      [LineW-1:0] resp_data_i,
    output logic                  resp_take_o,

    // SLICES
    output logic   slice_valid_o,
    output wdest_e slice_dest_o,
    output slice_t slice_o,
    output logic   slice_fin_o,
    input  logic   slice_ready_i
);

  localparam int unsigned CmdDepth = 2;
  localparam int unsigned PrefetchLines = 3;
  localparam int unsigned CmdCountW = $clog2(CmdDepth + 1);
  localparam int unsigned PrefetchCountW = $clog2(PrefetchLines + 1);
  localparam int unsigned LineCountW = $bits(cmd_i.count);

  typedef struct packed {
    wdest_e dest;
    logic fin;  // last line of the command
    logic [LineW-1:0] data;
  } prefetch_t;

  // COMMAND QUEUE
  logic cmd_push;
  logic cmd_pop;
  logic cmd_empty;
  logic cmd_full;
  wcmd_t cmd_head;
  logic [CmdCountW-1:0] cmd_count;

  assign cmd_empty = cmd_count == '0;
  assign cmd_full = cmd_count == CmdCountW'(CmdDepth);
  assign cmd_ready_o = !cmd_full;
  assign cmd_push = cmd_valid_i && !cmd_full && !abort_i;

  lntl_fifo #(
      .Width($bits(wcmd_t)),
      .Depth(CmdDepth)
  ) u_cmd_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(abort_i),
      .push_i (cmd_push),
      .data_i (cmd_i),
      .pop_i  (cmd_pop),
      .data_o (cmd_head),
      .count_o(cmd_count)
  );

  // READER
  logic active;
  wgt_line_t line;
  logic [LineCountW-1:0] left;
  wdest_e dest;
  logic [1:0] in_flight;  // reads in the store request register and at the macro
  wdest_e flight_dest[2];
  logic flight_fin[2];

  wgt_line_t current_line;
  logic [LineCountW-1:0] current_left;
  wdest_e current_dest;
  logic current_fin;
  logic have_line;
  logic room;

  logic prefetch_push;
  logic prefetch_pop;
  logic prefetch_empty;
  prefetch_t prefetch_in;
  prefetch_t prefetch_head;
  logic [PrefetchCountW-1:0] prefetch_count;

  assign current_line = active ? line : cmd_head.line;
  assign current_left = active ? left : cmd_head.count;
  assign current_dest = active ? dest : cmd_head.dest;
  assign current_fin = current_left <= LineCountW'(1);
  assign have_line = active || !cmd_empty;

  // No read follows a read, so that every bank has a free cycle in any two. The FIFO has room
  // for both reads in flight, which keeps a line every second cycle through the two-cycle read.
  assign room = (prefetch_count + PrefetchCountW'(in_flight[0]) + PrefetchCountW'(in_flight[1])) <
      PrefetchCountW'(PrefetchLines);
  assign read_o = have_line && room && !in_flight[0] && !hold_i && !abort_i;
  assign read_line_o = current_line;
  assign cmd_pop = read_o && !active;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort_i) begin
      active    <= 1'b0;
      in_flight <= '0;
    end else begin
      in_flight <= {in_flight[0], read_o};
      if (read_o) begin
        active <= !current_fin;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_o) begin
      line           <= current_line + 1'b1;
      left           <= current_left - 1'b1;
      dest           <= current_dest;
      flight_dest[0] <= current_dest;
      flight_fin[0]  <= current_fin;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_flight[0]) begin
      flight_dest[1] <= flight_dest[0];
      flight_fin[1]  <= flight_fin[0];
    end
  end

  // PREFETCH FIFO
  assign prefetch_empty = prefetch_count == '0;
  assign resp_take_o = resp_valid_i && in_flight[1] && !abort_i;
  assign prefetch_push = resp_take_o;
  assign prefetch_in = '{dest: flight_dest[1], fin: flight_fin[1], data: resp_data_i};

  lntl_fifo #(
      .Width($bits(prefetch_t)),
      .Depth(PrefetchLines)
  ) u_prefetch (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(abort_i),
      .push_i (prefetch_push),
      .data_i (prefetch_in),
      .pop_i  (prefetch_pop),
      .data_o (prefetch_head),
      .count_o(prefetch_count)
  );

  // SLICE OUTPUT, LOW HALF FIRST
  logic high_half;
  logic slice_fire;

  assign slice_valid_o = !prefetch_empty;
  assign slice_dest_o = prefetch_head.dest;
  assign slice_o = high_half ? prefetch_head.data[LineW-1:SliceW] : prefetch_head.data[SliceW-1:0];
  assign slice_fin_o = high_half && prefetch_head.fin;
  assign slice_fire = slice_valid_o && slice_ready_i;
  assign prefetch_pop = slice_fire && high_half;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort_i) begin
      high_half <= 1'b0;
    end else if (slice_fire) begin
      high_half <= !high_half;
    end
  end

  assign idle_o = !active && cmd_empty && prefetch_empty && (in_flight == '0);

endmodule
