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
   * - registers and intake
     - reset values, access types, PSLVERR, interrupts, counters, the error
       log and its collisions, performance registers, reset and the first
       access after it, the intake buffer and framing faults
     - ``make test-top-test_top_regs``
   * - review cases
     - a scrubber error meeting a load start, a host flush on a frame aborted
       before its begin, the deadline swept over a whole frame
     - ``make test-top-test_top_review``,
       ``make test-top-test_top_review_deadline``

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

``dv/mutants/table.csv`` holds 30 deliberate test bugs: one-line faults on RTL
lines drawn once with shuf across the units, 15 in control logic and 15 in the
datapath, each with the fault picked from a fixed list of operators by
``dv/mutants/draw.py``. They are applied to a copy of the project, never to
the product. ``make mutants`` runs each row against its test. A mutant counts
as killed only when its test reports a failure that is not a known issue. A
copy that does not build, or a run that ends by wall-clock time-out, counts as
a survivor.

Coverage
--------

``make coverage`` runs the same cocotb tests under Verilator with line and
branch coverage and merges them per RTL file (target 90% of lines and of
branches). No complete run exists yet. A partial merge of the unit benches,
``test_top``, ``test_top_review``, ``test_top_review_deadline`` and three
intake tests, on RTL from the middle of a working day rather than one commit,
reached 96.1% of lines (2,394 of 2,490) and 95.3% of branches (1,019 of
1,069). No exclusion was needed beyond three elaboration-time functions listed
in ``dv/coverage/exclusions.txt``.
