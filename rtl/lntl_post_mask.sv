// Mask codes, fade-in and bypass decay, the two mask slots and the output stream.
module lntl_post_mask
  import lntl_tab_pkg::*;
  import lntl_pkg::*;
  import lntl_ctl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic reserve_i,
    input  seq_t reserve_seq_i,
    output logic slot_free_o,

    input logic                 z_valid_i,
    input logic [NetIndexW-1:0] z_row_i,
    input acc_t                 z_sum_i,

    input logic             start_i,
    input logic             fallback_i,
    input logic [FadeW-1:0] fade_i,
    input logic             handoff_i,

    output logic [SliceW-1:0] m_axis_tdata,
    output logic [    SeqW:0] m_axis_tuser,
    output logic              m_axis_tlast,
    output logic              m_axis_tvalid,
    input  logic              m_axis_tready
);

  localparam int unsigned Slots = 2;
  localparam int unsigned Beats = NetDim / Lanes;
  localparam int unsigned BeatW = $clog2(Beats);
  localparam int unsigned SigmoidSteps = 8;

  typedef enum logic [1:0] {
    SlotFree,
    SlotReserved,
    SlotFull
  } slot_state_e;

  typedef logic signed [MaskCodeW:0] wide_code_t;

  // SIGMOID
  function automatic mask_code_t sigmoid_code(acc_t z);
    logic [MaskCodeW-1:0] steps;
    steps = '0;
    for (int k = 0; k < SigmoidSteps; k++) begin
      steps += MaskCodeW'(z >= SIGMOID_TABLE[k]);
    end
    return mask_code_t'(wide_code_t'({1'b0, steps}) - wide_code_t'(SigmoidSteps));
  endfunction

  // The fade-in window opens by one code per frame after bypass, and from the
  // eighth network frame on the network code passes unchanged.
  function automatic mask_code_t fade_in(mask_code_t previous, mask_code_t network,
                                         wide_code_t reach, logic full);
    wide_code_t low;
    wide_code_t high;
    wide_code_t result;
    if (full) begin
      return network;
    end
    low = wide_code_t'(network) - reach;
    high = wide_code_t'(network) + reach;
    result = (wide_code_t'(previous) < high) ? wide_code_t'(previous) : high;
    result = (result > low) ? result : low;
    return mask_code_t'(result);
  endfunction

  function automatic mask_code_t bypass_step(mask_code_t previous);
    return (previous < 0) ? previous + mask_code_t'(1) : previous;
  endfunction

  function automatic lns8_t mask_byte(mask_code_t code);
    return {1'b0, {(ExpW - MaskCodeW) {code[MaskCodeW-1]}}, code};
  endfunction

  // NETWORK CODES
  logic z_valid_q;
  logic [NetIndexW-1:0] z_row_q;
  acc_t z_sum_q;
  mask_code_t net_q[NetDim];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      z_valid_q <= 1'b0;
    end else begin
      z_valid_q <= z_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    z_row_q <= z_row_i;
    z_sum_q <= z_sum_i;
    if (z_valid_q) begin
      net_q[z_row_q] <= sigmoid_code(z_sum_q);
    end
  end

  // FADE-IN REACH
  // The sequencer sets the fade index at dispatch, long before the mask command, so the reach
  // is taken one cycle early. This keeps the subtraction and its fan-out to every band off
  // the slot write path.
  wide_code_t fade_reach_q;
  logic fade_full_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fade_reach_q <= '0;
      fade_full_q  <= 1'b1;
    end else begin
      fade_reach_q <= wide_code_t'(FadeFull) - wide_code_t'({1'b0, fade_i});
      fade_full_q  <= fade_i >= FadeFull;
    end
  end

  // SLOTS
  slot_state_e slot_state_q[Slots];
  mask_code_t slot_code_q[Slots][NetDim];
  seq_t slot_seq_q[Slots];
  logic slot_fallback_q[Slots];
  mask_code_t last_q[NetDim];  // codes of the last mask handed over
  logic write_ptr_q;
  logic read_ptr_q;
  logic reserved_q;  // slot of the frame in flight
  logic [BeatW-1:0] beat_q;
  logic beat_done;

  assign beat_done = m_axis_tvalid && m_axis_tready && beat_q == BeatW'(Beats - 1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int s = 0; s < Slots; s++) begin
        slot_state_q[s] <= SlotFree;
      end
      write_ptr_q <= 1'b0;
      read_ptr_q <= 1'b0;
      reserved_q <= 1'b0;
      beat_q <= '0;
    end else begin
      if (reserve_i) begin
        slot_state_q[write_ptr_q] <= SlotReserved;
        reserved_q <= write_ptr_q;
        write_ptr_q <= !write_ptr_q;
      end
      if (handoff_i) begin
        slot_state_q[reserved_q] <= SlotFull;
      end
      if (m_axis_tvalid && m_axis_tready) begin
        beat_q <= beat_q + 1'b1;
      end
      if (beat_done) begin
        slot_state_q[read_ptr_q] <= SlotFree;
        read_ptr_q <= !read_ptr_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (reserve_i) begin
      slot_seq_q[write_ptr_q] <= reserve_seq_i;
    end
    if (start_i) begin
      slot_fallback_q[reserved_q] <= fallback_i;
      for (int b = 0; b < NetDim; b++) begin
        slot_code_q[reserved_q][b] <= fallback_i ? bypass_step(last_q[b]) :
            fade_in(last_q[b], net_q[b], fade_reach_q, fade_full_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int b = 0; b < NetDim; b++) begin
        last_q[b] <= '0;
      end
    end else if (handoff_i) begin
      for (int b = 0; b < NetDim; b++) begin
        last_q[b] <= slot_code_q[reserved_q][b];
      end
    end
  end

  assign slot_free_o = slot_state_q[write_ptr_q] == SlotFree;

  // OUTPUT STREAM
  // TVALID is gated by reset so that it is low from the first reset cycle on.
  always_comb begin
    for (int m = 0; m < Lanes; m++) begin
      m_axis_tdata[m*CodeW+:CodeW] = mask_byte(slot_code_q[read_ptr_q][Lanes*beat_q+m]);
    end
  end

  assign m_axis_tvalid = rst_ni && slot_state_q[read_ptr_q] == SlotFull;
  assign m_axis_tlast  = beat_q == BeatW'(Beats - 1);
  assign m_axis_tuser  = {slot_fallback_q[read_ptr_q], slot_seq_q[read_ptr_q]};

endmodule
