// Flat ports around the K and V players for the equivalence proofs of their mutants.
module lntl_kv_pass_flat
  import lntl_pkg::*;
#(
    localparam int unsigned PageW = $clog2(KvPages),
    localparam int unsigned ClosedMax = WindowPages - 1,
    localparam int unsigned CountW = $clog2(WindowPages),
    localparam int unsigned KeyOkDepth = 128,
    localparam int unsigned KeyOkCountW = $clog2(KeyOkDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [1:0] drop_i,

    input  logic [1:0]                               start_i,
    input  logic [1:0][   CountW-1:0]                closed_count_i,
    input  logic [1:0][ClosedMax-1:0][    PageW-1:0] closed_page_i,
    input  logic [1:0][ClosedMax-1:0][PageSlots-1:0] closed_mask_i,
    input  logic [1:0]                               ping_valid_i,
    input  logic [1:0][    PageW-1:0]                ping_page_i,
    input  logic [1:0][PageSlots-1:0]                ping_mask_i,
    input  logic [1:0][    SlotW-1:0]                own_slot_i,
    input  vec_t [1:0]                               own_data_i,
    output logic [1:0]                               busy_o,

    input  logic [1:0]                   read_phase_i,
    input  logic [1:0]                   event_room_i,
    output logic [1:0]                   read_o,
    output logic [1:0][       PageW-1:0] read_page_o,          // zero unless read_o
    output logic [1:0][   PageLineW-1:0] read_line_o,          // zero unless read_o
    input  logic [1:0][       LineW-1:0] line_data_i,
    input  logic [1:0][WordsPerLine-1:0] line_corrected_i,
    input  logic [1:0][WordsPerLine-1:0] line_uncorrectable_i,

    output logic   [1:0]                   result_valid_o,
    output logic   [1:0]                   result_own_o,
    output logic   [1:0]                   result_ping_o,
    output logic   [1:0]                   result_closed_o,
    output logic   [1:0][       PageW-1:0] result_page_o,
    output logic   [1:0][   PageLineW-1:0] result_line_o,
    output logic   [1:0][             1:0] result_slots_o,
    output logic   [1:0][   PageSlots-1:0] result_ue_slots_o,
    output logic   [1:0][WordsPerLine-1:0] result_corrected_o,
    output logic   [1:0][WordsPerLine-1:0] result_uncorrectable_o,
    output logic   [1:0][       LineW-1:0] result_data_o,
    output slice_t [1:0]                   own_slice_o,

    output logic [1:0][            1:0] key_ok_push_o,
    output logic [1:0][            1:0] key_ok_o,
    input  logic [1:0][            1:0] key_ok_push_i,
    input  logic [1:0][            1:0] key_ok_i,
    output logic [1:0][KeyOkCountW-1:0] key_ok_count_o,
    input  logic [1:0][KeyOkCountW-1:0] key_ok_count_i,

    output logic     [1:0] stream_valid_o,
    input  logic     [1:0] stream_ready_i,
    output slice_t   [1:0] stream_data_o,
    output kv_meta_t [1:0] stream_meta_o
);

  // The line RAM samples the read address only with its request, so the address is compared
  // under read_o alone, as the cache uses it.
  for (genvar p = 0; p < 2; p++) begin : g_pass
    lntl_kv_if stream ();
    logic [PageW-1:0] read_page;
    logic [PageLineW-1:0] read_line;

    lntl_kv_pass #(
        .IsValue(p == 1),
        .KeyOkDepth(KeyOkDepth)
    ) u_pass (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .drop_i                (drop_i[p]),
        .start_i               (start_i[p]),
        .closed_count_i        (closed_count_i[p]),
        .closed_page_i         (closed_page_i[p]),
        .closed_mask_i         (closed_mask_i[p]),
        .ping_valid_i          (ping_valid_i[p]),
        .ping_page_i           (ping_page_i[p]),
        .ping_mask_i           (ping_mask_i[p]),
        .own_slot_i            (own_slot_i[p]),
        .own_data_i            (own_data_i[p]),
        .busy_o                (busy_o[p]),
        .read_phase_i          (read_phase_i[p]),
        .event_room_i          (event_room_i[p]),
        .read_o                (read_o[p]),
        .read_page_o           (read_page),
        .read_line_o           (read_line),
        .line_data_i           (line_data_i[p]),
        .line_corrected_i      (line_corrected_i[p]),
        .line_uncorrectable_i  (line_uncorrectable_i[p]),
        .result_valid_o        (result_valid_o[p]),
        .result_own_o          (result_own_o[p]),
        .result_ping_o         (result_ping_o[p]),
        .result_closed_o       (result_closed_o[p]),
        .result_page_o         (result_page_o[p]),
        .result_line_o         (result_line_o[p]),
        .result_slots_o        (result_slots_o[p]),
        .result_ue_slots_o     (result_ue_slots_o[p]),
        .result_corrected_o    (result_corrected_o[p]),
        .result_uncorrectable_o(result_uncorrectable_o[p]),
        .result_data_o         (result_data_o[p]),
        .own_slice_o           (own_slice_o[p]),
        .key_ok_push_o         (key_ok_push_o[p]),
        .key_ok_o              (key_ok_o[p]),
        .key_ok_push_i         (key_ok_push_i[p]),
        .key_ok_i              (key_ok_i[p]),
        .key_ok_count_o        (key_ok_count_o[p]),
        .key_ok_count_i        (key_ok_count_i[p]),
        .stream                (stream)
    );

    assign read_page_o[p] = read_o[p] ? read_page : '0;
    assign read_line_o[p] = read_o[p] ? read_line : '0;
    assign stream_valid_o[p] = stream.valid;
    assign stream.ready = stream_ready_i[p];
    assign stream_data_o[p] = stream.data;
    assign stream_meta_o[p] = stream.meta;
  end

endmodule
