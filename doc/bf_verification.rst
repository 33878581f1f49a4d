Lintel-BF verification
======================

The binaural beamformer is checked against one tick-level model of one ear
(``dv/model/bf_model.py``), which is bit-exact to the rules module
(``dv/model/bf_rules.py``) and was written from the specification. Two copies of the model joined by the link model (``dv/model/bf_link.py``)
stand for the two ears, and a float64 model of the signal path
(``dv/model/bf_float_model.py``) serves the noise-reduction targets in the
two-ear scene (``dv/tests/cases/bf_scene.py``). Murphi models of the settings
agreement and of the jitter buffer were written and run before their RTL. One
of them does not yet meet its time limit (see the protocol models).

Every cocotb test starts the design from random initial state, holds reset for
a random number of cycles, runs on a fixed seed with a cycle watchdog, and
compiles the bound checkers of ``dv/checkers/lntl_bf_*_chk.sv``. Tests that
fail today stay in the suite and are listed in ``dv/known_issues.txt``.

Rules module and fixed-point model
----------------------------------

The rules module holds every number format, rounding and bit-level rule of the
specification as plain functions on Python integers: the fixed beam and its
40-bit sum, the resampler table and its phase selection, the blocking
difference, the reciprocal table, the step and the tap update with its leak,
the filter coefficient and output, the mix and the crossfade, the time base
fraction, the measurement, the loop update, the read position, the expected
frame of the restart check, the nearest frame of a payload, the epoch order,
the CRC and the packet layout. The generator ``dv/model/bf_gen_tables.py``
writes the resampler table ``rtl/lntl_bf_rs_pkg.sv`` from it, and
``test_bf_rules.test_generated_package_is_current`` fails when the committed
package differs from a fresh run.

The model is one ``BfModel`` object per ear, fed with the port events of that
ear in cycle order: the microphone transfer, the last word of an RX packet,
the TX offer, the first and last TX handshakes and each APB completion. It
imports only the rules module and the register map. A pass is atomic at its
microphone transfer. Packets whose last word was taken before that cycle are
processed in the pass, and a last word in that cycle or later waits for the
next tick. Timestamps come from the cycle numbers passed in, so the model
forms the local time of every handshake as the block does.

The model is bit-exact, and the scoreboard compares exactly, for:

- every output sample, in order,
- every word of every TX packet, including PREV_TX_TIME and ECHO_RX_TIME,
- PSLVERR of every APB access,
- every register read that falls between passes, which includes STATUS (less
  BUSY), the agreement registers, theta, epsilon, LATENCY, IRQ_STATUS and
  every counter.

The model is not cycle-exact inside a pass. The block spreads a pass over up
to 256 cycles and changes its counters, STATUS, IRQ_STATUS, theta and the
agreement registers at cycles of its own, which the interface notes leave
free. The model changes them all at the transfer. The cases that follow from
this are handled as below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Handling
   * - a read of a register that a pass changes, while a pass may run
     - accepted at the model's value before or after the tick, and a counter
       anywhere between the two
   * - STATUS.BUSY
     - masked in every compare, and checked only as clear between passes
   * - ``irq_o``
     - compared with the model at the quiet points where the tests read the
       state back
   * - writes of LINK_EN, LOOP_GAINS, TOLERANCE, ACQ_COUNT, LINK_TIMEOUT, LEAD
       or DELTA during a pass
     - not cycle-exact in the model, so the tests write them before the
       microphone stream starts, and clear LINK_EN only with no stream
       running
   * - a write of 1 to IRQ_STATUS that meets an event inside a pass
     - not cycle-exact in the model. Only ``proposal_apply`` clears an
       interrupt, after the apply that set it, and no test aims a clear at an
       event.
   * - a timestamp within two cycles of a TICK_RECIP write
     - the RTL feeds its multiply two cycles ahead with the value of that
       time, while the model takes the value at the handshake. The tests set
       TICK_RECIP before the link is enabled.
   * - a TX packet queued while another waits under a TX stall
     - whether it replaces the waiting one depends on the cycle the pass
       queues it. The model flags an offer inside that window
       (``tx_ambiguous``), and the scoreboard fails the test when it is set.

``dv/model/tests/test_bf_rules.py`` works the rules out by hand and against
independent forms: rounding and saturation at their edges, the beam sum
against float and its worst case of 37 bits, the resampler table against a
NumPy prototype, its symmetry and phase sums, the step against the exact
quotient, the theta measurement from constructed timestamps at the wrap, the
loop clamps, the read position's step of 0 to 2 ticks, the restart span, the
CRC against zlib and the total epoch order at half the space.
``dv/model/tests/test_bf_model.py`` runs one or two models with a small cycle
scheduler of its own (fixed latency per direction, drops, duplicates and TX
stalls). It checks the resampler output of every valid tick against the rules
module over the remote beam that the other model produced, and the update,
filter and step of 3,000 ticks against a plain-Python replay written
separately in the test. The other cases cover the agreement rules, the restart
rules, the classification counters and the jitter-buffer window. The three
files hold 117 cases, and all of them passed when we ran pytest on them.

Float64 model and the two-ear scene
-----------------------------------

The scene follows the specification's section on the two-ear scene. The
choices it leaves open were made as follows.

- Plane waves at 343 m/s, with the front and rear microphones 5 mm ahead of
  and behind each ear's centre. The talker straight ahead reaches the rear
  microphone 0.4665 ticks after the front one.
- The talker is speech-shaped Gaussian noise (a first-order rise to 100 Hz,
  flat to 500 Hz, 9 dB per octave down above) at -30 dBFS at every microphone.
- The noise is white Gaussian noise from 90 degrees left at -30 dBFS at both
  left microphones. The right ear gets it 6 dB down and 8.3965 ticks later, at
  both of its microphones together. There is no head shadow beyond the 6 dB.
- Every source is one 4 s period of band-limited noise, with zero at DC and
  Nyquist, and every delay is an FFT phase shift over that period. The
  fractional delays are therefore exact for the periodic signal.
- The microphone samples are the sum, rounded half up to Q1.15, from the seed
  0x5CE7E0B1. The talker and noise components stay in float for the shadow
  filters.

Both ears use one fixed beam, a delay-and-subtract cardioid with an
equalizer, from one least-squares fit over 50 Hz to 7.6 kHz. A source straight
ahead must give a first-order high-pass at 1 kHz delayed by 7 ticks, and a
source straight behind must give nothing, with equal weight. The plain
cardioid's response rises by 6 dB per octave over the whole band, which would
put the talker's power in the top octave, where the resampler's cutoff at 0.9
times Nyquist removes it from the remote beam. The scene was not run with the
plain cardioid, so this is the reason for the choice and not a measurement.
The coefficients as built, in Q2.14, are below.

.. list-table::
   :header-rows: 1

   * - k
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
     - 14
     - 15
   * - h_f
     - -162
     - -168
     - -196
     - -238
     - -232
     - -331
     - -169
     - 14028
     - 9470
     - 6239
     - 4051
     - 2579
     - 1563
     - 875
     - 405
     - 49
   * - h_r
     - 382
     - -139
     - 614
     - -322
     - 1025
     - -880
     - 2471
     - -7962
     - -13736
     - -6333
     - -5767
     - -2592
     - -2417
     - -807
     - -850
     - 6

Their response in dB, from ``python3 dv/tests/cases/bf_scene.py``:

.. list-table::
   :header-rows: 1

   * - Source
     - 125 Hz
     - 250 Hz
     - 500 Hz
     - 1 kHz
     - 2 kHz
     - 4 kHz
     - 7 kHz
   * - ahead
     - -19.0
     - -13.3
     - -7.7
     - -2.9
     - -1.0
     - -0.4
     - 0.3
   * - 90 degrees
     - -24.1
     - -18.9
     - -13.5
     - -9.0
     - -6.8
     - -5.7
     - -3.8
   * - behind
     - -31.5
     - -32.9
     - -39.6
     - -37.7
     - -37.2
     - -35.1
     - -26.3

The float64 model is the signal path of one ear with ideal alignment. The
remote beam arrives delayed by exactly D, with no resampler and no
quantization. It uses the fixed-point order of the pass (the update with the
previous tick's step, then the filter, then the new step from z and P_b over
64 ticks), adapts on the sum of the components, and passes the talker and the
noise through the same time-varying filter. In the accuracy run it takes v as
valid from the tick where the fixed-point v first became valid, and binaural
mode from the tick where the fixed-point mode did. It has no crossfade and no
link, so it is compared only over the last second.

Link model
----------

``dv/model/bf_link.py`` is one direction of the ear-to-ear link. It only
schedules packets and knows nothing of the block. A packet sent at t is due
at t plus the latency plus a jitter drawn uniformly within the stated bound,
never before t. Times are in the caller's unit, cycles in cocotb and ticks or
cycles at model level. Scripted faults (drop, fade over a run of frames,
duplicate after a chosen delay, corruption of a random or chosen bit, reorder
behind the next packet, extra delay, stall windows) and random faults by
probability can be combined. Each packet takes the same eight random draws
whatever faults are set, so a run with a scripted fault keeps the timing of
every other packet of the same run without it. A corrupted packet always
fails the CRC, because one to four distinct bits are flipped.
``dv/model/tests/test_bf_link.py`` covers determinism from the seed, the
latency and jitter bounds, each fault kind and the CRC of corrupted packets.

