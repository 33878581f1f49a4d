// Residual stream x with its wide exponents, and the RMSNorm that writes h.
module lntl_post_norm
  import lntl_tab_pkg::*;
  import lntl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    input logic                 result_valid_i,
    input logic                 result_add_i,
    input logic [NetIndexW-1:0] result_row_i,
    input acc_t                 result_sum_i,
    input logic                 result_last_i,

    lntl_slice_if.sink gain,

    input  logic start_i,
    output logic ready_o,
    output logic idle_o,
    output logic x_done_o,
    output logic h_done_o,
    output vec_t h_o
);

  localparam int unsigned GroupW = 2;
  localparam int unsigned Groups = NetDim / Lanes;
  localparam int unsigned TermW = 17;
  localparam int unsigned TotalW = 24;
  localparam int unsigned Exp2W = 13;  // doubled exponents and their sums
  localparam int unsigned MeanSquareBias = 8 * (FracBits + $clog2(NetDim));  // 176 eighths
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned GainCountW = $clog2(Groups + 1);
  localparam int unsigned TreeLevels = $clog2(Lanes);
  localparam int unsigned LeadW = $clog2(AccW);
  localparam int unsigned MantW = 16;  // fraction bits below the leading one
  localparam int unsigned RoundW = 4;  // rounded fraction in eighths, 0..8
  localparam int unsigned EighthW = 3;
  localparam int unsigned DropW = $clog2(TermW + 1);

  typedef logic [NetIndexW-1:0] row_idx_t;
  typedef logic signed [Exp2W-1:0] exp2_t;

  typedef enum logic [2:0] {
    NormIdle,
    NormGain,
    NormSum,
    NormTotal,
    NormLead,
    NormScale,
    NormOut
  } norm_state_e;

  // WIDE EXPONENT HELPERS
  function automatic logic [LeadW-1:0] lead_one(logic [AccW-1:0] value);
    logic [LeadW-1:0] lead;
    lead = '0;
    for (int b = 0; b < AccW; b++) begin
      if (value[b]) begin
        lead = LeadW'(b);
      end
    end
    return lead;
  endfunction

  function automatic logic [MantW-1:0] mantissa(logic [AccW-1:0] value, logic [LeadW-1:0] lead);
    return 16'((value << (5'd31 - lead)) >> 15);
  endfunction

  function automatic wide_exp_t join_exp(logic [LeadW-1:0] lead, logic [RoundW-1:0] frac);
    return wide_exp_t'({lead, 3'b000}) - wide_exp_t'(128) + wide_exp_t'(frac);
  endfunction

  // 2^(diff/8) for diff <= 0 with 16 fraction bits
  function automatic logic [TermW-1:0] square_term(exp2_t diff);
    exp2_t whole;
    exp2_t drop;
    whole = diff >>> EighthW;
    drop  = -whole;
    if (drop > exp2_t'(TermW)) begin
      return '0;
    end
    return TermW'(EXP_TABLE[diff[EighthW-1:0]] >> drop[DropW-1:0]);
  endfunction

  // STATE
  acc_t x_q[NetDim];
  wide_exp_t exp_q[NetDim];
  logic [NetDim-1:0] neg_q;
  logic [NetDim-1:0] zero_q;
  wide_exp_t top_q;
  logic top_valid_q;
  slice_t gain_q[Groups];
  logic [GainCountW-1:0] gain_count_q;
  vec_t h_q;

  // X PIPELINE
  // Rows of one command are distinct, so the read of x in the first stage never
  // meets a pending write of the same row.
  logic s1_valid_q;
  logic s1_add_q;
  row_idx_t s1_row_q;
  acc_t s1_sum_q;
  acc_t s1_old_q;
  logic s1_last_q;

  logic e1_valid_q;
  row_idx_t e1_row_q;
  logic e1_first_q;
  logic e1_last_q;
  acc_t e1_value_q;

  logic e2_valid_q;
  row_idx_t e2_row_q;
  logic e2_first_q;
  logic e2_last_q;
  logic e2_neg_q;
  logic e2_zero_q;
  logic [AccW-1:0] e2_mag_q;

  logic e3_valid_q;
  row_idx_t e3_row_q;
  logic e3_first_q;
  logic e3_last_q;
  logic e3_neg_q;
  logic e3_zero_q;
  logic [LeadW-1:0] e3_lead_q;
  logic [MantW-1:0] e3_mant_q;

  logic e4_valid_q;
  logic e4_first_q;
  logic e4_last_q;
  logic e4_zero_q;
  wide_exp_t e4_exp_q;

  logic x_done_q;

  logic signed [AccW:0] add_wide;
  acc_t x_new;
  wide_exp_t e3_exp;

  always_comb begin
    add_wide = {s1_old_q[AccW-1], s1_old_q} + {s1_sum_q[AccW-1], s1_sum_q};
    if (!s1_add_q) begin
      x_new = s1_sum_q;
    end else if (add_wide[AccW] != add_wide[AccW-1]) begin
      x_new = add_wide[AccW] ? {1'b1, {(AccW - 1) {1'b0}}} : {1'b0, {(AccW - 1) {1'b1}}};
    end else begin
      x_new = add_wide[AccW-1:0];
    end
  end

  assign e3_exp = join_exp(e3_lead_q, round_frac(e3_mant_q));

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort_i) begin
      s1_valid_q <= 1'b0;
      e1_valid_q <= 1'b0;
      e2_valid_q <= 1'b0;
      e3_valid_q <= 1'b0;
      e4_valid_q <= 1'b0;
      x_done_q   <= 1'b0;
    end else begin
      s1_valid_q <= result_valid_i;
      e1_valid_q <= s1_valid_q;
      e2_valid_q <= e1_valid_q;
      e3_valid_q <= e2_valid_q;
      e4_valid_q <= e3_valid_q;
      x_done_q   <= e4_valid_q && e4_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    // read
    s1_add_q  <= result_add_i;
    s1_row_q  <= result_row_i;
    s1_sum_q  <= result_sum_i;
    s1_old_q  <= x_q[result_row_i];
    s1_last_q <= result_last_i;

    // write and absolute value
    if (s1_valid_q) begin
      x_q[s1_row_q] <= x_new;
    end
    e1_row_q   <= s1_row_q;
    e1_first_q <= s1_row_q == '0;
    e1_last_q  <= s1_last_q;
    e1_value_q <= x_new;

    e2_row_q   <= e1_row_q;
    e2_first_q <= e1_first_q;
    e2_last_q  <= e1_last_q;
    e2_neg_q   <= e1_value_q[AccW-1];
    e2_zero_q  <= e1_value_q == '0;
    e2_mag_q   <= e1_value_q[AccW-1] ? 32'(-e1_value_q) : 32'(e1_value_q);

    // leading one
    e3_row_q   <= e2_row_q;
    e3_first_q <= e2_first_q;
    e3_last_q  <= e2_last_q;
    e3_neg_q   <= e2_neg_q;
    e3_zero_q  <= e2_zero_q;
    e3_lead_q  <= lead_one(e2_mag_q);
    e3_mant_q  <= mantissa(e2_mag_q, lead_one(e2_mag_q));

    // rounding
    if (e3_valid_q) begin
      exp_q[e3_row_q]  <= e3_exp;
      neg_q[e3_row_q]  <= e3_neg_q;
      zero_q[e3_row_q] <= e3_zero_q;
    end
    e4_first_q <= e3_first_q;
    e4_last_q  <= e3_last_q;
    e4_zero_q  <= e3_zero_q;
    e4_exp_q   <= e3_exp;
  end

  // running maximum over the nonzero elements of the command
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      top_q <= '0;
      top_valid_q <= 1'b0;
    end else if (e4_valid_q) begin
      if (e4_first_q || !top_valid_q) begin
        top_q <= e4_exp_q;
        top_valid_q <= !e4_zero_q;
      end else if (!e4_zero_q && e4_exp_q > top_q) begin
        top_q <= e4_exp_q;
      end
    end
  end

  assign x_done_o   = x_done_q;

  // GAIN
  assign gain.ready = gain_count_q != GainCountW'(Groups);

  // NORM CONTROL
  norm_state_e state_q;
  logic [GroupW-1:0] group_q;
  logic norm_done;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort_i) begin
      gain_count_q <= '0;
    end else if (norm_done) begin
      gain_count_q <= '0;
    end else if (gain.valid && gain.ready) begin
      gain_count_q <= gain_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gain.valid && gain.ready) begin
      gain_q[gain_count_q[GroupW-1:0]] <= gain.data;
    end
  end

  // SUM OF SQUARES
  logic [TermW-1:0] term_q[Lanes];
  logic term_valid_q;
  logic term_last_q;
  logic [TermW:0] tree1_q[Lanes/2];
  logic [TermW+1:0] tree2_q[Lanes/4];
  logic [TermW+2:0] tree3_q[Lanes/8];
  logic [TermW+3:0] tree4_q;
  logic [TreeLevels-1:0] tree_valid_q;
  logic [TreeLevels-1:0] tree_last_q;
  logic [TotalW-1:0] total_q;
  logic total_done_q;

  always_ff @(posedge clk_i) begin
    for (int m = 0; m < Lanes; m++) begin
      if (zero_q[{group_q, LaneW'(m)}]) begin
        term_q[m] <= '0;
      end else begin
        term_q[m] <= square_term(exp2_t'(exp_q[{group_q, LaneW'(m)}]) * 2 - exp2_t'(top_q) * 2);
      end
    end
    for (int m = 0; m < Lanes / 2; m++) begin
      tree1_q[m] <= {1'b0, term_q[2*m]} + {1'b0, term_q[2*m+1]};
    end
    for (int m = 0; m < Lanes / 4; m++) begin
      tree2_q[m] <= {1'b0, tree1_q[2*m]} + {1'b0, tree1_q[2*m+1]};
    end
    for (int m = 0; m < Lanes / 8; m++) begin
      tree3_q[m] <= {1'b0, tree2_q[2*m]} + {1'b0, tree2_q[2*m+1]};
    end
    tree4_q <= {1'b0, tree3_q[0]} + {1'b0, tree3_q[1]};
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort_i) begin
      term_valid_q <= 1'b0;
      term_last_q <= 1'b0;
      tree_valid_q <= '0;
      tree_last_q <= '0;
      total_q <= '0;
      total_done_q <= 1'b0;
    end else begin
      term_valid_q <= state_q == NormSum;
      term_last_q  <= state_q == NormSum && group_q == GroupW'(Groups - 1);
      tree_valid_q <= {tree_valid_q[TreeLevels-2:0], term_valid_q};
      tree_last_q  <= {tree_last_q[TreeLevels-2:0], term_last_q};
      total_done_q <= tree_valid_q[3] && tree_last_q[3];
      if (state_q == NormGain) begin
        total_q <= '0;
      end else if (tree_valid_q[TreeLevels-1]) begin
        total_q <= total_q + TotalW'(tree4_q);
      end
    end
  end

  // SCALE
  logic [LeadW-1:0] total_lead_q;
  logic [MantW-1:0] total_mant_q;
  exp2_t top_bias_q;
  exp2_t rms2_q;  // twice log2 of the RMS, in eighths

  // rms2 = 2 top + wide_exp(total) - 48, and the wide exponent is 8 lead - 128 + frac
  always_ff @(posedge clk_i) begin
    if (state_q == NormLead) begin
      total_lead_q <= lead_one(AccW'(total_q));
      total_mant_q <= mantissa(AccW'(total_q), lead_one(AccW'(total_q)));
      top_bias_q   <= exp2_t'(top_q) * 2 - exp2_t'(MeanSquareBias);
    end
    if (state_q == NormScale) begin
      rms2_q <= exp2_t'({total_lead_q, EighthW'(0)}) + exp2_t'(round_frac(total_mant_q)) +
          top_bias_q;
    end
  end

  // OUTPUT
  function automatic lns8_t scale(wide_exp_t exp, logic neg, logic zero, lns8_t gain_code,
                                  exp2_t rms2);
    exp2_t sum;
    if (zero || is_zero(gain_code)) begin
      return CodeZero;
    end
    sum = exp2_t'(exp) * 2 + exp2_t'(code_exp(gain_code)) * 2 - rms2 + exp2_t'(1);
    return saturate(neg ^ gain_code[CodeW-1], wide_exp_t'(sum >>> 1));
  endfunction

  // The group's operands are registered first, so the select stays out of the add.
  logic out_valid_q;
  logic [GroupW-1:0] out_group_q;
  wide_exp_t out_exp_q[Lanes];
  logic [Lanes-1:0] out_neg_q;
  logic [Lanes-1:0] out_zero_q;
  slice_t out_gain_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort_i) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= state_q == NormOut;
    end
  end

  always_ff @(posedge clk_i) begin
    out_group_q <= group_q;
    for (int m = 0; m < Lanes; m++) begin
      out_exp_q[m]  <= exp_q[{group_q, LaneW'(m)}];
      out_neg_q[m]  <= neg_q[{group_q, LaneW'(m)}];
      out_zero_q[m] <= zero_q[{group_q, LaneW'(m)}];
    end
    out_gain_q <= gain_q[group_q];
    if (out_valid_q) begin
      for (int m = 0; m < Lanes; m++) begin
        h_q[(Lanes*out_group_q+m)*CodeW+:CodeW] <=
            scale(out_exp_q[m], out_neg_q[m], out_zero_q[m], out_gain_q[m*CodeW+:CodeW], rms2_q);
      end
    end
  end

  assign h_o = h_q;

  // SEQUENCE
  assign norm_done = state_q == NormOut && group_q == GroupW'(Groups - 1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort_i) begin
      state_q  <= NormIdle;
      group_q  <= '0;
      h_done_o <= 1'b0;
    end else begin
      h_done_o <= out_valid_q && out_group_q == GroupW'(Groups - 1);
      unique case (state_q)
        NormIdle: begin
          group_q <= '0;
          if (start_i) begin
            state_q <= NormGain;
          end
        end
        NormGain: begin
          if (gain_count_q == GainCountW'(Groups)) begin
            state_q <= NormSum;
          end
        end
        NormSum: begin
          group_q <= group_q + 1'b1;
          if (group_q == GroupW'(Groups - 1)) begin
            state_q <= NormTotal;
          end
        end
        NormTotal: begin
          if (total_done_q) begin
            state_q <= NormLead;
          end
        end
        NormLead:  state_q <= NormScale;
        NormScale: state_q <= NormOut;
        default: begin
          group_q <= group_q + 1'b1;
          if (norm_done) begin
            state_q <= NormIdle;
          end
        end
      endcase
    end
  end

  assign ready_o = state_q == NormIdle;
  assign idle_o = state_q == NormIdle && !s1_valid_q && !e1_valid_q && !e2_valid_q &&
      !e3_valid_q && !e4_valid_q && !x_done_q && !out_valid_q && !h_done_o;

endmodule
