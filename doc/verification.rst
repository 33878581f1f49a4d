Verification
============

The block is checked against one transaction-level model (``dv/model/lntl_model.py``),
which is bit-exact to the rules module and was written from the specification
without the RTL. The float32 reference is the same network as an ONNX graph run
in onnxruntime, cross-checked with NumPy on every case. Test inputs are made by
``dv/model/make_cases.py`` from fixed seeds into ``dv/tests/cases/``.

Every cocotb test starts the design from random initial state, runs on a fixed
seed with a cycle watchdog, and compiles the bound checkers of
``dv/checkers/``. Errors are injected by writing corrupt words into the RAM
simulation models. Tests that fail today stay in the suite and are listed in
``dv/known_issues.txt``, which the results check reports without failing.

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Feature
     - What is checked
     - Tests
   * - LNS8 rules, SECDED, model
     - zero cases, rounding bounds, saturation, softmax with large values,
       single and double errors on every bit, page-model invariants, ONNX and
       NumPy agreement
     - ``make test-model``
   * - MAC
     - random operands against the rules module, no bubble within and between
       commands, lane-busy signal, stalls, abort, reset
     - ``make test-unit-mac``
   * - softmax
     - page-shaped and random blocks, masking, rising maximum, equal scores
       with large values, score rate, stalls, abort, reset
     - ``make test-unit-smax``
   * - KV cache
     - stream tags and data against the page model, every RAM access, gaps,
       flushes, aborts, single and double errors, retirement and remap,
       write-back queue, pass rate
     - ``make test-unit-kvpage``
   * - frame path
     - loads through AXI, 300 frames bit-exact with a full window, latency and
       lane utilization, backpressure across frames, silent and short frames,
       stationary tone, a load region across a 4 KiB boundary
     - ``make test-top-test_top``
   * - accuracy
     - mask error against float32 on the tone-and-noise set b
     - ``make test-top-test_top_accuracy``
   * - recovery after single errors
     - uncorrectable KV words in layers 0, 1, 2 and 3, an uncorrectable weight
       word, a CRC failure on reload and a deadline expiry, each followed by
       132 frames measured against float32 and bit-exactly against the model,
       with the host reloading on the bypass interrupt. Every mask from the
       128th frame after the error on must be within the accuracy target
     - ``make test-top-test_top_recovery_kv_early``,
       ``make test-top-test_top_recovery_kv_late``,
       ``make test-top-test_top_recovery_reload``,
       ``make test-top-test_top_recovery_deadline``
   * - weight errors, reporting and repair
     - an uncorrectable weight word found by the scrubber and one hit by the
       stream, each reported once (one count, one record, one ERROR
       interrupt) with the scrubber stopped for several passes and restarted
       at line 0 by a good reload; an uncorrectable word that a write-back
       re-read finds after the stream corrected the line; ten corrected lines
       in one command that overflow the write-back queue, with the scrubber
       off and with it running through the frame, every dropped line
       rewritten by the next scrub pass; a reload started on the ERROR
       interrupt while frames arrive on a fixed period, with one mask per
       frame in order and the scrubber restarted at line 0
     - ``make test-top-test_top_weight_errors``
   * - errors
     - KV errors in closed, ping and pong pages (with commit and with abort),
       two errors in one line, weight errors in the stream and by the
       scrubber, failed loads, reset in mid-load, deadlines across a frame,
       sequence gaps, framing faults, host flush with frames buffered, reset in
       mid-traffic
     - ``make test-top-test_top_errors``
   * - abort drain
     - aborts during closed-page write-backs, during retirement copies,
       during the last layer's attention with the mask output stalled, and
       during a weight command whose lines all hold corrected words. Each
       frame's mask bit-exact and in order, and each drain and handoff within
       the bounds of the specification, measured from the abort pulse
     - ``make test-top-test_top_abort``
   * - registers and intake
     - reset values, access types, PSLVERR, interrupts, counters, the error
       log and its collisions, performance registers, reset and the first
       access after it, the intake buffer and framing faults
     - ``make test-top-test_top_regs``
   * - review cases
     - a scrubber error meeting a load start, a host flush on a frame aborted
       before its begin, the deadline swept over a whole frame, and a second
       host flush written while a first beat waits in the input stage, once
       directed and after most first beats of a backed-up random stream.
       A stream with every malformed frame shape and mask output holds writes
       FLUSH from one cycle before to 40 cycles after first beats held in the
       stage or at the port, and another places FLUSH writes around a reset
       asserted while extra beats are dropped. A port monitor gives each frame
       its flush from the cycles of the CTRL write and of the beats that start
       frames
     - ``make test-top-test_top_review``,
       ``make test-top-test_top_review_deadline``
   * - cover points
     - retirements with and without a spare and an empty pool, a KV
       write-back queue overflow, gaps of 1 and 32,767 and a backward step,
       correctable and uncorrectable weight words in every layer, mask
       TREADY held low while frames enter with both mask slots full, a reset
       during a reload of good weights
     - ``make test-top-test_top_cover``
   * - coverage closure
     - LOG_LOST and three event counters carried from a preset near the top
       into saturation and cleared there, a KV record that waits behind a
       weight-store record at the log, a KV write-back re-read that finds an
       uncorrectable word, a bad ping dropped in a layer with no pong and an
       empty pool, residual sums above the accumulator range
     - ``make test-top-test_top_coverage``
   * - stress
     - constrained-random runs that mix what the directed tests keep apart:
       mask stalls short and long, input gaps and floods behind a stalled
       output, register reads and scrubber, DEADLINE and host-flush writes
       during frames, sequence gaps of every class and malformed frames, KV and
       weight errors at random pages, layers and lines, DEADLINE near the
       frame length, loads written while frames run and resets in
       mid-traffic. Every mask is checked against the model, and the counters
       and the error log at each quiet point. The seed comes from
       ``COCOTB_RANDOM_SEED``
     - ``make test-top-test_top_stress``
   * - errors while frames run
     - single and double bit flips in KV and weight words at random cycles
       of a running frame, in closed, ping and pong pages of every layer and
       in every weight region. Each mask must match one of the model's
       outcomes (the word read in this frame, or later or never), and the
       counters and the error log must agree with the outcome that matched
     - ``make test-top-test_top_errors_in_flight``

Twelve of these cases run only in ``make regress``, among them the recovery
cases of layers 1 and 3 and the CRC failure. They are listed under CI time,
each with its reason.

Stress runs
-----------

The stress tests place some requests only where the model can order them
without looking at the design:

- KV and weight errors are written at quiet points, between bursts of
  frames, and never into a page or line that a running frame reads. Weight
  errors are written only while the scrubber is off, and the scrubber runs in
  a burst only when no weight line holds an error.
- A host flush is written only once the intake has taken every queued beat,
  so the next frame is the one it reaches.
- A load is written either while exactly one frame may be running, or after
  the two frames behind a stalled output have written their masks.
- A frame sent while DEADLINE is near the frame length may commit or abort
  after any number of KV passes, and the scoreboard keeps every model branch
  that matches. Branches with equal state are merged.
- Log records are compared as a multiset. The model predicts no WHERE or
  LAYER for DEADLINE and ingress records and no SEQ for KV, scrubber and
  write-back records, so those fields are not compared. LOG_LOST must cover
  every model record not found.
- During a burst, ID, CTRL, DEADLINE and SCRUB_INTERVAL must read as last
  written, the counters, FRAMES, LAT_WORST, MAC_BUSY, PHASE_CYCLES and
  LOG_LOST must not fall, and LAT_WORST must not be below an earlier
  LAT_LAST. Other registers are read without a check.
- The runs start from a window of 16 to 32 frames, so a retirement never
  meets a full pool. Pool exhaustion is left to ``test_top_cover`` and
  ``test_top_coverage``.

Errors while frames run
~~~~~~~~~~~~~~~~~~~~~~~

