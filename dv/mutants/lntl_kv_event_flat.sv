// Flat ports around lntl_kv_event for the equivalence proofs of its mutants.
module lntl_kv_event_flat
  import lntl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic                         push_i,
    input  logic   [   WordsPerLine-1:0] push_corrected_i,
    input  logic   [   WordsPerLine-1:0] push_uncorrectable_i,
    input  logic                         push_extra_i,
    input  event_e                       push_kind_i,
    input  logic   [                1:0] push_layer_i,
    input  logic   [$clog2(KvPages)-1:0] push_page_i,
    input  logic   [      PageLineW-1:0] push_line_i,
    input  seq_t                         push_seq_i,
    output logic   [                4:0] count_o,

    output logic     [  Events-1:0] inc_o,
    output logic                    log_valid_o,
    input  logic                    log_ready_i,
    output err_rec_t                log_rec_o,
    output logic     [LogDropW-1:0] log_drop_o
);

  lntl_event_if events ();

  lntl_kv_event u_event (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .push_i              (push_i),
      .push_corrected_i    (push_corrected_i),
      .push_uncorrectable_i(push_uncorrectable_i),
      .push_extra_i        (push_extra_i),
      .push_kind_i         (push_kind_i),
      .push_layer_i        (push_layer_i),
      .push_page_i         (push_page_i),
      .push_line_i         (push_line_i),
      .push_seq_i          (push_seq_i),
      .count_o             (count_o),
      .events              (events)
  );

  assign inc_o = events.inc;
  assign log_valid_o = events.log_valid;
  assign events.log_ready = log_ready_i;
  assign log_rec_o = events.log_rec;
  assign log_drop_o = events.log_drop;

endmodule
