Lintel-BF specification
=======================

Lintel-BF is the binaural beamformer of the hearing-aid test chip. One
instance sits in each ear. Each takes its own ear's front and rear
microphones, forms a fixed local beam, sends that beam to the other ear over
the ear-to-ear link, aligns the beam that arrives from the other ear to its
own sample clock, and cancels the noise that the two beams do not share. A
talker straight ahead reaches both ears at the same time, so the difference
of the two aligned beams holds the noise and almost none of the talker. An
adaptive filter removes from the local beam whatever it can predict from
that difference.

The two ears run on separate crystals, and the radio delivers packets late,
with jitter and sometimes not at all. The block therefore measures the
offset and rate between the two sample clocks from timestamps exchanged in
every packet, resamples the remote beam onto its own clock through a jitter
buffer, and keeps both ears on the same settings, switching them on the same
audio frame when the link allows.

The block is usable alone. Its top is ``lntl_bf`` with its own file list
(``rtl/lntl_bf.f``), register header (``lntl_bf_regs.h``) and tests. It runs
on one 533 MHz clock with one synchronous active-low reset and uses one RAM
macro for its delay store. Ports, registers, the packet layout and the order
of meeting requests are in the interface notes (``doc/bf_interface.rst``).
The bit-exact rules live in one Python module, ``dv/model/bf_rules.py``,
which the fixed-point model, the tests and the generator of the resampler
table import.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - x_f, x_r, y, v, b, z, o
     - 16-bit two's complement, Q1.15
   * - fixed-beam coefficient h_f[k], h_r[k]
     - 16-bit signed, Q2.14
   * - fixed-beam sum
     - 40-bit signed, Q9.29
   * - resampler coefficient
     - 16-bit signed, Q1.15
   * - adaptive coefficient w_k
     - 32-bit signed, Q2.30
   * - filter coefficient
     - 18-bit signed, Q2.16
   * - filter sum
     - 40-bit signed, Q3.31
   * - P_b, DELTA, P_b + DELTA
     - unsigned, units of 2^-30 (38, 32 and 39 bits)
   * - local time, timestamps
     - 32 bits: 24-bit tick index and 8-bit fraction
   * - theta, rho
     - 48 bits: 24 integer and 24 fraction bits of a tick
   * - epsilon
     - 24-bit signed, units of 2^-32 tick per tick
   * - a, b, latency
     - 32-bit signed, units of 2^-8 tick

Every rounding is half up. A value is rounded to s fewer fraction bits by
adding 2^(s-1) and shifting right arithmetically by s. We write rnd(x, s) for
this, and sat_n(x) for clamping x to the range of an n-bit signed number.
Saturated values are clamped, never wrapped. Serial comparison on n bits
calls a newer than b when (a - b) mod 2^n lies in 1 to 2^(n-1) - 1.

Signal path
-----------

Every microphone transfer is one tick n, where n is the 24-bit tick index
that TICK_COUNT held before the transfer. A frame is 32 ticks: frame k holds
the ticks 32k to 32k + 31, and a packet's sequence number is k mod 2^16. The
settings of the tick are the active settings after the tick's apply point
(see the agreement rules).

#. The fixed beam is y[n] = sat16(rnd(sum over k = 0..15 of h_f[k] x_f[n-k]
   + h_r[k] x_r[n-k], 14)). The 32 products are 32 bits and the sum is exact
   in 40 bits.
#. y[n] is written into the frame buffer at position n mod 32, and y[n] and
   x_f[n] into the delay store. y_d[n] = y[n-D] and x_d[n] = x_f[n-D] are
   read from it. The delay store is addressed by its own count of transfers,
   so n-D means the D-th transfer before, whatever TICK_COUNT writes
   happened in between.
#. The resampler forms v[n] from the jitter buffer at the read position
   rho[n] = I + f (see the time base). With p the upper 6 bits of f and r_j
   the remote sample in slot (I - 3 + j) mod 256, v[n] = sat16(rnd(sum over
   j = 0..7 of RS[p][j] r_j, 15)). v[n] is valid when the link is LOCKED and
   all 8 slots are valid.
#. b[n] = sat16(y_d[n] - v[n]) when v[n] is valid. Otherwise b[n] = 0 and
   its valid flag is clear. P_b[n] = P_b[n-1] + b[n]^2 - b[n-64]^2 is the
   exact sum of b^2 over b[n-63] .. b[n].