``dv/top/test_top_errors_in_flight.py`` writes the errors that the stress runs
keep at quiet points into words that a running frame reads. Each round sends
one frame into a quiet engine and flips one or two bits of one word through
the RAM models at a cycle of that frame. The KV test flips a word of a closed
page, the ping, the frame's own pong or an invalid slot, in a random layer.
The weight test flips a word of W_in, a layer or the head, and every second
round flips a KV word as well. Pages, words, bits and cycles are drawn from a
fixed seed. Half of the cycles are uniform over the frame and half lie within
300 cycles of the word's read, as estimated from the budget table.

The design may read the word before or after the flip, so the model predicts
both outcomes and the scoreboard keeps every branch whose mask matches:

- found in this frame: the flip is applied to the model before the frame,
- found later or never: a KV flip lands after the frame's passes and before
  its frame-end work, and a weight flip after the frame. A word that is
  overwritten, released or not read counts as this outcome.

After the frame-end work the event counters and the whole error log must
match one of the branches that kept its masks, and the others are dropped.
Branches with equal state are merged, and their outcome is then listed as
either. KV word and weight stream records are compared with their SEQ, which
names the frame that found the word.

- The flips end 400 cycles before the measured frame length, so each lands
  before the handoff of its frame.
- In a round that also flips a weight word with two bits, the KV flip comes
  first, so it never lands after that frame's abort.
- The environment's frame-quiet wait ends at least 2,354 cycles (the
  frame-end bound of the specification with eight write-backs and 32 bad
  pages) after STATUS.FRAME_BUSY falls. No register shows the write-backs
  and copies that follow the handoff, and a shorter wait could end while a
  retirement copy still runs.
- The scrubber stays off and DEADLINE keeps its reset value.

One run of ``make test-top-test_top_errors_in_flight`` took 198 CPU-seconds
(user and system time of the make call, the build included). Its two tests
ran 47 rounds with 57 flips and seven reloads, and every mask, counter and
record matched a model branch. The outcomes are those of the branch left at
the end.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Flip
     - Flips
     - Found in the frame
     - Found later or never
     - Either
   * - KV word, one bit
     - 16
     - 10
     - 4
     - 2
   * - KV word, two bits
     - 20
     - 9
     - 6
     - 5
   * - weight word, one bit
     - 14
     - 8
     - 6
     - 0
   * - weight word, two bits
     - 7
     - 4
     - 3
     - 0

The KV flips hit closed pages (18), pings (12) and pongs (6) of all four
layers, 6 of them in an invalid slot. The weight flips hit W_in, every layer
and the head with both kinds. The test accepts either outcome of a flip, so it
checks that the design's choice is consistent with the model, not that the
design reads the word at the right cycle.

Formal
------

``make formal`` runs SymbiYosys on the KV cache at four pages, one layer and a
window of one closed page plus the open page, and on the mask slots of the
post unit. Each run below is a make target of its own (``make
formal-<run>``), so ``make -j`` runs them side by side. A run fails on a failed
or undecided property, a cover that is not reached, or its time-out of 20
minutes.

.. list-table::
   :header-rows: 1
   :widths: 18 22 42 18

   * - Run
     - Design and inputs
     - Properties
     - Engine
   * - ``table-prove``
     - ``lntl_kv_table``, with every error mark, write-back and copy
       handshake free
     - every page is exactly one of free, in use and retired; no page is read
       and written between a begin and its commit or skip; closed pages lie
       inside the window of the frame in flight and the ping holds no future
       slot
     - PDR, unbounded
   * - ``kvpage-passes``
     - ``lntl_kvpage``
     - every store read of a pass hits a line with a valid slot of a closed
       page or the ping of the pass layer, and that page is neither free nor
       retired; a decoded half-line is marked valid only for a valid slot of
       its page; no page is read and written through the stores in one frame
     - induction, depth 4, unbounded
   * - ``kvpage-begin``
     - ``lntl_kvpage``
     - a begin ends within ``NumLayers (WindowLen + 3) + 2`` cycles (7 here) and
       does at most ``WindowLen + 2`` page operations per layer (4 here, 10 at
       full size)
     - PDR, unbounded
   * - ``kvpage-drain``
     - ``lntl_kvpage``
     - the frame-end work after a commit or skip handshake ends within
       10 + 5 Q + 72 B cycles (Q write-backs queued at the handshake, B pages
       bad at the handshake or marked bad during the work); an abort while the
       tables rest leaves the unit idle in the next cycle
     - induction, depth 4, unbounded
   * - ``post_mask-prove``
     - ``lntl_post_mask``, with reserve, mask start and handoff free under the
       sequencer's rules
     - masks leave in reservation order with the sequence number and fallback
       flag of their frame; a full slot is never written; a slot leaves once,
       only after its handoff, and is offered from the cycle it is the oldest
       handed-over one
     - PDR, unbounded
   * - ``kvpage-cover``, ``table-cover``, ``post_mask-cover``
     - as above
     - reachability of a begin with three page operations, a retirement with a
       remap copy, a pass read of a closed page, a frame end with work queued,
       both mask slots full under backpressure, and a mask leaving while the
       next frame reserves
     - bounded model check, depth 30, 30 and 20

A sequential ``make formal`` took 6 minutes 44 seconds on a shared eight-core
machine under load. The longest runs were ``kvpage-cover`` (3 minutes 42
seconds) and ``table-prove`` (2 minutes 7 seconds), and every other run took
less than half a minute, so ``make -j`` takes about as long as
``kvpage-cover``.

In the whole-unit runs the line RAM is replaced by a stand-in whose read data
is free in every cycle, so every SECDED outcome is possible on every read. The
storage of the event queue, the write-back queue and the key status queue is
cut free as well (the counts stay exact). Both are over-approximations, so a
proof holds for the real unit.

The pool and the window are properties of the table registers alone. The
table run proves them for any behaviour of the players, fill, repair engine
and event queue, so they hold in the whole unit. The induction runs of the
whole unit take the two as given and prove, together with their property, a
set of facts about the pass view, the players, the fill and the repair engine
(for example that the registered view equals the live table during a pass, and
that the repair engine is idle inside a frame).

The frame-end bound is proved with a count of the remaining work read off the
table and repair state machines: 5 cycles per queued write-back and 69 per bad
page (a retirement, the copy of 64 lines and the next lookup). At one layer the
count gives at most 6 cycles plus those costs after the handshake. Each further
layer adds one commit cycle, so by the same count the base of 10 holds up to
five layers, but the full-size bound was not proved. An abort is bounded by the
three results together: idle in the next cycle while the tables rest,
otherwise by the begin or the frame-end bound, which at four pages is
10 + 5 x 8 + 72 x 4 = 338 cycles.

Every property is also a concurrent assertion in the bound checker of its unit
and runs in every simulation at full size. ``lntl_kvpage_chk`` asserts the
pool, the read and write exclusion, the window, the pass reads and the begin
cycles. Its section on bounds asserts the slot marks of decoded half-lines,
the closed list length, the page operations per layer, the frame-end bound,
idle after an abort while the tables rest, and idle within
10 + 5 x 8 + 72 ``NumPages`` cycles of any abort.
The mask order section of ``lntl_post_chk`` asserts the slot overwrite,
fallback flag, offer and mask-command rules next to the order check.

Mutants
-------

``dv/mutants/table.csv`` holds 120 deliberate test bugs, 60 of Lintel-ATTN,
30 of Lintel-AFC (rows 61 to 90, described in the AFC verification notes) and
30 of Lintel-BF (rows 91 to 120, described in the BF verification notes). Each
is a one-line fault on an RTL line drawn with shuf by ``dv/mutants/draw.py``,
which picks the fault from a fixed list of operators and files the line as
control or datapath logic. The table keeps the line, its old and new text and
the test that catches it. A new draw only adds rows, and a line already in the
table is never drawn again. A row leaves the table only when its copy does not
build or its line is gone, and a row whose line was rewritten comes back with
its drawn fault on the line that now does the same job.