Testbench
---------

``dv/lib/bf_env.py`` drives the flat ports of one or two instances. The
microphone source runs back to back, at random, in bursts or paced at a fixed
period, the output and TX sinks stall at random with a bounded run, the RX
source can put gaps between words, and the APB driver has random idle cycles.
One coroutine samples every port at each edge, then lets the scripted peer or
the link model move packets, then sets up the drivers for the next cycle. It
skips edges at which nothing can happen and wakes on any TVALID, PSEL or
reset. The monitor itself checks that TDATA and TLAST stay stable and TVALID
stays high until each transfer, that no transfer happens in reset, that the
ports stay quiet through reset and the clear walk, that the walk lasts 256
cycles, and that both TREADY rise together after it.

The top-level tests run a tick every 260 cycles with a one-way latency of 12
ticks, not the 33,312 cycles of 16 kHz at 533 MHz, to keep their run time
short. They set LEAD to 3 for the same reason, which still covers a crossing
at their latencies (3 frames and D against two trips). The model-level
accuracy run uses the real tick period and the reset LEAD of 8.

Scripted peer
~~~~~~~~~~~~~

``dv/lib/bf_peer.py`` plays the other ear for tests of one instance. It
ticks on a clock of its own (a period in cycles with a rate offset in ppm)
and sends one packet per frame with timestamps from that clock. It takes the
block's packets in the order they reached it and, as a real ear does, echoes
the one that was newest before the newest. The remote beam is a
pseudo-random sample of the remote tick index, so a redundant copy always
equals its original. The test sets its FRESH flag, its active and pending
settings, frames it leaves out, and damage of its own (a bad CRC, a short or
long packet, a bad version, or a flipped bit). It can restart with a new
frame count. Packets from the peer pass through the link model with jitter,
while the block's packets reach the peer after a fixed latency. The peer's
packet encoder and decoder, and its CRC, are written separately from the
rules module.

Two-instance harness
~~~~~~~~~~~~~~~~~~~~

``dv/bf/lntl_bf_pair_tb.sv`` holds two instances of ``lntl_bf`` on one clock
with separate resets, and brings out both link ports. The harness sends each
TX packet into one direction of a link pair at the cycle of its first word
and offers it on the other instance's RX port when it is due. The right ear's
microphone stream is paced a chosen number of ppm slower than the left's.
Tests of one instance on this top hold the right instance in reset with its
inputs low.

Scoreboard
~~~~~~~~~~

``dv/lib/bf_scoreboard.py`` keeps one model per instance, started at the end
of each clear walk, and feeds it in cycle order. In one cycle the microphone
transfer goes first, then the end of an RX packet, then the TX offer and
words, then the APB completion. What each check compares:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Compared with
   * - output beats
     - the model's o[n], beat by beat, and one beat for every transfer at the
       end
   * - TX words
     - the model's packet at the offer, word by word, with TLAST on its last
       word
   * - APB
     - PSLVERR of every access, read data exactly between passes and within
       the before-and-after range during a pass
   * - state readback
     - STATUS, THETA_INT, THETA_FRAC, EPSILON, LATENCY, ACTIVE, EPOCHS,
       PENDING, PENDING_FRAME, PEER, IRQ_STATUS and every counter, read
       between passes at the end of every test, with ``irq_o``
   * - pass bound
     - at most 256 cycles from a transfer to the first TVALID of its output
       beat, over every beat that no older beat held back
   * - TX packets, independently
     - the peer's decoder on every packet sent (length, CRC, version,
       reserved bits zero, fields zero without their valid flag, one packet
       per frame in sequence, PREV_TX_TIME equal to the local time at the
       previous packet's first word, ECHO_RX_TIME equal to the local time at
       an arrival of that packet, and ECHO_SEQ older than a packet received
       before the first word)

The independent TX checks run in the tests of ``test_bf_top``. Everything
else runs in every top-level test.

Checkers
~~~~~~~~

