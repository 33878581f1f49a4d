// Value side of the softmax: the value intake, the weights and the weighted values.
module lntl_smax_weight
  import lntl_pkg::*;
  import lntl_smax_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

          lntl_kv_if.sink         value,
          lntl_smax_ring_if.value ring,
    input logic                   out_taken_i, // an attention output leaves the queue

    // TERMS TO THE SUMS
    output step_t             step_o,
    output acc_t              num_term_o    [Lanes],
    output logic  [Lanes-1:0] num_negative_o,
    output logic  [ MagW-1:0] den_term_o,

    output logic idle_o
);

  // VALUE INTAKE
  logic [CreditW-1:0] credit_q;
  logic block_first_q;  // the next value opens a block
  record_t record;
  acc_t entry_score;
  logic entry_ok;
  logic counted;
  logic [ScoreShift:0] low;
  logic signed [PeakW:0] high;
  logic signed [WeightExpW-1:0] weight_exp;
  lns8_t weight;
  logic record_done;
  logic [1:0] end_taken_q;  // block ends taken one and two cycles ago
  logic merge_clash;
  logic value_take;
  logic value_end;
  logic [EntryW-1:0] value_read_q;
  logic [RecordW-1:0] block_read_q;

  assign record = ring.record;
  assign record_done = ring.record_done;

  // A block end waits until the one before it is three cycles back, the time a merge of the
  // head sums takes. Only blocks of one or two values can wait.
  assign merge_clash = value_end && end_taken_q != '0;
  assign value.ready = rst_ni && !abort_i && record_done && !merge_clash
      && credit_q != CreditW'(OutDepth);
  assign value_take = value.valid && value.ready;
  assign value_end = value.meta.block_last || value.meta.pass_last;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort_i) begin
      value_read_q  <= '0;
      block_read_q  <= '0;
      block_first_q <= 1'b1;
      end_taken_q   <= '0;
    end else begin
      end_taken_q <= {end_taken_q[0], value_take && value_end};
      if (value_take) begin
        value_read_q  <= (value_read_q == EntryW'(Entries - 1)) ? '0 : value_read_q + 1'b1;
        block_first_q <= value_end;
        if (value_end) begin
          block_read_q <= (block_read_q == RecordW'(Records - 1)) ? '0 : block_read_q + 1'b1;
        end
      end
    end
  end

  assign ring.value_take = value_take;
  assign ring.value_end  = value_end;
  assign ring.block_read = block_read_q;

  // RING READ
  // The entry of the next value is read a cycle ahead. Its score was taken at least three
  // cycles before the value can be, so the copy is never stale.
  logic [EntryW-1:0] read_next;
  acc_t read_score_q;
  logic read_ok_q;

  always_comb begin
    read_next = value_read_q;
    if (value_take) begin
      read_next = (value_read_q == EntryW'(Entries - 1)) ? '0 : value_read_q + 1'b1;
    end
  end

  assign ring.read_next = read_next;

  always_ff @(posedge clk_i) begin
    read_score_q <= ring.read_score;
    read_ok_q <= ring.read_ok;
  end

  // WEIGHT CODE
  assign entry_score = read_score_q;
  assign entry_ok = read_ok_q;

  assign counted = entry_ok && value.meta.ok && record.peak_valid;

  // The exponent (score - m 2^18 + 2^14) >> 15 splits at bit 18, where m 2^18 has no low bits.
  assign low = (ScoreShift + 1)'(entry_score[ScoreShift-1:0]) + (ScoreShift + 1)'(1 << 14);
  assign high = (PeakW + 1)'($signed(
      entry_score[AccW-1:ScoreShift]
  )) - (PeakW + 1)'(record.peak) + (PeakW + 1)'(low[ScoreShift]);
  assign weight_exp = {high, low[ScoreShift-1:ScoreShift-3]};

  step_t take_step;
  step_t v1_q;
  step_t v2_q;

  assign take_step = '{
          valid: value_take,
          block_first: block_first_q,
          block_last: value_end,
          head_first: record.head_first,
          shift: record.shift,
          last: value.meta.pass_last,
          head: value.meta.head
      };

  // STAGE 1: WEIGHT EXPONENT
  logic signed [WeightExpW-1:0] weight_exp_q;
  logic counted_q;
  slice_t data_q;

  always_ff @(posedge clk_i) begin
    if (value_take) begin
      weight_exp_q <= weight_exp;
      counted_q <= counted;
      data_q <= value.data;
    end
  end

  // STAGE 2: WEIGHTED VALUES
  lns8_t product_q[Lanes];
  lns8_t weight_d2_q;

  assign weight = (!counted_q || weight_exp_q < WeightExpW'(-ExpSat)) ? CodeZero :
      {1'b0, weight_exp_q[ExpW-1:0]};

  always_ff @(posedge clk_i) begin
    if (v1_q.valid) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        product_q[lane] <= mul(weight, data_q[lane*CodeW+:CodeW]);
      end
      weight_d2_q <= weight;
    end
  end

  // STAGE 3: TABLE AND SHIFT
  acc_t num_term[Lanes];
  logic [Lanes-1:0] num_negative;
  acc_t num_term_q[Lanes];
  logic [Lanes-1:0] num_negative_q;
  logic [MagW-1:0] den_term;
  logic [MagW-1:0] den_term_q;
  logic unused_den_sign;
  logic unused_den_zero;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    logic zero;
    logic sign;
    logic [MagW-1:0] mag;

    lntl_lns8_lin #(
        .MagW(MagW)
    ) u_lin (
        .code_i(product_q[lane]),
        .zero_o(zero),
        .sign_o(sign),
        .mag_o (mag)
    );

    // A negative term is added as its ones' complement with a carry in.
    assign num_negative[lane] = sign && !zero;
    assign num_term[lane] = num_negative[lane] ? ~AccW'(mag) : AccW'(mag);
  end

  lntl_lns8_lin #(
      .MagW(MagW)
  ) u_den_lin (
      .code_i(weight_d2_q),
      .zero_o(unused_den_zero),
      .sign_o(unused_den_sign),
      .mag_o (den_term)
  );

  always_ff @(posedge clk_i) begin
    if (v2_q.valid) begin
      num_term_q <= num_term;
      num_negative_q <= num_negative;
      den_term_q <= den_term;
    end
  end

  assign step_o = v2_q;
  assign num_term_o = num_term_q;
  assign num_negative_o = num_negative_q;
  assign den_term_o = den_term_q;

  // STAGE VALIDS
  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort_i) begin
      v1_q <= '0;
      v2_q <= '0;
    end else begin
      v1_q <= take_step;
      v2_q <= v1_q;
    end
  end

  // OUTPUT CREDITS
  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort_i) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + CreditW'(value_take && value.meta.pass_last) - CreditW'(out_taken_i);
    end
  end

  // IDLE
  assign idle_o = !v1_q.valid && !v2_q.valid && credit_q == '0;

endmodule