- Rows 40 and 54 left the table when the pipelined softmax weight and the
  pipelined LNS8 output converter rewrote their lines, and are back. Row 40
  turns the ``||`` of the weight's zero test into ``&&`` on the line of
  ``lntl_smax_weight.sv`` that now makes that test one register later, and
  row 54 turns ``LeadW + 1`` into ``LeadW - 1`` in the cast of the whole part
  of ``lntl_lns8_log.sv``. Their old and new texts differ from the drawn ones
  only in the names of the registers that the pipelining added
  (``counted_q``, ``weight_exp_q``, ``norm_lead_q``). The softmax bench and
  the MAC bench kill them.
- Row 89 left the table when the AFC's settings reset values became one
  package constant, and is back on that constant (``en: 1'b0`` to ``en:
  1'b1`` in ``CfgReset``). It was drawn on the control unit's own copy of
  those values and was proved equivalent there. The constant now also sets
  the register block's reset value, so the same fault on it is wider than
  the drawn one. A read of CTRL after reset kills it. The narrower fault, on
  the control unit's copy alone, has no line of its own any more.
- When the softmax was split into its units, rows 5 and 7 moved whole to
  ``lntl_smax_score.sv`` and rows 53 and 58 to ``lntl_smax_quotient.sv``, and
  their rows name those files and lines.
- No row was redrawn and no fault was rewritten. Each draw script, run again
  at the commit that added its rows with the seed of that draw, gives the
  rows as committed.

- Rows 1 to 30 came from the first draw (seed 20261220), whose random source
  was the seed's digits repeated. That source is not random, so the draw clustered (nine of
  its 15 datapath rows are in ``lntl_post_norm.sv``). The rows are kept as
  drawn.
- Rows 31 to 60 came from ``draw.py 15 15 31``, which feeds shuf a SHAKE-256
  stream of the seed over every eligible line of the shipped files in
  ``rtl/lntl_attn.f``. They are 15 control and 15 datapath rows in 19 files,
  among them the KV table, player, fill and event queue, the intake, the
  loader, the weight stream, the FIFO, the post mask and the SECDED decoder.
  They were committed before any of them ran.
- Rows 61 to 90 came from ``draw.py 15 15 61 rtl/lntl_afc.f`` over the AFC's
  own files, leaving out those of ``rtl/lntl_attn.f``. They were committed
  before any of them ran.
- Rows 91 to 120 came from ``draw.py 15 15 91`` over ``rtl/lntl_bf.f`` in the
  same way.

A mutant is applied to a copy of the whole project under ``$(BUILD)/mutants``,
never to the product. The runner follows the row's line through the commits
after the one that put the row in its present form, and otherwise finds it by
its text, nearest first. The test column names a make
target and one cocotb test of it. Where several tests reach the line, each of
them was run against the mutant and the row names the one that killed it in
the least time. That test must pass on the unmutated design, which
``dv/mutants/run.py --baseline`` checks for the selected rows.

A mutant is killed when its test fails and the failure is not a known issue,
or when an assertion of a bound checker fails during the run. A failed
assertion makes the simulator exit non-zero, so ``make test`` fails on it as
well, and it counts whether the results file is whole, partial or missing.
The runner takes a run as caught by an assertion only when the simulator
exits non-zero and a line of its log ends in the label or the message of a
checker assertion. The cycle watchdog of a testbench fails the test, so it
is a kill. ``make mutants`` fails on a survivor that is not waived, on a copy
that does not build, on a line that is gone, on a filter that selects no test,
on a run that exits non-zero with neither a failed test nor a failed
assertion, and on a time-out. A test may run 20 minutes of wall time. Each
process of a proof may use 1,200 CPU seconds, which the kernel enforces, so
that a proof's outcome does not depend on the load of the machine, and a
proof still running after an hour of wall time is stopped. A proof that runs
out of time is stopped with every solver it started and counts as a
time-out.

The column ``caught`` of the table says what caught each killed row in the
last full run: ``test``, ``assertion`` or ``test and assertion``. It is empty
for a row that was not killed. The runner prints what caught every row and
notes each row where that differs from the column, without failing on it.

A row that stays open can be listed in ``dv/known_issues.txt`` as
``mutant.ID`` with its reason. It is still run, its result is printed as a
known issue and counted apart in the closing line, and it does not fail the
target. It never counts as killed or equivalent.

A survivor gets a new test or an equivalence proof. The new tests were
written from the specification, with expected values from the model.
``dv/top/test_top_extremes.py`` runs the scrubber at its shortest interval
beside the weight stream, drives the residual sums into saturation and
carries an event counter past its low bits.
``dv/top/test_top_deadline_boundary.py`` runs one frame with DEADLINE one
cycle below its LAT_LAST and equal to it. A proof is an eqy run named in the test column
as ``eqy:NAME``, with ``dv/mutants/NAME.eqy`` and, where the unit has interface
ports, a flat wrapper beside it. It compares the unmutated unit with the
mutated one and passes only when eqy reports PASS. Where the two designs hold
different state that eqy's partitions cannot relate, the proof is a miter run
by SymbiYosys instead, named ``sby:NAME`` with ``dv/mutants/NAME.sby``. The
miter holds both designs, the unmutated one renamed with a ``_gold`` suffix,
and asserts equal outputs together with an invariant that ties the two states.
The assertions are proved by k-induction, and the proof passes only on PASS.
The softmax is too large for both, so its rows are named ``dsec:smax``. Yosys
flattens the unit under its bench top with ``dv/mutants/smax.ys``, once for
each mutated copy and once per run for the unmutated sources, which every row
of the script shares, with every register starting at zero and x bits tied
to zero. ABC's
sequential equivalence check (``dsec``) then compares the two AIGER files with
register correspondence and induction, and the row passes only when ABC
reports the networks equivalent. ``make mutants-proofs`` runs the proofs
alone. Some rules of these proofs matter for reading them:

- Registers that differ between the two designs, and the nets that carry the
  difference, are left unmatched. The partitions that hold them are pinned to
  PDR, which is unbounded. Both designs start there from one all-zero state,
  and reset is a free input in every cycle, so a register whose reset value
  differs is compared after any reset.
- The other partitions are proved by eqy's SAT induction (three steps) or by
  PDR, as each configuration sets.
- Every wrapper and miter brings out every output of its unit or cut, and
  every input is free unless a bullet below says otherwise.
- The eqy and ``dsec`` proofs start both copies with every register at zero,
  which is narrower than the random start of the simulations. The miters
  under k-induction (51, 56, 118) prove their invariant from any state that
  meets it, so their start does not matter.
- The slang front end is told to accept out-of-range selects and indices as
  warnings, because the simulator built and ran those mutants. An
  out-of-range bit that is read comes out as x and the scripts' ``setundef
  -zero`` makes it 0. A write with a constant out-of-range index into an
  array held in flops lands on element 0 in the Yosys netlist, where the
  simulator drops it. Rows 20 and 46 run a loop one index past its end and
  are proved on that netlist. Row 20's extra write repeats the value that
  element 0 already takes in the same cycle, so the verdict holds for the
  simulator's reading too, and row 46's extra index is out of range in an
  inner dimension, which the front end drops as the simulator does.
