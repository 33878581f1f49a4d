// Score side of the softmax: the score ring, block and running maxima, and block records.
module lntl_smax_score
  import lntl_pkg::*;
  import lntl_smax_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    lntl_sum_if.sink        score,
    lntl_smax_ring_if.score ring,

    output logic idle_o
);

  // SCORE INTAKE
  logic score_take;
  logic value_take;
  logic score_end;
  logic value_end;
  logic [EntryW-1:0] score_write_q;
  logic [UsedW-1:0] used_q;
  logic [RecordW:0] blocks_q;  // blocks started and not yet taken by the value side
  logic [RecordW-1:0] block_write_q;
  logic in_block_q;  // the next score continues a block
  logic new_head_q;  // the next block opens a head
  logic block_head_first_q;
  acc_t entry_score_q[Entries];
  logic [Entries-1:0] entry_ok_q;

  // Every block in flight keeps an entry in the ring and there is a record per entry, so ring
  // space is the only limit and a run of short blocks behind a long one is taken at full rate.
  assign score.ready = rst_ni && !abort_i && used_q != UsedW'(Entries);
  assign score_take  = score.valid && score.ready;
  assign score_end   = score.meta.block_last || score.meta.pass_last;

  assign value_take  = ring.value_take;
  assign value_end   = ring.value_end;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || abort_i) begin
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
    if (!rst_ni || abort_i) begin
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
    if (!rst_ni || abort_i) begin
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
    if (!rst_ni || abort_i) begin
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
    if (!rst_ni || abort_i) begin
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
    if (!rst_ni || abort_i) begin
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
    if (!rst_ni || abort_i) begin
      record_done_q <= '0;
    end else begin
      for (int index = 0; index < Records; index++) begin
        if (close_valid_q && close_record_q == RecordW'(index)) begin
          record_done_q[index] <= 1'b1;
        end else if (value_take && value_end && ring.block_read == RecordW'(index)) begin
          record_done_q[index] <= 1'b0;
        end
      end
    end
  end

  // RING AND RECORD SELECT
  // The ring and the records are not a power of two, so they are read through selects that
  // cannot run past their end.
  always_comb begin
    ring.record = '0;
    ring.record_done = 1'b0;
    for (int index = 0; index < Records; index++) begin
      if (ring.block_read == RecordW'(index)) begin
        ring.record = records_q[index];
        ring.record_done = record_done_q[index];
      end
    end
  end

  always_comb begin
    ring.read_score = '0;
    ring.read_ok = 1'b0;
    for (int index = 0; index < Entries; index++) begin
      if (ring.read_next == EntryW'(index)) begin
        ring.read_score = entry_score_q[index];
        ring.read_ok = entry_ok_q[index];
      end
    end
  end

  // IDLE
  assign idle_o = used_q == '0 && blocks_q == '0 && !in_block_q && !peak_in_valid_q
      && !close_valid_q;

endmodule
