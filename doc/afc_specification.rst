Lintel-AFC specification
========================

Lintel-AFC is an adaptive acoustic feedback canceller for one ear of a hearing
aid. It takes the two microphone signals and the receiver signal that the
forward path produces. It subtracts an estimate of the acoustic feedback from
each microphone, adds a low-level probe noise to the receiver signal, and
adapts the feedback estimate against that probe only. Because the probe is
uncorrelated with the incoming sound, the estimate is not biased by tonal or
otherwise predictable input. A canceller that adapts against the receiver
signal itself fails exactly there.

The block is usable alone. Its top is ``lntl_afc`` with its own file list
(``rtl/lntl_afc.f``), register header (``lntl_afc_regs.h``) and tests. It runs
on one 533 MHz clock (``clk_i``) with one synchronous active-low reset
(``rst_ni``) and uses no RAM macros. Ports, registers and the order of
meeting requests are given in the interface notes (``doc/afc_interface.rst``).
The bit-exact rules live in one Python module, ``dv/model/afc_rules.py``,
which the fixed-point model, the tests and the generator of the RTL's
reciprocal table import.

Signal model
------------

The block is paced by the microphone stream. Every microphone transfer is one
tick n. The nominal sample rate is 16 kHz and the block sustains up to one
tick every 256 cycles (2.08 MHz). On tick n, with the settings sampled at the
transfer:

#. The error samples are e_c[n] = sat16(y_c[n] - yhat_c[n]) for the channels
   c = 0, 1, where yhat_c[n] was formed by the pass of tick n-1.
#. g[n] is taken from the forward FIFO (zero during prefill or on an
   underrun), w[n] is the probe sample, and u[n] = sat16(g[n] + w[n]) goes to
   the receiver output. u[n] and w[n] are written into the histories at
   position n mod 128.
#. The step of each channel is formed from e_c[n], P_w[n], DELTA and
   MU_SHIFT. P_w[n] is the exact sum of w^2 over w[n-D-63] .. w[n-D], formed
   by the pass of tick n-1.
#. One pass over every tap k = 0..63 of both channels updates
   f_c,k += s_c w[n-D-k], with saturation, and accumulates
   yhat_c[n+1] = sum over k of f_c,k u[n+1-D-k] with the updated
   coefficients. The same pass sums P_w[n+1] over w[n+1-D-k], which are the
   w entries at the u read positions.
#. The envelope follower takes g[n], and the monitor takes y_c[n] and e_c[n].

D is the bulk delay (DELAY, 1 to 64 ticks). It absorbs the converter and
acoustic dead time, so the 64 taps model only the active part of the path.
Because D is at least 1, yhat_c[n+1] uses nothing newer than u[n] and is ready
before tick n+1. The histories hold 128 entries, which covers the oldest
reads, u[n-126] and w[n-127], at D = 64. After reset the histories, the
coefficients, yhat and P_w are zero, and the tick count n starts at 0. A
history position that was never written since reset reads as zero.

Number formats
--------------

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - y, g, w, u, e, yhat
     - 16-bit two's complement, Q1.15
   * - coefficient f_c,k
     - 32-bit signed, Q2.30
   * - filter coefficient
     - 18-bit signed, Q2.16
   * - filter sum
     - 40-bit signed, Q3.31
   * - P_w, DELTA, P_w + DELTA
     - unsigned, units of 2^-30 (38, 32 and 39 bits)
   * - Py_c, Pe_c
     - unsigned, 31 bits, units of 2^-30
   * - envelope
     - unsigned, 24 bits, Q1.23
   * - probe level, PROBE_MIN, PROBE_MAX
     - unsigned, 15 bits, Q0.15
   * - PROBE_RATIO
     - unsigned, 16 bits, Q0.16

Every rounding is half up. A value is rounded to s fewer fraction bits by
adding 2^(s-1) and shifting right arithmetically by s. We write rnd(x, s) for
this, and sat_n(x) for clamping x to the range of an n-bit signed number.
Saturated values are clamped, never wrapped.

Filter
------

The filter multiplies each updated coefficient, reduced to Q2.16, by a
receiver sample:

- fq = sat18(rnd(f, 14)). Without the saturation a coefficient of 0x7FFFE000
  or above would round to +2.0, which wraps to -2.0 in 18 bits and turns the
  coefficient's sign.
- The 64 products fq u are 34 bits and their sum is exact in 40 bits.
- yhat = sat16(rnd(sum, 16)).

Step and update
---------------

The step is formed once per tick and channel, before the pass:

- den = P_w[n] + DELTA, with a DELTA of zero taken as 1.
- p is the position of the leading one of den (0 to 38).
- i is the 6 bits below the leading one, that is bits p-1 .. p-6 of den, with
  zeros below bit 0 where p < 6.
- r = RECIP[i], where RECIP[i] = round(2^23 / (129 + 2i)) is 2^16 / m for the
  middle m of the interval, a 16-bit value.
- The step mantissa is m_c = rnd(e_c[n] r, 16), which fits 16 bits.
- The shift is t = min(MU_SHIFT + p - 30, 32), the same for both channels.

The update of tap k of channel c is then

- d = rnd(m_c w[n-D-k], t) for t > 0, and d = m_c w[n-D-k] 2^-t for t <= 0;
- f_c,k = sat32(f_c,k + d).

This equals mu e_c w / (P_w + delta) with mu = 2^-MU_SHIFT, to within the
table's precision. A shift of 32 or more gives zero for every product, so the
clamp does not change a result. An update whose exact sum lies outside the
32-bit range is saturated and counted in SAT.

The step mantissa of a channel is zero, so no coefficient moves, unless EN,
PROBE and ADAPT are all set. It is also zero for a channel whose coefficients
are restored in this pass. With the probe off, the history still holds older
non-zero w, so the update is switched off explicitly rather than through w.

P_w is exact because the pass of tick n-1 read w at the positions of its u
reads, n-D-k, and those are the update window of tick n. It follows a change
of D by itself and has no running sum that could drift. When the probe starts
after silence, the first update window holds one non-zero w and P_w already
contains its square, so the step stays bounded by about mu e / w.

Probe
-----

The probe is uniform noise scaled to follow the receiver signal.

- The generator is a 32-bit xorshift (x ^= x << 13, x ^= x >> 17,
  x ^= x << 5). It steps once on every tick, whatever the mode. The sample of
  tick n uses r[n], the upper 16 bits of the stepped state as a signed
  Q1.15 number.
- After reset and after every write of PROBE_SEED, the next tick steps from
  the seed instead of from the state. A seed of zero is replaced by
  0x9E3779B9.
- The envelope follower tracks |g| in Q1.23. With a = |g[n]| 2^8, it moves
  by (a - env) >> ATTACK when a > env, and by -((env - a) >> RELEASE)
  otherwise. It takes every g, in every mode, with the shifts sampled at the
  tick of that g. It starts at zero after reset.
- The level of tick n is clamp((env PROBE_RATIO) >> 24, PROBE_MIN, PROBE_MAX),
  where env is the envelope through g[n-1]. The maximum applies last, so
  PROBE_MAX wins when PROBE_MIN exceeds it.
- w[n] = rnd(level r[n], 15) while EN and PROBE are both set, and zero
  otherwise.

Because the level uses the envelope through g[n-1], w[n] is formed before the
tick, and u[n] needs only one add after g[n] is taken. The probe stays a set
ratio below the receiver signal, where the forward signal masks it, and never
drops below a floor that keeps the adaptation going in quiet. w is formed
again whenever a probe setting is written. Until it is formed, for at most 8
cycles after the write, the microphone stream is held.

The reset value of DELTA, 21,845, is the window power of a probe held at the
reset PROBE_MIN of 32, 64 x 32^2 / 3, so that the steps just after the probe
starts stay bounded even when DELTA is left alone.

Forward path
------------

The forward FIFO holds 64 samples and accepts a sample whenever it is not
full. At each tick the forward path is in one of two states, using the FIFO's
fill at the transfer. A sample accepted in the same cycle as the microphone
transfer is not yet counted.

- Prefill (the state after reset): if the fill is at least PREFILL and not
  zero, the tick takes the head sample and the path runs. Otherwise g = 0.