- The slang front end also types a select of a signal of a named signed
  type as signed, where the language, the simulator, Verilator and
  synthesis take it as unsigned (tools notes). Of the 74 such selects in
  the RTL, a comparison of each unit's netlist against one with the select
  wrapped in ``$unsigned`` found five that change the logic Yosys builds:
  the coefficient rounding bit of the BF and AFC lanes, the carry of the AFC
  lane's split accumulator, the low-part carry of the softmax weight
  exponent, and the exponent-table index of ``lntl_post_norm``, which Yosys
  reads as undefined for entries 4 and 6. The mutant proofs that read those
  files (5, 17, 20, 53, 58 and 111) and the AFC lane tasks of ``make formal``
  were run again on a copy with those selects wrapped, and each gave the
  same verdict. The AFC tasks' models do not hold the affected logic, while
  the mutant proofs were decided on different logic in the two readings.
  The block-level comparison of the two readings did not build for
  Lintel-ATTN, so its units rest on the unit-level comparison. The proof of
  row 108, whose own fault widens such a select, reads both copies through
  the elaborator of synthesis, so it rests on that elaborator reading the
  unit as the language does.
- The register block's proof (21) compares PREADY one cycle late through a
  register of the wrapper, which still compares every cycle of it.
- The K and V player proof takes the players with the key flag depth of the
  KV cache (128) and compares the RAM read address only with its read
  request, as the cache uses it. Its running flag, loaded flag and issue and
  advance strobes are left unmatched, so every partition that reads the loaded
  flag also holds the running flag that gates it. The partitions that hold
  the loaded flag are pinned to PDR.
- The loader proof (51) is a miter under k-induction (depth 2). Its invariant
  says that the two burst addresses may differ only while no beat is left to
  issue and that every other register of the two loaders is equal. The
  mutant subtracts the burst length, and 256 beats is the same offset either
  way modulo a 4 KiB page, so the addresses part only after the last burst of
  a load, and the next load start writes the address before it is read.
- The scrubber pulse proof (56) is a miter under k-induction (depth 1) on a
  cut of the weight store and the sequencer, the only two units that the
  top joins through the weight control link (``wmem_seq.sby``). Each side
  holds both units, connected as in ``lntl_attn.sv``. Every other port of
  the two units is a free input shared by the two sides, and all 50 outputs
  of a side are compared in every cycle. Each RAM bank of the weight store
  is replaced by a stand-in whose read data is a free value, assumed equal
  on both sides, which is sound because the miter asserts the banks' inputs
  equal in every cycle. The invariant lets the two pulses differ only in
  reset and the cycle after it, and the two bypass requests only while
  bypass is set, no load is active and the loader is idle. Every other
  register of the two sides is equal. A first form of the bank stand-in
  held its read data constant and gave a pass that did not hold, which a
  look at the model found before the stand-in was mended.

Every row of the table is now killed or proved, and none is waived. At most
two survivors may be waived, each with its reason in
``dv/mutants/waivers.txt``.

A proof that passes is recorded in ``dv/mutants/proofs.txt`` with one SHA-256
over its script and both copies (unmutated and mutated) of every file the
script reads or calls, file lists expanded. ``make mutants`` reuses a proof only when
the hash of the present sources equals the recorded one, and reruns it when
the hash differs or no record exists. The runner prints for every proof
whether it was reused or rerun and why, and a rerun that passes updates the
record. A reused proof still counts as proved equivalent, and a row that
a test kills is always run against its test. ``make mutants-proofs`` reruns
every proof and writes the records, which are committed, so CI on a clean
clone reuses them. The hash does not cover the versions of Yosys, eqy,
SymbiYosys, ABC and the synthesis elaborator that the proof of row 108
calls, so a change of those tools needs a ``make mutants-proofs`` run.

Mutant results
~~~~~~~~~~~~~~

The last full run of the table, ``dv/mutants/run.py --jobs 3`` (the command
of ``make mutants``) on the final sources, with every proof reused from its
record, reported 120 rows passed, no known issue and no failure, in 219 s of
wall time and 690 CPU-seconds, on a machine that other work shared. A run of
the proofs alone, each from scratch (``dv/mutants/run.py --proofs
--rerun-proofs --jobs 3``, the command of ``make mutants-proofs``), on the
same sources proved all 18 in 356 s of wall time and 1,006 CPU-seconds, the
longest row 5's ``dsec`` proof. The runner prints the outcome of every row
and, at the end, the counts of each block:

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 12

   * - Outcome
     - Lintel-ATTN
     - Lintel-AFC
     - Lintel-BF
   * - killed by the test alone
     - 35
     - 11
     - 15
   * - killed by the test and a checker assertion
     - 13
     - 15
     - 12
   * - killed by a checker assertion alone
     - 1 (36)
     - 0
     - 0
   * - proved equivalent by eqy
     - 6 (17, 20, 21, 44, 46, 48)
     - 0
     - 2 (108, 111)
   * - proved equivalent by a miter under k-induction
     - 2 (51, 56)
     - 0
     - 1 (118)
   * - proved equivalent by ABC's ``dsec``
     - 3 (5, 53, 58)
     - 4 (80, 83, 84, 88)
     - 0
   * - waived, open, no build or line gone
     - 0
     - 0
     - 0

Among the Lintel-ATTN kills, rows 12, 26 and 39 (``test_top_extremes``), 28
(``test_top_deadline_boundary``) and 52 (``test_full_window`` of the KV
bench) are killed by tests written or chosen after a first run let them
survive.

In 14 of the Lintel-ATTN kills a checker assertion failed (1, 6, 7, 8, 10, 12, 15, 33,
36, 38, 39, 41, 57 and 59), in all but one of them together with the test.
Mutant 36 sets the host flush request in every cycle of a reset. It was
waived as equivalent, because no register, page, mask or counter shows the
extra request. The register block's checker reports it as a flush request
longer than one cycle (``a_flush_pulse``), so it now counts as killed and
its waiver was removed.

The softmax rows were proved by eqy before the softmax was pipelined. On the
pipelined softmax eqy did not finish within the proof limit, so they moved to
``dsec``. As a check of the method, a fault planted in a copy of the MAC's
final add (the carry into the high half removed) was reported not equivalent
in 132 s. The same fault in the softmax, and mutant 7, which a test kills,
reached the then 20-minute wall-clock limit with no verdict, so ``dsec`` does not find every
difference in the softmax in time. Only its "equivalent" verdict passes a row.

Mutant 28 moves the watchdog expiry one cycle later. Its first test,
``deadline_one_cycle_short``, measures LAT_LAST on one flushed frame and
applies the DEADLINE to later ones. Those later frames are dispatched in
other cycles, and a flushed frame took 9,379 cycles when its last input beat
came in an odd cycle and 9,380 in an even one. The DEADLINE one below the
measured length was therefore two below the length of the frame it cut, and
the mutant aborted that frame as well. The row now runs
``deadline_boundary_from_reset``, which repeats one frame from a reset of the
block with the same stimulus to the cycle, checks that the frames before it
and its last input beat repeat the measured run, and applies DEADLINE = L - 1
and L to it.

Coverage
--------

