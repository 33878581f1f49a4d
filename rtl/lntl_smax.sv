// Online base-2 softmax over page blocks and the weighted value sum of one head.
module lntl_smax
  import lntl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    lntl_sum_if.sink score,
    lntl_kv_if.sink value,
    lntl_ovec_if.source ovec,
    lntl_abort_if.unit abort
);

  localparam int unsigned Entries = 34;  // two blocks of 17
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned UsedW = $clog2(Entries + 1);
  localparam int unsigned Records = Entries;  // a block holds an entry until its record is free
  localparam int unsigned RecordW = $clog2(Records);
  localparam int unsigned PeakW = 15;  // ceil(score / 2^18), -8192..8192
  localparam int unsigned ShiftW = 5;
  localparam int unsigned MagW = 24;
  localparam int unsigned WeightExpW = 19;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned CreditW = $clog2(OutDepth + 1);
  localparam int unsigned HeadW = 2;

  typedef logic signed [PeakW-1:0] peak_t;

  typedef struct packed {
    peak_t peak;  // running maximum after this block
    logic peak_valid;  // some key of the head decoded so far
    logic [ShiftW-1:0] shift;  // rescale of the sums before this block
    logic head_first;  // the block opens a head
  } record_t;

  typedef struct packed {
    logic [HeadW-1:0] head;
    slice_t data;
  } out_t;

  // SCORE INTAKE
  logic score_take;
  logic value_take;
  logic score_end;
  logic value_end;
  logic [EntryW-1:0] score_write_q;
  logic [EntryW-1:0] value_read_q;
  logic [UsedW-1:0] used_q;
  logic [RecordW:0] blocks_q;  // blocks started and not yet taken by the value side
  logic [RecordW-1:0] block_write_q;
  logic [RecordW-1:0] block_read_q;
  logic in_block_q;  // the next score continues a block
  logic new_head_q;  // the next block opens a head
  logic block_head_first_q;
  acc_t entry_score_q[Entries];
  logic [Entries-1:0] entry_ok_q;

  // Every block in flight keeps an entry in the ring and there is a record per entry, so ring
  // space is the only limit and a run of short blocks behind a long one is taken at full rate.
  assign score.ready = rst_ni && !abort.abort && used_q != UsedW'(Entries);
  assign score_take  = score.valid && score.ready;
  assign score_end   = score.meta.block_last || score.meta.pass_last;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort.abort) begin
      score_write_q <= '0;
      block_write_q <= '0;
      in_block_q <= 1'b0;
      new_head_q <= 1'b1;
      block_head_first_q <= 1'b0;
    end else if (score_take) begin
      score_write_q <= (score_write_q == EntryW'(Entries - 1)) ? '0 : score_write_q + 1'b1;
      in_block_q <= !score_end;
      if (score_end) begin
        block_write_q <= (block_write_q == RecordW'(Records - 1)) ? '0 : block_write_q + 1'b1;
      end
      if (score.meta.pass_last) begin
        new_head_q <= 1'b1;
      end else if (!in_block_q) begin
        new_head_q <= 1'b0;
      end
      if (!in_block_q) begin
        block_head_first_q <= new_head_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (score_take) begin
      entry_score_q[score_write_q] <= score.sum;
      entry_ok_q[score_write_q] <= score.meta.ok;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort.abort) begin
      used_q   <= '0;
      blocks_q <= '0;
    end else begin
      used_q <= used_q + UsedW'(score_take) - UsedW'(value_take);
      blocks_q <= blocks_q + (RecordW + 1)'(score_take && !in_block_q)
          - (RecordW + 1)'(value_take && value_end);
    end
  end

  // BLOCK MAXIMUM
  logic peak_in_valid_q;
  peak_t peak_in_q;
  logic peak_in_ok_q;
  logic peak_in_first_q;
  logic peak_in_last_q;
  logic peak_in_head_first_q;
  logic [RecordW-1:0] peak_in_record_q;
  peak_t block_peak_q;
  logic block_peak_valid_q;
  peak_t block_peak;
  logic block_peak_valid;
  peak_t ceiling;
  logic score_fraction;

  // ceil(score / 2^18): the high bits, plus one when any low bit is set
  acc_t score_sum;

  assign score_sum = score.sum;
  assign score_fraction = |score_sum[ScoreShift-1:0];
  assign ceiling = peak_t'($signed(score_sum[AccW-1:ScoreShift])) + peak_t'({1'b0, score_fraction});

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort.abort) begin
      peak_in_valid_q <= 1'b0;
    end else begin
      peak_in_valid_q <= score_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (score_take) begin
      peak_in_q <= ceiling;
      peak_in_ok_q <= score.meta.ok;
      peak_in_first_q <= !in_block_q;
      peak_in_last_q <= score_end;
      peak_in_head_first_q <= in_block_q ? block_head_first_q : new_head_q;
      peak_in_record_q <= block_write_q;
    end
  end

  always_comb begin
    block_peak = block_peak_q;
    block_peak_valid = block_peak_valid_q && !peak_in_first_q;
    if (peak_in_ok_q && (!block_peak_valid || peak_in_q > block_peak)) begin
      block_peak = peak_in_q;
      block_peak_valid = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort.abort) begin
      block_peak_valid_q <= 1'b0;
    end else if (peak_in_valid_q) begin
      block_peak_valid_q <= block_peak_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (peak_in_valid_q) begin
      block_peak_q <= block_peak;
    end
  end

  // RUNNING MAXIMUM
  logic close_valid_q;
  peak_t close_peak_q;
  logic close_peak_valid_q;
  logic close_head_first_q;
  logic [RecordW-1:0] close_record_q;
  peak_t run_q;
  logic run_valid_q;
  logic signed [PeakW:0] rise;
  record_t closing;
  record_t records_q[Records];
  logic [Records-1:0] record_done_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort.abort) begin
      close_valid_q <= 1'b0;
    end else begin
      close_valid_q <= peak_in_valid_q && peak_in_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (peak_in_valid_q && peak_in_last_q) begin
      close_peak_q <= block_peak;
      close_peak_valid_q <= block_peak_valid;
      close_head_first_q <= peak_in_head_first_q;
      close_record_q <= peak_in_record_q;
    end
  end

  assign rise = (PeakW + 1)'(close_peak_q) - (PeakW + 1)'(run_q);

  always_comb begin
    closing = '{
        peak: run_q,
        peak_valid: run_valid_q,
        shift: '0,
        head_first: close_head_first_q
    };
    if (close_head_first_q) begin
      closing.peak = close_peak_q;
      closing.peak_valid = close_peak_valid_q;
    end else if (close_peak_valid_q && (!run_valid_q || rise > 0)) begin
      closing.peak = close_peak_q;
      closing.peak_valid = 1'b1;
      if (run_valid_q) begin
        closing.shift = (rise > (PeakW + 1)'(31)) ? 5'd31 : ShiftW'(rise);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort.abort) begin
      run_q <= '0;
      run_valid_q <= 1'b0;
    end else if (close_valid_q) begin
      run_q <= closing.peak;
      run_valid_q <= closing.peak_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (close_valid_q) begin
      records_q[close_record_q] <= closing;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort.abort) begin
      record_done_q <= '0;
    end else begin
      for (int index = 0; index < Records; index++) begin
        if (close_valid_q && close_record_q == RecordW'(index)) begin
          record_done_q[index] <= 1'b1;
        end else if (value_take && value_end && block_read_q == RecordW'(index)) begin
          record_done_q[index] <= 1'b0;
        end
      end
    end
  end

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

  // RECORD SELECT
  always_comb begin
    record = '0;
    record_done = 1'b0;
    for (int index = 0; index < Records; index++) begin
      if (block_read_q == RecordW'(index)) begin
        record = records_q[index];
        record_done = record_done_q[index];
      end
    end
  end

  // A block end waits until the one before it is three cycles back, the time a merge of the
  // head sums takes. Only blocks of one or two values can wait.
  assign merge_clash = value_end && end_taken_q != '0;
  assign value.ready = rst_ni && !abort.abort && record_done && !merge_clash
      && credit_q != CreditW'(OutDepth);
  assign value_take = value.valid && value.ready;
  assign value_end = value.meta.block_last || value.meta.pass_last;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort.abort) begin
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

  // RING READ
  // The ring and the records are not a power of two, so they are read through selects that
  // cannot run past their end. The entry of the next value is read a cycle ahead. Its score
  // was taken at least three cycles before the value can be, so the copy is never stale.
  logic [EntryW-1:0] read_next;
  acc_t read_score;
  logic read_ok;
  acc_t read_score_q;
  logic read_ok_q;

  always_comb begin
    read_next = value_read_q;
    if (value_take) begin
      read_next = (value_read_q == EntryW'(Entries - 1)) ? '0 : value_read_q + 1'b1;
    end
    read_score = '0;
    read_ok = 1'b0;
    for (int index = 0; index < Entries; index++) begin
      if (read_next == EntryW'(index)) begin
        read_score = entry_score_q[index];
        read_ok = entry_ok_q[index];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    read_score_q <= read_score;
    read_ok_q <= read_ok;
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

  typedef struct packed {
    logic valid;
    logic block_first;
    logic block_last;
    logic head_first;
    logic [ShiftW-1:0] shift;
    logic last;  // closes the head
    logic [HeadW-1:0] head;
  } step_t;

  step_t take_step;
  step_t v1_q;
  step_t v2_q;
  step_t v3_q;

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

  // STAGE 4: BLOCK SUMS AND RESCALE
  // Each block is summed from zero in carry-save form and then merged into the head sums. The
  // sums wrap modulo 2^32 either way, so the result equals rescaling the head sums at the
  // block's first value.
  logic [AccW-1:0] block_num_sum_q[Lanes];
  logic [AccW-1:0] block_num_carry_q[Lanes];
  logic [AccW-1:0] block_den_sum_q;
  logic [AccW-1:0] block_den_carry_q;
  acc_t base_num_q[Lanes];
  acc_t base_den_q;
  acc_t num_q[Lanes];
  acc_t den_q;
  acc_t num_shifted[Lanes];
  acc_t den_shifted;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_block_num
    logic [AccW-1:0] operand[4];
    logic [AccW-1:0] sum;
    logic [AccW-1:0] carry;

    assign operand[0] = v3_q.block_first ? '0 : block_num_sum_q[lane];
    assign operand[1] = v3_q.block_first ? '0 : block_num_carry_q[lane];
    assign operand[2] = num_term_q[lane];
    assign operand[3] = AccW'(num_negative_q[lane]);

    lntl_csa_tree #(
        .Inputs(4),
        .Width (AccW)
    ) u_save (
        .operand_i(operand),
        .sum_o    (sum),
        .carry_o  (carry)
    );

    always_ff @(posedge clk_i) begin
      if (v3_q.valid) begin
        block_num_sum_q[lane]   <= sum;
        block_num_carry_q[lane] <= carry;
      end
    end
  end

  logic [AccW-1:0] block_den_in[3];
  logic [AccW-1:0] block_den_sum;
  logic [AccW-1:0] block_den_carry;

  assign block_den_in[0] = v3_q.block_first ? '0 : block_den_sum_q;
  assign block_den_in[1] = v3_q.block_first ? '0 : block_den_carry_q;
  assign block_den_in[2] = AccW'(den_term_q);

  lntl_csa_tree #(
      .Inputs(3),
      .Width (AccW)
  ) u_den_save (
      .operand_i(block_den_in),
      .sum_o    (block_den_sum),
      .carry_o  (block_den_carry)
  );

  always_ff @(posedge clk_i) begin
    if (v3_q.valid) begin
      block_den_sum_q   <= block_den_sum;
      block_den_carry_q <= block_den_carry;
    end
  end

  // Block ends are three cycles apart at least, so the head sums hold the previous block's
  // merge here. The shifts stand alone, because an unsigned zero beside them would make them
  // logical.
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      num_shifted[lane] = num_q[lane] >>> v3_q.shift;
    end
    den_shifted = den_q >>> v3_q.shift;
  end

  always_ff @(posedge clk_i) begin
    if (v3_q.valid && v3_q.block_last) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        base_num_q[lane] <= v3_q.head_first ? '0 : num_shifted[lane];
      end
      base_den_q <= v3_q.head_first ? '0 : den_shifted;
    end
  end

  // STAGES 5 AND 6: MERGE
  // The base and the block's pair are reduced to one pair, which is added in two halves.
  typedef struct packed {
    logic valid;
    logic last;  // closes the head
    logic [HeadW-1:0] head;
  } merge_t;

  merge_t merge_q;
  merge_t high_q;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_merge_num
    logic [AccW-1:0] operand[3];
    logic [AccW-1:0] sum;
    logic [AccW-1:0] carry;

    assign operand[0] = base_num_q[lane];
    assign operand[1] = block_num_sum_q[lane];
    assign operand[2] = block_num_carry_q[lane];

    lntl_csa_tree #(
        .Inputs(3),
        .Width (AccW)
    ) u_merge (
        .operand_i(operand),
        .sum_o    (sum),
        .carry_o  (carry)
    );

    lntl_split_add #(
        .Width  (AccW),
        .HoldLow(1'b0)
    ) u_add (
        .clk_i    (clk_i),
        .low_en_i (merge_q.valid),
        .high_en_i(high_q.valid),
        .sum_i    (sum),
        .carry_i  (carry),
        .value_o  (num_q[lane])
    );
  end

  logic [AccW-1:0] merge_den_in[3];
  logic [AccW-1:0] merge_den_sum;
  logic [AccW-1:0] merge_den_carry;

  assign merge_den_in[0] = base_den_q;
  assign merge_den_in[1] = block_den_sum_q;
  assign merge_den_in[2] = block_den_carry_q;

  lntl_csa_tree #(
      .Inputs(3),
      .Width (AccW)
  ) u_den_merge (
      .operand_i(merge_den_in),
      .sum_o    (merge_den_sum),
      .carry_o  (merge_den_carry)
  );

  lntl_split_add #(
      .Width  (AccW),
      .HoldLow(1'b0)
  ) u_den_add (
      .clk_i    (clk_i),
      .low_en_i (merge_q.valid),
      .high_en_i(high_q.valid),
      .sum_i    (merge_den_sum),
      .carry_i  (merge_den_carry),
      .value_o  (den_q)
  );

  // STAGE VALIDS
  logic sums_done_q;
  logic [HeadW-1:0] sums_head_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort.abort) begin
      v1_q <= '0;
      v2_q <= '0;
      v3_q <= '0;
      merge_q <= '0;
      high_q <= '0;
      sums_done_q <= 1'b0;
    end else begin
      v1_q <= take_step;
      v2_q <= v1_q;
      v3_q <= v2_q;
      merge_q <= '{valid: v3_q.valid && v3_q.block_last, last: v3_q.last, head: v3_q.head};
      high_q <= merge_q;
      sums_done_q <= high_q.valid && high_q.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (high_q.valid && high_q.last) begin
      sums_head_q <= high_q.head;
    end
  end

  // NORMALIZE
  logic quot_valid;
  logic [Lanes-1:0] num_zero;
  logic [Lanes-1:0] num_sign;
  wide_exp_t num_exp[Lanes];
  logic den_zero;
  logic unused_den_out_sign;
  wide_exp_t den_exp;
  logic [HeadW-1:0] quot_head;
  logic [Lanes-1:0] unused_num_valid;
  lns8_t unused_num_code[Lanes];
  lns8_t unused_den_code;
  logic [Lanes-1:0][HeadW-1:0] unused_num_tag;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_num
    lntl_lns8_log #(
        .TagW(HeadW)
    ) u_log (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .flush_i(abort.abort),
        .valid_i(sums_done_q),
        .value_i(num_q[lane]),
        .tag_i  (sums_head_q),
        .valid_o(unused_num_valid[lane]),
        .zero_o (num_zero[lane]),
        .sign_o (num_sign[lane]),
        .exp_o  (num_exp[lane]),
        .code_o (unused_num_code[lane]),
        .tag_o  (unused_num_tag[lane])
    );
  end

  lntl_lns8_log #(
      .TagW(HeadW)
  ) u_den_log (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(abort.abort),
      .valid_i(sums_done_q),
      .value_i(den_q),
      .tag_i  (sums_head_q),
      .valid_o(quot_valid),
      .zero_o (den_zero),
      .sign_o (unused_den_out_sign),
      .exp_o  (den_exp),
      .code_o (unused_den_code),
      .tag_o  (quot_head)
  );

  // Both exponents are unsaturated, so the quotient saturates only here.
  out_t quotient;

  always_comb begin
    quotient.head = quot_head;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (num_zero[lane] || den_zero) begin
        quotient.data[lane*CodeW+:CodeW] = CodeZero;
      end else begin
        quotient.data[lane*CodeW+:CodeW] = saturate(num_sign[lane], num_exp[lane] - den_exp);
      end
    end
  end

  // OUTPUT QUEUE
  out_t out_head;

  lntl_res_fifo #(
      .Width($bits(out_t)),
      .Depth(OutDepth)
  ) u_out_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(abort.abort),
      .push_i (quot_valid),
      .data_i (quotient),
      .pop_i  (ovec.ready),
      .valid_o(ovec.valid),
      .data_o (out_head)
  );

  assign ovec.head = out_head.head;
  assign ovec.data = out_head.data;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort.abort) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_q + CreditW'(value_take && value.meta.pass_last)
          - CreditW'(ovec.valid && ovec.ready);
    end
  end

  // UNUSED TAGS
  logic unused_tags;

  assign unused_tags = ^{
          score.code,
          score.fin,
          score.meta.head,
          score.meta.slot,
          score.meta.own,
          value.meta.slot,
          value.meta.own
      };

  // IDLE
  assign abort.idle = used_q == '0 && blocks_q == '0 && !in_block_q && !peak_in_valid_q
      && !close_valid_q && !v1_q.valid && !v2_q.valid && !v3_q.valid && !merge_q.valid
      && !high_q.valid && credit_q == '0;

endmodule
