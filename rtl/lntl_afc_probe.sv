// Probe noise generator, envelope follower and the pipelined probe sample of the next tick.
module lntl_afc_probe
  import lntl_afc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    lntl_afc_reg_if.user regs,
    lntl_afc_cfg_if.user cfg,
    lntl_afc_tick_if.user tick,
    lntl_afc_probe_if.probe probe
);

  localparam int unsigned StateW = SeedW;
  localparam int unsigned EnvSlice = 6;  // envelope bits in each part of the level multiply
  localparam int unsigned EnvSlices = EnvW / EnvSlice;
  localparam int unsigned EnvPartW = EnvSlice + RatioW;
  localparam int unsigned EnvSumW = EnvW + RatioW - EnvSlice;  // without the low slice bits
  localparam int unsigned RawW = RatioW;  // (env ratio) >> 24, as env is below 2^24
  localparam int unsigned LevelSplit = 8;  // level bits in the low half of the sample multiply
  localparam int unsigned LevelHighW = LevelW - LevelSplit;
  localparam int unsigned SampleProductW = LevelW + SampleW + 1;
  localparam int unsigned HighPartW = LevelHighW + 1 + SampleW;
  localparam int unsigned LowPartW = LevelSplit + 1 + SampleW;
  localparam int unsigned WaitW = 3;

  // Cycles from a change to a formed probe.w. The envelope and the level settings pass the
  // partials, sum, clamp, sample partials and sample stages, the generator state only the last
  // three.
  localparam logic [WaitW-1:0] LevelRefill = WaitW'(5);
  localparam logic [WaitW-1:0] NoiseRefill = WaitW'(3);

  typedef logic [StateW-1:0] state_t;
  typedef logic [EnvW-1:0] env_t;

  function automatic state_t xorshift32(input state_t value);
    state_t x;
    x = value;
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    return x;
  endfunction

  // GENERATOR
  state_t start_state;
  state_t stepped;
  state_t state_q;

  // ENVELOPE
  logic [SampleW-1:0] magnitude;
  env_t target;
  logic rise;
  env_t env_diff;
  logic [EnvShiftW-1:0] env_shift;
  logic env_step_q;
  logic env_rise_q;
  env_t env_move_q;
  env_t env_q;

  // LEVEL PIPELINE
  logic [EnvSlices-1:1][EnvPartW-1:0] level_part_q;
  logic [RatioW-1:0] level_low_q;  // without its low slice bits
  logic [EnvSumW-1:0] level_sum;
  logic [RawW-1:0] raw_q;
  logic [RawW-1:0] lifted;
  logic [LevelW-1:0] level;
  logic [LevelW-1:0] level_q;

  // SAMPLE PIPELINE
  sample_t noise_q;
  logic signed [HighPartW-1:0] sample_high_q;
  logic signed [LowPartW-1:0] sample_low_q;
  logic signed [SampleProductW-1:0] product;
  sample_t sample_q;

  // READINESS
  logic reseed_q;
  logic tick_pending_q;  // taken, its g not yet in the envelope
  logic reseed_change;
  logic level_change;
  logic noise_change;
  logic [WaitW-1:0] level_wait_q;
  logic [WaitW-1:0] noise_wait_q;

  // GENERATOR
  // The state is stepped on every tick, and the next sample is always formed from the state
  // that the next take will store.
  assign start_state = !regs.reseed ? state_q : (regs.cfg.seed != '0) ? regs.cfg.seed : SeedZero;
  assign stepped = xorshift32(start_state);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= SeedReset;
    end else if (regs.take) begin
      state_q <= stepped;
    end
  end

  // ENVELOPE
  // The update takes two cycles, the compare and shift in the first and the add in the second.
  // The magnitude is unsigned, so |-1.0| is 0x8000 and needs no clamp.
  assign magnitude = tick.g[SampleW-1] ? SampleW'(-tick.g) : tick.g;
  assign target = env_t'(magnitude) << EnvExtra;
  assign rise = target > env_q;
  assign env_diff = rise ? target - env_q : env_q - target;
  assign env_shift = rise ? cfg.cfg.attack : cfg.cfg.release_shift;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      env_step_q <= 1'b0;
    end else begin
      env_step_q <= tick.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tick.valid) begin
      env_rise_q <= rise;
      env_move_q <= env_diff >> env_shift;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      env_q <= '0;
    end else if (env_step_q) begin
      env_q <= env_rise_q ? env_q + env_move_q : env_q - env_move_q;
    end
  end

  // LEVEL PIPELINE
  always_ff @(posedge clk_i) begin
    for (int slice = 1; slice < EnvSlices; slice++) begin
      level_part_q[slice] <= env_q[slice*EnvSlice+:EnvSlice] * regs.cfg.ratio;
    end
    level_low_q <= RatioW'((EnvPartW'(env_q[0+:EnvSlice]) * EnvPartW'(regs.cfg.ratio)) >> EnvSlice);
  end

  // The low slice bits of the lowest product meet only zeros in the full sum and never carry,
  // so they are dropped and the add stays at 34 bits.
  always_comb begin
    level_sum = EnvSumW'(level_low_q);
    for (int slice = 1; slice < EnvSlices; slice++) begin
      level_sum += EnvSumW'(level_part_q[slice]) << ((slice - 1) * EnvSlice);
    end
  end

  always_ff @(posedge clk_i) begin
    raw_q <= RawW'(level_sum >> (EnvSumW - RawW));
  end

  // PROBE_MAX applies last, so it wins over a larger PROBE_MIN.
  assign lifted = (raw_q < RawW'(regs.cfg.level_min)) ? RawW'(regs.cfg.level_min) : raw_q;
  assign level  = (lifted > RawW'(regs.cfg.level_max)) ? regs.cfg.level_max : LevelW'(lifted);

  always_ff @(posedge clk_i) begin
    level_q <= level;
  end

  // SAMPLE PIPELINE
  always_ff @(posedge clk_i) begin
    noise_q <= stepped[StateW-1-:SampleW];
    sample_high_q <= $signed({1'b0, level_q[LevelW-1:LevelSplit]}) * noise_q;
    sample_low_q <= $signed({1'b0, level_q[LevelSplit-1:0]}) * noise_q;
  end

  assign product = (SampleProductW'(sample_high_q) <<< LevelSplit) + SampleProductW'(sample_low_q)
      + SampleProductW'(2 ** (ProbeShift - 1));

  always_ff @(posedge clk_i) begin
    sample_q <= sample_t'(product >>> ProbeShift);
  end

  assign probe.w = (regs.cfg.en && regs.cfg.probe) ? sample_q : '0;

  // READINESS
  // Each change restarts the stages behind it, and probe.ready waits until they have refilled.
  // A change of reseed is visible at once, so it also holds ready low in its own cycle. After
  // a take, ready also waits for the tick's g, wherever the stream unit places it.
  assign reseed_change = regs.reseed != reseed_q;
  assign level_change = tick.valid || env_step_q || regs.probe_write;
  assign noise_change = regs.take || regs.probe_write || reseed_change;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reseed_q <= 1'b0;
      tick_pending_q <= 1'b0;
      level_wait_q <= LevelRefill;
      noise_wait_q <= NoiseRefill;
    end else begin
      reseed_q <= regs.reseed;
      if (regs.take) begin
        tick_pending_q <= 1'b1;
      end else if (tick.valid) begin
        tick_pending_q <= 1'b0;
      end
      if (level_change) begin
        level_wait_q <= LevelRefill;
      end else if (level_wait_q != '0) begin
        level_wait_q <= level_wait_q - 1'b1;
      end
      if (noise_change) begin
        noise_wait_q <= NoiseRefill;
      end else if (noise_wait_q != '0) begin
        noise_wait_q <= noise_wait_q - 1'b1;
      end
    end
  end

  assign probe.ready = rst_ni && !tick_pending_q && (level_wait_q == '0) && (noise_wait_q == '0)
      && !reseed_change;

endmodule
