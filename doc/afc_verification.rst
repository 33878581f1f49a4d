Lintel-AFC verification
=======================

The feedback canceller is checked against one tick-level model
(``dv/model/afc_model.py``), which is bit-exact to the rules module
(``dv/model/afc_rules.py``) and was written from the specification without the
RTL. The model vectorizes the 64-tap pass with NumPy int64 where the bounds
of the specification keep it exact, and runs at 12,000 to 17,000 ticks a
second. A float64 model of the same algorithm (``dv/model/afc_float_model.py``)
and a contrast canceller that adapts against u instead of w serve the
model-level targets.

Every cocotb test starts the design from random initial state, holds reset
for a random number of cycles, runs on a fixed seed with a cycle watchdog, and
compiles the bound checkers of ``dv/checkers/lntl_afc_*_chk.sv``. Tests that
fail today stay in the suite and are listed in ``dv/known_issues.txt``.

Open-loop sets
--------------

The six sets of ``dv/tests/cases/afc_cases.py`` (white_a to white_c and
tone_a to tone_c, one path pair each) are generated from fixed seeds, with no
data files. ``OpenLoop.microphone`` closes the loop through the receiver
samples that the canceller under test produced, in exact integer arithmetic,
so the models and the RTL testbench see the same acoustic path. PROBE_RATIO is
0x167A, which the envelope follower at ATTACK 4 and RELEASE 10 turns into a
probe 20 dB below g in power for Gaussian g. ``afc_cases.py --calibrate``
computes the ratio again and fails on a mismatch. On the tonal sets the same
ratio gives a probe 23.2 dB below g, because the envelope of a tone has no
peaks above its crest.

Testbench
---------

``dv/lib/afc_env.py`` drives the flat ports of ``lntl_afc``. The microphone
source runs back to back, random, sparse or in bursts. The forward source
sends blocks of 1 to 32 samples ahead of, with, or behind the ticks, the last
causing underruns. Both output sinks stall at random, and the APB driver has
random idle cycles. A recorder notes the cycle of every transfer, and
``dv/lib/afc_scoreboard.py`` feeds the model in cycle order (in one cycle the
microphone transfer first, then forward samples and APB completions). It
compares every e and u beat, every APB read and every PSLVERR, and at the end
of each test the counters, averages, IRQ_STATUS, ``irq_o`` and both
coefficient banks by window readback.

Reads of the counters, averages, IRQ_STATUS and STATUS that may meet a pass
are accepted at the model's value before or after the last tick, because the
interface notes leave their timing inside a pass free. Reads between passes
are compared exactly.

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - What it covers
   * - ``test_afc_top.main``
     - 2,000 ticks each of white_a and tone_a, bit-exact, with stalls and
       bursts on every stream, host traffic and interrupt clears. The tone_a
       case runs only in ``make regress``.
   * - ``test_afc_top.latency``
     - cycles from each microphone transfer to the first TVALID of e and u,
       the pass length, and full output FIFOs holding the stream
   * - ``test_afc_top.settings_near_tick``
     - register writes completing one cycle before, in and after a tick
   * - ``test_afc_top.passthrough``
     - EN = 0 from reset, transfers offered during the clear walk
   * - ``test_afc_top.registers``
     - reset values, read-only writes, ranges of DELAY and PREFILL,
       unmapped addresses
   * - ``test_afc_top.window``
     - both banks through the window, address wrap, restores, snapshots,
       a reset with traffic in flight
   * - ``test_afc_review`` (six tests)
     - review findings A2 to A5
   * - ``test_afc_corners.delay_limits``
     - D = 1 and D = 64
   * - ``test_afc_corners.underrun_after_prefill``
     - an underrun at the first tick after prefill and in a burst
   * - ``test_afc_corners.diverge_both_channels``
     - divergence on both channels in one tick
   * - ``test_afc_corners.snapshot_due_at_divergence``
     - a divergence on the tick that ends a snapshot interval
   * - ``test_afc_corners.window_at_pass_end``
     - host writes in the last cycle of a pass and reads in the first cycle
       after it
   * - ``test_afc_corners.register_aliases``
     - COEF_ADDR, COEF_DATA, every setting, ID and unmapped words accessed
       with PADDR bits 1:0 from 1 to 3 after the clear walk, with the data
       read back and COEF_ADDR compared against the model
   * - ``test_afc_corners.mode_toggles``
     - EN, PROBE and ADAPT toggled in mid-stream
   * - ``test_afc_corners.outputs_stalled``
     - both outputs stalled across many ticks
   * - ``test_afc_corners.saturation``
     - saturation of e, u and coefficients, SAT and CLIP
   * - ``test_afc_corners.reset_in_pass``
     - a reset in mid-pass and an APB access in the first cycle after it
   * - ``test_afc_cover`` (three tests)
     - a coefficient of 0x7FFFE000 in the filter, every refused register
       access, DIV_HOLD = 0, the update shift clamped at 32
   * - ``test_afc_lane`` (six tests)
     - the lane with the coefficient banks and histories, against the rules
       module: random steps and shifts from -30 to 32, both coefficient
       limits and 0x7FFFE000, restore and snapshot passes, D = 1 and 64,
       tap-major and channel-major issue
   * - ``test_afc_rules``, ``test_afc_model``
     - the rules module's corner cases worked out by hand, and the model
       against a plain-Python pass written separately in the test
   * - ``make afc-accuracy``
     - implementation loss, convergence and the bias contrast over the six
       sets, 10 s each

