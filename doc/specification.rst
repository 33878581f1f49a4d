Lintel-ATTN specification
=========================

Lintel-ATTN turns one 64-band LNS8 feature frame into one 64-band LNS8 gain
mask. Every frame runs a four-layer causal transformer (64 wide, four heads of
16) over a paged key-value cache that holds the last 128 frames of every layer.
The engine runs on one 533 MHz clock (``clk_i``) with one synchronous,
active-low reset (``rst_ni``). It finishes a frame in about 11,500 cycles and
is idle for the rest of the 2 ms hop (1,066,000 cycles).

What is seen at the ports and registers is specified in :doc:`interface`. The
units are described in :doc:`datapath`, :doc:`frame_control`,
:doc:`kv_cache` and :doc:`weight_store`.

Network
-------

The bit-exact model, the float32 model and the RTL compute the same steps.

.. list-table::
   :header-rows: 1

   * - Step
     - Operation
     - Weight bytes
   * - embed
     - x = W_in f
     - 4,096
   * - layer l (four times)
     - h = RMSNorm(x) g1; q, k, v = Wq h, Wk h, Wv h;
       o = softmax2(q K / 4) V per head over the window; x = x + Wo o;
       h = RMSNorm(x) g2; x = x + W2 ReLU(W1 h)
     - 33,024 a layer
   * - head
     - y = RMSNorm(x) gf; mask = max(sigmoid(W_out y), 0.5)
     - 4,160

- W1 is 128 x 64 and W2 is 64 x 128. There are no biases and no positional
  encoding. The window is defined by real time (see the KV cache below).
- The residual stream x is held as 64 signed 32-bit linear values with 16
  fraction bits. The embedding writes it from the MAC sums, and the Wo and W2
  sums are added to it with saturation at the 32-bit limits. It is converted
  to the log domain only as the input of RMSNorm.
- q, k, v, o, h and u = ReLU(W1 h) are LNS8 vectors.
- The mask is floored at code -8 (gain 0.5, -6.02 dB), so every mask code
  lies in -8..0.

Weight image
~~~~~~~~~~~~

The image is 139,840 bytes: W_in, then for each layer g1, Wq, Wk, Wv, Wo, g2,
W1, W2, then gf and W_out. Matrices are row-major and every row starts on a
32-byte line, so the image fills lines 0 to 4,369 of the weight store. A
64 x 64 matrix takes 128 lines, W1 and W2 256 lines each, a gain vector two
lines, and a layer 1,028 lines. The line numbers are constants of
``lntl_pkg``. The image CRC is zlib's CRC-32 over the 139,840 bytes in order.

LNS8 arithmetic
---------------

An LNS8 byte holds a sign (bit 7) and a 7-bit two's-complement exponent e, and
stands for (-1)^s 2^(e/8). The exponent -64 is zero whatever the sign bit,
with 0x40 as the canonical zero. Magnitudes run from 2^-7.875 to 2^7.875.

The rules below are held bit-exactly by the rules module (``dv/model/lns8.py``),
which the transaction-level model, every test and the generator of the RTL
constant tables (``rtl/lntl_tab_pkg.sv``) import. ``lntl_pkg`` carries the same
rules as SystemVerilog functions for the units and their checkers.

- Zero is absorbing. A zero operand gives a zero product, the linear value of
  zero is 0, a zero dividend gives zero, and RMSNorm of an all-zero vector is
  all zero.
- Multiply: exponents add and signs xor. A sum above 63 saturates to 63 and a
  sum below -63 is zero.
- Log to linear: 2^(e/8) is the table entry 2^(f/8) for f = e mod 8, with 16
  fraction bits, shifted by floor(e/8). Right shifts truncate the magnitude,
  and the sign is applied afterwards.
- Linear to log: leading-one detection gives the integer part. The 16 bits
  below the leading one are compared with the table of 2^((k+0.5)/8), k = 0..7,
  and the count of thresholds reached is the fraction (a count of 8 carries into
  the integer part). This wide exponent is saturated as for the multiply.