#. The pass updates every tap with the step s[n-1] of the previous tick and
   then filters with the updated coefficient. For k = 0..63, w_k =
   sat32(w_k + d_k - l_k) with d_k from s[n-1] and b[n-1-k] (below) and the
   leak l_k = w_k >> LEAK_SHIFT (arithmetic shift) when LEAK_SHIFT is not 0
   and s[n-1] was allowed, else 0. l_k uses the LEAK_SHIFT of tick n-1,
   which formed s[n-1]. The filter coefficient is wq_k =
   sat18(rnd(w_k, 14)), the sum is acc = sum over k of wq_k b[n-k], and
   z[n] = sat16(y_d[n] - rnd(acc, 16)).
#. The step s[n] is formed from z[n] and P_b[n] for the next pass.
#. The base of the output is z[n] in binaural mode, y_d[n] in local mode and
   x_d[n] in bypass. The mix is o = sat16(base + rnd(ETA (x_d[n] - base),
   8)), and a crossfade (below) may blend two mixes.

The fixed-beam coefficient has no sign check of its own, so a coefficient of
-2.0 is legal. The sum needs 37 of its 40 bits at full scale. x histories,
the b history and the delay store read as zero at positions not written
since reset. An invalid b enters the b history as zero with its valid flag
clear.

Step and update
---------------

The step is the normalized update of Lintel-AFC, applied to b and z:

- den = P_b[n] + DELTA, with a DELTA of zero taken as 1.
- q is the position of the leading one of den (0 to 38), and i is the 6 bits
  below it (bits q-1 .. q-6, with zeros below bit 0 where q < 6).
- r = RECIP[i], where RECIP[i] = round(2^23 / (129 + 2i)) (rounded half up).
- The mantissa is m = rnd(z[n] r, 16), and the shift is t = min(MU_SHIFT +
  q - 30, 32).
- The update of tap k in the next pass is d_k = rnd(m b[n-k], t) for t > 0
  and d_k = m b[n-k] 2^-t for t <= 0.

The step is allowed, and m is as above, only when ADAPT is set, the
effective mode of tick n is binaural (the fade target, see below) and all 64
b[n-63] .. b[n] are valid. Otherwise m = 0 and no coefficient moves, and no
leak applies. An update whose exact sum w_k + d_k - l_k lies outside 32 bits
is saturated and counted in SAT_UPDATE, once per tap.

The resampler table
-------------------

RS[p][j] for the 64 phases p and 8 taps j is a constant table generated from
the rules module. For the phase offset f_p = p / 64 and t = j - 3 - f_p, the
prototype is g(t) = 0.9 sinc(0.9 t) K(t), where sinc(x) = sin(pi x) / (pi x)
and K is a Kaiser window with beta 6 over -4 <= t <= 4. Each phase is scaled
so that its 8 values sum to 1, then rounded half up to Q1.15 and clamped to
the 16-bit range. Phase 0 is not a plain delay, because the cutoff of 0.9
times Nyquist leaves a small spread over the neighbours. The table is
``rtl/lntl_bf_rs_pkg.sv``, written by ``dv/model/bf_gen_tables.py``.

Time base
---------

- TICK_COUNT holds the index of the next tick. It counts up by one at every
  microphone transfer, modulo 2^24. The host may write it while LINK_EN is
  clear. A write that completes in the cycle of a transfer gives that tick
  the old value, and the written value becomes the next index.
- c counts the cycles since the last microphone transfer: it is 0 in the
  cycle of a transfer and counts up by one each cycle after, saturating at
  65,535. It starts saturated after reset.
- The local time in a cycle is the 32-bit value {n_last, frac}, where n_last
  is the index of the last tick taken (TICK_COUNT - 1, including a transfer
  in that cycle) and frac = min(255, (c TICK_RECIP) >> 16).
- A timestamp is the local time in the cycle of a handshake: the first word
  of a TX packet leaves, or the first word of an RX packet is taken.

Offset and rate
---------------

Each side keeps a TX table and an RX table of 8 entries each, indexed by the
low 3 bits of a sequence number. An entry holds the 16-bit sequence number,
the 32-bit timestamp and a valid bit.

- The TX table records every packet sent, at its first word.
- The RX table records the RX time of an accepted packet only when the packet
  is newer than every packet accepted before it (serial comparison on 16
  bits). An entry whose sequence number already matches is never
  overwritten.
- Both tables are cleared by reset, while LINK_EN is clear, and on entering
  LOST.

The echo fields of a header name the packet that was the newest accepted one
before the newest was accepted, with its RX time. The newest packet is not
echoed, because whether it arrived before the pass that builds the header
depends on its own jitter. An echo of the newest would then favour early
arrivals whenever packets reach the peer near that pass, and b would be
biased short for hundreds of frames. The packet before the newest is chosen
by the arrival of a later packet, so its own transit time is not selected.
The echo record (the newest packet and the one before it) is cleared with
the tables, and it is written with the RX table entry in step 4 of the
packet processing.