- Running: if the FIFO holds a sample, the tick takes it. Otherwise the tick
  is an underrun: g = 0, UNDERRUN counts, IRQ_STATUS.UNDERRUN is set, and the
  path returns to prefill, so the forward latency returns to its set value.

Modes
-----

CTRL.EN = 0, the reset state, is passthrough: e = y and u = g, with no probe
and zero steps. The pass still runs on every tick, so yhat and P_w stay
current, and both histories are written (w as zero). The first enabled tick
therefore subtracts an estimate formed from the current history, not one left
from before the block was disabled.

CTRL.EN = 1 cancels. CTRL.PROBE adds the probe. CTRL.ADAPT allows updates.
With ADAPT = 0 the pass still runs for yhat and P_w, with zero steps.

Every setting is sampled at the microphone transfer, so a change applies from
the next tick. A write that completes in the cycle of the transfer applies
from the tick after it. yhat for a tick was formed by the previous pass, so a
change of D or of the coefficients reaches e one tick later.

Monitor, divergence and snapshots
---------------------------------

The monitor keeps, per channel, first-order averages of y^2 and e^2:

- Py_c = Py_c + ((y_c^2 - Py_c) >> POW_SHIFT), and the same for Pe_c with
  e_c. The shift is arithmetic, so the step is rounded down.

After the averages of tick n, for each channel:

- The condition is Pe_c > Py_c 2^DIV_SHIFT and Py_c > DIV_FLOOR.
- The hold count rises by one on each tick with the condition and is cleared
  on a tick without it.
- When the hold count reaches DIV_HOLD (a DIV_HOLD of 0 counts as 1), the
  channel has diverged: its coefficients are restored from the snapshot bank
  in the pass of tick n+1, Pe_c is set to Py_c, the hold count is cleared,
  DIVERGEc counts and IRQ_STATUS.DIVERGEc is set.

Snapshots are taken over intervals of SNAP_INTERVAL ticks:

- The interval count rises by one on every tick, saturating at 65,535. When
  SNAP_INTERVAL is not zero and the count has reached it, the interval ends
  on this tick and the count returns to zero. SNAP_INTERVAL = 0 takes no
  snapshots.
- A channel is clean for an interval if its condition held on no tick of the
  interval. At the end of the interval, a channel that is clean, has
  Pe_c <= Py_c, and has EN and ADAPT set at that tick, is due for a
  snapshot. Every channel is clean again for the next interval.
- A channel due for a snapshot writes its updated coefficients to both banks
  in the pass of tick n+1.

A restore reads the snapshot bank, applies no update and writes the live bank,
so after the pass the live bank equals the snapshot. The host can also write
the snapshot bank through the coefficient window (an estimate measured at
fitting, say) and request a restore through CTRL.RESTOREc, which applies in
the pass of the next tick. A host restore and a divergence restore of the same
channel in one pass are one restore. A restore and a snapshot of the same
channel in one pass are a restore, because the snapshot bank does not change.
A divergence on one channel leaves the other alone, and both channels can
diverge and restore on the same tick.

Pass and pipeline
-----------------

One lane serves both channels, one (channel, tap) pair a cycle, so a pass is
128 pairs plus the step computation and the pipeline depth.

- The pass of a tick ends when its last coefficient is written. It ends
  within 256 cycles of the microphone transfer.
- A pass starts only after the previous one has written its last coefficient,
  so there is no read-after-write hazard inside the lane.
- Multiplies take two stages and adds of more than 32 bits are split, because
  at the slow corner a 32-bit add takes about 1.1 ns and a 16 x 16 multiply
  about 1.5 ns of the 1.876 ns cycle.
- A channel in restore reads its snapshot bank and writes its live bank. A
  channel whose snapshot is due writes both banks. Neither needs a copy
  engine.

Flow control
------------

- s_axis_mic is ready when the block is out of reset and done clearing, the
  previous pass has ended, no host window access is waiting, the probe sample
  is formed, and both output FIFOs have a free entry. Backpressure on either
  output therefore holds the microphone stream and nothing is dropped inside
  the block.
- m_axis_err and m_axis_rcv each have a 4-entry FIFO. e and u of a tick leave
  within 4 cycles of the microphone transfer when the output is not stalled.
