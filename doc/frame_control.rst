Frame control
=============

``lntl_seq`` runs one frame at a time. It takes a frame from ingress, walks a
constant microprogram that issues every network step as a command to the
weight store, the MAC, post and the KV cache, and ends the frame by handing
the mask slot to the output. ``lntl_post`` holds the activation vectors, does
the element-wise work and owns the two mask slots and the output stream.

Microprogram
------------

The program is a table of 49 steps in ``lntl_seq_prog``. Each step issues one
command on one channel and may wait for one vector of the current frame. A
step fires when its vector is complete and its channel accepts, and the next
step is fetched from the table in the same cycle, so the sequencer issues up
to one command a cycle. Steps 7 to 40 are the layer body, which runs four
times while a layer register adds ``LayerLines`` to the weight line base.

We keep a ready flag per vector (x, h, q, k, v, o, u, z, the own key and
value, the mask). The step that will rewrite a vector clears its flag when it
is issued, and post sets the flag with a one-cycle completion pulse. Only the
steps that read a vector wait for it, so a weight command and its MAC
command are issued while the previous operation still runs, and the weight
store can prefetch.

.. list-table::
   :header-rows: 1
   :widths: 18 46 18 18

   * - Steps
     - Operation
     - Waits for
     - Budget (cycles)
   * - 0
     - KV begin (every frame)
     - nothing
     - in the shadow of the embedding
   * - 3 to 6
     - embed: W_in to the MAC, x set, f streamed 64 times
     - nothing
     - 256
   * - 7, 8
     - g1 to post, RMSNorm of x into h
     - x
     - about 20
   * - 9 to 20
     - Q, K and V back to back, h streamed three times
     - h
     - 768
   * - 21, 22
     - own k and v to the KV cache, then the layer's pass
     - k and v, then the transfer
     - bubble of the MAC tail
   * - 23 to 26
     - four score commands, one per head
     - q
     - about 560 with the value tail
   * - 27 to 30
     - Wo to the MAC, x add, o streamed 64 times
     - o
     - 256
   * - 31, 32
     - g2 to post, RMSNorm into h
     - x
     - about 20
   * - 33 to 40
     - W1 into u with ReLU, then W2 and x add
     - h, then u
     - 1,024
   * - 41 to 46
     - gf, RMSNorm, W_out into z
     - x, then h
     - about 280
   * - 47, 48
     - mask, then commit and handoff in one cycle
     - z, then the mask
     - 2
   * - 1, 2
     - fallback mask, then skip and handoff
     - the mask
     - a few cycles after the begin

A fallback frame runs steps 0, 1 and 2. An aborted frame resumes at step 1,
or at step 0 if the KV cache had not taken its begin.

Dispatch
--------

The sequencer accepts a frame only when it is idle, post has a free mask slot
and no load request is pending. The frame handshake reserves the slot and
passes the sequence number to post, which also captures the features in that
cycle. A frame runs the network only if the engine is out of bypass, no
scrubber bypass is pending and the weights are valid. Otherwise it is a
fallback frame. DEADLINE is sampled in the same cycle.

Post
----

- The operand stream plays a vector row after row, 4 slices a row for f, h
  and o and 8 for u, with ``last`` on each row's final slice and ``fin`` on
  the command's final slice. Two operand commands can be queued.
- Results are routed in order through a queue of four destinations. x is set
  or added with 32-bit saturation. q, k and v take the MAC's code, u the code
  of a positive sum and zero otherwise, and z goes to the mask unit, which
  keeps only its sigmoid code (-8 to 0).
- Each new x element passes a four-stage pipeline (absolute value, leading
  one, rounding, running maximum) so that its wide exponent and the maximum
  are ready when the command ends. RMSNorm then sums the doubled-exponent
  squares 16 elements a cycle through a four-level adder tree, converts the
  sum, and writes h 16 elements a cycle, about 20 cycles in all. No stage
  holds more than one 32-bit carry-propagate add.
- The gain buffer takes the 4 slices of a gain vector whenever it is empty,
  so the weight store never waits for the norm.
- After the four heads of a layer have arrived from smax, o is complete.
  k and v go to the KV cache in one transfer when the sequencer asks.

Mask slots and output
~~~~~~~~~~~~~~~~~~~~~

Post has two mask slots, used in order. A slot is free, reserved or full. The
mask command writes the reserved slot, and the handoff makes it full and
copies its codes into the last-output register. The output sends a full slot
as four beats, bands 16b to 16b + 15 in beat b, with TLAST on beat 3 and
TUSER = {fallback, seq}, and frees it after the fourth beat. A beat is held
for any length of backpressure, and a frame can be dispatched and finished
while the previous mask still waits at the port. TVALID is gated by
``rst_ni``.