- A dot product adds the linear values of the lane products in a 32-bit
  accumulator. A product is at most 2^23.875, so 128 terms never overflow.
- Division, used by softmax normalization, subtracts the wide exponents of
  numerator and denominator and saturates only the difference. The numerator
  alone can reach 2^14.9, beyond the LNS8 range.

RMSNorm
~~~~~~~

RMSNorm squares in its own wider format rather than through the saturating
multiply.

#. Every nonzero x_i gets its wide exponent e_i. If every x_i is zero, h is
   all zero.
#. With m the largest e_i, the squares 2^(2(e_i - m)/8) are summed in linear
   form with 16 fraction bits. The largest term is 1.0, so the sum lies in
   [1, 64].
#. With s the wide exponent of the sum, r = 2m + s - 48 is twice the log2 of
   the RMS value, in eighths.
#. h_i has the exponent floor((2 e_i + 2 g_i - r + 1) / 2), the sign of x_i
   xor the sign of g_i, and is saturated. A zero gain gives a zero h_i.

Softmax2 and the value sum
~~~~~~~~~~~~~~~~~~~~~~~~~~

A score is the raw 32-bit dot product q.k_t. Its real value s_t is the score
divided by 2^18 (16 fraction bits and the division by 4).

- The running maximum m of a head is an integer, the largest ceil(s_t) seen.
  It is raised once per page block. When it rises by d, the 16 numerator sums
  and the denominator are shifted right arithmetically by min(d, 31).
- The weight of slot t is the LNS8 code of 2^(s_t - m): the exponent is
  (score - m 2^18 + 2^14) >> 15, which is at most 0, and an exponent below -63
  is zero.
- The denominator adds the linear value of the weight, and numerator j adds the
  linear value of weight times v_t[j].
- After the last block, o_j = N_j / D by the division rule.
- The maximum covers every slot whose key decoded. The sums take a slot only if
  its value decoded as well.

Sigmoid and mask
~~~~~~~~~~~~~~~~

The logit z_i is the linear W_out sum. The mask code is -8 plus the number of
thresholds in the sigmoid table that z_i reaches. Threshold c (c = -7..0) is
the logit at which sigmoid equals 2^((c - 0.5)/8), rounded up to 16 fraction
bits. So the floor at gain 0.5 and the rounding to the nearest code come from
one comparison per threshold.

Frame flow
----------

Ingress takes four 128-bit beats per frame. Beat b carries bands 16b to
16b + 15, and TUSER carries the frame sequence number, which must be held for
the whole frame.

- A frame ends on TLAST, on its fourth beat, or when TUSER changes before its
  fourth beat. A short frame is padded with zero bytes. After a fourth beat
  without TLAST, later beats are dropped up to TLAST only while their TUSER
  equals the frame's number. A beat with another number starts the next frame.
  Short and long frames are counted and logged.
- The gap G is (seq - expected) mod 2^16. G = 0 is normal. For 1 <= G <= 127
  the missed slots stay invalid. For 128 <= G <= 32,767 the cache is flushed. A
  larger G is a backward step, which flushes too. Every accepted frame sets the
  expected number to seq + 1, and the first frame after reset or after a flush
  sets it with no gap event.
- A host flush is attached to the first frame whose first beat is transferred
  at least one cycle after the CTRL write's access phase, and is applied at
  that frame's cache begin, so that frame sees an empty cache. Frames already
  buffered, or whose first beat waits in the input stage, are not affected.
- The sequencer dispatches a frame only when post has a free mask slot, and
  reserves that slot. Every accepted frame therefore yields exactly one mask,
  in order, and the engine never stalls on the output in mid-frame.
- A dispatched frame either runs the network or takes the fallback path. Both
  end by writing the reserved mask slot, and both are frames for the KV cache
  (a begin, then a commit or a skip), so that page aging follows real time.