- Every microphone sample yields exactly one e sample and one u sample, in
  order, whatever fails.

Host coefficient window
-----------------------

The host reads and writes any coefficient of either bank through COEF_ADDR
and COEF_DATA. Every COEF_DATA access moves COEF_ADDR on by one, wrapping from
255 to 0.

- An access is served only between passes. During a pass PREADY stays low
  until the pass ends, which is at most 256 cycles.
- When a pass ends with a host access waiting, the access is served first and
  the microphone stream is held for that cycle. A stream of back-to-back
  ticks therefore cannot starve the host.
- A window access and a microphone transfer never complete in the same
  cycle. A write applies from the pass of the next tick, and a read returns
  the coefficient as the passes before it left it.

Errors
------

.. list-table::
   :header-rows: 1

   * - Condition
     - Action
     - Reported
   * - forward FIFO empty at a tick while running (underrun)
     - g = 0 for the tick, prefill starts again
     - UNDERRUN, IRQ_STATUS.UNDERRUN
   * - divergence of channel c
     - the next pass restores the channel's snapshot, Pe_c = Py_c, hold
       cleared
     - DIVERGEc, IRQ_STATUS.DIVERGEc
   * - coefficient update saturated
     - saturated at the Q2.30 limits
     - SAT (one per coefficient)
   * - e_0, e_1 or u saturated
     - saturated
     - CLIP (one per tick)
   * - APB access to an unmapped address, a write to a read-only register, or
       a DELAY or PREFILL value out of range
     - PSLVERR, no effect
     - none

Reset
-----

Reset clears the control state, the FIFOs, the averages, the envelope, yhat
and P_w by resetting their flops. The histories and the coefficient banks sit
in register-file RAMs without reset, and a clear walk of 128 cycles after
reset writes them to zero. During reset and the clear walk every TREADY and
PREADY stays low and no TVALID is raised, so no port accepts a transfer while
the logic behind it is in reset.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Figure
   * - bit-exact
     - e, u, coefficient and snapshot readback, averages and counters equal
       the fixed-point model on fixed seeds, through underruns, divergence,
       mode changes and host accesses
   * - pass
     - at most 256 cycles from the microphone transfer, both channels, 64
       taps
   * - latency
     - e and u on the output ports at most 4 cycles after the microphone
       transfer
   * - implementation loss
     - misalignment of the fixed-point model within 1 dB of the float64 model
       at every one-second checkpoint after the first second
   * - convergence
     - misalignment at most -15 dB within 10 s of audio in the open-loop set
       with white incoming sound
   * - no bias
     - in the tonal case the tone at e stays within 6 dB of its level in the
       incoming sound over the last second of the 10 s, while a float64
       canceller that adapts against u instead of w attenuates it by more
       than 20 dB
   * - clock
     - 533 MHz at the ASAP7 slow and fast corners

Misalignment is 10 log10(|f - fhat|^2 / |f|^2) over the 64-tap window, per
channel, where f is the true feedback path placed in the window and fhat the
canceller's coefficients.

Open-loop sets
--------------

The sets are made by the project at 16 kHz, from the generator in
``dv/tests/cases`` and fixed seeds.

- The incoming sound x at the microphones is white Gaussian noise, or a
  1 kHz tone, at -40 dBFS RMS.
- The forward output is g[n] = G x[n-P] with G = +30 dB and P = 96 (6 ms).
  The simulated loop never closes, yet g is correlated with x as in a hearing
  aid.
- PROBE_RATIO is set so that w lies 20 dB below g in power for Gaussian g.
- Each microphone takes x plus its own synthetic feedback path applied to u.
  The paths have 48 taps and -20 dB energy, and are placed inside the bulk
  delay D = 8 and the 64-tap window. There are three path pairs.
- MU_SHIFT is 10.

With a tone the estimation noise gathers at the tone's frequency, so the
tonal case is judged by the bias contrast alone, and its misalignment is
reported without a target. The model-level figures come from the fixed-point
and float64 models (``make afc-accuracy``). The RTL matches the fixed-point
model bit-exactly on shorter runs of the same sets.
