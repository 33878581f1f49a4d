// Flat ports around lntl_post_norm for the equivalence proofs of its mutants.
module lntl_post_norm_flat
  import lntl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    input logic       result_valid_i,
    input logic       result_add_i,
    input logic [5:0] result_row_i,
    input acc_t       result_sum_i,
    input logic       result_last_i,

    input  logic   gain_valid_i,
    output logic   gain_ready_o,
    input  slice_t gain_data_i,
    input  logic   gain_last_i,
    input  logic   gain_fin_i,

    input  logic start_i,
    output logic ready_o,
    output logic idle_o,
    output logic x_done_o,
    output logic h_done_o,
    output vec_t h_o
);

  lntl_slice_if gain ();

  assign gain.valid = gain_valid_i;
  assign gain_ready_o = gain.ready;
  assign gain.data = gain_data_i;
  assign gain.last = gain_last_i;
  assign gain.fin = gain_fin_i;

  lntl_post_norm u_norm (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort_i),
      .result_valid_i(result_valid_i),
      .result_add_i  (result_add_i),
      .result_row_i  (result_row_i),
      .result_sum_i  (result_sum_i),
      .result_last_i (result_last_i),
      .gain          (gain),
      .start_i       (start_i),
      .ready_o       (ready_o),
      .idle_o        (idle_o),
      .x_done_o      (x_done_o),
      .h_done_o      (h_done_o),
      .h_o           (h_o)
  );

endmodule