Where a corner depends on the stimulus, the test asserts from the model's
records that it was reached (for example both channels diverging on one tick).

Checkers
--------

Each unit has a bound checker. They assert the AXI-Stream rules on the
outputs, that no port accepts a transfer in reset or during the clear walk,
one e and one u per microphone transfer in order, the FIFO bounds, the pass
bound of 256 cycles, 128 issues per pass with every pair once, no host access
during a pass and one completion per window request, and that P_w equals the
sum of squares of the window the pass read. Some checkers also keep a
reference copy and compare against it (the io's output queue, both
coefficient banks, both histories, the step, and the monitor's averages and
decisions). Each checker starts after the first reset.

Formal
------

``make formal`` runs SymbiYosys on three AFC harnesses in ``dv/formal``, each
task a make target of its own (``make formal-afc_<name>-<task>``). As for
Lintel-ATTN, the proofs read one-expression properties through Yosys's
``read_slang``, and a run fails on a failed or undecided property, a cover
that is not reached, or its time-out of 10 minutes. Every proof is
unbounded.

.. list-table::
   :header-rows: 1
   :widths: 16 22 40 12 10

   * - Run
     - Design and size
     - Properties
     - Engine
     - Time
   * - ``afc_io-prove``
     - ``lntl_afc_io``, full size
     - No transfer enters a full output FIFO. At most 4 samples wait on each
       output, and TVALID is high exactly while one waits. A freely chosen
       transfer leaves each output once, after every earlier one, with e
       equal to sat(y - yhat) (y with EN clear) and u equal to its tick
       record.
     - k-induction, depth 4
     - 10 s (2 s)
   * - ``afc_pass-prove``
     - stream unit, control, lane, histories and banks at 4 taps and 8
       history entries
     - s_axis_mic_tready stays low from a transfer to the done of its pass.
       A done comes only for a transfer and exactly 28 cycles after it (148
       at 64 taps), within the scaled bound of 136 cycles (256 less two
       cycles per tap removed). The pairs of a pass go out back to back in
       tap-major order, once each, after the done of the previous pass. No
       host bank access falls between a transfer and its done or beside a
       lane access. No transfer is taken while a window request is up, and a
       request waits at most one cycle outside a pass and the clear walk.
     - PDR
     - 52 s (11 s)
   * - ``afc_pw-square``
     - ``lntl_afc_lane``, full size
     - The square the lane forms for each pair equals w^2 of the w it took.
     - k-induction, depth 4
     - 122 s (29 s)
   * - ``afc_pw-sum``
     - ``lntl_afc_lane``, full size
     - P_w after a done equals the sum of those squares over the channel 0
       pairs of the pass.
     - k-induction, depth 15
     - 2 s (2 s)
   * - ``afc_io-cover``
     - as ``afc_io-prove``
     - reachability of a followed beat leaving a full FIFO, a u leaving in
       the cycle after its transfer, a transfer that fills a FIFO and an
       underrun
     - bounded, depth 16
     - 7 s (2 s)
   * - ``afc_pass-cover``
     - as ``afc_pass-prove``
     - reachability of a done with a window request waiting, a window done
       after a pass and a second transfer
     - bounded, depth 45
     - 16 s (6 s)
   * - ``afc_pw-cover``
     - as ``afc_pw-sum``, at 4 taps
     - reachability of a done with a non-zero P_w
     - bounded, depth 30
     - 2 s (1 s)