- The mask leaves in four beats with TLAST on the fourth and
  TUSER = {fallback flag, seq}.

Datapath and schedule
---------------------

- The MAC takes one pair of 16-byte operands per cycle. Operand A is a weight
  slice, or the q slice of one head in a score pass. Operand B is an activation
  slice from post, or one frame's K half-line from the KV cache. Back-to-back
  dot products run without bubbles.
- The microprogram issues the network steps in order and overlaps independent
  work. Q, K and V run back to back, and the score passes of the four heads run
  back to back while smax finishes the previous head.
- After a page block's scores are in, smax raises the running maximum, shifts
  its sums, and then takes the block's V half-lines one per cycle while the MAC
  computes the next block's scores.
- k and v of the frame go to the KV cache, which writes them into the write
  copy of the open page and plays them as the last slot of every pass.

KV cache
--------

The cache has 40 physical pages. Page p keeps its K half in K bank p/8 and its
V half in V bank p/8, at lines 32 (p mod 8) + 8 head + slot/2. A line holds one
head's 16 bytes for two adjacent slots: the even slot in bits 127:0 (words 0
and 1) and the odd slot in bits 255:128 (words 2 and 3).

A frame's slot is seq mod 16 and its logical page is seq / 16. A layer's window
is its open logical page and the seven before it. Each layer keeps up to seven
closed pages (physical page, logical page, 16-bit slot-valid mask) and, for the
open page, a read copy (ping) and a write copy (pong).

Frame transactions
~~~~~~~~~~~~~~~~~~

A begin handles the layers in order 0 to 3. For each layer:

#. On a flush, every page of the layer returns to the pool.
#. If the open logical page changes, the ping becomes the closed page of the
   old logical page (a ping with no valid slot is released instead).
#. Every closed page whose logical page has left the window is released.
#. The pong is the lowest-numbered free page. If the pool is empty, the layer
   releases its own oldest closed page and allocates again. A layer with no
   closed page skips its write for this frame.

A begin therefore does at most ten page operations per layer: eight releases,
one close and one allocation.

- A commit makes each pong the ping. The new valid mask is the ping's mask,
  less every slot that had an uncorrectable word in this frame, plus the
  frame's own slot. The old ping returns to the pool.
- A skip returns each pong to the pool and keeps the pings, so the frame's slot
  stays invalid. An abort cancels the frame's KV write this way.
- Begin, commit, skip, retirement and remapping are transactions that an abort
  never cuts.

Passes
~~~~~~

A pass plays the four heads in order. For each head it sends the closed pages
oldest first, then the ping, then the frame's own slot, on the K stream to the
MAC and on the V stream to smax.

- Within a page the lines 8 head + 0..7 are read in order. A line with no valid
  slot is not read. Both half-lines of a read line are sent, the invalid one
  tagged as not valid, and the ECC status of an invalid slot's words is ignored
  because they may never have been written.
- Every half-line is tagged with its head, slot, validity, the end of its page
  block and the end of the pass. The own slot closes the ping's block (a block
  holds up to 17 entries) and the pass.
- The K and V streams progress independently. The K stream can run up to two
  blocks ahead of the V stream.
- Every ping line that a pass reads is written, corrected, into the same line
  of the pong in the free cycles of the store. The own slot's line is written
  with the own 16 bytes merged with the ping's other slot.

Pool
~~~~

The pool is a free bitmap with a lowest-free picker and a retired bitmap. In
use per layer are at most nine pages during a frame (seven closed, ping, pong)
and eight between frames, 36 and 32 in all, which leaves four spares. After
reset every page is free and none is retired. Every page is always in exactly
one of free, in use, or retired.

Errors and bypass
-----------------

