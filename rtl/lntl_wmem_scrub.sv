// Weight write-back queue and scrubber, sharing one read-correct-write engine.
module lntl_wmem_scrub
  import lntl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i, // load start

    // WRITE-BACK REQUESTS
    input  logic      wb_push_i,
    input  wgt_line_t wb_line_i,
    output logic      wb_drop_o,

    // SCRUBBER
    input logic scrub_run_i,
    input logic [15:0] scrub_interval_i,
    input logic other_access_i,  // the stream or the loader takes a bank this cycle
    input logic [WgtLineW-BankAddrW-1:0] other_bank_i,

    // STORE ACCESS
    output logic                  access_o,
    output logic                  access_write_o,
    output wgt_line_t             access_line_o,
    output logic      [LineW-1:0] write_data_o,
    input  logic                  grant_i,

    // READ RESULT
    input logic resp_valid_i,
    input logic [LineW-1:0] resp_data_i,
    input logic [WordsPerLine-1:0] resp_corrected_i,
    input logic [WordsPerLine-1:0] resp_uncorrectable_i,
    output logic waiting_o,  // a maintenance read result is expected
    output logic scrub_op_o  // the operation is a scrub, not a write-back
);

  localparam int unsigned WbDepth = 4;
  localparam int unsigned WbCountW = $clog2(WbDepth + 1);

  typedef enum logic [2:0] {
    MaintIdle,
    MaintRead,
    MaintWait,
    MaintCheck,
    MaintWrite
  } maint_state_e;

  // WRITE-BACK QUEUE
  logic wb_full;
  logic wb_empty;
  logic wb_pop;
  wgt_line_t wb_head;
  logic [WbCountW-1:0] wb_count;

  assign wb_full   = wb_count == WbCountW'(WbDepth);
  assign wb_empty  = wb_count == '0;
  assign wb_drop_o = wb_push_i && wb_full && !flush_i;

  lntl_fifo #(
      .Width(WgtLineW),
      .Depth(WbDepth)
  ) u_wb_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(flush_i),
      .push_i (wb_push_i && !wb_full),
      .data_i (wb_line_i),
      .pop_i  (wb_pop),
      .data_o (wb_head),
      .count_o(wb_count)
  );

  // SCRUB PACE
  wgt_line_t scrub_line;
  logic [15:0] idle_count;
  logic scrub_due;
  logic bank_idle;
  logic scrub_take;

  assign bank_idle = !(other_access_i && (other_bank_i == scrub_line[WgtLineW-1:BankAddrW]));

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      scrub_line <= '0;
      idle_count <= '0;
      scrub_due  <= 1'b0;
    end else begin
      if (scrub_take) begin
        scrub_due  <= 1'b0;
        scrub_line <= (scrub_line == WgtLineW'(WgtImageLines - 1)) ? '0 : scrub_line + 1'b1;
      end else if (scrub_run_i && !scrub_due && bank_idle) begin
        if (idle_count + 1'b1 >= scrub_interval_i) begin
          scrub_due  <= 1'b1;
          idle_count <= '0;
        end else begin
          idle_count <= idle_count + 1'b1;
        end
      end
    end
  end

  // ENGINE
  maint_state_e state;
  wgt_line_t target;
  logic scrub_op;
  logic [LineW-1:0] data;
  logic [WordsPerLine-1:0] corrected;
  logic [WordsPerLine-1:0] uncorrectable;

  assign wb_pop = (state == MaintIdle) && !wb_empty && !flush_i;
  assign scrub_take = (state == MaintIdle) && wb_empty && scrub_due && scrub_run_i && !flush_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush_i) begin
      state <= MaintIdle;
    end else begin
      unique case (state)
        MaintIdle: begin
          if (wb_pop || scrub_take) begin
            state <= MaintRead;
          end
        end
        MaintRead: begin
          if (grant_i) begin
            state <= MaintWait;
          end
        end
        MaintWait: begin
          if (resp_valid_i) begin
            state <= MaintCheck;
          end
        end
        MaintCheck: begin
          // an uncorrectable word leaves the line as it is
          if ((|corrected) && !(|uncorrectable)) begin
            state <= MaintWrite;
          end else begin
            state <= MaintIdle;
          end
        end
        MaintWrite: begin
          if (grant_i) begin
            state <= MaintIdle;
          end
        end
        default: state <= MaintIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      target   <= '0;
      scrub_op <= 1'b0;
    end else if (wb_pop) begin
      target   <= wb_head;
      scrub_op <= 1'b0;
    end else if (scrub_take) begin
      target   <= scrub_line;
      scrub_op <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state == MaintWait) && resp_valid_i) begin
      data          <= resp_data_i;
      corrected     <= resp_corrected_i;
      uncorrectable <= resp_uncorrectable_i;
    end
  end

  assign access_o = (state == MaintRead) || (state == MaintWrite);
  assign access_write_o = state == MaintWrite;
  assign access_line_o = target;
  assign write_data_o = data;
  assign waiting_o = state == MaintWait;
  assign scrub_op_o = scrub_op;

endmodule
