// Carry-save reduction of many operands to a sum and a carry word.
module lntl_csa_tree #(
    parameter int unsigned Inputs = 17,
    parameter int unsigned Width  = 30
) (
    input  logic [Width-1:0] operand_i[Inputs],
    output logic [Width-1:0] sum_o,
    output logic [Width-1:0] carry_o
);

  // LEVEL SIZES
  function automatic int unsigned next_count(int unsigned count);
    return 2 * (count / 3) + count % 3;
  endfunction

  function automatic int unsigned level_count(int unsigned level);
    int unsigned count;
    count = Inputs;
    for (int unsigned step = 0; step < level; step++) begin
      count = next_count(count);
    end
    return count;
  endfunction

  function automatic int unsigned levels_needed();
    int unsigned count;
    int unsigned level;
    count = Inputs;
    level = 0;
    while (count > 2) begin
      count = next_count(count);
      level++;
    end
    return level;
  endfunction

  localparam int unsigned Levels = levels_needed();

  // FULL ADDER LEVELS
  for (genvar level = 0; level <= Levels; level++) begin : g_level
    localparam int unsigned Count = level_count(level);

    logic [Width-1:0] row[Count];

    if (level == 0) begin : g_first
      assign row = operand_i;
    end else begin : g_next
      localparam int unsigned Prior = level_count(level - 1);
      localparam int unsigned PriorGroups = Prior / 3;

      for (genvar group = 0; group < PriorGroups; group++) begin : g_group
        logic [Width-1:0] a;
        logic [Width-1:0] b;
        logic [Width-1:0] c;

        assign a = g_level[level-1].row[3*group];
        assign b = g_level[level-1].row[3*group+1];
        assign c = g_level[level-1].row[3*group+2];
        assign row[2*group] = a ^ b ^ c;
        assign row[2*group+1] = ((a & b) | (a & c) | (b & c)) << 1;
      end

      for (genvar rest = 2 * PriorGroups; rest < Count; rest++) begin : g_pass
        assign row[rest] = g_level[level-1].row[rest+PriorGroups];
      end
    end
  end

  // OUTPUT PAIR
  assign sum_o = g_level[Levels].row[0];
  if (Inputs > 1) begin : g_carry
    assign carry_o = g_level[Levels].row[1];
  end else begin : g_no_carry
    assign carry_o = '0;
  end

endmodule