.. list-table::
   :header-rows: 1

   * - Event
     - Action
   * - correctable KV or weight word
     - corrected data is used, the error is counted and logged, the word is
       written back
   * - uncorrectable KV word
     - the (head, slot) is masked for the rest of the frame, the page is
       retired and remapped at frame end, and the slot leaves the window
   * - uncorrectable weight word in a frame
     - abort, fallback mask, bypass, weights invalid
   * - uncorrectable weight word found by the scrubber or a write-back
       re-read
     - bypass from the next frame, weights invalid
   * - CRC mismatch or AXI read error on load
     - load fails, weights stay invalid, bypass
   * - deadline expiry
     - abort, fallback mask, bypass
   * - sequence gap, flush, backward step, malformed frame
     - handled as in the frame flow, counted and logged

KV words
~~~~~~~~

- Correctable words in closed pages are queued (page and line) in an
  eight-entry write-back queue and rewritten after the frame ends and before
  the next begins, by re-reading and correcting the line. A full queue drops
  the write-back and counts it. A correctable error in the ping is repaired by
  the copy into the pong.
- A write-back to a bad page is skipped, because the RAM has no write mask and
  rewriting the line would give an uncorrectable word valid check bits. A
  write-back re-read that finds an uncorrectable word in a valid slot leaves
  the line alone and marks the page bad.
- A bad page never returns to the pool. At frame end its good slots survive. On
  a commit, the pong already holds the corrected copies of the ping without the
  failed slots. A closed bad page, or the ping after a skip, is copied after the
  frame into the lowest free page (every line re-decoded), the table points at
  the copy, and every slot with an uncorrectable word loses its valid bit. With
  no free page the bad page is dropped and its slots leave the window.
- An uncorrectable word therefore costs its slot for the rest of the window,
  and four spares keep the full window after up to four retirements.

Weight words
~~~~~~~~~~~~

- A corrected weight word is used corrected, counted, and its line is queued
  for write-back in a four-entry queue. A write-back that finds the queue full
  is dropped and counted. The scrubber corrects that line when it next reaches
  it, and until then every frame that reads the line corrects it again.
- An uncorrectable weight word clears WEIGHTS_VALID wherever it is found: by
  the weight stream during a frame, by a scrubber read, or by a write-back
  re-read. The scrubber walks only while the weights are valid, so it stops
  there.
- The word is reported once: one W_UE or W_SCRUB_UE count, one log record and
  one ERROR interrupt. No uncorrectable weight word is reported while the
  weights are invalid. A frame that streams an uncorrectable word is still
  aborted, even when the word was already reported.
- Only a load whose CRC matches sets WEIGHTS_VALID again, and the scrubber then
  starts its next pass at line 0 while SCRUB_EN is set.

Bypass
~~~~~~

- Bypass is entered by reset (the weights are invalid), a load start, a failed
  load, a deadline expiry, and an uncorrectable weight word in a frame or found
  by the scrubber. It is left only when a load completes with a matching CRC
  and no read error. A load request waits for the frame in flight. A load start
  stops the scrubber, empties the weight write-back queue and drops a pending
  scrubber bypass request.
- In bypass every band's code rises by one a frame (0.753 dB) from the last
  mask until it reaches 0, which takes at most 8 frames because of the floor.
  Reset sets the last mask to unity.
- After bypass, on the k-th network frame, each band's output is its previous
  output clamped to within 8 - k codes of the network's code. The fade-in
  therefore always ends by the eighth network frame.

Watchdog and abort
~~~~~~~~~~~~~~~~~~

- The watchdog counts from dispatch against the DEADLINE register, sampled at
  dispatch. Its reset value of 17,000 cycles keeps an expired frame's mask
  within the 18,000-cycle latency target, and is about 5,500 cycles above the
  longest network frame.
- The sequencer hands the mask slot to the output and commits the KV cache in
  one cycle, and the watchdog stops in that cycle. If it expires in that same
  cycle, the commit wins.
- On an earlier expiry every unit drops its work in flight and returns to idle
  within a fixed bound, the KV cache first finishes a transaction it has
  started, the sequencer issues exactly one skip, and the fallback mask is
  written into the frame's reserved slot. No second begin is issued.