The echoed packet is older than the newest, so its TX entry must survive
longer. Without loss the echo is at most six frames old at a one-way
latency of 4 ms (two frames), and its entry is always found. At that latency
the entry is still found when one frame is lost between the echoed packet
and the packet after the newest, but with two lost (every other packet, for
example) the lookup can miss, depending on the phase of the two ears. A
lookup that misses gives no measurement, as a lost packet does.

From an accepted packet P that is newer than every packet accepted before
it, with PREV_VALID and ECHO_VALID set, the receiver looks up its RX table at
PREV_SEQ and its TX table at ECHO_SEQ. When both entries are valid and match
the sequence numbers, the measurement is complete:

- a = RX(PREV_SEQ) - PREV_TX_TIME and b = ECHO_RX_TIME - TX(ECHO_SEQ),
  each modulo 2^32 and read as signed.
- theta_meas = (a - b) 2^15, a 48-bit value in units of 2^-24 tick, formed
  from the exact 33-bit difference.
- LATENCY = (a + b) >> 1, from the exact 33-bit sum, arithmetic shift.

A packet that is not newer than every packet before it, or whose lookups
fail, gives no measurement.

The loop holds theta (48 bits) and epsilon (24 bits). The first complete
measurement in ACQUIRE is the snap: theta = theta_meas, epsilon is kept, the
jitter buffer is cleared, SNAPPED is set and the measurement count m and the
in-tolerance run are cleared. Each later complete measurement increments m
(saturating at 255) and forms e = theta_meas - theta modulo 2^48, read as
signed.

- While LOCKED, a measurement with |e| > UNLOCK_TOL 2^16 is an outlier. It
  is counted in OUTLIERS and not fed to the loop, and the fourth outlier in a
  row makes the state LOST. Any other measurement clears the outlier run.
- A fed measurement uses the gains (kp, ki) of its gear (below). theta =
  theta + clamp(e >> kp, -2^22, 2^22) modulo 2^48, and epsilon =
  clamp(epsilon + ((e 2^8) >> ki), -2^22, 2^22). The shifts are arithmetic.
- The in-tolerance run counts fed measurements with |e| <= LOCK_TOL 2^16 in a
  row, saturating at 16, and is cleared by any other.
- In ACQUIRE, when m >= ACQ_COUNT and the run is 16 after a measurement, the
  state becomes LOCKED.

The gear g of a measurement is the number of the bounds ACQ_COUNT >> 3,
ACQ_COUNT >> 2 and ACQ_COUNT >> 1 that m exceeds, with m already
incremented for that measurement. The gains step from (KP_ACQ, KI_ACQ)
toward (KP, KI), and they narrow from gear to gear when KP_ACQ <= KP and
KI_ACQ <= KI:

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Gear
     - kp
     - ki
   * - 0
     - KP_ACQ
     - KI_ACQ
   * - 1
     - min(KP_ACQ + 1, KP)
     - min(KI_ACQ + 2, KI)
   * - 2
     - min(KP_ACQ + 2, KP)
     - min(KI_ACQ + 4, KI)
   * - 3
     - KP
     - KI

The sums are exact (6 bits), so a gain near 31 is capped, never wrapped.
Per frame, the loop is a PI loop with proportional gain 2^-kp and integral
gain 2^(5-ki) on the drift. At the reset values the bounds are 20, 40 and
80, and the gears are (3, 11), (4, 13), (5, 15) and (5, 16), with natural
frequencies of 1/8, 1/16, 1/32 and 2^-5.5 per frame and damping 0.5, 0.5,
0.5 and 0.71.

The gears exist for epsilon. The measurement noise with a jitter of +-1 tick
each way is about 0.41 tick RMS, and the wide acquisition gains that pull
theta and epsilon in quickly leave epsilon hundreds of ppm off. Stepping
the bandwidth down in halves lets each gear start from the estimate of the
one before. While ACQ_COUNT is unchanged since the snap, the last
ACQ_COUNT / 2 measurements before LOCKED run at the tracking gains, so at
the reset ACQ_COUNT epsilon has settled by the time LOCKED is declared. With
a small ACQ_COUNT LOCKED can come first.
With ACQ_COUNT below 8 gear 0 is never used, and with ACQ_COUNT below 2
every measurement uses KP and KI.