The mask slots are left out of post's idle, and the mask command is taken in
the cycle it is offered. An abort, its drain and the fallback mask therefore
go ahead while the output is stalled.

Watchdog and abort
------------------

A counter runs from dispatch, and LAT_LAST is its value in the handoff cycle.
In a network frame the watchdog expires when the count reaches the sampled
DEADLINE. A fallback frame has no network work to cut and never expires. A
handoff in the expiry cycle completes the frame normally, because the
commit, the handoff and the stop of the watchdog happen in one cycle.

Note that the frame length is not fixed to the cycle. A layer's KV pass can
take a cycle more or less depending on the pages in use, and the length of the
same frame from the same state depends on the parity of the cycle of its last
input beat, counted from reset. The two differ by one cycle, which is why the
deadline boundary test repeats one frame from reset. A DEADLINE equal to one
frame's LAT_LAST therefore does not decide the outcome of the next frame.

An expiry, or an uncorrectable word in the weight stream during a network
frame, starts an abort:

#. The sequencer pulses abort to the MAC, smax, the KV cache, the weight
   store and post for one cycle and enters bypass. A command it offers is
   withdrawn in the next cycle, so every receiver sees the abort first. The
   KV command is the exception and is withdrawn in the abort cycle, because
   the KV cache does not gate its ready with the abort. A deadline expiry
   leaves an EvDeadline record whose WHERE field is the step in progress.
#. It waits until every unit reports idle and the KV cache is not busy. The
   KV cache finishes a transaction it has started, the other units drop their
   work at once, so the wait is bounded by the longest KV transaction. The
   bounds are in the abort drain table of :doc:`specification`. The units
   drain side by side, so ``lntl_seq_chk`` fails a wait longer than the
   largest of them, and a handoff later than that plus the fallback path.
#. It issues the fallback mask, then a skip together with the handoff. When
   the expiry came before the KV cache accepted the begin, the begin is
   issued first, so that every dispatched frame ages the pages and applies
   its flush. No frame has a second begin.

Bypass and fade-in
------------------

Bypass is set by reset, a load start, a failed load and an abort. An
uncorrectable word reported by the scrubber, or by the weight stream outside
a network frame, sets a pending request that enters bypass at the next
dispatch. The same word clears ``weights_valid`` in the weight store, so no
network frame is dispatched until a good load in any case. A word reported
while a load runs comes from the image being replaced and is dropped. A load
that completes with ``load_ok`` clears bypass. A load request waits until no
frame is in flight, and a request while a load is pending or running is
ignored. The load start clears a pending scrubber bypass, and it takes
precedence over a request that arrives in its own cycle.

Codes are per band, -8 to 0. A fallback frame outputs ``bypass_step`` of the
last output code. The sequencer counts network frames since the engine last
was in bypass (saturating at 8) and passes the count k with each network mask
command. Post then clamps every band to within 8 - k codes of the network
code, starting from the last output. From k = 8 on the network code passes
unchanged. The counter is cleared in every cycle the engine is in bypass, so
the first network frame after a reload has k = 1. The sequencer sets k at
dispatch and holds it through the frame, and post registers the reach 8 - k
a cycle before the mask command, so k must not change in the command cycle.
The post checker asserts this.

Performance counters
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Register field
     - Counts
   * - ``lat_last``, ``lat_worst``
     - cycles from dispatch to the handoff, every frame
   * - ``mac_busy_cycles``
     - cycles with ``mac_active_i``, counted one cycle late from a registered
       copy of the busy bit
   * - ``phase_cycles``
     - cycles of a network frame from dispatch until z is complete
   * - ``frames``
     - handoffs

The 32-bit counters wrap. Lane utilization is ``mac_busy_cycles`` over
``phase_cycles``.

The main top-level test (``make test-top-test_top``, test ``main``) measures both
targets over 300 frames. Over its frames with a full window it gave:

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
   * - last input beat to last mask beat
     - at most 18,000 cycles
     - 11,482 cycles (worst)
   * - lane utilization over the projection and attention phases
     - at least 80%
     - 93.8% (lowest)

Checkers
--------

``lntl_seq_chk`` and ``lntl_post_chk`` are bound into the two units. They
check that every command is held until it is accepted or the abort withdraws
it, that a frame is dispatched only with a free slot and none in flight, that
every frame has exactly one KV begin and one commit or skip, that no commit follows an abort, that the commit
and the handoff share a cycle, that at most two slots are in use, and that
masks leave in the order of their reservations with TLAST on the fourth
beat. After an abort they check the drain bounds of the specification: post
idle in the next cycle with the frame's slot still reserved, every unit idle
within the largest unit bound, and the handoff within that bound plus the
fallback path.