- If the abort comes before the cache has taken the frame's begin (it may
  still be busy with the previous frame's write-backs), the sequencer issues
  that begin after the drain and then the skip. Every dispatched frame thus
  ages the pages and applies its flush.
- A load start drops every scrubber bypass request that is pending or reaches
  the sequencer in the cycle of the load start or later, and discards a
  scrubber read whose result has not arrived. The load replaces the line and
  ends the bypass anyway.

Abort drain
~~~~~~~~~~~

The abort pulse reaches the MAC, softmax, post, the weight store and the KV
cache in the same cycle. Each unit then reports idle within the bound below,
counted in cycles after the pulse. No unit waits for another one to drain, so
the sequencer waits for the longest bound rather than for the sum. Ingress and
the register block take no abort, and the drain does not wait for them.

.. list-table::
   :header-rows: 1
   :widths: 14 38 10 38

   * - Unit
     - Work in flight at an abort
     - Bound
     - Reason
   * - ``lntl_mac``
     - a command, the dot-product stages, the output converter, two result
       queues of 16
     - 1
     - The abort clears every stage valid, both queues and the credits,
       whatever the number of stages.
   * - ``lntl_smax``
     - a block of up to 17 scores in the ring of 34, the block records, the
       value stages and sums, the normalizer, the output queue of 4
     - 1
     - The abort clears all of them, whatever the length of the block.
   * - ``lntl_post``
     - two operand commands, four result destinations, the x pipeline and the
       norm, the own key and value, the completion flags
     - 1
     - The abort clears all of them. The mask slots are not part of idle.
   * - ``lntl_wmem``
     - two weight commands, two line reads, three prefetched lines
     - 1
     - The abort clears the stream. Write-backs and the scrubber are not part
       of idle and use only free bank cycles.
   * - ``lntl_kvpage``
     - a pass, a begin, or the frame-end work of the previous frame
     - 2,354
     - A pass stops in the next cycle. A begin ends within 46 cycles of its
       handshake. The frame-end work ends within 10 + 5 Q + 72 B cycles of the
       commit or skip handshake.

The KV cache bound rests on these limits:

- Q is the number of queued write-backs at the commit or skip, at most the
  queue depth of eight. A write-back takes a pop, up to two cycles until its
  store's read phase and two cycles of read and decode.
- B is the number of bad pages retired at that frame end, those that a
  write-back re-read finds included. A page turns bad only when a pass or a
  write-back re-read of the frame reads an uncorrectable word in it, and a
  frame reads at most the seven closed pages and the ping of each layer, so B
  is at most 32. A retirement with a copy takes 72 cycles (the two-cycle
  lookup and 64 line copies, K and V in turn, with the pipeline drain). A page
  dropped for want of a free page takes less.
- The cache takes no command during the drain, so the work it finishes was
  started before the abort and only one of the three can be in progress. The
  bound is the largest, 10 + 5 x 8 + 72 x 32 = 2,354 cycles.
- The frame-end bound is proved at one layer and four pages
  (``make formal-kvpage-drain``) and asserted at every frame end in
  simulation. The limit of 32 bad pages is asserted in simulation only.

Nothing outside the units can hold the drain:

- The frame's mask slot is reserved at dispatch, and post takes the fallback
  mask command in the cycle it is offered. No idle depends on
  ``m_axis_mask_tready``, so a stalled mask output never holds an abort. It
  only holds the dispatch of the next frame.
- An abort comes only in a network frame, and a weight load keeps the engine
  in bypass from its start to its end. An abort therefore never meets a load,
  and the drain never waits for AXI read data.
- The KV event queue and the error log drop records rather than stall, so
  APB accesses and the interrupt cannot hold the frame-end work.

