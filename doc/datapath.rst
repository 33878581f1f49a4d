Datapath
========

The datapath is two units. ``lntl_mac`` computes LNS8 dot products, one
16-byte operand pair a cycle, for the projections and for the attention
scores. ``lntl_smax`` turns the scores of one head into softmax weights,
accumulates the weighted values and divides. Both units share a three-stage
linear-to-LNS8 converter (``lntl_lns8_log``), the lane table lookup
(``lntl_lns8_lin``), a flop result queue (``lntl_res_fifo``) and the final
add of a sum and carry pair in two half-width stages (``lntl_split_add``).
The MAC registers the low half of that add again beside the high half,
because a dot product can close in every cycle. The softmax reads the low
half from the first stage, which holds it because block ends are at least
three cycles apart.

MAC
---

Commands run in order. A projection command takes an operand pair whenever
the weight and activation slices are both valid, and a dot product ends at
``act.last``. The command ends after the beat with ``act.fin``. A score
command multiplies the head's 16-byte slice of ``q_vec_i`` with every key
half-line, and each key beat is a whole dot product. It ends with the beat
whose ``meta.pass_last`` is set. A new command is taken in the cycle the
previous one ends, so dot products of any length follow each other without
a bubble.

The pipeline never stalls. Every result port has its own queue, and a beat
that closes a dot product is taken only when a credit for its result is
free. Earlier beats of a dot product need no credit.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1, exponent add
     - ``mul`` on 16 lanes: exponents add, signs xor, saturation, zero absorbs
   * - 2, table and shift
     - 2^(f/8) from ``EXP_TABLE`` and a shift by the integer part. A negative
       product leaves as its ones' complement, and the count of negative
       lanes goes along as a 17th operand
   * - 3, compressor tree
     - 17 operands reduced to a sum and a carry word by full adders
   * - 4, carry-save accumulate
     - the running sum is kept as a sum and carry pair and a 4:2 compressor
       adds the beat into it, so the accumulation loop has no carry chain
   * - 5, final add, low half
     - the low 16 bits of the pair are added when the beat closes a dot
       product, and the carry is kept
   * - 6, final add, high half
     - the high 16 bits are added with the carry
   * - converter 1
     - sign and magnitude of the 32-bit sum
   * - converter 2
     - leading one, and the 16 bits below it moved to the top
   * - converter 3
     - the 16 bits against ``ROUND_TABLE``, exponent, saturation

All words are 32 bits wide from stage 2 on, so the modular sums are exact
for any dot product that fits the accumulator. No stage holds more than one
32-bit carry-propagate add.

The result is pushed into the queue of its port. A projection result carries
``meta = 0`` and ``fin`` from the closing activation beat. A score carries the
key's tag and ``fin = meta.pass_last``. ``active_o`` is high in exactly the
cycles in which an operand pair enters stage 1.

Softmax
-------

Scores arrive page block by page block. ``meta.block_last`` closes a block,
and ``meta.pass_last`` closes the block and the head. We accept a block's
values only after all of its scores are in, because the weights need the
block's maximum.

The softmax is four units along its pipeline. ``lntl_smax`` keeps the ports
of the whole and only connects the units.

.. list-table::
   :header-rows: 1

   * - Unit
     - Work
   * - ``lntl_smax_score``
     - score ring, block and running maxima, block records, and the selects
       that read an entry and a record for the value side
   * - ``lntl_smax_weight``
     - value intake, output credits and stages 1 to 3
   * - ``lntl_smax_sum``
     - stages 4 to 6, the block sums and the head sums
   * - ``lntl_smax_quotient``
     - the converters, the divide and the output queue

The score and value units meet at ``lntl_smax_ring_if``. The value unit sends
the ring entry of its next value, the record of the block it reads, and a
pulse for every value taken and every block end. The score unit returns the
entry's score and ``ok`` bit and the record with its done bit. The later
units pass their stage registers on plain ports. The sizes, the block record
and the stage tag are in ``lntl_smax_pkg``. The softmax is idle when all of
its units are.