While SNAPPED, at every tick and before anything else in the pass, theta =
theta + rnd(epsilon, 8) modulo 2^48. The read position is then rho[n] =
(n - D) 2^24 - theta modulo 2^48, its integer part I is bits 47:24 and its
fraction f bits 23:0. Because the correction is clamped to a quarter tick
and epsilon to 2^-10, I advances by 0, 1 or 2 per tick and never moves back
while SNAPPED. A pass feeds at most two measurements (one per staging
buffer), so rho moves by 1 - epsilon and at most two clamped corrections
between ticks, which lies between 0.499 and 1.501 ticks.

Link states
-----------

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - State
     - Entered when
     - Output and packets
   * - OFF
     - reset, or LINK_EN clear
     - local fallback, no packets sent, received packets dropped uncounted
       after the checks
   * - ACQUIRE
     - LINK_EN set, or the tick after LOST
     - local fallback, one packet per frame, snap on the first complete
       measurement
   * - LOCKED
     - m >= ACQ_COUNT and 16 measurements in a row within LOCK_TOL
     - the active mode
   * - LOST
     - LINK_TIMEOUT frames with no accepted packet, 4 outliers in a row, or
       a confirmed restart of the other side
     - local fallback for that tick, then ACQUIRE

Entering LOST counts LINK_LOSSES and sets IRQ_STATUS.LINK_LOST (and
PEER_RESTART with RESTARTS for a restart). It clears SNAPPED, the jitter
buffer, both timestamp tables, the echo record, the last accepted sequence
number and the restart candidate. epsilon and the agreement state are kept.
Clearing LINK_EN does the same without counting, and the state is OFF.

The silence count counts the local frame starts (ticks with n mod 32 = 0)
since the last accepted packet, and is cleared by an accepted packet and on
entering ACQUIRE. When it reaches LINK_TIMEOUT in ACQUIRE or LOCKED, the
state becomes LOST. Packets are processed before this check in a pass, so a
packet accepted at the frame start of the expiry prevents it.

Pass order
----------

The pass of tick n does the following in this order. The hardware may
overlap steps that do not share state, but the result is as if in this
order.

#. The time base: the tick index, TICK_COUNT and c, and the settings of the
   tick. A state LOST left by the previous pass becomes ACQUIRE.
#. The loop's per-tick step and rho[n], when SNAPPED. The window base is
   W[n] = I - 3, and every slot of the jitter buffer below W[n] that was not
   yet freed is freed.
#. The staged packets whose last word was taken before the cycle of the
   transfer, in the order of arrival, each completely (see the packet
   processing below).
#. The silence count and the LINK_TIMEOUT check at a frame start.
#. The agreement: the release of a held PROPOSE, then the apply point.
#. The effective mode and the crossfade.
#. The signal path, with the resampler reading slots W[n] .. W[n] + 7.
#. The output into the FIFO, the counters, and at the last tick of a frame
   (n mod 32 = 31) the packet of that frame is queued.

Packet processing
-----------------

A staged packet that passed the length, CRC and version checks is processed
in the pass that follows its last word. While the link is OFF it is dropped.
Otherwise, in order:

#. Restart check. While SNAPPED, the expected frame of a packet with RX time
   t is k_exp = ((t_int - theta_int - LATENCY_int) >> 5) - 1 on 24 bits,
   where t_int is bits 31:8 of t, theta_int bits 47:24 of theta and
   LATENCY_int = LATENCY >> 8. The packet is a restart candidate when SEQ
   differs from k_exp mod 2^16 by more than 8 (serial on 16 bits). At any
   time, a packet with FRESH set is a candidate when it is newer than the
   last accepted packet and a packet with FRESH clear was accepted since the
   last reset, LINK_EN rise or LOST. A fresh packet that is not newer was
   merely overtaken, so it is not a candidate. A candidate is dropped and
   makes the link suspect. A second candidate while suspect confirms the
   restart: it is dropped too, and the state becomes LOST. Every accepted
   packet clears suspect.
#. The packet is accepted: RX_PACKETS counts and the silence count is
   cleared. A D that differs from the local D sets IRQ_STATUS.D_MISMATCH.
#. Classification, against the last accepted sequence number L (serial on 16
   bits, d = SEQ - L): the first packet since reset, LINK_EN rise or LOST is
   in order. d = 1 is in order. d > 1 is a gap, and RX_LOST_FRAMES counts
   d - 1. d = 0 is a duplicate. For d < 0 the packet's slots decide (below):
   late when its first slot is below W[n] or the state is not SNAPPED,
   duplicate when all 32 slots are valid, reordered otherwise. L takes SEQ
   when d > 0 or for the first packet. A packet is newer than every packet
   accepted before it exactly when L takes its SEQ. LINK_TIMEOUT is at most
   255 frames, far below half the sequence space, so a fade ends in LOST,
   which clears L, before the serial comparison could fail.