The times come from one sequential run of each target on a shared
eight-core machine under load. The first figure is wall time, and the one in
parentheses is CPU time (user and system, measured around make). All AFC runs
together took 3 minutes 50 seconds of wall time and 57 CPU-seconds.

What the runs assume:

- Every input of a harness is free in every cycle, so the settings, the
  probe sample and its ready, the monitor's pulses, the host restores and the
  estimate may change where the real units hold them. This only adds
  behavior. The forward FIFO's storage is cut free, so g can take any value.
- The register block is replaced by a free window request. It is held with
  its fields until its done, and it is low in the cycle after the done and in
  the cycle after a reset cycle. ``lntl_afc_csr_chk`` asserts these rules in
  simulation (``a_window_held``, ``a_window_dropped``,
  ``a_window_low_after_reset``), but they are not proved.
- ``afc_pw`` drives the lane from a harness issuer that sends back-to-back
  passes of 128 pairs in tap-major order, each after the done of the one
  before. ``afc_pass-prove`` proves this of the control unit at 4 taps, and
  ``lntl_afc_ctl_chk`` and ``lntl_afc_lane_chk`` assert it at 64 taps in
  simulation.
- The history and bank data are free in ``afc_pw``, so the run proves P_w for
  the w the lane was given. That the histories return the window of the
  specification is asserted by ``lntl_afc_hist_chk`` in simulation only.
- ``afc_pw-sum`` cuts the lane's square free and assumes it equal to w^2,
  which ``afc_pw-square`` proves. The cut names the flattened wire
  (``w:u_lane.square_q``). An earlier form of the selection matched nothing,
  so the sum was first proved with the lane's own squarer in place (15 s),
  and the times of the two ``afc_pw`` runs above are those with the cut. The two runs together give P_w as the sum
  of w^2.
- The induction runs also assert helper lemmas (the FIFO counts and pointers
  and the followed beat's slot in ``afc_io``, the stage valids and the
  accumulator state in ``afc_pw``), which are proved with the rest.

``afc_pass`` runs at 4 taps because PDR did not close it at 64 taps within
10 minutes. The control unit and the banks take the tap count (``NumTaps``)
and the histories their depth (``HistEntries``) as parameters, which the top
leaves at their package defaults of 64 and 128. The 4-tap run covers the
pass counter, the clear walks and the handshakes, but not their full-size
widths.

The bound checkers assert the same properties at full size in every AFC
test. ``lntl_afc_io_chk`` holds the FIFO bounds, offers and order,
``lntl_afc_ctl_chk`` the admission during a pass, the pass length of 148
cycles, the bound, the issue order, the host accesses and the window wait,
and ``lntl_afc_lane_chk`` one pass at a time and P_w.

Each proof run was checked on a planted fault in a copy, and each failed.
The faults were an output beat dropped and a FIFO read pointer stepping by
two (``afc_io-prove``), a window access served during a pass
(``afc_pass-prove``), the high half of P_w cleared at the wrong stage
(``afc_pw-sum``) and a signed low byte in the squarer (``afc_pw-square``).
The beat, read pointer and P_w faults were caught by helper lemmas, the
window fault by its property and the squarer fault in the induction step.

Mutants
-------

Rows 61 to 90 of ``dv/mutants/table.csv`` come from ``draw.py 15 15 61
rtl/lntl_afc.f``, which draws over the AFC's own files and leaves out the
files that Lintel-ATTN's list already holds. These are deliberate test bugs,
each applied to a copy. Each row names one test, the one that killed it in
the least time of the tests that reach its line.

