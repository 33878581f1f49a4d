// Output of a BF pass: the mixes of the fade target and of the mode faded from, then the crossfade.
module lntl_bf_pass_out
  import lntl_bf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // TICK
    input logic start_i,  // z[n] is known
    input sample_t z_i,  // with start_i
    input sample_t y_delayed_i,  // held from start_i to push_o
    input sample_t x_delayed_i,
    input logic [EtaW-1:0] eta_i,
    input mode_e to_mode_i,  // fade target
    input mode_e from_mode_i,
    input logic [FadeW-1:0] fade_step_i,  // k, 32 when not fading

    // OUTPUT
    output logic push_o,  // pulse
    output sample_t sample_o,  // with push_o
    output logic sat_o  // with push_o: a mix in use or the blend saturated
);

  localparam logic [FadeW-1:0] FadeEnd = FadeW'(FadeTicks);
  localparam int unsigned Mixes = 2;
  localparam int unsigned MixTo = 0;
  localparam int unsigned MixFrom = 1;
  localparam int unsigned DiffW = SampleW + 1;
  localparam int unsigned MixProductW = DiffW + EtaW + 1;
  localparam int unsigned SumW = MixProductW - EtaW + 1;
  localparam int unsigned FadeProductW = DiffW + FadeW + 1;
  localparam int unsigned MixTotalW = MixProductW + 1;
  localparam int unsigned FadeTotalW = FadeProductW + 1;

  typedef logic signed [DiffW-1:0] diff_t;
  typedef logic signed [MixProductW-1:0] mix_product_t;
  typedef logic signed [FadeProductW-1:0] fade_product_t;
  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [MixTotalW-1:0] mix_total_t;
  typedef logic signed [FadeTotalW-1:0] fade_total_t;

  function automatic logic outside_sample(sum_t value);
    return value > sum_t'(2 ** (SampleW - 1) - 1) || value < -sum_t'(2 ** (SampleW - 1));
  endfunction

  function automatic sample_t clamp_sample(sum_t value);
    if (value > sum_t'(2 ** (SampleW - 1) - 1)) begin
      return {1'b0, {(SampleW - 1) {1'b1}}};
    end
    if (value < -sum_t'(2 ** (SampleW - 1))) begin
      return {1'b1, {(SampleW - 1) {1'b0}}};
    end
    return value[SampleW-1:0];
  endfunction

  // STAGE VALIDS
  logic diff_valid_q;
  logic product_valid_q;
  logic mix_valid_q;
  logic fade_valid_q;
  logic blend_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      diff_valid_q <= 1'b0;
      product_valid_q <= 1'b0;
      mix_valid_q <= 1'b0;
      fade_valid_q <= 1'b0;
      blend_valid_q <= 1'b0;
    end else begin
      diff_valid_q <= start_i;
      product_valid_q <= diff_valid_q;
      mix_valid_q <= product_valid_q;
      fade_valid_q <= mix_valid_q;
      blend_valid_q <= fade_valid_q;
    end
  end

  // MIX
  // o = sat16(base + rnd(ETA (x_d - base), 8)) for each of the two modes.
  mode_e [Mixes-1:0] mix_mode;
  sample_t base_q[Mixes];
  diff_t diff_q[Mixes];
  mix_product_t product_q[Mixes];
  sum_t mix_sum[Mixes];
  sample_t mix_q[Mixes];
  logic [Mixes-1:0] mix_sat_q;

  assign mix_mode[MixTo]   = to_mode_i;
  assign mix_mode[MixFrom] = from_mode_i;

  for (genvar side = 0; side < Mixes; side++) begin : g_mix
    always_ff @(posedge clk_i) begin
      if (start_i) begin
        unique case (mix_mode[side])
          ModeBinaural: base_q[side] <= z_i;
          ModeBypass: base_q[side] <= x_delayed_i;
          default: base_q[side] <= y_delayed_i;
        endcase
      end
      if (diff_valid_q) begin
        diff_q[side] <= diff_t'(x_delayed_i) - diff_t'(base_q[side]);
      end
      if (product_valid_q) begin
        product_q[side] <= mix_product_t'(diff_q[side]) * mix_product_t'($signed({1'b0, eta_i}));
      end
    end

    // base + rnd(p, 8) is taken as (base 2^8 + p + 2^7) >>> 8, one add.
    assign mix_sum[side] = sum_t'(((mix_total_t'(base_q[side]) <<< EtaW) +
                                   mix_total_t'(product_q[side]) +
                                   mix_total_t'(2 ** (EtaW - 1))) >>> EtaW);

    always_ff @(posedge clk_i) begin
      if (mix_valid_q) begin
        mix_q[side] <= clamp_sample(mix_sum[side]);
        mix_sat_q[side] <= outside_sample(mix_sum[side]);
      end
    end
  end

  // CROSSFADE
  // o = sat16(o_from + rnd((o_to - o_from) k, 5)) for k below 32, else o_to.
  logic fading;
  fade_product_t fade_product_q;
  sample_t from_q;
  sample_t to_q;
  logic [Mixes-1:0] blend_sat_q;
  sum_t fade_sum;
  logic sat_q;
  logic push_q;
  sample_t sample_q;

  diff_t fade_diff;

  assign fading = fade_step_i != FadeEnd;
  assign fade_diff = diff_t'(mix_q[MixTo]) - diff_t'(mix_q[MixFrom]);

  always_ff @(posedge clk_i) begin
    if (fade_valid_q) begin
      fade_product_q <= fade_product_t'(fade_diff) * fade_product_t'($signed({1'b0, fade_step_i}));
      to_q <= mix_q[MixTo];
      from_q <= mix_q[MixFrom];
      blend_sat_q <= mix_sat_q;
    end
  end

  assign fade_sum = sum_t'(((fade_total_t'(from_q) <<< FadeShift) +
                             fade_total_t'(fade_product_q) +
                             fade_total_t'(2 ** (FadeShift - 1))) >>> FadeShift);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      push_q <= 1'b0;
      sample_q <= '0;
      sat_q <= 1'b0;
    end else begin
      push_q <= blend_valid_q;
      if (blend_valid_q) begin
        if (fading) begin
          sample_q <= clamp_sample(fade_sum);
          sat_q <= blend_sat_q[MixTo] || blend_sat_q[MixFrom] || outside_sample(fade_sum);
        end else begin
          sample_q <= to_q;
          sat_q <= blend_sat_q[MixTo];
        end
      end
    end
  end

  assign push_o   = push_q;
  assign sample_o = sample_q;
  assign sat_o    = sat_q;

endmodule