#. The measurement and the loop, then the RX table entry and the echo
   record, for a packet that is newer than every packet before it. The
   measurement's lookup of ECHO_SEQ in the TX table also tells the
   agreement whether the packet echoes a packet sent since this side's
   reset. When the measurement makes
   the state LOST, the packet's later steps still run, after the clearing,
   so the packet is the newest of the echo record and no echo is held.
#. The agreement fields of a packet that is newer than every packet before
   it (see the agreement rules), and the PEER register takes its epochs. Older packets are never used for
   agreement, so a side never takes an older view of its peer.
#. The payload commit (see the jitter buffer), unless the state is not
   SNAPPED or this packet, or an earlier one in the same pass, made the
   snap.

Jitter buffer
-------------

The jitter buffer holds 256 remote samples with a valid bit each. The remote
sample with remote tick index r sits in slot r mod 256, so frame k fills the
32 slots from 32k mod 256. The frame of a packet with sequence number SEQ has
the remote index 32 K, where K is the 19-bit frame number nearest to I >> 5
whose low 16 bits are SEQ.

- The write window of a pass is W[n] to W[n] + 255. A frame is written only
  when its 32 slots lie wholly in the write window, and then only into its
  slots that are invalid. A valid slot in the window already holds the same
  sample, so it is never overwritten.
- A frame whose first slot is below W[n] is late: it is dropped and counted
  in RX_LATE. A frame that reaches past W[n] + 255 is dropped and counted in
  RX_LATE too.
- The redundant copy of a packet holds frame SEQ - 1. It is written into
  those of its slots that lie in the write window and are invalid, whatever
  the class of the packet's own frame, and a copy that writes at least one
  slot counts in RX_REFILLED.
- A slot is freed (its valid bit cleared) when W passes it, and the whole
  buffer is cleared at the snap, at LOST and while LINK_EN is clear.
- Because the pass reads slots W[n] to W[n] + 7 after the commit and frees
  only below W[n], a pass never reads a slot that a later commit of the same
  pass would write, and a write never meets an unread sample.

A lost frame that no redundant copy refills leaves its slots invalid. Every
tick whose resampler window touches one of them gets b = 0 and counts in
CONCEALED, and adaptation is held until the invalid b has left the 64-entry
window.

Settings agreement
------------------

The synchronized settings are one word: MODE, ADAPT, MU_SHIFT, LEAK_SHIFT and
ETA. The rules below come from the Murphi models of the agreement, written
and run before the RTL of the agreement, RX and jitter-buffer units (see
Protocol models for what the models checked and what they did not). Each
side holds:

.. list-table::
   :header-rows: 1
   :widths: 24 50 26

   * - State
     - Contents
     - After reset
   * - active
     - epoch and settings word
     - epoch 0, reset settings
   * - pending
     - valid, epoch, settings word, apply frame T (in the owner's frames)
     - invalid
   * - FRESH
     - the active is still the reset value
     - set
   * - confirmed
     - an accepted peer packet echoed a packet this side sent since its
       reset
     - clear
   * - held PROPOSE
     - valid and settings word of a PROPOSE waiting for confirmation, and
       the frame starts it has waited
     - invalid
   * - peer counter
     - counter of the newest epoch in the last accepted non-fresh peer
       packet
     - 0

An epoch is 16 bits: a 15-bit counter in bits 15:1 and the owner's side in
bit 0 (left = 1). Epoch a is newer than b when d = (a - b) mod 2^16 lies in
1 to 2^15 - 1, or when d = 2^15 and bit 15 of a is set, so the order is total
for distinct epochs. A peer epoch is newer than everything a side holds when
it is newer than the active and, with a pending held, newer than the
pending. The counters of two proposals that cross are equal, and the left one
wins by its side bit.

Proposals
~~~~~~~~~

- A PROPOSE is refused (PSLVERR, no effect) while the side holds a pending
  or a held PROPOSE, or while the counter of its active is 2^13 or more
  ahead of the peer counter. The last rule keeps every pair of live epochs
  closer than half the space, where the order is transitive.
- Otherwise, with LINK_EN set and the side not confirmed, the PROPOSE
  completes and is held (STATUS.PROPOSE_HELD). Otherwise it is issued at
  once.
- Issuing takes the counter of the active plus one (modulo 2^15), the
  side's own bit, and T = (TICK_COUNT >> 5) + LEAD on 16 bits. Every newer
  epoch that the side has seen was adopted, so the active is the newest it
  knows.
- A held PROPOSE is issued when the first confirming peer packet has been
  accepted, after that packet's agreement fields were taken. If the packet
  left a pending, the held PROPOSE is dropped and IRQ_STATUS.PROPOSAL_LOST
  is set. After LINK_TIMEOUT frame starts without confirmation, the held
  PROPOSE is issued in step 5 of that pass.

Confirmation needs an echo, not just any peer packet. A packet that the peer
sent before this side's reset can still be in flight, and the peer may have
adopted an epoch of this side's previous life after sending it. Only a packet
that echoes one of this side's packets since its reset was sent after the
peer heard the new life. The TX table is cleared at reset, so an echo that
matches a valid entry of the table confirms. Sequence numbers of the new
life can repeat those of the old one, and an old packet echoed by a peer
that has not yet seen the restart then matches as well. The restart check
does not catch a fresh life whose first packets are not newer than the last
accepted one while the receiver is not SNAPPED, so such a false match can
confirm and measure.

Confirmation after a reset needs two of this side's packets accepted by the
peer and the peer's next header. A peer that was LOCKED first drops two
packets as restart candidates, so at 4 ms confirmation comes about nine
frame starts after the first packet is sent, and a LINK_TIMEOUT of nine or
less then issues a held PROPOSE unconfirmed. A side whose LINK_TIMEOUT is 1 enters LOST at nearly
every frame start, rarely holds an echo, and then the peer cannot snap.

Adopting a peer packet
~~~~~~~~~~~~~~~~~~~~~~

The fields of a packet that is newer than every packet before it are taken
in this order:

#. From a non-fresh packet, a fresh side takes the peer active as it stands,
   whatever its epoch, and clears FRESH. A pending it holds that is not
   newer than the new active is dropped. This is an apply.
#. The peer active, from a non-fresh packet only:

   - The same epoch as the active with other settings: the side that does
     not own the epoch takes the owner's settings at once and counts
     EPOCH_CONFLICTS. The owner keeps its own.
   - Newer than everything held: it becomes the active at once and counts in
     LATE_APPLIES. A held pending is dropped.
   - The same epoch as the held pending: the pending applies at its own
     point. With other settings, the side that does not own the epoch takes
     the owner's settings into the pending.

#. The peer pending, from any such packet:

   - Newer than everything held, with no pending held: it is held, with the
     peer as owner.
   - Newer than everything held, with the counter of the held pending (a
     crossing): it replaces the held pending. If the replaced pending was
     the side's own, IRQ_STATUS.PROPOSAL_LOST is set.
   - Newer than everything held, with another counter: the held pending is
     applied at once (counted in LATE_APPLIES), and the peer pending is
     held.
   - The same epoch as the held pending with other settings: the side that
     does not own the epoch takes the owner's settings.

#. The peer counter is taken from a non-fresh packet. A packet that confirms
   the side sets confirmed and releases a held PROPOSE (above).

A fresh packet's active is never taken, because it is only the reset value.
Its pending is taken by the rules above.

Applying
~~~~~~~~

- The owner applies its pending at the first tick whose delayed frame
  ((n - D) >> 5, low 16 bits) is T or later, where "T or later" means
  (frame - T) mod 2^16 < 2^15. A pending taken late is therefore applied at
  once.
- The other side applies it at the first tick whose read position's frame
  (I >> 5, low 16 bits) is T or later, and at the apply point of the same
  pass when its link is not LOCKED.
- Every apply clears FRESH, sets IRQ_STATUS.APPLIED and starts a crossfade
  when it changes the effective mode.
- LEAD must let the losing side of a crossing hear the winner before its
  own T. The two proposals can be one trip apart, so LEAD x 32 + D must
  cover twice (32 + the largest one-way latency + jitter) ticks. At 4 ms, a
  jitter of one tick and D = 128 that is 194 ticks, so LEAD >= 3 frames.
  The reset value is 8.

Within a pass the packets come first, in arrival order, then the release of
a held PROPOSE, then the apply point. A PROPOSE write waits for the end of a
pass, so it sees the state that the pass left. The hardware updates its
registers once per cycle, and where an apply, an adoption and a PROPOSE meet
the result equals this order: the apply, then the adoption against what the
apply left, then the PROPOSE, which is refused if a pending is then held.

Modes and crossfade
-------------------

The effective mode is the active MODE, except that binaural falls back to
local while the link is not LOCKED. MODE 3 cannot be written locally, and a
MODE 3 that arrives in a peer's settings word is stored as received and
acts as local. When the effective mode of a tick
differs from the fade target, a crossfade starts at that tick from the fade
target (the mode just reached, when a fade is cut short) to the new mode.
For the 32 ticks k = 1..32 of the fade, o = sat16(o_from + rnd((o_to -
o_from) k, 5)), where o_from and o_to are the mixes of the two modes. From
k = 32 on, o = o_to. STATUS.FADING is set while k < 32.

Every output is delayed by D ticks in every mode, so a mode change never
moves the audio in time.

TX packets
----------

- The packet of frame k is queued at the end of the pass of tick 32k + 31
  when LINK_EN was set at its transfer. A packet queued before LINK_EN is
  cleared is still sent, but no TX timestamp is recorded while LINK_EN is
  clear. Its payload is the frame buffer, and with
  CTRL.REDUNDANT (sampled at that tick) its redundant copy is the frame
  buffer of the frame before, whether that frame was sent or not. Positions
  that no tick has written since a TICK_COUNT write carry undefined samples.
- The TX side holds one packet in progress and one waiting. A packet is in
  progress from the cycle its first word is offered (TVALID rises) until its
  last word leaves. A packet is offered in the cycle after it is queued when
  nothing is in progress, and otherwise in the cycle after the last word of
  the packet in progress.
- A packet queued while another waits replaces it, and TX_REPLACED counts.
- The header takes the state that the pass which queued the packet left:
  the sender's side, FRESH, link state, D, the echo of the packet that was
  newest before the newest accepted one (ECHO_SEQ, ECHO_RX_TIME,
  ECHO_VALID), and the active and pending settings.
  Only PREV_SEQ, PREV_TX_TIME and PREV_VALID are filled when the packet is
  offered, from the last packet whose first word left before that cycle.
  A pass may run while a packet is offered, so this keeps every header
  field independent of the cycles inside a pass.
- PREV_VALID is clear after reset, LINK_EN rise and LOST until a packet
  has been sent, and ECHO_VALID until two packets have been accepted that
  were each newer than every packet accepted before them.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Condition
     - Action
     - Reported
   * - bad CRC, length or version on RX
     - packet dropped
     - RX_BAD_CRC, RX_BAD_LENGTH, RX_BAD_VERSION
   * - duplicate, late or reordered packet
     - duplicate and late frames not written, reordered written
     - RX_DUPLICATE, RX_LATE, RX_REORDERED
   * - gap in the sequence
     - missing frames concealed when read
     - RX_LOST_FRAMES
   * - restart of the other side, confirmed by a second packet
     - LOST, then ACQUIRE
     - RESTARTS, LINK_LOSSES, IRQ_STATUS.PEER_RESTART
   * - measurement outlier while LOCKED
     - not fed, 4 in a row make LOST
     - OUTLIERS
   * - lost frame refilled by a redundant copy
     - written if still in the window
     - RX_REFILLED
   * - PROPOSE while a pending or a PROPOSE is held
     - PSLVERR, no effect
     - none
   * - no accepted packet for LINK_TIMEOUT frames
     - LOST, then ACQUIRE
     - LINK_LOSSES, IRQ_STATUS.LINK_LOST
   * - resampler window on an invalid slot while LOCKED
     - b = 0, adaptation held
     - CONCEALED
   * - waiting TX packet replaced
     - newer frame sent
     - TX_REPLACED
   * - D in a peer packet differs from the local D
     - processing goes on
     - IRQ_STATUS.D_MISMATCH
   * - own pending loses to a crossing peer proposal
     - the peer's is held
     - IRQ_STATUS.PROPOSAL_LOST
   * - equal epochs with different settings
     - the non-owner takes the owner's settings
     - EPOCH_CONFLICTS
   * - peer active applied without its pending
     - applied at once
     - LATE_APPLIES
   * - update or output saturated
     - saturate
     - SAT_UPDATE, SAT_OUTPUT
   * - APB access to an unmapped address, a write to a read-only register, a
       refused write
     - PSLVERR, no effect
     - none

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Target
     - Figure
   * - bit-exact
     - output samples, every TX packet word, the counters and the theta and
       epsilon readback equal the model on fixed seeds, for one instance
       against a scripted peer and for two instances joined by the link
       model
   * - pass
     - at most 256 cycles from the microphone transfer to the output beat
   * - order
     - one output sample per microphone sample, in order, through loss,
       corruption, duplication, reordering, link silence, a peer reset and
       mode changes
   * - synchronization
     - with a rate offset up to +-250 ppm, a one-way latency of 0.5 to 4 ms
       and a per-packet jitter uniform within +-1 tick: LOCKED within 256
       frames of the first packet that the instance accepts, then an
       alignment error of at most 0.1
       tick RMS over the first 100 frames after LOCKED and over any longer
       span that starts at LOCKED, and at most 0.5 tick peak
   * - agreement
     - with no loss both sides apply a proposal on the same frame; with
       loss, both hold the same active settings within 2 frames after one
       packet has passed each way
   * - noise reduction
     - in the two-ear scene, an SNR improvement over the ear's own front
       microphone, over the last second of 4 s, of at least 10 dB at the ear
       nearer the noise and at least 6 dB at the far ear (fixed-point
       model), with the fixed-point model within 0.5 dB of the float64 model
       at each ear
   * - packet loss
     - with REDUNDANT set and D covering two frames, one lost packet changes
       no output sample; without redundancy, the SNR improvement over the
       next 4,096 ticks is reported
   * - clock
     - 533 MHz at the ASAP7 slow and fast corners

The alignment error is the difference between theta and the true offset of
the two tick counters at the same instant, sampled at every local tick from
the first LOCKED tick on. The first 100 frames are 3,200 ticks, and the RMS
over them includes whatever the lock left unsettled.

Two-ear scene
-------------

The scene is made at 16 kHz in free field. Each ear has two microphones 10 mm
apart on the front-back axis, and the ears are 0.18 m apart. The talker
(speech-shaped noise at -30 dBFS) is straight ahead, and a white-noise source
is at 90 degrees to the left, at 0 dB SNR at the left front microphone. The
far (right) ear gets the source 6 dB down and delayed by the interaural time.
Delays are fractional and applied exactly. The fixed beams are a
delay-and-subtract cardioid per ear, with the coefficients written by the
model. SNR is measured by shadow filtering: the talker and the noise each
pass through the same time-varying filters as their sum. The link latency is
2 ms each way with jitter uniform within +-1 tick, D = 128, ETA = 0, and
MU_SHIFT and the loop gains are at their reset values.

Protocol models
---------------

The agreement and the pass schedule were model-checked in Murphi before the
RTL of the agreement, RX and jitter-buffer units was written. ``make model``
runs the models outside CI, each run a configuration of its own within 300 s
of CPU time. The verification notes give every run with its sizes, state
count and result.

- The messages model holds two sides, a link of one packet in flight each
  way that may drop, proposals from both hosts, a reset of either side, and
  the wrap of 3-bit sequence numbers, apply frames and epoch counters. It
  checks that no epoch is held with two settings, that epochs never go back
  except through reset, that the ears agree once a packet has passed each
  way after the last proposal, and that nothing deadlocks.
- The pipeline model steps one instance cycle by cycle through the pass
  schedule above, with the two staging buffers, the slot frees, the commit,
  the apply point and the PROPOSE wait. It checks that no invalid slot is
  read as valid, that no commit writes a valid slot or one already read,
  that a staged packet is committed once, and that the agreement registers
  end as the sequential order of this section gives.
- A third small model checks the single-cycle update of the agreement
  registers against the order apply, adoption, PROPOSE.

What the models decided is written into the rules above: the held PROPOSE
waits for an echo of this side's packets, not for any peer packet, because
a packet sent before the reset can still arrive after it; FRESH ends at the
first apply or at the first non-fresh active taken; the tie at half the
epoch space is broken by bit 15; PROPOSE is refused 2^13 counters ahead of
the peer; agreement fields are taken only from packets newer than every one
before; a fresh packet is a restart candidate only when it is newer than the
last accepted one; and LEAD has the lower bound given above.

The models leave out two packets in flight (so reordering and duplication),
a second PROPOSE of the same host within a trace, the clock rate offset, the
outlier path, LINK_TIMEOUT ending a lock, packets that a side sent before
its own reset, false echo matches, PROPOSAL_LOST and the counters. Each
counterexample found with one rule removed is replayed by a top-level test
with the rule in place:

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Rule removed
     - Scenario and wrong outcome
     - Test
   * - PROPOSE held until confirmed
     - Right proposes and left holds the pending. Right resets and its host
       proposes at once. Right issues the same epoch again with other
       settings.
     - ``test_bf_review.murphi_reset_while_pending``, both orders of arrival
   * - PSLVERR while a pending is held
     - Right proposes P1 and left holds it. Right's host proposes P2, which
       replaces P1 on right only. Left applies P1 at once and holds P2, and
       the ears differ with no packet lost.
     - ``test_bf_review.murphi_second_propose_refused``
   * - the fresh restart test only for newer packets
     - A fresh packet overtaken by a non-fresh one was taken for a restart.
     - ``test_bf_review.murphi_fresh_overtaken``

At 2-bit counters the messages model also found a trace in which the ears
stood on epochs exactly half the space apart after a packet had passed each
way. The same trace finds no error at 3-bit counters, because the gap it
builds is two counters, a quarter of that space and a negligible part of the
15-bit space, so no rule was changed for it. No top-level test replays it.