- 26 rows are killed by tests. Rows 62 and 63 survived every earlier test and
  are killed by ``test_afc_startup``, whose tests run ticks back to back from
  the end of the clear walk after a window write, and count snapshot
  intervals from reset.
- Rows 80, 83, 84 and 88 are proved equivalent by ABC's sequential
  equivalence check (``dsec``). Rows 80 and 84 widen a zero-extended read-data
  slice of the register block, row 83 changes the shift clamp's compare at the
  value it clamps to, and row 88 runs a channel loop one index past the end
  of its arrays. They are proved on their unit (``afc_csr.ys`` with a flat
  wrapper, ``afc_ctl_step.ys``).
- Row 89 sets the reset value of the sampled EN bit. It was drawn on the
  control unit's own copy of the settings' reset values and proved
  equivalent there, on a cut of the control unit and the readers of the
  settings. It left the table when the control unit and the register block
  came to take those values from one package constant (``CfgReset``), and
  is back with the same fault on that constant. There the fault also sets
  the register block's reset value of EN, so it is wider than the drawn one,
  and ``test_afc_top.registers`` kills it by the read of CTRL after reset.
  The narrower fault has no line of its own any more, and its proof and
  cut were removed with the line.
- ``dsec`` on the whole AFC top (17,109 flops) ran 20 minutes without a
  verdict, on a planted fault that a CTRL read shows. Each proof method was
  checked once on a planted fault in a copy, which it reported not
  equivalent.
- In 15 of the 26 kills a checker assertion failed together with the test
  (62 to 67, 71, 73, 74, 77 to 79, 81, 85 and 87). No AFC row is caught by an
  assertion alone. The ``caught`` column of the table holds this for every
  row, from the last full run.

Coverage
--------

``make coverage`` runs the lane bench and the AFC's top-level modules of
``COVERAGE_MODULES`` under Verilator, the top-level ones on one model of
``lntl_afc`` with every bound checker and the cover module
``dv/checkers/lntl_afc_cov.sv``. The setup (random initial state, random reset
length, assertions on) is the one of Lintel-ATTN in the verification notes.
The report gives the AFC a table of its own. Every file of ``rtl/lntl_afc.f``
must reach 90% of its lines and of its branches, and so must the block as a
whole.

Cover points
~~~~~~~~~~~~

The points are SVA covers bound into ``lntl_afc`` and listed in
``dv/coverage/afc_points.txt``. A point that no test reaches fails the target.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cover points
     - Condition
   * - ``c_delay_min``, ``c_delay_max``
     - a pass with D = 1, with D = 64
   * - ``c_underrun_after_prefill``
     - an underrun at the tick after the one that ended prefill
   * - ``c_underrun_in_burst``
     - an underrun at a tick whose TVALID was held high since the previous
       transfer, which took a sample while running
   * - ``c_diverge_both``
     - both channels diverge at one tick
   * - ``c_snapshot_at_divergence``
     - a divergence at the tick that ends a snapshot interval, with EN and
       ADAPT set
   * - ``c_window_write_at_pass_end``
     - a COEF_DATA write waits in the cycle of the pass's done
   * - ``c_window_read_after_pass``
     - a COEF_DATA read is served in the first cycle after a pass
   * - ``c_en_rise``, ``c_en_fall`` and the same for PROBE and ADAPT
     - the bit sampled by a tick differs from the previous tick's
   * - ``c_outputs_stalled``
     - both output FIFOs full, both TREADY low and a microphone sample offered
   * - ``c_sat_e_high``, ``c_sat_e_low``, ``c_sat_u_high``, ``c_sat_u_low``
     - e of either channel, or u, clamped at the upper or lower limit
   * - ``c_sat_coef_high``, ``c_sat_coef_low``
     - a coefficient update clamped at either Q2.30 limit
   * - ``c_filter_coef_carry``
     - a coefficient of exactly 0x7FFFE000 enters the filter
   * - ``c_delta_zero``
     - a pass with DELTA = 0
   * - ``c_reset_in_pass``
     - reset asserted while a pass runs
   * - ``c_apb_after_reset``
     - PSEL high in the first cycle after reset
   * - ``c_pslverr_unmapped``, ``c_pslverr_read_only``
     - PSLVERR on an unmapped address, on a write to a read-only register