After the drain the sequencer issues the begin if the cache had not taken it,
the fallback mask, and the skip together with the handoff. That takes at most
47 cycles (a begin of at most 46 cycles and the handoff), and 4 cycles when
the begin was taken. The abort pulse comes in cycle DEADLINE + 1 after
dispatch, so an expired frame is handed over at most DEADLINE + 2,402 cycles
after dispatch, and its four mask beats follow when the output is ready.

An expiry from cycle 2,401 on meets no begin and no frame-end work, because
the previous frame's work and the begin end within 2,400 cycles of dispatch.
The frame is then handed over 5 cycles after the pulse.

``make test-top-test_top_abort`` aims aborts at each kind of work and measures
them with a probe on the sequencer and post. Drain, fallback mask and handoff
are counted in cycles after the abort pulse, and the last column is LAT_LAST.
Every mask matched the model and came in order.

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 12 12 12

   * - Abort during
     - DEADLINE
     - Drain
     - Fallback mask
     - Handoff
     - Dispatch to handoff
   * - eight queued closed-page write-backs
     - 20
     - 18
     - 20
     - 32
     - 53
   * - copies of eight retired pages
     - 200
     - 351
     - 353
     - 365
     - 566
   * - eight write-backs and sixteen copies, all ahead of the begin
     - 2
     - 1,125
     - 1,127
     - 1,143
     - 1,146
   * - the last layer's pass, mask output stalled
     - 8,026
     - 1
     - 2
     - 5
     - 8,032
   * - layer 1's W1, a corrected word in every line
     - 3,895
     - 1
     - 2
     - 5
     - 3,901

The longest drain reached is 1,125 cycles, within the 1,202 that the
frame-end bound gives for eight write-backs and sixteen bad pages. Sixteen
copies is about the most the pool allows at the top level (five closed pages
per layer leave sixteen free pages after the commit), so the 32 bad pages of
the bound were not reached in one frame end.

The worst frame time of an expired frame is DEADLINE + 2,402 cycles from
dispatch by the bounds. Measured, an expiry late in the frame was handed over
DEADLINE + 6 cycles after dispatch, and in the last row the last mask beat
left DEADLINE + 12 cycles after the frame's last input beat. With the reset
value of DEADLINE (17,000), which lies beyond 2,400 cycles, an expired frame's
last mask beat therefore leaves about 17,012 cycles after its last input beat
when the engine was idle at its arrival, inside the 18,000-cycle target.
Network frames end within 11,482 cycles (``make test-top-test_top``), so the
watchdog does not expire in normal operation.

Reset
-----

While ``rst_ni`` is low no port accepts a transfer: s_axis TREADY, m_axis
TVALID, ARVALID, RREADY and PREADY are low. Reset clears all control state
(page tables, pool, counters, log, bypass state) and leaves RAM contents alone.
After reset the pool holds all 40 pages, the weights are invalid, and the
engine is in bypass with unity masks. The AXI interconnect is reset with the
block. Out of reset the loader holds RREADY high while no load is active and
drops stray R beats, counting them.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Item
     - Cycles
   * - embed W_in (64 rows of 4 beats)
     - 256
   * - per layer: Q, K, V
     - 768
   * - per layer: attention, 4 heads of 129 score cycles plus the value tail
     - about 560
   * - per layer: Wo
     - 256
   * - per layer: W1 then W2
     - 1,024
   * - per layer: two norms, two residual adds, dependency bubbles
     - about 130
   * - head, mask and four output beats
     - about 290
   * - last input beat to last mask beat
     - about 11,500 (target at most 18,000)

- The MAC is busy 10,752 cycles a frame with a full window, about 93% of the
  projection and attention phases (target at least 80%).
- Storage is 56 macros (28 pairs of fakeram7_256x256 and fakeram7_256x32): 18
  weight banks and 5 K and 5 V banks.
- At 1,876 ps a pipeline stage holds at most one 32-bit carry-propagate add.
  The LNS8 output converter takes three stages, ECC decode one stage after
  the macro register, and the 64-bit CRC-32 one stage.