The simulator counts no line or branch coverage, so ``make coverage`` runs
cocotb tests again under Verilator: the unit benches of both blocks (mac, smax
and kvpage, and the AFC's lane bench) and the top-level modules named in
``COVERAGE_MODULES`` in the Makefile. ``make test`` runs every top-level
module, and coverage runs the cheaper subset described below. Each bench and
each module is a make target of its own, so ``make -j`` runs them side by
side. The top-level modules of each block share one Verilator model of that
block, which is built once. The coverage files of each block are merged apart,
and the report is written to ``build/coverage/report/summary.txt``, with a
table per block and the annotated sources in a folder per block beside it.

Every run starts from random initial state, in which every register and
memory has its own random value (Verilator's seed differs per module), holds
reset for a random number of cycles (1 to 16, drawn from the test's seed), and
has every bound assertion on. A failing assertion stops the run.

The top-level modules run on the block itself, with the clock driven from
cocotb, rather than on the testbench shell. Verilator applies an edge of a
clock generated in the shell before any value callback runs, so a driver that
reads a registered output right after the rising edge (PREADY in the APB
driver) reads the value after that edge and ends its transfer a cycle late.

The target fails when any of these holds:

- a run fails, does not finish, or writes no coverage file,
- lines or branches of Lintel-ATTN's shipped RTL (``rtl/lntl_attn.f``),
  counted over the whole design, are below 90%,
- lines or branches of Lintel-AFC's shipped RTL (``rtl/lntl_afc.f``) are below
  90% in any one file or over the whole block,
- a cover point of either plan is missed and is not a known issue.

Lines left out of the figures are listed with their reason in
``dv/coverage/exclusions.txt``. Only code that cannot be reached in the
product may be excluded, with one exception for Lintel-AFC: a function whose
lines Verilator does not count at all (see the AFC verification notes).

Run choice
~~~~~~~~~~

``make coverage`` may run fewer benches and modules than ``make test``, as
long as its own run meets the figures above and reaches every cover point of
both blocks. ``dv/coverage/choose_runs.py`` reads finished run folders of one
block, gives each run's CPU time and the lines, branches and cover points that
no other run reaches, and picks the runs with the most gain per CPU second
until the set reaches every cover point and the line and branch figures of all
given runs within a slack of 0.5 points. For Lintel-AFC it chose
``test_afc_corners`` and ``test_afc_cover`` beside the lane bench (see the AFC
verification notes).

For Lintel-ATTN we measured the three unit benches and ten of the nineteen
top-level modules on one model, on a machine shared with other work. The
chosen set is the smax bench, ``test_top_cover``, ``test_top_coverage``,
``test_top_regs``, ``test_top_review2``, ``test_top_review_deadline`` and
``test_top_errors``, 1,251 of the 2,474 CPU seconds of all measured runs.

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - Run
     - CPU s
     - Reached by no other measured run
   * - mac bench
     - 20
     - nothing
   * - smax bench
     - 13
     - one branch
   * - kvpage bench
     - 590
     - nothing
   * - ``test_top_cover``
     - 136
     - ``c_event_kv_wb_drop``, ``c_gap_32767``, ``c_mask_backpressure``,
       ``c_reset_in_reload``
   * - ``test_top_coverage``
     - 103
     - 4 lines, 4 branches
   * - ``test_top_regs``
     - 88
     - 9 lines, 1 branch
   * - ``test_top_review2``
     - 21
     - nothing
   * - ``test_top_extremes``
     - 36
     - nothing
   * - ``test_top_deadline_boundary``
     - 75
     - nothing
   * - ``test_top_review_deadline``
     - 241
     - ``c_deadline_1``, ``c_deadline_2``, ``c_deadline_last_ffn``
   * - ``test_top_weight_errors``
     - 289
     - nothing
   * - ``test_top_errors_in_flight``
     - 213
     - nothing
   * - ``test_top_errors``
     - 649
     - ``c_gap_112``, ``c_rotated_page_abort``

The chosen runs gave 99.6% of lines (2,536 of 2,545) and 98.9% of branches
(1,107 of 1,119) and all 55 cover points when the set was chosen. On the
current RTL, whose stream intake has one more branch for a host flush that
arrives while the staged first beat owes an earlier one, ``make coverage``
gives 99.6% (2,544 of 2,554) and 98.8% (1,112 of 1,125) with all 55 points.
That branch is reached by ``test_top_review``, which is not in the set. All measured runs together give
99.6% and 99.0% (1,108 branches). The report script gave these figures from
the run folders, not from one ``make coverage`` run of the chosen set. The
one complete ``make coverage`` run, on an earlier set (nine of the cheaper
modules with the three benches, and every AFC module), took 3,477 s of wall
time at ``-j4``. It gave 99.6% and 99.0% for Lintel-ATTN with 53 of 55 cover
points, because ``test_top_errors`` was not in that set, and every AFC run
failed in the checkers.

Not measured: ``test_top``, ``test_top_recovery_kv_early`` and
``test_top_recovery_kv_late``, which were stopped unfinished after about 290
CPU seconds each, and ``test_top_abort``, ``test_top_accuracy``,
``test_top_review``, ``test_top_recovery_reload``,
``test_top_recovery_deadline`` and ``test_top_stress``, which were not
started. Their cost and reach under coverage are unknown, and none of them is
needed for the figures above.

Cover points
~~~~~~~~~~~~

The cover points are SVA covers in ``dv/checkers/lntl_attn_cov.sv``, which is
bound into the top level. ``dv/coverage/points.txt`` lists them by name, and
the report marks each as hit or missed. A missed point that is a known issue
is listed in ``dv/known_issues.txt`` as ``cover.NAME``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cover points
     - Condition
   * - ``c_event_kv_ce`` to ``c_event_frame_bad``, one for each of the 16
       event kinds
     - the event is counted
   * - ``c_kv_ce_L``, ``c_kv_ue_L``, ``c_kv_retire_L`` (L = 0 to 3)
     - a KV record of that kind with layer L
   * - ``c_weight_ce_L``, ``c_weight_ue_L``
     - a corrected or uncorrectable word in a weight line of layer L
   * - ``c_deadline_L``
     - a deadline record with layer L
   * - ``c_gap_1``, ``c_gap_112``, ``c_gap_127``, ``c_gap_128``,
       ``c_gap_32767``, ``c_gap_backward``
     - a frame start with that gap, or with a backward step
   * - ``c_retire_with_spare``, ``c_retire_without_spare``
     - a bad page in a table is retired after the frame with a free page for
       its copy, or with none
   * - ``c_pool_empty``
     - the pool is empty when a layer allocates its write page
   * - ``c_rotated_page_commit``, ``c_rotated_page_abort``
     - the read copy, written as the write page of the previous frame, is bad
       at the commit, or at the skip of an aborted frame
   * - ``c_deadline_last_ffn``
     - the deadline expires in the last layer between its g2 load and its W2
       residual
   * - ``c_reset_in_reload``
     - reset asserted while a load runs that followed a good load
   * - ``c_mask_backpressure``
     - both mask slots full and mask TREADY low while a feature frame ends
   * - ``c_apb_after_reset``
     - PSEL high in the first cycle after reset

The error kinds of the error table that belong to a layer (KV words, weight
words in a stream and deadline expiry) are covered per layer. The others
(loads, the scrubber, stray R beats and the sequence and framing events) have
one point each. ``dv/top/test_top_cover.py`` holds the tests that reach the
points that no other test reaches.

The 32-bit counts of LOG_LOST and COUNT[k] cannot be carried to their top from
the ports, because 2^32 events would take days of simulation. The tests of
``dv/top/test_top_coverage.py`` therefore write a count 12 to 15 below the top
(or just below bit 31) into a counter register, and 47 below the top into
LOG_LOST, whose low part is five bits wide, through the simulator in a cycle
with no event. Every later event comes from the ports, and each read is
compared with the model's event count added to the preset and saturated at all
ones, as the specification states.

Sign-off
--------

The sign-off targets run outside the per-landing CI. The figures in the
README come from one run of each on commit 92c6c60, whose RTL holds the
stream intake's fix for a host flush behind a staged first beat, with the
port loads and drive in ``syn/constraints.sdc``. The wall times are those of
a machine shared with other work.

- ``make synth`` (25 s): the whole block at the slow corner and 533 MHz.
  Setup slack was positive with ideal clocks and no buffering and by the
  synthesis tool's layout estimate. Two paths were moved in the RTL for
  timing: the fade-in reach of the mask unit is registered a cycle ahead of
  the mask command (it had missed by 84 ps), and the KV table finds the
  window age of every layer before the layer select (it had missed by 25 ps).
- ``make pnr`` (6 minutes): synthesis, then layout of the whole block with
  its 56 RAM macros, no unit split off and no reduced size. Every net was
  routed with no router DRC violation and no slew, capacitance or fanout
  violation. Setup and hold slack were positive at WC and BC, at the ports
  as well. The equivalence checker proved the routed netlist equal to the
  RTL, with the RAM macros compared at their pins.
- ``make gls`` (6 minutes): the netlist of ``make synth`` from X in four
  states left reset with all seven control outputs known and idle. In the
  simulator's compiled two-state mode it then took the weight load and 120
  frames, the last eight with a full window, and every mask matched the model
  bit-exactly.

Hold at WC is thin. We ran ``make pnr HOLD_SLACK_MARGIN=25`` on the same
commit to see what a larger repair margin buys. It passed every check with
hold at +7.2 ps WC and +12.8 ps BC, but with 177,751 standard cells against
162,281, so the layout settings keep the margin at 15 ps.

Not run: the flow's KLayout DRC deck and LVS on the GDS, timing with on-chip
variation derates or crosstalk, a four-state gate-level run of the frame
path, and any gate-level run of the routed netlist, which the equivalence
proof alone covers. The figures are in the README.

CI time
-------

``.ci/run`` on a clean clone took 26 minutes on eight cores before Lintel-AFC's
tests and mutants were added, and 44 minutes after. CI stops a run at 120
minutes and a later CI machine may have two cores. Lintel-BF will add up to 30
CPU-minutes, so we aim for at most 85 minutes with the whole run pinned to two
cores, and for 30 minutes on every core of the machine.

Tiers
~~~~~

The suite runs in two tiers.

- ``make ci`` is what ``.ci/run`` calls on every landing. It runs lint,
  elaboration, the formal runs, coverage, the mutant table and ``make test``,
  and leaves out the cases listed in ``dv/regress_only.txt``.
- ``make regress`` runs ``make ci`` and every listed case, each module's cases
  in a build folder of its own (``regress-top-*``, ``regress-unit-*`` and
  ``regress-afc-top-*``). It must pass before each release sign-off and before
  a change to the RTL of a block with regress-only cases lands. For such a
  change the block's own part (``make regress-attn`` or ``make regress-afc``)
  beside ``make ci`` is enough.

Each line of the list names one cocotb test, or one case of a parametrized
test (``module.test/name=value``), with its reason. ``dv/tiers.py`` turns the
list into cocotb's ``COCOTB_TEST_FILTER`` for each module. The per-landing
targets and the coverage runs take a module without its listed cases, and the
regress targets take only those. A filter already in the environment is kept,
so a mutant row still selects its own test. cocotb leaves a filtered test out
of the results file, so a case that did not run never shows as passed, and
the results check still fails a module in which no test ran. ``make
tiers-check``, part of ``make ci``, fails when a listed test does not exist in
its module, when a mutant row runs it, when the design review names it or its
module, or when a module would be left with no case in ``make ci``.

A case may move only if it is a further case, round or seed of a scenario
whose first case stays, a second or later recovery case, or a long soak
round. Every module keeps at least one case in ``make ci``, and so do the
cases that measure the README's targets (``test_top.main``,
``test_top_accuracy``, ``recovery_kv_layer0``, ``recovery_weight``, the AFC's
``latency`` test and both model-level accuracy targets), every test that the
design review or a mutant row names, and every checker, which is bound in
every run. A moved case runs unchanged in ``make regress``. No case of a
coverage module moved, so ``make coverage`` runs the same cases as before.

.. list-table:: Cases that run only in make regress
   :header-rows: 1
   :widths: 44 56

   * - Case
     - Reason
   * - ``test_top_recovery_kv_early.recovery_kv_layer1``
     - second KV recovery case. ``recovery_kv_layer0`` stays and measures
       recovery from an uncorrectable KV word.
   * - ``test_top_recovery_kv_late.recovery_kv_layer3``
     - later KV recovery case. ``recovery_kv_layer2`` stays as the module's
       own case.
   * - ``test_top_recovery_reload.recovery_crc``
     - second recovery case of the weight store. ``recovery_weight`` stays
       and measures recovery from an uncorrectable weight word.
   * - ``test_top_stress.stress_errors``, ``stress_deadline``,
       ``stress_reload`` and ``stress_mixed``
     - long soak rounds of the stress scenario, whose first case
       ``stress_traffic`` stays. The directed tests of errors, deadlines and
       loads stay as well.
   * - ``test_top_errors_in_flight.weight_errors_in_flight``
     - further case of bit flips in running frames, whose first case (KV
       words, ``kv_errors_in_flight``) stays.
   * - ``test_top_weight_errors.write_back_queue_full_while_scrubbing``
     - further case of the write-back overflow, whose first case
       ``write_back_queue_full`` stays.
   * - ``test_kvpage.test_random_mix``
     - long soak round of the KV bench (90 random frames mixing the gaps,
       flushes, aborts and errors that the directed tests take one at a time).
   * - ``test_mac.test_soak``
     - long soak round of the MAC bench. The random, mixed and stall tests
       stay.
   * - ``test_afc_top.main/name=tone_a``
     - second open-loop set of the main run, whose first case (white_a) stays.

Per target
~~~~~~~~~~

We measured each make target of both blocks once, with ``/usr/bin/time``
(user plus system seconds of the target and every process it waited for),
each in a build folder of its own, on the sources of the commit that added
the mutant table and CI time to the README. Modules, proofs and coverage
runs added after that commit (the Lintel-AFC proofs and coverage, and the
newer Lintel-ATTN and Lintel-AFC test modules) are not in these figures. The
machine has eight cores and was shared with other work for the whole
measurement, at a load average of 9 to 42, so a target often got a tenth of
a core. The wall seconds below therefore say more about the load than about
the target, and the CPU seconds are the figure to compare.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Make target
     - CPU s
     - Wall s
     - Note
   * - ``make test-top-test_top``
     - 1,615.2
     - 7,247
     -
   * - ``make test-top-test_top_recovery_kv_early``
     - 790.6
     - 6,275
     -
   * - ``make test-top-test_top_recovery_kv_late``
     - 787.5
     - 6,261
     -
   * - ``make test-top-test_top_recovery_reload``
     - 793.0
     - 6,297
     -
   * - ``make test-top-test_top_stress``
     - 470.1
     - 3,346
     -
   * - ``make test-top-test_top_errors``
     - 579.7
     - 3,552
     -
   * - ``make test-top-test_top_recovery_deadline``
     - 416.2
     - 500
     -
   * - ``make test-top-test_top_accuracy``
     - 388.2
     - 459
     -
   * - ``make test-top-test_top_review``
     - 421.8
     - 1,087
     -
   * - ``make test-top-test_top_abort``
     - 364.0
     - 447
     -
   * - ``make test-top-test_top_regs``
     - 66.4
     - 750
     -
   * - ``make test-top-test_top_review_deadline``
     - 180.1
     - 1,345
     -
   * - ``make test-top-test_top_weight_errors``
     - 164.2
     - 312
     -
   * - ``make test-top-test_top_cover``
     - 103.0
     - 1,072
     -
   * - ``make test-top-test_top_mutants``
     - 82.6
     - 697
     - split later into test_top_deadline_boundary and test_top_extremes
   * - ``make test-top-test_top_review2``
     - 19.8
     - 260
     -
   * - ``make test-top-test_top_coverage``
     - 78.6
     - 858
     -
   * - ``make test-unit-kvpage``
     - 569.0
     - 2,226
     -
   * - ``make test-unit-mac``
     - 31.2
     - 397
     -
   * - ``make test-unit-smax``
     - 20.3
     - 280
     -
   * - ``make test-model``
     - 89.0
     - 1,104
     - pytest
   * - ``make accuracy``
     - 76.8
     - 908
     -
   * - ``make afc-accuracy``
     - 358.1
     - 162
     - NumPy on several threads
   * - ``make test-afc-unit-lane``
     - 6.7
     - 107
     -
   * - ``make test-afc-top-test_afc_top``
     - 290.9
     - 3,712
     -
   * - ``make test-afc-top-test_afc_corners``
     - 112.1
     - 1,559
     -
   * - ``make test-afc-top-test_afc_review``
     - 181.0
     - 2,479
     -
   * - ``make test-afc-top-test_afc_mutants``
     - 19.4
     - 246
     - renamed test_afc_startup later
   * - ``make lint``
     - 7.4
     - 11
     -
   * - ``make elab``
     - 0.6
     - 1
     -
   * - ``make formal-kvpage-passes``
     - 9.2
     - 12
     -
   * - ``make formal-kvpage-begin``
     - 15.5
     - 29
     -
   * - ``make formal-kvpage-drain``
     - 10.7
     - 17
     -
   * - ``make formal-kvpage-cover``
     - 158.9
     - 308
     -
   * - ``make formal-table-prove``
     - 109.1
     - 198
     -
   * - ``make formal-table-cover``
     - 12.7
     - 37
     -
   * - ``make formal-post_mask-prove``
     - 4.3
     - 14
     -
   * - ``make formal-post_mask-cover``
     - 2.5
     - 8
     -

``make coverage`` and ``make mutants`` were not run here. In the 44-minute run
they took 2,659 s and 1,311 s of wall time side by side (README). The per-run
CPU records that ``make coverage`` writes, from a partial run on a later
version, give 136, 103, 88, 36 and 21 CPU-s for ``test_top_cover``,
``test_top_coverage``, ``test_top_regs``, ``test_top_extremes`` and
``test_top_review2``. For the first three that is about a third more than on
the simulator (103.0, 78.6 and 66.4 CPU-s above), and ``test_top_review2``
took 19.8 CPU-s there. The Verilator builds of
the two tops took 1,611 s and 914 s of wall time under the same load.

Where the time goes
~~~~~~~~~~~~~~~~~~~

The simulator compiles and runs in one call. A module with one empty test
took 3.5 CPU-s on ``lntl_attn_tb`` and 3.3 CPU-s on ``lntl_afc``, start of the
Python side included. Compiling each top once for all its modules would save
at most about 90 CPU-s over the 25 simulator modules of ``make test``, so we
kept one call per module. Three settings of the simulator for threads and
its two-state mode left ``test_top.smoke`` at 24 to 26 CPU-s
(``tools/README.rst``).

Sampled profiles (``perf record``, 200 samples a second) split the CPU
between the simulator and Python as below.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Run and phase
     - Simulator
     - Python
     - NumPy
   * - ``test_top.smoke`` (weight load and a few frames)
     - 61%
     - 30%
     - 1%
   * - ``test_top`` in its third test
     - 76%
     - 18%
     - under 1%
   * - ``test_top_stress`` after its load
     - 98%
     - under 1%
     - under 1%
   * - ``test_top_recovery_kv_late`` after its second injection, frames
       sent one at a time with the model in the simulator's process
     - 57%
     - 30%
     - 9%
   * - ``test_afc_review.a2_probe_after_reset`` (APB reads of both banks
       after every tick), with the trial testbench described below
     - 32%
     - 56%
     - 1%

Most of the Lintel-ATTN time is spent in the simulator itself, so a cheaper
testbench cannot cut it by much. The Lintel-AFC monitor wakes at every edge
and reads seven ports there. We tried keeping those seven ports from their
value changes instead, together with an APB driver that sleeps over wait
states until PREADY rises. In the runs below the logs, the figures and the end
time of every test matched the runs without the trial, and in
``a2_probe_after_reset`` the kept values matched a read at every edge that the
monitor sampled (about 51,000). The CPU time moved as follows (one run each,
side by side):

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Run
     - CPU s before
     - CPU s with the trial
   * - ``make test-afc-top-test_afc_corners``
     - 112.1
     - 94.3
   * - ``make test-afc-top-test_afc_mutants``
     - 19.4
     - 19.3
   * - ``test_afc_corners.underrun_after_prefill`` alone
     - 16.4
     - 13.3
   * - ``test_afc_review.a2_probe_after_reset`` alone
     - 17.6
     - 18.5

The trial saved a sixth of ``test_afc_corners`` and nothing in
``test_afc_mutants``, so at most some 1 to 2 CPU-minutes of CI in all, and it
is not in the testbench. Under Verilator the clock edge and the port changes
of one evaluation reach Python in one batch, so a port kept from its value
change may show the value before or after the edge while a read shows the
value after it. The AFC runs of ``make coverage`` were still being brought up
on Verilator and were not run with the trial, and the gain does not justify
that risk.

No test was shortened. The longest modules measure figures of the README
(latency, utilization, accuracy, recovery and abort drain), and a shorter
stress or error module could not be rerun in full on this machine to show
that it still reaches what it checks. The order of the ``ci`` and ``test``
prerequisites is unchanged: the longest Lintel-ATTN modules already start
first, and the Lintel-AFC modules measured here take 0.1 to 5 CPU-minutes
each.

Two cores
~~~~~~~~~

The README puts CI at about 330 CPU-minutes, measured target by target under
load. Two cores give at best 165 minutes of wall time for that, past both the
aim of 110 minutes and CI's limit of 120. This is an estimate from CPU time,
not a measured two-core run, and none was made. To reach 110 minutes on two
cores, CI has to come down to at most 220 CPU-minutes, less the time lost at
the end of the run when one core waits, so about 110 CPU-minutes have to go.
The targets of the first table add up to 157 CPU-minutes, without
``make coverage`` and ``make mutants``, or at least 79 minutes on two cores
for those targets alone. The largest cost in ``make test`` is
the Lintel-ATTN top-level modules on the simulator, led by ``test_top``
(1,615 CPU-s) and the three recovery modules (788 to 793 CPU-s each), with
``make coverage`` and ``make mutants`` running the same modules again.

After these measurements ``make coverage`` was cut to the measured cheapest
set and each mutant row to one test, and two local ``.ci/run`` runs were made
on clean clones. One, pinned to two cores, ran ``make mutants`` (2,390 s of
wall time, 3,575 CPU-seconds) and ``make coverage`` (2,704 s) side by side.
Row 5's proof reached the wall-clock limit of that time, so ``make mutants``
failed and make started no further target, and the run gives no total. The
runner now limits a proof by CPU time. The other, on the release sources
pinned to six cores, passed in 2,473 s, with ``make mutants`` at 1,371 s
(3,498 CPU-seconds) and ``make coverage`` at 1,853 s. Without the tiers, two
cores were out of reach by the CPU time of ``make test`` alone.

Runs with the tiers
~~~~~~~~~~~~~~~~~~~

We ran ``.ci/run`` on clean clones of the branch with an empty HOME, pinned
to two of the machine's eight cores::

   env HOME=$(mktemp -d) CI=true taskset -c 0,1 bash .ci/run

Make then runs with ``-j2``. The other six cores carried other work, none of
it on those two. CPU seconds are user plus system seconds of each target and
every process it waited for, which the Makefile writes to
``$(BUILD)/cpu-seconds.txt``. Every proof of the mutant table was reused from
its record in both runs.

- The first run, on commit b8b092f with eight regress-only cases, passed in
  5,237 s (87 min 17 s) with 9,980 CPU-seconds. It missed 85 minutes by
  2 min 17 s.
- The second run, on commit e7a9421 with twelve regress-only cases (three
  stress soak rounds and ``weight_errors_in_flight`` moved as well), passed
  in 4,819 s (80 min 19 s) with 9,409 CPU-seconds. This is the two-core
  figure, within the aim of 85 minutes by 4 min 41 s.

Both runs gave the coverage figures of the README (Lintel-ATTN 99.6% of lines,
98.9% of branches and 55 of 55 cover points, Lintel-AFC 99.5%, 98.6% and 27
of 27), and ``make mutants`` passed 87 rows in 837 s and 840 s of wall time.
The CPU seconds of one target moved by up to a fifth between the two runs
(``test_top_recovery_kv_early`` took 359 and 284), so a saving of a few
CPU-minutes is within the spread of one run.

The run on every core of an idle machine was not measured, because the
machine was shared with other work throughout. The nearest figure is a
``.ci/run`` of main with Lintel-BF added, on a clean clone of af40861, pinned
to the other six cores while the second two-core run used cores 0 and 1 and
the Murphi models ran at low priority::

   env HOME=$(mktemp -d) CI=true taskset -c 2-7 bash .ci/run

It passed in 2,733 s (45 min 33 s) with 10,799 CPU-seconds: ``make test``
7,277, ``make coverage`` 1,663, ``make mutants`` 1,455 (117 rows, every
proof reused), ``make formal`` 394, lint 8.7 and elaboration 0.7. Of these,
Lintel-BF's top-level modules and benches took 995 CPU-seconds
(``test_bf_review`` 390, ``test_bf_pair`` 298, ``test_bf_corners`` 165,
``test_bf_top`` 110, the jitter-buffer bench 25 and the lane bench 7), and
its 30 mutant rows, model tests and accuracy run most of the rest of about
1,400 CPU-seconds that the block adds. Two cores would take about 12 minutes
more than the 80 min 19 s above, an estimate from these CPU seconds and not a
measured run.

On every core of the machine, ``.ci/run`` on a clean clone of dd5ff14 with an
empty HOME passed in 1,234 s (20 min 34 s) with 4,938 CPU-seconds, while
the Murphi models ran on three of the eight cores: ``make test`` 3,393,
``make coverage`` 792, ``make mutants`` 607 (every proof reused), ``make
formal`` 139, lint 4.3 and elaboration 0.4. ``make test`` was the last
target to end, at 1,232 s of wall time.

.. list-table:: Two-core ``.ci/run``, per make target
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Make target
     - CPU s, first run
     - Wall s, first run
     - CPU s, second run
     - Wall s, second run
   * - ``make mutants``
     - 1,134
     - 837
     - 1,111
     - 841
   * - ``make coverage``
     - 1,638
     - 1,796
     - 1,538
     - 1,727
   * - ``make test``
     - 6,934
     - 4,279
     - 6,448
     - 3,862
   * - ``make formal``
     - 261
     - 262
     - 300
     - 308
   * - ``make lint``
     - 7.9
     - 8.3
     - 7.5
     - 7.8
   * - ``make elab``
     - 0.5
     - 0.5
     - 0.5
     - 0.6
   * - ``make tiers-check``
     - 0.3
     - 0.4
     - 0.3
     - 0.3
   * - ``make test-top-test_top``
     - 1,419
     - 1,464
     - 1,347
     - 1,391
   * - ``make test-top-test_top_errors``
     - 492
     - 570
     - 502
     - 508
   * - ``make test-unit-kvpage``
     - 411
     - 437
     - 431
     - 434
   * - ``make test-top-test_top_recovery_deadline``
     - 397
     - 464
     - 350
     - 358
   * - ``make test-top-test_top_accuracy``
     - 365
     - 374
     - 395
     - 393
   * - ``make test-top-test_top_review``
     - 355
     - 363
     - 390
     - 400
   * - ``make test-top-test_top_recovery_kv_early``
     - 359
     - 361
     - 284
     - 284
   * - ``make test-top-test_top_recovery_kv_late``
     - 336
     - 336
     - 351
     - 353
   * - ``make test-top-test_top_recovery_reload``
     - 339
     - 343
     - 339
     - 341
   * - ``make test-top-test_top_stress``
     - 328
     - 344
     - 78
     - 80
   * - ``make test-top-test_top_abort``
     - 319
     - 341
     - 293
     - 293
   * - ``make test-afc-top-test_afc_top``
     - 204
     - 234
     - 188
     - 297
   * - ``make test-afc-top-test_afc_review``
     - 173
     - 189
     - 134
     - 135
   * - ``make test-top-test_top_review_deadline``
     - 144
     - 146
     - 159
     - 160
   * - ``make test-top-test_top_errors_in_flight``
     - 150
     - 170
     - 73
     - 73
   * - ``make test-top-test_top_weight_errors``
     - 104
     - 107
     - 147
     - 151
   * - ``make test-afc-top-test_afc_corners``
     - 109
     - 124
     - 104
     - 106
   * - ``make test-top-test_top_cover``
     - 81
     - 81
     - 96
     - 100
   * - ``make test-top-test_top_coverage``
     - 74
     - 74
     - 73
     - 74
   * - ``make test-top-test_top_deadline_boundary``
     - 43
     - 45
     - 57
     - 60
   * - ``make test-top-test_top_regs``
     - 52
     - 57
     - 56
     - 56
   * - ``make test-top-test_top_extremes``
     - 29
     - 30
     - 30
     - 31
   * - ``make test-afc-top-test_afc_startup``
     - 19
     - 20
     - 14
     - 15
   * - ``make test-unit-smax``
     - 18
     - 19
     - 17
     - 17
   * - ``make test-top-test_top_review2``
     - 17
     - 18
     - 16
     - 16
   * - ``make test-afc-top-test_afc_cover``
     - 15
     - 18
     - 12
     - 12
   * - ``make test-unit-mac``
     - 13
     - 13
     - 12
     - 12
   * - ``make test-afc-unit-lane``
     - 8.2
     - 32
     - 7.7
     - 23

``make test`` includes ``make test-model``, ``make accuracy`` and ``make
afc-accuracy``, which write no line of their own. ``make coverage`` includes
the two Verilator builds. The modules of ``make test`` run two at a time, so
their wall seconds are close to their CPU seconds, while ``make mutants`` runs
three rows at a time beside coverage.

Regress run
~~~~~~~~~~~

``make regress`` ran once, on commit b8b092f, in a clean clone pinned to
cores 2 to 7 under ``nice`` (``nice taskset -c 2-7 make -j6 regress``), beside
other work at a load average of about 21. It passed in 9,306 s of wall time
with 11,165 CPU-seconds, every cocotb case of both blocks among them. The
wall seconds below say more about that load than about the targets.

The four cases that commit e7a9421 moved afterwards (three stress soak rounds
and ``weight_errors_in_flight``) ran and passed there inside ``make test``.
``make regress`` was not run whole on e7a9421. Its regress-only targets were
started there under the same load, and of them ``make
regress-top-test_top_errors_in_flight`` (92 CPU-s),
``regress-top-test_top_weight_errors``, ``regress-unit-kvpage`` and
``regress-unit-mac`` had passed when these notes were written. The recovery,
stress and AFC regress targets of e7a9421 had not finished then, so their
result on that commit is not recorded here.

.. list-table:: ``make regress`` on b8b092f, per make target
   :header-rows: 1
   :widths: 60 20 20

   * - Make target
     - CPU s
     - Wall s
   * - ``make mutants``
     - 1,105
     - 1,303
   * - ``make coverage``
     - 1,643
     - 2,320
   * - ``make test``
     - 6,890
     - 9,306
   * - ``make formal``
     - 320
     - 1,221
   * - ``make lint``
     - 7.9
     - 27
   * - ``make elab``
     - 0.5
     - 3.6
   * - ``make tiers-check``
     - 0.3
     - 2.3
   * - ``make regress-top-test_top_recovery_reload``
     - 339
     - 421
   * - ``make regress-top-test_top_recovery_kv_early``
     - 322
     - 1,217
   * - ``make regress-top-test_top_recovery_kv_late``
     - 321
     - 1,216
   * - ``make regress-top-test_top_stress``
     - 88
     - 116
   * - ``make regress-afc-top-test_afc_top``
     - 72
     - 211
   * - ``make regress-top-test_top_weight_errors``
     - 21
     - 26
   * - ``make regress-unit-kvpage``
     - 21
     - 26
   * - ``make regress-unit-mac``
     - 14
     - 76