``test_afc_cover.filter_carry`` writes coefficients of 0x7FFFE000 and its
neighbours into both live banks, runs half its ticks with EN alone so that
they reach the filter unchanged, and then adapts. ``register_errors`` makes
every kind of refused access between and during ticks, then reseeds the probe
and clears interrupts in mid-stream. ``hold_zero_and_shift_clamp`` lets a
channel diverge with DIV_HOLD = 0 and then sets MU_SHIFT = 31 with DELTA at
its largest, so that the update shift is clamped at 32. Every other point is
reached by the tests of the test plan above.

Figures
~~~~~~~

The figures below come from ``make coverage`` in a local ``.ci/run`` on a
clean clone of the release sources, and a second run on two cores gave the
same figures. The AFC checkers gate their checks with reset as well as with
the registered ``running_q``, because Verilator takes ``disable iff`` from
before the clock edge. Without that, ``a_clear_once`` and
``a_fwd_empty_in_clear`` fired at the first edge of a second reset under
Verilator.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - File
     - Lines
     - Branches
     - Note
   * - ``lntl_afc_pkg.sv``
     - excluded
     - excluded
     - see below
   * - ``lntl_fifo.sv``, ``lntl_ram_reg.sv``, ``lntl_split_add.sv``
     - 100%
     - 100%
     -
   * - ``lntl_afc_io.sv``, ``lntl_afc_probe.sv``, ``lntl_afc_hist.sv``,
       ``lntl_afc_coef.sv``, ``lntl_afc_mon_power.sv``,
       ``lntl_afc_ctl_step.sv``, ``lntl_afc_ctl.sv``, ``lntl_afc_csr.sv``
     - 100%
     - 100%
     -
   * - ``lntl_afc_lane.sv``
     - 97.2% (140 of 144)
     - 94.7% (71 of 75)
     -
   * - ``lntl_afc_mon.sv``
     - 100%
     - 97.0% (32 of 33)
     -
   * - whole block
     - 99.5% (745 of 749)
     - 98.6% (347 of 352)
     - 27 of 27 cover points

``lntl_afc.sv`` holds only instances and has no point to count. Verilator
shows no line of ``sat_sample`` in ``lntl_afc_pkg.sv`` as run, although the
stream unit calls it for e and u at every tick, so the function is excluded
in ``dv/coverage/exclusions.txt``. Its two clamps are counted instead by the
cover points ``c_sat_e_high``, ``c_sat_e_low``, ``c_sat_u_high`` and
``c_sat_u_low``.

Not reached:

- the two clamps of ``round_output`` in the lane (yhat at +1 and -1). These
  ``return`` lines inside an ``if`` are never counted by Verilator 5.052, so
  they show as missed whether or not they run,
- the shift decode clamps of the lane (a right shift above 32 and a left
  shift above 33). The step unit clamps the shift to 32 and the smallest
  shift is -30, so neither can be reached,
- the arms of the lane's probe-power sums that clear them on a first pair of
  channel 1. The first pair of every pass is channel 0, so they cannot be
  reached after reset. Each shows one hit, which comes from the random state
  before the first reset,
- the hold of the snapshot interval count at 65,535, which takes 65,536 ticks
  with SNAP_INTERVAL = 0.

Run choice
~~~~~~~~~~

``dv/coverage/choose_runs.py`` read the six AFC runs and gave each run's CPU
time and what only that run reaches. The lane bench and ``test_afc_corners``
and ``test_afc_cover`` reach every figure of all six together, in 80 of
their 378 CPU seconds, so ``make coverage`` runs those. ``make test`` still
runs every AFC module on the simulator.