Each unit has a bound checker, eleven in all. They assert the AXI-Stream
rules on the outputs, that no port accepts a transfer in reset or during the
clear walk, that the walk is 256 cycles and clears in order, one pass per
transfer and the pass bound of 256 cycles, the order of the pass steps (the
packets after the loop's step, the silence check after the packets, the
agreement after that, the resampler read after all of them, and the packet
queued at the end of a frame's last pass), the local time and its fraction in
every cycle, the output FIFO bounds and order, and host requests served only
between passes. The link units' checkers assert the link state machine's
transitions and what each entry clears, that a snap happens only in ACQUIRE,
the read position moving forward by at most two slots, the TX table stamp at
the first word, TLAST and the CRC word, the replacement of a waiting packet,
TREADY on RX falling only with both staging buffers full, one check event per
packet at its last word, and one commit per accepted packet inside a pass. The agreement checker asserts
that the active only moves forward, that FRESH only falls, and that every
change of the active is an apply with a cause. Some checkers keep a reference
copy (the jitter buffer's valid bits, the delay store's data and pointer,
the coefficients the lane reads). Each checker starts after the first reset
and checks only outside reset.
The simulator logs a failed assertion and carries on, so each top-level test
reads the log at its end and fails on any new checker message, or when the
log is missing. The lane and jitter-buffer benches bind their units' checkers
but do not read the log (see the known gaps).

Random initial state and watchdog
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The simulator starts every register and memory of the top at a random
two-state value drawn from the run's seed (``SIM_SEED``, 1 by default), and
cocotb seeds each test from its module, its name and ``COCOTB_RANDOM_SEED``.
The reset length is drawn from the test's seed. The BF cycle watchdog fails a
test that runs past its own cycle bound, or that makes no microphone progress
for 30,000 cycles while a stream still has samples to send. The unit benches
use a plain cycle bound of 200,000 (jitter buffer) or 400,000 (lane) cycles.

Test plan
---------

``test_bf_top`` runs on ``lntl_bf`` against the scripted peer.
``test_bf_pair``, ``test_bf_review`` and ``test_bf_corners`` run on the
two-instance top, and the one-ear tests of the last two use its left
instance against the scripted peer.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Test
     - What it covers
   * - ``test_bf_top.reset_and_registers``
     - reset value of every register against the model, unmapped reads, and
       every read-write register written with random values (PSTRB clear)
       and read back
   * - ``test_bf_top.pslverr_cases``
     - every refused access: unmapped addresses, writes to read-only
       registers, DELAY out of range and while LINK_EN is set, TICK_COUNT
       while LINK_EN is set, SIDE changed while LINK_EN is set, MODE 3 in
       SETTINGS, COEF_DATA outside the three ranges (with COEF_ADDR still
       moving on and wrapping), and a read of PROPOSE (zero, no PSLVERR)
   * - ``test_bf_top.local_stream``
     - the link off, with a random fixed beam, D = 64 and LEAD 0, bypass,
       local and binaural (falling back to local) with ETA mixes, each
       proposed once the one before has applied, the microphone stream at
       random, in bursts and back to back, the output stalled at random, and
       no packet sent
   * - ``test_bf_top.link_lock``
     - ACQUIRE, the snap and LOCKED against the scripted peer with jitter,
       TX and output stalls, every TX word and the loop readback
   * - ``test_bf_top.proposal_apply``
     - the host's proposal applied at its frame T and IRQ_STATUS.APPLIED
       cleared, then a peer proposal held and applied at the read position's
       frame
   * - ``test_bf_top.rx_classification``
     - duplicates, a reordered packet, a gap, a late packet past the window,
       a bad CRC, a short and a long packet, a bad version, a flipped bit,
       two lost in a row and a duplicate behind the read position, with gaps
       between RX words. The test fails if any class counter stays at zero.
   * - ``test_bf_top.loss``
     - binaural with adaptation and REDUNDANT set, one lost packet and then
       two in a row, refilled where the copy can and concealed where it
       cannot, against the model. The test fails if no copy refilled a slot.
       Loss without the copy is part of ``rx_classification``.
   * - ``test_bf_top.reset_mid_traffic``
     - a reset with ticks, packets and host accesses in flight, a STATUS
       read set up in the first cycle after reset and served within two
       cycles of the walk's end, then the link brought up again
   * - ``test_bf_top.walk_end`` (none, status, coef)
     - microphone pairs offered back to back from the release of reset. With
       no access the first transfer is taken in the first cycle after the
       walk. An access set up in reset waits over the walk, and a waiting
       COEF_DATA write goes ahead of the first tick.
   * - ``test_bf_top.delay_limits`` (64, 255)
     - D at both limits through the link and binaural output
   * - ``test_bf_top.tick_count_wrap``
     - TICK_COUNT written 400 ticks below 2^24, so the tick index and the
       sequence number wrap while the link runs
   * - ``test_bf_top.peer_epoch_conflict``
     - a newer peer active taken at once (LATE_APPLIES), then the same epoch
       with other settings from the non-fresh owner (EPOCH_CONFLICTS), with
       FRESH clear in STATUS and in every later TX packet
   * - ``test_bf_pair.lock_rate_offset`` (+250, -250 ppm)
     - both ears at the reset loop gains with jitter of +-1 tick, and theta
       and epsilon read back bit-exact. At +250 ppm ACQ_COUNT is 96 and
       LOCKED must come within 256 frames of the first packet. At -250 ppm
       ACQ_COUNT is 4 to keep the run short. The alignment error is logged
       but not held to its target (see the known gaps).
   * - ``test_bf_pair.sync_after_lock`` (-116 ppm and 2.36 ms, +245 ppm
       and 3.9 ms, -245 ppm and 0.6 ms, +30 ppm and 2.64 ms)
     - the loop gains, ACQ_COUNT, TOLERANCE and LINK_TIMEOUT at their reset
       values, with jitter of +-1 tick each way. Each ear must lock within
       256 frames of its first packet and then hold the alignment error to
       0.1 tick RMS and 0.5 tick peak over the 100 frames after LOCKED and
       over every LOCKED tick to the end of the run. Theta and epsilon are
       read back between passes every 10 frames. The right ear starts less
       than a tick after the left, drawn from the test's seed, except at
       +30 ppm, where it starts 2,770 cycles later so that the left ear's
       packets reach the right ear within the jitter of its frame-end pass.
   * - ``test_bf_pair.agreement_no_loss``
     - a proposal applied on both ears on the same audio frame T
   * - ``test_bf_pair.agreement_after_loss``
     - a proposal whose packets fade both ways, then both ears on the same
       active settings within 2 frames of the first packet through
   * - ``test_bf_pair.silence_reacquire``
     - both directions silent for longer than LINK_TIMEOUT, LOST once on
       each ear, then LOCKED again
   * - ``test_bf_pair.peer_reset``
     - the right ear reset while locked, one restart confirmed by the left
       ear, both locked again, the left output in order throughout
   * - ``test_bf_pair.duplicate_reorder_burst``
     - ten frames of duplicates and reordered packets both ways
   * - ``test_bf_pair.rx_back_to_back``
     - deliveries held and released together, so both staging buffers fill
       and RX TREADY falls. The test fails if it never does.
   * - ``test_bf_pair.tx_stall_frame_boundary``
     - the left TX port held in the middle of a packet across two frame
       boundaries, so that a waiting packet is replaced and the right ear
       sees the gap
   * - ``test_bf_review.b1_propose_after_peer_reset`` (propose first, packet
       first)
     - review row B1: a PROPOSE right after a reset of the right ear, before
       and after its first left packet, ends with both ears on the new
       settings under a new epoch
   * - ``test_bf_review.b2_loss_with_redundancy``
     - review row B2: the same run twice from reset, once with one packet
       dropped, with REDUNDANT set, fixed latency and equal tick periods. No
       output sample may differ.
   * - ``test_bf_review.b3_propose_refused``
     - review row B3: PROPOSE refused while a PROPOSE is held, while the own
       pending is held and while a peer pending is held, and accepted again
       after the apply
   * - ``test_bf_review.b3_crossing_proposals``
     - review row B3: both hosts propose in one frame with one counter, the
       left proposal wins on both ears on the same frame, and the right ear
       sets PROPOSAL_LOST
   * - ``test_bf_review.b4_fade_and_restart``
     - review row B4: a 20-frame fade while locked with LINK_TIMEOUT 32
       keeps LOCKED in every tick with no restart, then a real restart of the
       peer is confirmed
   * - ``test_bf_review.b5_duplicates_and_retries``
     - review row B5: a duplicate 16 ticks after its original, three in a
       row, and two packets delayed by 16 ticks, with the alignment error held
       to 0.1 tick RMS and 0.5 tick peak over every locked tick, at the reset
       ACQ_COUNT
   * - ``test_bf_review.murphi_reset_while_pending`` (propose first, packet
       first)
     - the first counterexample of the messages model, replayed: the right
       ear resets while the left holds its pending, and its PROPOSE is held
       until an echo of its new life, then issued above the left counter
   * - ``test_bf_review.murphi_second_propose_refused``
     - the second counterexample: a second PROPOSE while P1 is pending gets
       PSLVERR, and both ears apply P1 on frame T
   * - ``test_bf_review.murphi_fresh_overtaken``
     - the failure of the first fresh-flag restart rule, replayed: a fresh
       packet overtaken by a non-fresh one is not a restart candidate
   * - ``test_bf_corners.apply_frame_packet_lost``
     - the packet of the apply frame lost in one direction, both ears on the
       same active settings within 2 frames after a packet each way
   * - ``test_bf_corners.two_lost_with_redundancy``
     - two packets lost in a row with REDUNDANT: the first frame concealed,
       the second refilled, RX_LOST_FRAMES, RX_REFILLED and CONCEALED
   * - ``test_bf_corners.late_proposal_applied_on_arrival``
     - a peer pending whose apply frame has passed, applied in the pass that
       takes it
   * - ``test_bf_corners.outlier_run_of_four``
     - three outliers in a row keep LOCKED, the fourth makes LOST
   * - ``test_bf_corners.timeout_met_by_packet``
     - a packet complete one cycle before the transfer at the LINK_TIMEOUT
       expiry prevents LOST, one ending in the transfer's cycle does not
   * - ``test_bf_corners.link_off_with_waiting_packet``
     - LINK_EN cleared with one packet in progress and one waiting: both sent,
       the waiting one with PREV_VALID clear, none queued after
   * - ``test_bf_corners.peer_mode_three_taken_as_local``
     - MODE 3 in the peer's active and pending taken as local
   * - ``test_bf_corners.leak_and_cut_fade``
     - LEAK_SHIFT 3 in binaural mode with adaptation, and a crossfade cut
       short by a second apply
   * - ``test_bf_corners.irq_clear_meets_event``
     - a write of 1 to IRQ_STATUS.D_MISMATCH swept over the cycles around its
       event: the bit stays set when they meet
   * - ``test_bf_corners.write_meets_tick``
     - DELAY and DELTA writes completing in the cycle of a transfer, and a
       COEF_DATA write aimed at one
   * - ``test_bf_lane`` (eight tests)
     - the lane with the delay store, the histories and the coefficient
       store, each result formed again from the rules module: the fixed beam
       with random coefficients and at -2.0 and the Q2.14 maximum against
       full scale, every resampler phase and v past its limits, 64-tap update
       and filter with shifts of both signs and leaks, both Q2.30 limits and
       the Q2.16 rounding edge, a whole pass with invalid b entering and
       leaving, every coefficient address with errors and sign extension, and
       the delay store at D = 64, 255 and between across the pointer wrap
   * - ``test_bf_jbuf`` (four tests)
     - the jitter buffer against a slot model every cycle: random commits,
       frees, reads and clears from a random start, runs without clears that
       free every slot in turn, the window walking twice around the buffer
       and across the tick wrap, and a reset in mid-run
   * - ``test_bf_rules``, ``test_bf_model``, ``test_bf_link``
     - the rules, the model and the link model (see above)
   * - ``make bf-accuracy``
     - noise reduction, packet loss and synchronization at model level (see
       below)
   * - ``make bf-sync-sweep``
     - synchronization at model level over drawn cases (see below), outside
       CI
   * - ``make model``
     - the Murphi models (see below), outside CI

We ran the two unit benches and the four top-level modules once on the
gear-shift loop through their make targets (``make test-bf-unit-*``,
``make test-bf-top-*`` and ``make test-bf-pair-*``), with both seeds at 1,
and every case passed. The worst pass over all the modules was 155 cycles from a
transfer to its output beat, against the bound of 256. The logs held no
checker message.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Module
     - Cases passed
     - Figures logged
   * - ``test_bf_lane``
     - 8 of 8
     -
   * - ``test_bf_jbuf``
     - 4 of 4
     -
   * - ``test_bf_top``
     - 15 of 15
     - worst pass 153 cycles, LOCKED at tick 624 in ``link_lock``
   * - ``test_bf_pair``
     - 13 of 13
     - LOCKED 98.1 frames after the first packet at +250 ppm and ACQ_COUNT
       96. In ``sync_after_lock`` every ear locked 162.0 to 163.1 frames
       after its first packet, and the alignment error over the 100 frames
       after LOCKED was 0.049 to 0.055 tick RMS and 0.103 to 0.128 tick
       peak, at 91 to 108 CPU-seconds a draw. Both ears applied the
       proposal on frame 22. After the fade the right ear applied 246
       cycles after the first packet through. Both staging buffers were full
       with a word offered in 44 cycles. Worst pass 155 cycles.
   * - ``test_bf_review``
     - 11 of 11
     - B2 changed no sample of 1,250, with 2 refills and nothing concealed.
       B5 gave 0.015 tick RMS and 0.038 tick peak over 721 locked ticks,
       with 2 outliers.
   * - ``test_bf_corners``
     - 10 of 10
     -

The specification's corners below are reached by a test of the block, by the
model's own tests only, or not yet.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Corner
     - Where
   * - fixed-beam coefficient of -2.0 and the 37-bit worst case of the sum
     - lane bench, rules tests
   * - coefficient at the Q2.16 rounding edge, updates into both Q2.30 limits
     - lane bench
   * - D = 64 and D = 255
     - ``delay_limits``, lane bench
   * - tick index and sequence number wrap
     - ``tick_count_wrap``
   * - a transfer in the first cycle after the walk, an access waiting over
       it, a COEF_DATA write going ahead of the first tick
     - ``walk_end``, ``reset_mid_traffic``
   * - every refused access, and a read of PROPOSE
     - ``pslverr_cases``
   * - both staging buffers full
     - ``rx_back_to_back``
   * - a TX packet due while another waits
     - ``tx_stall_frame_boundary``
   * - restart candidates, a confirmed restart, a long fade, a fresh packet
       overtaken
     - ``b4_fade_and_restart``, ``peer_reset``, ``murphi_fresh_overtaken``
   * - PROPOSE held, refused and crossing, PROPOSAL_LOST
     - ``b1``, ``b3`` and ``murphi`` tests
   * - LINK_TIMEOUT ending a lock
     - ``silence_reacquire``
   * - equal epochs with other settings from a non-fresh peer after a late
       apply (LATE_APPLIES, EPOCH_CONFLICTS, FRESH in the next packets)
     - ``test_bf_top.peer_epoch_conflict``
   * - PROPOSE refused 2^13 counters ahead of the peer, a held PROPOSE
       issued after LINK_TIMEOUT
     - model tests only
   * - D_MISMATCH
     - ``test_bf_corners.irq_clear_meets_event``
   * - the delay store read after a TICK_COUNT write in mid-stream
     - model tests only. The top-level tests write TICK_COUNT before the
       first tick.
   * - the fourth outlier in a row making LOST, and three not
     - ``test_bf_corners.outlier_run_of_four``
   * - a register write completing in the cycle of a transfer (DELAY and
       DELTA), and a COEF_DATA write aimed at a transfer
     - ``test_bf_corners.write_meets_tick``. A TICK_COUNT write in that
       cycle is reached by the model's tests only.
   * - a packet whose last word arrives one cycle before, or in the cycle
       of, the transfer at the LINK_TIMEOUT expiry
     - ``test_bf_corners.timeout_met_by_packet``
   * - a COEF_DATA access waiting at the end of a pass with a transfer
       offered
     - only at the end of the clear walk (``walk_end``)
   * - a peer proposal, the release of a held PROPOSE and an apply point in
       one pass
     - not yet
   * - an interrupt event and a write of 1 to its bit in one cycle
     - ``test_bf_corners.irq_clear_meets_event``
   * - LINK_EN cleared with a TX packet waiting and one in progress
     - ``test_bf_corners.link_off_with_waiting_packet``
   * - MODE 3 in a peer packet's settings
     - ``test_bf_corners.peer_mode_three_taken_as_local``
   * - a packet lost on the frame of an apply, two packets lost in a row
       with REDUNDANT, a proposal arriving after its apply frame
     - ``test_bf_corners.apply_frame_packet_lost``,
       ``two_lost_with_redundancy``, ``late_proposal_applied_on_arrival``
   * - epoch counter wrap
     - messages model only
   * - LEAK_SHIFT in the running block, and a crossfade cut short
     - ``test_bf_corners.leak_and_cut_fade``, and the lane bench for the
       leak
   * - c saturated at 65,535
     - a cover point in the stream unit's checker only, and coverage is not
       measured yet

Protocol models
---------------

Three Murphi models back the agreement rules and the pass schedule. Each is
checked with rumur by ``make model``, which runs ``dv/murphi/run_models.sh``.
A model too large for five minutes of CPU time on one core is split into
runs, each a configuration of its own (the ``RUN`` constant, which the script
sets), and every run must finish within that limit. The limit is on CPU time
because the machine that runs the models is shared, and a wall-clock limit
there measures the load. A run that reaches the limit, stops with a verifier
error or prints no completion report fails ``make model``. The script starts
as many runs at once as it has cores (``MODEL_JOBS`` sets another number),
and every run is single-threaded, so its CPU time is that of one core.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Model
     - Checks
   * - ``bf_messages.m``
     - the settings agreement of two sides over a lossy link, frame by frame
   * - ``bf_pipeline.m``
     - the pass schedule of one instance, cycle by cycle: the sequencer's
       handshakes, the staging buffers, the slot frees and the commit, the
       apply point and the PROPOSE wait
   * - ``bf_agree_cycle.m``
     - the single-cycle update of the agreement registers against the order
       apply, adoption, PROPOSE, on every input at its size

Messages model
~~~~~~~~~~~~~~

Every run uses the sizes below. The epoch counter has 3 bits, so a gap of two
counters is a quarter of the space, as 2^13 is of the 15-bit counter.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Quantity
     - Model
   * - epoch
     - 4 bits, a 3-bit counter and the side bit
   * - running-ahead limit
     - 2 counters (a quarter)
   * - sequence numbers and apply frames
     - 3 bits
   * - settings word
     - 1 bit
   * - LEAD
     - 5 frames
   * - packets in flight
     - 1 each way, delivered in the order sent or lost
   * - PROPOSE writes
     - at most 1 per side in a trace
   * - resets
     - at most 1 in a trace, of the side the run names, with the frame
       count lined up or moved by half the sequence space

The echo fields are modelled by two flags of each side. The first is set
when the newest packet the side has taken is one that the peer's TX table
still holds, and the second when the packet that was newest before it was
one too. When a side takes a packet that is newer than every packet before
it, the second flag takes the value of the first, and the first is then set
if the peer's TX table holds the packet. Every packet carries the second
flag of its sender, and a packet with the flag set confirms its receiver.
The reset or LOST of a side clears its own flags. It also clears the
peer's flags and the flag of every packet in flight to the side, because
the side's TX table is cleared, and a packet that the side sent before its
LOST is no longer held in that table. A side is therefore confirmed only by
a packet that the peer sent after taking two newer packets of the side's
current life.

Each run forgets values that nothing reads any more, so that states which
differ only in them are merged. Once a side has made its last PROPOSE
write and holds no PROPOSE, its confirmation and peer counter are never
read, and while a side is confirmed, the flags that could confirm it are
never read. A side stays
confirmed until its own reset, which clears those flags. The forgetting
leaves out no trace. It relies on a PROPOSE being held only while its side
is unconfirmed, and every run checks that as an invariant. Without the
forgetting, RUN 11 explores 4.2 million states instead of 1.9 million, and
the largest runs reach the limit.

What every run leaves out:

- Reordering and duplication, because one packet in flight each way allows
  neither. The fresh-flag restart test of a reordered packet is therefore
  not exercised.
- A second PROPOSE of the same host, so a run never proposes again after
  its own proposal was applied. The case of a PROPOSE while a pending is
  held is left to the replay test below.
- Clock rate offset (both sides tick together), LINK_TIMEOUT ending a lock
  (only the release of a held PROPOSE is modelled), the outlier path and
  packets older than one frame.
- Packets that a side sent before its own reset (they are lost with the
  reset) and false echo matches.

.. list-table::
   :header-rows: 1
   :widths: 6 16 9 12 12 12 12 9 12

   * - RUN
     - Start
     - Reset of
     - Frame count at the reset
     - Host that may propose first
     - PROPOSE writes before the reset
     - States
     - CPU time
     - Result
   * - 0
     - agreed on epoch 15
     - right
     - either
     - either
     - any
     - 3,354,157
     - 156 s
     - no error, no deadlock
   * - 1
     - agreed on epoch 15
     - left
     - either
     - either
     - any
     - 3,473,893
     - 159 s
     - no error, no deadlock
   * - 2
     - agreed on epoch 15
     - none
     -
     - either
     -
     - 257,256
     - 11 s
     - no error, no deadlock
   * - 3
     - out of reset
     - right
     - lined up
     - right
     - none
     - 4,629,946
     - 185 s
     - no error, no deadlock
   * - 4
     - out of reset
     - right
     - lined up
     - left
     - any
     - 5,427,630
     - 233 s
     - no error, no deadlock
   * - 5
     - out of reset
     - right
     - moved
     - right
     - any
     - 5,648,363
     - 241 s
     - no error, no deadlock
   * - 6
     - out of reset
     - right
     - moved
     - left
     - any
     - 4,955,836
     - 211 s
     - no error, no deadlock
   * - 7
     - out of reset
     - left
     - lined up
     - right
     - none
     - 4,651,282
     - 184 s
     - no error, no deadlock
   * - 8
     - out of reset
     - left
     - lined up
     - left
     - none
     - 4,534,604
     - 183 s
     - no error, no deadlock
   * - 9
     - out of reset
     - left
     - moved
     - right
     - any
     - 5,302,208
     - 224 s
     - no error, no deadlock
   * - 10
     - out of reset
     - left
     - moved
     - left
     - any
     - 5,745,501
     - 244 s
     - no error, no deadlock
   * - 11
     - out of reset
     - none
     -
     - either
     -
     - 1,853,073
     - 70 s
     - no error, no deadlock
   * - 12
     - out of reset
     - right
     - lined up
     - right
     - one
     - 3,207,261
     - 130 s
     - no error, no deadlock
   * - 13
     - out of reset
     - right
     - lined up
     - right
     - two
     - 2,908,631
     - 124 s
     - no error, no deadlock
   * - 14
     - out of reset
     - left
     - lined up
     - right
     - one
     - 4,578,617
     - 175 s
     - no error, no deadlock
   * - 15
     - out of reset
     - left
     - lined up
     - right
     - two
     - 3,101,673
     - 127 s
     - no error, no deadlock
   * - 16
     - out of reset
     - left
     - lined up
     - left
     - one
     - 3,175,193
     - 123 s
     - no error, no deadlock
   * - 17
     - out of reset
     - left
     - lined up
     - left
     - two
     - 3,080,635
     - 126 s
     - no error, no deadlock

The states and CPU times are those of one ``make model`` run, made with five
runs at once on cores shared with other jobs. The figures of the pipeline
model below come from the same run. RUN 3, 7 and 8 are cut by the number of
PROPOSE writes made before the reset, to keep each part well within the
limit. RUN 3, 7 and 8 hold the reset before any PROPOSE, and RUN 12 to 17 the
reset after one or after both. A trace without a reset lies in all three
parts.

A trace has at most one reset, so splitting the runs by the side that
resets, the fresh start also by the frame count after the reset, and RUN 3, 7
and 8 also by the PROPOSE writes made before the reset, leaves out no trace of
the sizes above. In RUN 3 to 10 and 12 to 17 the other host proposes only
after the named one has, and the runs that differ only in that host together
hold every order of the two proposals.

Two runs with two packets in flight each way were tried before the split,
both from the running start with one reset of either side. With reordering
and no duplicates, 3.1 million states were explored and 0.9 million queued
when the run was stopped after 600 s of wall-clock time. With duplicates
delivered in order, the figures were 4.0 and 1.5 million. Neither was
completed, so those links are not covered.

At 2-bit counters an earlier configuration found an 18-step trace in which
the ears stood on different epochs after a packet had passed each way (both
running on epoch 7, right proposes 0, left takes it, right resets and takes a
stale active 7 from a left packet in flight, left applies 0 and proposes 3).
Epochs 3 and 7 then stand exactly half the space apart, so right judged 7
the newer one and kept it. At 3 bits the same steps leave right on epoch 15
and left on epoch 3, which is a quarter of the space ahead, so right takes 3
at once.

RUN 0 holds every step of that trace (one PROPOSE per side, a reset of right
with the frame count lined up, one packet in flight each way) and finds no
error at 3 bits. The failure is an artefact of the 2-bit width. A reset side
that takes a stale active falls behind its peer by the counters that the
peer gained after it sent the stale packet, two in the trace (the adopted
pending and the peer's own proposal). The running-ahead limit bounds that
gain, because the reset side's first non-fresh packet reports the stale
counter and only makes the limit tighter. A gap of two counters is half the
2-bit space, where the tie rule decides against the newer proposal, but a
quarter of the 3-bit space and a negligible part of the 15-bit space. We
therefore make no rule change.

As a control, RUN 0 with 2-bit counters (a running-ahead limit of 1 and a
running start on epoch 7) fails "ears agree after a packet each way" with
the same 18 steps after 1,670,812 states, so the cut keeps the trace and
only the width removes it.

The drop of left's proposal without PROPOSAL_LOST in the 2-bit trace follows
from the same tie. No property of the messages model looks at
PROPOSAL_LOST, so whether a proposal can be lost silently in other ways is
not checked.

Pipeline model
~~~~~~~~~~~~~~

The model steps one clock cycle per rule. The inputs of a cycle are a
microphone transfer, the answer of the sync or agreement unit, the last word
of an RX packet and a PROPOSE write, in any combination. The schedule is as
follows.

#. A microphone transfer is taken only when no pass runs and no PROPOSE
   waits. The pass starts in that cycle and marks the staged packets whose
   last word was taken before it.
#. The sequencer raises step_req. In the cycle of step_done the window base
   W moves by 0, 1 or 2 and the slots below the new W are freed.
#. The marked packets are processed one at a time, the earlier arrival
   first: classification, adoption of the agreement fields, then the commit
   of the main frame and of the redundant copy, one slot per cycle, into
   invalid slots of [W, W + 3]. The staging buffer is released with the last
   commit cycle.
#. One cycle for the silence count and the LINK_TIMEOUT check.
#. The sequencer raises tick_req. In the cycle of tick_done the held
   PROPOSE is released when the tick expires it, and then the pending is
   applied when the tick is an apply point.
#. The datapath reads slots W and W + 1, one per cycle, and the pass ends.

A PROPOSE write that arrives while a pass runs waits and is served in the
first cycle with no pass. RX packets land in the free staging buffer, and
TREADY is low while both hold a packet. The sync and agreement units may
answer in any later cycle, so their latency is not bounded by the model.

Sizes: 4 slots in the buffer, frames of 2 slots, 2 taps, remote ticks of 3
bits, two staging buffers, and epochs of 2 bits (a 1-bit counter and the
side bit). The agreement registers and the buffer share no register, so the
model is checked in two halves with the same sequencer. In RUN 1 the packets
carry a frame number and the redundant copy. In the other runs they carry a
peer pending (with the reset settings word) and whether they confirm the
side, and nothing is written to the buffer, so a commit and the datapath read
take one cycle each. A packet or a PROPOSE can still arrive before, during or
after every step of the pass.

The checks:

- A valid slot holds a tick of the write window, and a slot read as valid
  holds the tick that is read.
- No commit writes a valid slot, and no commit writes a slot that the pass
  has already read.
- A staging buffer is committed at most once, and no marked packet is left
  for a later pass.
- Between passes, with no PROPOSE waiting, the agreement registers equal a
  reference that takes each pass whole at its transfer (packets in arrival
  order, then the release, then the apply point) and each PROPOSE at its
  write. Every PSLVERR equals the reference's refusal.
- No deadlock.

The agreement half did not finish as one run. It was stopped after about
260 s of CPU time with 2.67 million states explored and the queue growing,
so it is split into four runs by the start of the side and by the settings
word that the host writes.

- RUN 2 and 3 start confirmed, and the host may write PROPOSE in any cycle.
- RUN 0 and 4 start unconfirmed. The host writes PROPOSE only while the
  agreement registers or the reference are still unconfirmed, so these runs
  hold every PROPOSE that is held and then released by a confirming packet
  or by LINK_TIMEOUT.
- The host writes settings word 0 in RUN 0 and 2, and word 1 in RUN 3 and 4.
  The packets carry the reset word 0, so in RUN 0 and 2 every settings word
  in the model is 0 and a wrong word cannot show there.
- RUN 4 has no PROPOSE write that the reference refuses. With refused writes
  it was stopped by the limit at 2.68 million states (298 s). PSLVERR is
  compared in RUN 0, 2 and 3.

The split leaves out these traces of the agreement half:

- a trace in which the host writes both settings words,
- a PROPOSE write after the side was confirmed in a trace that started
  unconfirmed (RUN 2 and 3 write on a confirmed side only from the reset
  values of the registers),
- a refused PROPOSE write of word 1 on a side that started unconfirmed.

.. list-table::
   :header-rows: 1
   :widths: 8 18 16 18 14 10 16

   * - RUN
     - Packets carry
     - Start
     - PROPOSE writes
     - States
     - CPU time
     - Result
   * - 0
     - agreement fields
     - unconfirmed
     - word 0, until confirmed
     - 2,249,488
     - 188 s
     - no error, no deadlock
   * - 4
     - agreement fields
     - unconfirmed
     - word 1, until confirmed, none refused
     - 2,349,639
     - 191 s
     - no error, no deadlock
   * - 2
     - agreement fields
     - confirmed
     - word 0
     - 836,550
     - 79 s
     - no error, no deadlock
   * - 3
     - agreement fields
     - confirmed
     - word 1
     - 1,351,374
     - 136 s
     - no error, no deadlock
   * - 1
     - a payload frame
     - unconfirmed
     - either word
     - 1,193,940
     - 84 s
     - no error, no deadlock

RUN 0 and 4 are the largest, so they are the first to split further if a
run through the script reaches the limit.

The model leaves out the peer active of a packet (its rules are checked by
the messages model), the snap and the buffer clear at LOST, the late and
duplicate counts, the running-ahead limit, the peer counter and FRESH, the
COEF_DATA window and the TX side.

The model was also run with deliberate test bugs, each in a copy outside the
repository. The agreement bugs were run against the single agreement run
from before the split (RUN 0 in the table) and have not been repeated
against the split runs. The bug that takes the staging buffers in index
order needs two passes with the buffers filled in turn, and it was not found
before that run was stopped, so that fault is not shown to be caught.

.. list-table::
   :header-rows: 1
   :widths: 40 10 10 40

   * - Deliberate test bug
     - RUN
     - Steps
     - Error found
   * - the commit ignores the write window
     - 1
     - 7
     - valid slots hold ticks of the write window
   * - the datapath read placed before the packets of the same pass
     - 1
     - 9
     - slot written after the pass read it
   * - staging buffers processed in index order, not arrival order
     - 0
     - none
     - not found in 2,670,000 states, run stopped
   * - a PROPOSE served while a pass runs
     - 0
     - 3
     - PSLVERR differs from the sequential order
   * - a packet whose last word arrives with the transfer taken into that
       pass
     - 0
     - 10
     - agreement registers as the sequential order gives

Single-cycle agreement check
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``bf_agree_cycle.m`` holds the agreement part of the earlier pipeline model
unchanged: one cycle in which an apply point, an accepted packet and a
PROPOSE meet, against the three taken in order. It explores 128 states with
2-bit counters. The pass schedule above keeps the three apart, so this check
covers only the register update that the specification allows.

Counterexamples to replay
~~~~~~~~~~~~~~~~~~~~~~~~~

Each of these was found by the messages model with one rule removed, in a
copy outside the repository. A top-level two-instance test replays each with
the rule in place and checks the outcome stated.

.. list-table::
   :header-rows: 1

   * - Rule removed
     - Scenario
     - Wrong outcome without the rule
     - Test expects
   * - PROPOSE held until confirmed
     - Right proposes S0 and left holds it as pending. Right resets, and its
       host proposes S1 at once.
     - Right issues the same epoch (counter 1, right) again with S1, so one
       epoch carries two settings (5 steps).
     - Right's PROPOSE is held until a left packet echoes a right packet sent
       since the reset, then issued with a counter above left's. Both ears end
       on S1 with one epoch. Run with left's packet arriving before and after
       right's.
   * - PSLVERR while a pending is held
     - Both ears run agreed. Right proposes P1 and left takes it as pending.
       Right's host proposes P2 in the next frame.
     - P2 replaces P1 on right only. Left then takes P2 as a higher counter,
       applies P1 at once and holds P2, so the ears differ from the next frame
       with no packet lost (8 steps, 3-bit counters).
     - The second PROPOSE returns PSLVERR with no effect. Both ears apply P1
       on the same frame.
   * - none (the 18-step case)
     - Both ears run agreed. Right proposes, left takes the pending, right
       resets and takes a stale active from a left packet in flight, left
       applies and proposes again.
     - At 2-bit counters the ears stay on different epochs after a packet
       has passed each way.
     - Right takes left's active and pending from the next left packet,
       and both ears apply left's proposal on the same frame.

Not covered
~~~~~~~~~~~

- Two packets in flight each way, and with them reordering and
  duplication. Before the split, running-start runs with two packets in
  flight and one reset (reordering without duplicates, or duplicates in
  order) were stopped past 3 million states with the queue still growing.
- The model refuses a PROPOSE while its active counter is two or more ahead
  of the peer counter in unsigned arithmetic, so it also refuses when the
  peer counter is ahead of the active. The specification refuses only on a
  serial difference of 2^13 or more, and a peer counter ahead never refuses.
  Proposals made while the peer counter is ahead are therefore not explored.
- A second PROPOSE of one host. The refusal while a pending is held is
  therefore not explored with the rule in place, and only the replay test
  checks it.
- No property looks at PROPOSAL_LOST or at the late-apply and conflict
  counts.
- The traces of the pipeline model's agreement half that its split leaves
  out (both settings words in one trace, a PROPOSE write after a
  confirmation that follows an unconfirmed start, and a refused write of
  word 1 from an unconfirmed start).
- The pipeline model bounds neither handshake latency nor the number of
  passes a PROPOSE may wait for, and has no liveness property beyond the
  deadlock check and the rule that no marked packet is left for a later
  pass.
- The runs were made on a shared machine with more runnable processes than
  cores, so the wall-clock times in the logs are well above the CPU times.

Accuracy run
------------

``make bf-accuracy`` runs ``dv/model/bf_accuracy.py``. It joins two
fixed-point models with the link model at 33,312 cycles a tick (TICK_RECIP
504), runs the float64 model on the same scene, prints every figure against
its target, and exits 1 on any miss, missing figure, NaN or crashed run. A
miss whose figure name is listed in ``dv/known_issues.txt`` is printed as a
known issue and does not fail a full run. A partial run (``--only``) always
fails. ``BF_ACCURACY_JOBS`` limits the worker processes to at most six.

Every register is at its reset value except CTRL, TICK_COUNT and the beam
coefficients. A packet is offered 120 cycles after the transfer of its
frame's last tick. The left host proposes binaural mode with ADAPT and
MU_SHIFT 4 once both ears are LOCKED, and it applies after LEAD frames.

- Noise reduction runs the 4 s scene at 2 ms each way with jitter of +-1
  tick, D = 128 and ETA 0. The two ears tick together, and the right ear
  starts at TICK_COUNT 291, so the true offset is a whole number of ticks.
  The talker and the noise each pass through the fixed-point run's own read
  positions, the resampler table and the filter coefficients of every tick.
  The output less the sum of the two shadow outputs must lie 30 dB below the
  output, which checks the shadow filters. The improvement is the output SNR
  over the last second less the SNR of the ear's own front microphone over
  the same sound, D ticks earlier.
- Packet loss drops the right ear's packet with sequence number 1400 on its
  way to the left (near) ear. With REDUNDANT set, both ears' outputs are
  compared sample by sample with the same run without the drop. Without it,
  the SNR improvement over the 4,096 ticks from the left ear's first tick
  after the packet's nominal due time is reported, next to the same ticks of
  the lossless run.
- Synchronization runs 800 frames in twelve cases of rate offset (the right
  crystal against the left) and one-way latency. Eight start the right ear
  0.37 ticks after the left and take a link seed from the rate and latency:
  the four corners of +-250 ppm and 0.5 and 4 ms, -116 ppm at 2.36 ms and
  -197 ppm at 1.56 ms (two draws that a pair-bench run reported), and two
  draws uniform over the ranges, -190 ppm at 2.26 ms and +6 ppm at 3.51 ms,
  drawn once with a fixed seed before the first run. Four more are draws
  that a pair-model run reported, each with its own right-ear phase and
  link seed: -198 ppm, 2.34 ms, 0.93 tick, seed 454883; +247 ppm, 1.43 ms,
  0.51 tick, seed 199072; -113 ppm, 0.88 ms, 0.62 tick, seed 361154; -250
  ppm, 4 ms, 0.37 tick, seed 12. Every case
  has jitter of +-1 tick, silent microphones and local mode. Lock is counted
  from the pass that takes an ear's first packet. The alignment error (theta
  less the true offset of the two tick counters at each local transfer) is
  taken from the first LOCKED tick. Its RMS over the first 100 frames, over
  the first 300 frames, over the whole locked part of the run (about 635
  frames) and over the worst span from LOCKED of at least 100 frames (every
  length in ticks) is each held to 0.1 tick, and its peak over the whole
  locked part to 0.5 tick. The lowest and highest mean error of the
  consecutive 100-frame windows from LOCKED are reported. A span that the
  run does not cover, or that the state leaves LOCKED within, is a missing
  figure and fails.

``make bf-sync-sweep`` runs ``dv/model/bf_sync_sweep.py``, the same
synchronization measurement over ``SWEEP_CASES`` cases (288 by default)
drawn with ``SWEEP_SEED`` (1) uniform over -250 to +250 ppm, 0.5 to 4 ms, a
right-ear phase of 0 to 1 tick and a link seed, on ``SWEEP_JOBS`` processes
(every core when unset). For each of the three RMS figures, the peak and the
lock time it prints how many of the ear figures miss the target and the
worst one with its case. It fails when a run fails or a figure cannot be
computed, and it reports the misses without failing on them.

The measured column comes from ``make bf-accuracy`` with
``BF_ACCURACY_JOBS=2``. Three runs through make gave the same figures, in
16 to 19 s of wall time and 33 to 38 CPU-seconds.

.. list-table::
   :header-rows: 1
   :widths: 40 20 26 14

   * - Figure
     - Target
     - Measured
     - Result
   * - SNR improvement, fixed point, left (near) ear
     - at least 10 dB
     - 16.54 dB
     - met
   * - SNR improvement, fixed point, right (far) ear
     - at least 6 dB
     - 9.33 dB
     - met
   * - SNR improvement, float64, left and right
     - none
     - 16.54 dB, 10.55 dB
     - reported
   * - fixed point less float64, left
     - within 0.5 dB
     - 0.01 dB
     - met
   * - fixed point less float64, right
     - within 0.5 dB
     - 1.22 dB
     - missed
   * - output less shadow sum, each ear
     - at most -30 dB (check)
     - -55.6 dB
     - met
   * - output samples changed by one lost packet with REDUNDANT, left and
       right
     - 0
     - 858 and 6,099
     - missed
   * - RX_LOST_FRAMES and the RX_REFILLED increase, left, REDUNDANT set
     - 1 and 1 (check)
     - 1 and 1
     - met
   * - SNR improvement over 4,096 ticks after one lost packet without
       REDUNDANT, left and right
     - none
     - 13.88 dB (15.91 dB without the loss), 8.81 dB (8.84 dB)
     - reported
   * - CONCEALED after that loss, left
     - none
     - 39
     - reported
   * - frames from the first packet to LOCKED, every case and ear
     - at most 256
     - 161.9 to 164.1
     - met
   * - alignment error peak, every case and ear
     - at most 0.5 tick
     - 0.133 to 0.228 tick
     - met
   * - ticks out of LOCKED after the lock, every case and ear
     - 0
     - 0
     - met

The alignment error of the synchronization runs, in ticks, with the RMS
over the first 100 and 300 frames after LOCKED, over the whole locked part
and over the worst span from LOCKED. Every RMS target is 0.1 tick. The
figures in bold miss it.

.. list-table::
   :header-rows: 1
   :widths: 24 8 10 10 10 10 10 9 9

   * - Case
     - Ear
     - LOCKED (frames)
     - RMS 100
     - RMS 300
     - RMS all
     - RMS worst span
     - Peak
     - Mean
   * - +250 ppm, 0.5 ms
     - left
     - 161.9
     - 0.033
     - 0.047
     - 0.051
     - 0.056
     - 0.135
     - 0.004
   * - +250 ppm, 0.5 ms
     - right
     - 162.0
     - 0.034
     - 0.048
     - 0.052
     - 0.056
     - 0.140
     - -0.004
   * - +250 ppm, 4 ms
     - left
     - 164.0
     - 0.075
     - 0.057
     - 0.075
     - 0.078
     - 0.167
     - 0.052
   * - +250 ppm, 4 ms
     - right
     - 163.0
     - 0.060
     - 0.051
     - 0.072
     - 0.074
     - 0.161
     - -0.049
   * - -250 ppm, 0.5 ms
     - left
     - 162.1
     - **0.115**
     - 0.077
     - 0.071
     - **0.115**
     - 0.171
     - 0.008
   * - -250 ppm, 0.5 ms
     - right
     - 161.9
     - **0.112**
     - 0.075
     - 0.069
     - **0.112**
     - 0.165
     - -0.008
   * - -250 ppm, 4 ms
     - left
     - 164.0
     - 0.069
     - 0.087
     - 0.068
     - 0.095
     - 0.168
     - -0.014
   * - -250 ppm, 4 ms
     - right
     - 163.0
     - 0.064
     - 0.085
     - 0.066
     - 0.091
     - 0.170
     - 0.012
   * - -116 ppm, 2.36 ms
     - left
     - 163.0
     - 0.072
     - 0.071
     - 0.062
     - 0.075
     - 0.151
     - 0.001
   * - -116 ppm, 2.36 ms
     - right
     - 162.0
     - 0.079
     - 0.074
     - 0.066
     - 0.083
     - 0.156
     - -0.009
   * - -197 ppm, 1.56 ms
     - left
     - 163.1
     - 0.029
     - 0.057
     - 0.061
     - 0.062
     - 0.145
     - -0.008
   * - -197 ppm, 1.56 ms
     - right
     - 162.0
     - 0.028
     - 0.058
     - 0.061
     - 0.062
     - 0.133
     - 0.008
   * - -190 ppm, 2.26 ms
     - left
     - 163.0
     - 0.033
     - 0.062
     - 0.079
     - 0.079
     - 0.201
     - -0.053
   * - -190 ppm, 2.26 ms
     - right
     - 161.9
     - 0.029
     - 0.060
     - 0.076
     - 0.076
     - 0.196
     - 0.049
   * - +6 ppm, 3.51 ms
     - left
     - 163.0
     - 0.071
     - 0.048
     - 0.084
     - 0.085
     - 0.213
     - -0.029
   * - +6 ppm, 3.51 ms
     - right
     - 163.0
     - 0.075
     - 0.051
     - 0.081
     - 0.081
     - 0.202
     - 0.021
   * - -198 ppm, 2.34 ms, 0.93 tick, seed 454883
     - left
     - 163.1
     - 0.059
     - 0.092
     - 0.076
     - **0.101**
     - 0.182
     - -0.047
   * - -198 ppm, 2.34 ms, 0.93 tick, seed 454883
     - right
     - 162.0
     - 0.067
     - 0.100
     - 0.080
     - **0.109**
     - 0.228
     - 0.050
   * - +247 ppm, 1.43 ms, 0.51 tick, seed 199072
     - left
     - 162.0
     - 0.097
     - 0.066
     - 0.088
     - 0.097
     - 0.219
     - 0.046
   * - +247 ppm, 1.43 ms, 0.51 tick, seed 199072
     - right
     - 162.1
     - 0.088
     - 0.062
     - 0.087
     - 0.088
     - 0.212
     - -0.043
   * - -113 ppm, 0.88 ms, 0.62 tick, seed 361154
     - left
     - 162.0
     - **0.122**
     - 0.082
     - 0.089
     - **0.122**
     - 0.217
     - 0.021
   * - -113 ppm, 0.88 ms, 0.62 tick, seed 361154
     - right
     - 162.0
     - **0.117**
     - 0.080
     - 0.088
     - **0.117**
     - 0.225
     - -0.021
   * - -250 ppm, 4 ms, 0.37 tick, seed 12
     - left
     - 164.1
     - **0.130**
     - **0.109**
     - 0.084
     - **0.138**
     - 0.211
     - -0.041
   * - -250 ppm, 4 ms, 0.37 tick, seed 12
     - right
     - 163.0
     - **0.130**
     - **0.108**
     - 0.083
     - **0.138**
     - 0.201
     - 0.039

The misses, as far as diagnostic runs of the model outside the repository
explain them:

- The far ear's fixed-point result is 1.2 dB below the float64 model while it
  clears its own 6 dB target. With the loop gains before the gear shift the
  gap was 1.5 dB, and a float64 filter fed with that run's own read
  positions and the resampler table gave the same 9.05 dB, so quantization
  cost nothing measurable. The resampler at the exact position gave 9.77 dB,
  and the loop's alignment jitter cost the rest. That split was not
  measured again. The float64 model has ideal alignment and no resampler, so
  the target compares against an ear that the design cannot reach.
- The redundant copy does refill the lost frame (CONCEALED stays 0), but the
  lost packet also carries timestamps. Without its measurement theta differs
  from the pass that would have taken it, then the left resampler's phase,
  and the left output 214 ticks after the due time. The right ear's theta
  differs 35 ticks after the due time, through the echo fields of the left
  ear's packets, and its output 3 ticks later. The same pair of runs without
  jitter changes no output sample and no theta on either ear, which is what
  ``b2_loss_with_redundancy`` checks on the RTL. The target cannot hold with
  jitter while the loop takes every packet.
- The alignment misses are the wander of the tracking loop at the gains
  (5, 16) under +-1 tick of jitter. Every missing run has 100-frame window
  means of both signs (for example -0.115 to +0.108 tick on the left ear at
  -113 ppm and 0.88 ms), so its error drifts and does not sit at an offset
  of one sign. In diagnostic runs outside the repository, the missing draws
  and the four worst cases of the sweep were run again with only the link
  seed changed. Most of those runs met the target, and the mean error over
  the first 100 frames, averaged over the seeds of a case, stayed within a
  few hundredths of a tick. A float64 simulation of the loop alone puts the
  100-frame RMS of this loop above 0.1 tick in about one window in ten even
  in steady state.
- A steady offset of a few hundredths of a tick remains, which follows the
  sign of the rate offset and grows with the latency (diagnostic runs
  averaged over link seeds at the corners and at 0 ppm). That is consistent
  with a measurement that describes the offset about one latency and one
  frame before the loop applies it. It adds to the wander in the corners
  but stays well below 0.1 tick alone.

With the loop rule of the previous revision, in which the gains switched
from (3, 11) to (5, 15) at ACQ_COUNT 96, the same eight cases gave LOCKED
after 96.9 to 99.0 frames and an RMS over the first 100 frames after LOCKED
of 0.060 to 0.301 tick, with 9 of the 16 figures above 0.1 tick and one at
0.100 (0.301 and 0.287 at -197 ppm). That run patched the previous loop
step into the model outside the repository. The gear shift removed the
transient after LOCKED.

The three misses of the scene and loss runs and the sixteen alignment
misses are listed in ``dv/known_issues.txt`` under their figure names, such
as ``bf_accuracy.match_right`` and
``bf_accuracy.sync_m113_0.88ms_seed361154_left.rms100``. The two runs made
with them listed reported the nineteen as known issues and exited 0.

The sweep of ``make bf-sync-sweep`` at its defaults (288 cases, draw seed
1) ran on four processes in 134 s of wall time and 346 CPU-seconds. The
target is missed in the share of ear figures below, for the cause given
above.

.. list-table::
   :header-rows: 1
   :widths: 34 14 20 32

   * - Figure, both ears of 288 cases
     - Target
     - Missed
     - Worst
   * - alignment error RMS over the first 100 frames after LOCKED
     - at most 0.1 tick
     - 47 of 576 (8.2%)
     - 0.161 tick (-238.1 ppm, 0.729 ms, 0.964 tick, seed 351632525, right ear)
   * - alignment error RMS over the first 300 frames after LOCKED
     - at most 0.1 tick
     - 11 of 576 (1.9%)
     - 0.116 tick (same case)
   * - alignment error RMS over the worst span from LOCKED
     - at most 0.1 tick
     - 75 of 576 (13.0%)
     - 0.161 tick (same case)
   * - alignment error peak
     - at most 0.5 tick
     - 0 of 576
     - 0.283 tick
   * - frames from the first packet to LOCKED
     - at most 256
     - 0 of 576
     - 164.1

The synchronization runs use one link seed each and silent microphones, and
they run at the real tick period, not at the 260 cycles a tick of the pair
bench. The sweep spreads the link seed, the rate, the latency and the phase
of the two ears. The loss runs drop one packet in one direction only (right
to left).

Mutants
-------

Rows 91 to 120 of ``dv/mutants/table.csv`` were drawn over ``rtl/lntl_bf.f``
with ``draw.py 15 15 91`` and committed before any run. They are deliberate
test bugs, each applied to a copy, and the rules of the runner and its
proofs are those of Lintel-ATTN (verification notes, Mutants). Each row was
first run against its whole module and then names the one test that killed
it in the least time. 27 rows are killed, 12 of them also by a checker
assertion. Rows 100 and 109 survived the first modules and are killed by
``test_bf_top.peer_epoch_conflict``, written for them. The other three
survived every BF module and are proved equivalent:

- Row 111 widens the slice of the lane's rounded sum that is stored in the
  16-bit result register, to 18 bits of a 28-bit sum, and the assignment
  drops the two added bits. eqy proves it on a flat wrapper of the lane
  (``bf_lane.eqy``), which brings every signal of the lane, history and
  coefficient modports out as a port, with every input free and every output
  compared, in 73 CPU-seconds. It was waived on that reading before.
- Row 108 widens the first operand of the pass step unit's byte product to
  10 bits. Every caller passes an 8-bit part-select, which the language, the
  simulator and synthesis extend with zeros, so the product is unchanged.
  The slang front end of Yosys types a part-select of a signal of a named
  signed type (``sample_t``) as signed and sign-extends it, so its netlist of
  the mutant really differs, which is why an earlier ``dsec`` run reported
  the unit not equivalent. ``bf_pass_step.eqy`` therefore reads both copies
  as the elaborator of synthesis writes them (``tools/elab_flat.sh``) and
  proves every output equal, with every input free, in about 18
  CPU-seconds.
- Row 118 sets the reset value of the RX unit's flag for the older staging
  buffer. The mutant is not equivalent at the RX unit's own ports. A packet
  step that finds no buffer eligible loads the pick stage from the other
  buffer, so eleven data outputs differ while their strobes are low (the
  packet fields of the measurement port, the agreement port's peer fields,
  the lost frame count and the jitter buffer's write data), from three
  cycles after a reset followed by a one-word packet. It is therefore proved
  on a cut that holds the RX unit and every unit that reads those outputs
  (the jitter buffer, the sync unit, the agreement unit and the register
  block), wired as in ``lntl_bf.sv``, by a miter under k-induction at depth
  2 (``bf_rx_cut.sby``). Every other port of the cut is free and shared by
  the two sides, and every output of the cut is compared in every cycle.
  The invariant lets the flag differ only while both buffers are empty, the
  pick-stage registers only in the idle and pick steps, and the eleven
  outputs only without their strobes, and holds every register of the four
  readers equal. The jitter buffer's banks are stand-ins whose read data is
  a free value, assumed equal on both sides, while the miter proves their
  enables equal and their addresses and write data equal with those enables.
  The proof takes about 30 CPU-seconds. A first proof on the RX unit alone
  had to compare the eleven outputs only with their strobes, and was
  replaced by this one.

Each of the three proofs reported a fault planted in a copy as not
equivalent or undecided, which fails the row: a result slice shifted by one
bit (111), the product turned into a sum and the operand sign-extended
(108), and each of the four readers taking one of the eleven outputs
without its strobe (118). For the sync unit's copy a bounded run also found
the trace, four steps from reset. No BF row is waived.

CI cost
-------

``make test-bf`` runs ``make bf-accuracy``, the two unit benches and the
top-level modules. The model tests run in ``make test-model``, the 30 mutant
rows in ``make mutants``, and ``make model``, ``make bf-sync-sweep`` and
``make bf-synth`` stay outside CI. The figures below come from the
``.ci/run`` of dd5ff14 on eight cores (the verification notes of
Lintel-ATTN, CI time, give the whole run).
``make bf-accuracy`` and the model tests run inside ``make test`` and
``make test-model``, which log no time of their own, so their figures come
from separate runs of ``make bf-accuracy`` and of pytest on the three BF
test files.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Target
     - Wall s
     - CPU s
   * - ``make test-bf-pair-test_bf_pair``
     - 514
     - 497
   * - ``make test-bf-pair-test_bf_review``
     - 235
     - 222
   * - ``make test-bf-pair-test_bf_corners``
     - 93
     - 76
   * - ``make test-bf-top-test_bf_top``
     - 72
     - 51
   * - ``make test-bf-unit-jbuf``
     - 15
     - 9
   * - ``make test-bf-unit-lane``
     - 6
     - 3
   * - ``make bf-accuracy`` (separate run, two processes)
     - 16 to 19
     - 33 to 38
   * - model tests of Lintel-BF (separate run)
     - 10
     - about 10

The 30 mutant rows of Lintel-BF each run one test, most of them under a
minute. The top-level modules and benches take 858 CPU-seconds of that run.

Known gaps
----------

- The model is not cycle-exact inside a pass, so reads that may meet a pass
  are checked against a range, STATUS.BUSY only as clear between passes and
  ``irq_o`` only at quiet points. Writes of the link and loop settings and
  interrupt clears that meet a pass are not made by any test.
- The loss target with REDUNDANT set is missed under jitter (858 and 6,099
  changed samples), because the lost packet's timestamps are missing from
  the loop.
  It is met on the RTL only with a fixed latency and equal tick periods
  (``b2_loss_with_redundancy``). The specification gives the target without
  that condition.
- The far ear misses the 0.5 dB match to float64 by 0.7 dB.
- The alignment target is missed in a share of the cases within the
  specified conditions, and the design cannot meet it in every case (design
  review B6). The tracking loop wanders under +-1 tick of jitter, and over
  the 288 cases of ``make bf-sync-sweep`` the RMS over the first 100 frames
  after LOCKED misses 0.1 tick in 47 of 576 ear figures and some span from
  LOCKED misses in 75, by up to 0.061 tick. In ``make bf-accuracy`` 16 of
  the 96 RMS figures miss, by 0.001 to 0.038 tick. The steady lag of the
  measurement's age (design review B12) adds up to 0.028 tick at the
  corners.
- ``lock_rate_offset`` sets ACQ_COUNT 96 at +250 ppm and 4 at -250 ppm and
  logs the alignment error without holding it to the target.
  ``sync_after_lock`` holds the target on the RTL at the reset ACQ_COUNT over
  the first 100 frames after LOCKED and to the end of the run, in four draws
  of one seed each. The spread of rate offsets and latencies rests on ``make
  bf-accuracy`` and ``make bf-sync-sweep``. The RTL's theta is compared with
  the model every 10 frames and at the end, and the per-tick error is taken
  from the model's theta.
- The top-level tests tick every 260 cycles, not every 33,312, so the
  fraction of the local time and the timestamps are exercised at a coarse
  grain in the RTL. The model-level runs use the real period.
- The messages model is checked in 18 runs, because one run of the whole
  configuration does not finish within its time limit, and at 2-bit
  counters it fails "ears agree after a packet each way". The pipeline
  model checks a commit order and counting that the RTL does not use. No
  model checks liveness, packets of a previous life or false echo matches.
- The lane and jitter-buffer benches do not read the simulator log, so a
  failed checker assertion there would be logged without failing the bench.
  When we ran both benches through their make targets, all twelve tests
  passed and the logs held no checker message.
- No formal proof of a property of any BF unit is written yet. The
  handshakes, FIFOs and invariants are asserted in simulation only. The
  equivalence proofs of the mutant rows compare two copies of a unit and
  prove no property of it.
- Line, branch and cover-point coverage of ``rtl/lntl_bf.f`` is not measured
  yet. The checkers hold cover points, but no run reports them.
- The coefficients are not read back through the window at the end of the
  top-level tests. They are compared only through z and the output, and
  directly in the lane bench.
- The corners marked "not yet" in the test plan are not reached on purpose
  by any test.
- One run of ``test_bf_top.loss`` on an earlier state of the RX unit and its
  checker reported ``a_commit_from_good`` three times (the jitter buffer
  written from a packet that had not passed its checks), while every output,
  TX word and read still matched the model. Later runs on the changed files,
  ours included, gave no checker message. Which change removed it has not
  been confirmed.
- The elaboration check (``make elab-bf``) passes with three warnings of
  array reads whose index can run past the end of the array, in the TX unit
  (40 slot words), the RX unit (41 staging words) and the register block (20
  counters). Such a read is undefined in simulation and in the netlist. No
  test or checker shows whether those indices are reached.
- The clock target names the slow and fast corners. ``make bf-synth``
  synthesizes at the slow corner only, and there is no layout or gate-level
  run of the block yet.
