// Sixteen-lane LNS8 dot-product unit feeding post and smax.
module lntl_mac
  import lntl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    lntl_maccmd_if.sink cmd,
    lntl_slice_if.sink wgt,
    lntl_slice_if.sink act,
    lntl_kv_if.sink key,
    input vec_t q_vec_i,
    lntl_sum_if.source proj,
    lntl_sum_if.source score,
    lntl_abort_if.unit abort,
    output logic active_o
);

  localparam int unsigned MagW = 24;  // a product is below 2^24 with 16 fraction bits
  localparam int unsigned FixW = 5;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned CreditW = $clog2(QueueDepth + 1);
  localparam int unsigned MetaW = $bits(kv_meta_t);
  localparam int unsigned ResultW = AccW + CodeW + MetaW + 1;
  localparam int unsigned TagW = AccW + MetaW + 2;

  typedef struct packed {
    logic valid;
    logic first;  // opens a dot product
    logic last;  // closes a dot product
    mac_mode_e mode;
    logic fin;
    kv_meta_t meta;
  } beat_t;

  typedef struct packed {
    mac_mode_e mode;
    logic fin;
    kv_meta_t meta;
  } side_t;

  typedef struct packed {
    acc_t  sum;
    side_t side;
  } tag_t;

  typedef struct packed {
    acc_t sum;
    lns8_t code;
    kv_meta_t meta;
    logic fin;
  } result_t;

  // COMMAND
  logic cmd_live_q;
  mac_cmd_t cmd_q;
  logic first_q;
  logic proj_mode;
  logic score_mode;
  logic cmd_end;

  // RESULT CREDITS
  logic [CreditW-1:0] proj_credit_q;
  logic [CreditW-1:0] score_credit_q;
  logic proj_room;
  logic score_room;
  logic proj_gate;
  logic proj_take;
  logic score_take;
  logic take;

  assign proj_mode = cmd_live_q && cmd_q.mode == MacProj;
  assign score_mode = cmd_live_q && cmd_q.mode == MacScore;
  assign proj_room = proj_credit_q != CreditW'(QueueDepth);
  assign score_room = score_credit_q != CreditW'(QueueDepth);

  // Only the beat that closes a dot product needs a queue entry, so earlier beats run on.
  assign proj_gate = rst_ni && proj_mode && !abort.abort && (proj_room || !act.last);
  assign wgt.ready = proj_gate && act.valid;
  assign act.ready = proj_gate && wgt.valid;
  assign key.ready = rst_ni && score_mode && !abort.abort && score_room;

  assign proj_take = proj_gate && wgt.valid && act.valid;
  assign score_take = key.ready && key.valid;
  assign take = proj_take || score_take;
  assign active_o = take;

  assign cmd_end = (proj_take && act.fin) || (score_take && key.meta.pass_last);
  assign cmd.ready = rst_ni && !abort.abort && (!cmd_live_q || cmd_end);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort.abort) begin
      cmd_live_q <= 1'b0;
      cmd_q <= '0;
      first_q <= 1'b1;
    end else begin
      if (cmd.valid && cmd.ready) begin
        cmd_live_q <= 1'b1;
        cmd_q <= cmd.cmd;
      end else if (cmd_end) begin
        cmd_live_q <= 1'b0;
      end
      if (cmd.valid && cmd.ready) begin
        first_q <= 1'b1;
      end else if (proj_take) begin
        first_q <= act.last;
      end
    end
  end

  // OPERAND SELECT
  slice_t operand_a;
  slice_t operand_b;
  beat_t  entry;

  assign operand_a = score_mode ? q_vec_i[cmd_q.head*SliceW+:SliceW] : wgt.data;
  assign operand_b = score_mode ? key.data : act.data;

  always_comb begin
    entry = '0;
    entry.valid = take;
    entry.mode = cmd_q.mode;
    if (score_mode) begin
      entry.first = 1'b1;
      entry.last  = 1'b1;
      entry.fin   = key.meta.pass_last;
      entry.meta  = key.meta;
    end else begin
      entry.first = first_q;
      entry.last  = act.last;
      entry.fin   = act.fin;
    end
  end

  // STAGE 1: EXPONENT ADD
  beat_t s1_q;
  lns8_t product_q[Lanes];

  always_ff @(posedge clk_i) begin
    if (take) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        product_q[lane] <= mul(operand_a[lane*CodeW+:CodeW], operand_b[lane*CodeW+:CodeW]);
      end
    end
  end

  // STAGE 2: TABLE AND SHIFT
  beat_t s2_q;
  logic [AccW-1:0] term[Lanes];
  logic [Lanes-1:0] negative;
  logic [AccW-1:0] term_q[Lanes];
  logic [FixW-1:0] fix_q;

  // Negative products enter as ones' complement, and the count of them is added in the tree.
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

    assign negative[lane] = sign && !zero;
    assign term[lane] = negative[lane] ? ~AccW'(mag) : AccW'(mag);
  end

  always_ff @(posedge clk_i) begin
    if (s1_q.valid) begin
      term_q <= term;
      fix_q  <= FixW'($countones(negative));
    end
  end

  // STAGE 3: COMPRESSOR TREE
  beat_t s3_q;
  logic [AccW-1:0] tree_in[Lanes+1];
  logic [AccW-1:0] tree_sum;
  logic [AccW-1:0] tree_carry;
  logic [AccW-1:0] tree_sum_q;
  logic [AccW-1:0] tree_carry_q;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      tree_in[lane] = term_q[lane];
    end
    tree_in[Lanes] = AccW'(fix_q);
  end

  lntl_csa_tree #(
      .Inputs(Lanes + 1),
      .Width (AccW)
  ) u_tree (
      .operand_i(tree_in),
      .sum_o    (tree_sum),
      .carry_o  (tree_carry)
  );

  always_ff @(posedge clk_i) begin
    if (s2_q.valid) begin
      tree_sum_q   <= tree_sum;
      tree_carry_q <= tree_carry;
    end
  end

  // STAGE 4: CARRY-SAVE ACCUMULATE
  // The running sum stays in carry-save form, so the loop holds no carry-propagate add.
  beat_t s4_q;
  logic [AccW-1:0] save_in[4];
  logic [AccW-1:0] save_sum;
  logic [AccW-1:0] save_carry;
  logic [AccW-1:0] save_sum_q;
  logic [AccW-1:0] save_carry_q;

  always_comb begin
    save_in[0] = s3_q.first ? '0 : save_sum_q;
    save_in[1] = s3_q.first ? '0 : save_carry_q;
    save_in[2] = tree_sum_q;
    save_in[3] = tree_carry_q;
  end

  lntl_csa_tree #(
      .Inputs(4),
      .Width (AccW)
  ) u_save (
      .operand_i(save_in),
      .sum_o    (save_sum),
      .carry_o  (save_carry)
  );

  always_ff @(posedge clk_i) begin
    if (s3_q.valid) begin
      save_sum_q   <= save_sum;
      save_carry_q <= save_carry;
    end
  end

  // STAGE 5: FINAL ADD, LOW HALF
  // The pair is resolved in two halves, so that no stage holds a 32-bit carry chain.
  logic  low_q;
  side_t low_side_q;
  acc_t  acc_q;

  always_ff @(posedge clk_i) begin
    if (s4_q.valid && s4_q.last) begin
      low_side_q <= '{mode: s4_q.mode, fin: s4_q.fin, meta: s4_q.meta};
    end
  end

  lntl_split_add #(
      .Width  (AccW),
      .HoldLow(1'b1)
  ) u_final_add (
      .clk_i    (clk_i),
      .low_en_i (s4_q.valid && s4_q.last),
      .high_en_i(low_q),
      .sum_i    (save_sum_q),
      .carry_i  (save_carry_q),
      .value_o  (acc_q)
  );

  // STAGE 6: FINAL ADD, HIGH HALF
  logic  result_q;
  side_t result_side_q;
  tag_t  result_tag;

  assign result_tag = '{sum: acc_q, side: result_side_q};

  always_ff @(posedge clk_i) begin
    if (low_q) begin
      result_side_q <= low_side_q;
    end
  end

  // STAGE VALIDS
  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort.abort) begin
      s1_q <= '0;
      s2_q <= '0;
      s3_q <= '0;
      s4_q <= '0;
      low_q <= 1'b0;
      result_q <= 1'b0;
    end else begin
      s1_q <= entry;
      s2_q <= s1_q;
      s3_q <= s2_q;
      s4_q <= s3_q;
      low_q <= s4_q.valid && s4_q.last;
      result_q <= low_q;
    end
  end

  // OUTPUT CONVERTER
  logic conv_valid;
  logic unused_conv_zero;
  logic unused_conv_sign;
  wide_exp_t unused_conv_exp;
  lns8_t conv_code;
  tag_t conv_tag;

  lntl_lns8_log #(
      .TagW(TagW)
  ) u_log (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(abort.abort),
      .valid_i(result_q),
      .value_i(acc_q),
      .tag_i  (result_tag),
      .valid_o(conv_valid),
      .zero_o (unused_conv_zero),
      .sign_o (unused_conv_sign),
      .exp_o  (unused_conv_exp),
      .code_o (conv_code),
      .tag_o  (conv_tag)
  );

  // RESULT QUEUES
  result_t result;
  result_t proj_head;
  result_t score_head;
  logic proj_push;
  logic score_push;

  assign result = '{
          sum: conv_tag.sum,
          code: conv_code,
          meta: conv_tag.side.meta,
          fin: conv_tag.side.fin
      };
  assign proj_push = conv_valid && conv_tag.side.mode == MacProj;
  assign score_push = conv_valid && conv_tag.side.mode == MacScore;

  lntl_res_fifo #(
      .Width(ResultW),
      .Depth(QueueDepth)
  ) u_proj_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(abort.abort),
      .push_i (proj_push),
      .data_i (result),
      .pop_i  (proj.ready),
      .valid_o(proj.valid),
      .data_o (proj_head)
  );

  lntl_res_fifo #(
      .Width(ResultW),
      .Depth(QueueDepth)
  ) u_score_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(abort.abort),
      .push_i (score_push),
      .data_i (result),
      .pop_i  (score.ready),
      .valid_o(score.valid),
      .data_o (score_head)
  );

  assign proj.sum   = proj_head.sum;
  assign proj.code  = proj_head.code;
  assign proj.meta  = proj_head.meta;
  assign proj.fin   = proj_head.fin;
  assign score.sum  = score_head.sum;
  assign score.code = score_head.code;
  assign score.meta = score_head.meta;
  assign score.fin  = score_head.fin;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort.abort) begin
      proj_credit_q  <= '0;
      score_credit_q <= '0;
    end else begin
      proj_credit_q <= proj_credit_q + CreditW'(proj_take && act.last)
          - CreditW'(proj.valid && proj.ready);
      score_credit_q <= score_credit_q + CreditW'(score_take)
          - CreditW'(score.valid && score.ready);
    end
  end

  // UNUSED TAGS
  logic unused_tags;

  assign unused_tags = ^{wgt.last, wgt.fin, s4_q.first};

  // IDLE
  assign abort.idle = !cmd_live_q && !s1_q.valid && !s2_q.valid && !s3_q.valid && !s4_q.valid
      && proj_credit_q == '0 && score_credit_q == '0;

endmodule