Score side
~~~~~~~~~~

- Scores are written into a ring of 34 entries (two blocks of 17). Each
  entry keeps the 32-bit score and the key's ``ok`` bit.
- The cycle after a score is taken, its ceiling ``ceil_score`` enters the
  block maximum, counting only entries with ``meta.ok``.
- The cycle after the block's last score, the block maximum meets the
  head's running maximum. The new maximum and the right shift for the sums
  (the increase, clamped at 31) are written into a block record. The first
  block of a head starts a new running maximum and has no shift.
- There is a block record for every ring entry, 34 in all. A block keeps at
  least one entry in the ring until its last value is taken, so the records
  cannot run out before the ring does, and a score waits only for ring space.

Because the running maximum of the score side is stored per block, the
scores of head h+1 can enter while the values of head h are still being
summed.

Value side
~~~~~~~~~~

A value half-line is taken when the record of its block is complete and the
output queue has a free credit. Values follow the scores in the same order
and with the same tags.

The sums wrap modulo 2^32, so adding a block to the shifted head sums gives
the same bits as shifting at the block's first value and adding term by
term. The merge takes two cycles and the next block's shift reads its
result, so block ends must be at least three cycles apart. A value that
closes a block is therefore held while a block end was taken in either of
the two cycles before. Only blocks of one or two values can be held, for
one or two cycles.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1, weight exponent
     - the exponent of p = ``weight_code(score, peak)`` is
       (score - m 2^18 + 2^14) >> 15, computed as one 16-bit subtract on the
       bits above 18 with the carry out of the low bits
   * - 2, weighted values
     - p becomes the zero code when its exponent is below -63 or when the key
       or the value is not ``ok``, then ``mul(p, v[j])`` on 16 lanes
   * - 3, table and shift
     - ``lin`` of the 16 products and of p
   * - 4, block sums and rescale
     - the terms of a block are summed from zero as a sum and carry pair, so
       the loop has no carry chain. At the block's last value the head sums
       N[j] and D are shifted right (arithmetic) by the block's shift, or
       cleared if the block opens a head
   * - 5, merge low halves
     - the shifted head sums and the block's pair are reduced to one pair,
       whose low 16 bits are added. The carries are kept
   * - 6, merge high halves
     - the high 16 bits are added with the carries
   * - converter 1 to 3
     - the wide, unsaturated exponents of N[j] and D, 17 converters in
       parallel
   * - divide
     - exponent subtraction and saturation, then the 16 bytes and the head go
       to the output queue

Latencies
---------

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - MAC operand pair taken to its result valid at ``proj`` or ``score``
     - 10
   * - last score of a block taken to the first value of the block taken
     - 3
   * - value with ``pass_last`` taken to ``ovec.valid``
     - 10

The MAC queues hold 16 results, so one score a cycle is sustained while the
consumer keeps ``ready`` high. The softmax output queue holds four heads.

Note that the V stream must be able to run behind the K stream. The values of
a block can only be taken about 13 cycles after the block's last key beat
entered the MAC, and the score ring lets the K stream run up to two blocks
ahead of the values.

With no stall on any stream, the values of a block start three cycles after
its last score, so they trail the scores by at most 19 entries. Short blocks
behind a long one are then held only by ring space, and passes shaped like
the cache's, sparse or full, are taken at one score a cycle
(``make test-unit-smax``, tests ``test_score_rate`` and
``test_score_rate_full_window``).

Abort
-----

An abort pulse clears the command, every stage valid, the credits, the
queues, the score ring, the block records and the running maxima. Neither
unit takes a transfer in the abort cycle, and both report ``idle`` in the
cycle after the pulse, however long the block or dot product in flight. That
is their bound in the abort drain table of :doc:`specification`, and each
checker asserts it. ``idle`` is low while a command is open, a beat or a
result is in flight, or a score waits for its value.

Reset
-----

Control state has a synchronous reset. Data registers have none and are
written before they are read. No ready and no valid is high while
``rst_ni`` is low.