.. list-table::
   :header-rows: 1
   :widths: 34 14 52

   * - Run
     - CPU s
     - Reached by no other run
   * - lane bench
     - 4
     - one line and one branch
   * - ``test_afc_top``
     - 175
     - nothing
   * - ``test_afc_corners``
     - 64
     - ``c_delay_max``, ``c_outputs_stalled``, ``c_underrun_after_prefill``
   * - ``test_afc_review``
     - 111
     - nothing
   * - ``test_afc_startup``
     - 12
     - nothing
   * - ``test_afc_cover``
     - 12
     - DIV_HOLD = 0 and the shift clamp (branches), and with
       ``test_afc_corners`` the PSLVERR points and the register lines that
       otherwise only ``test_afc_top`` reaches

CPU times are user and system seconds of each run on a machine shared with
other work.

Sign-off
--------

The sign-off targets of the AFC run outside CI, as those of Lintel-ATTN do.
The figures in the README come from one run of each on commit 1d5f943, with
the port loads and drive in ``syn/afc_constraints.sdc``. That commit is the
last change to the AFC RTL. It splits the probe's level multiply in four 6-bit
envelope slices, and the rest of the AFC RTL is that of d2a695b, which sets
the ID of release 1.0. ``make afc-synth`` ran first (10 s), then ``make
afc-pnr`` (4 minutes of wall time on a machine shared with other work) and
``make afc-gls`` (2 minutes) on the netlist of that synthesis.

- ``make afc-pnr`` synthesizes the block again with the router's layout
  figures and lays it out whole under the OpenROAD flow scripts, from
  ``syn/afc_config.mk`` and ``syn/afc_constraints.sdc``, at the two ASAP7
  corners WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C). The core is sized
  for 45% utilization, and hold is repaired 15 ps past zero as for
  Lintel-ATTN. ``syn/pnr_check.py`` then reads the final reports and fails on
  a missing report or a line that does not parse, a router DRC violation, an
  unrouted net, a slew, capacitance or fanout violation, and negative setup
  or hold slack at either corner, and lists the worst slack at the ports
  apart. The equivalence checker proves the routed netlist equal to the RTL,
  and only its exit status 0 passes.
- ``make afc-gls`` starts the netlist of ``make afc-synth`` in four states
  with every flip-flop at X and every input at its idle level, and holds
  reset for 8 cycles. The seven control outputs (both TREADY, both TVALID,
  PREADY, PSLVERR and irq_o) must be known in every cycle, low in reset and
  through the clear walk, and then for 64 cycles at their idle levels: both
  TREADY high, both TVALID, PSLVERR and irq_o low. PREADY is only required
  known there, because the interface notes give it no level while PSEL is
  low. A read of ID must then return 0x41460100 without PSLVERR. The last
  cycle of the walk is only required known, since the top-level tests
  measure the walk to the cycle.
- ``make afc-gls`` then runs ``test_afc_top.main`` on the white_a set (2,000
  ticks with stalls, bursts, underruns and host traffic) on the same netlist,
  scored against the model as in RTL simulation.

The layout met every check on its first attempt. The probe's slices were
changed so that ``make afc-synth`` meets the clock with ideal clocks before
repair, and that margin holds for this netlist only (see the README's known
issues). Some limits of these runs matter for reading them:

- The top-level test runs in the simulator's compiled two-state mode from a
  random start state, with one seed, no timing and the flow's flip-flop
  models, as for Lintel-ATTN. Only the reset check runs from X in four
  states. The bound checkers are left out, because they bind to units and
  signals that the netlist does not keep.
- Both gate-level runs take the netlist of ``make afc-synth``. The routed
  netlist is covered by the equivalence proof alone.
- The proof lets the netlist take any value where the reference holds x (in
  constants and memory reads), and runs with registers free, not paired.
- Every port but the clock, reset included, has a 500 ps maximum and a
  50 ps minimum delay against a virtual clock that layout aligns with the
  arrival of the clock at the registers. Every output drives the port load
  and every input but the clock and reset is driven by the driving cell of
  the README, and rst_ni arrives with a fixed transition. The chip's top
  level has to honour these against its own tree.
- Not run: the flow's KLayout DRC deck and LVS on the GDS, timing with
  on-chip variation derates or crosstalk, and a four-state gate-level run of
  the top-level test.

Not done
--------

Its synthesis, layout and gate-level runs (``make afc-synth``, ``make
afc-pnr``, ``make afc-gls``) run outside CI.
