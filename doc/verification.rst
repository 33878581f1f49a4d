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
       at line 0 by a good reload; ten corrected lines in one command that
       overflow the write-back queue, with every dropped line rewritten by the
       next scrub pass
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

``make formal`` proves with SymbiYosys, at four pages, one layer and a window
of one closed page plus the open page, that no page is both written and read
in one frame and that every page is in exactly one of free, in use and
retired. The proof engine is PDR, so the result is unbounded. A cover run
(depth 30) shows a begin with three page operations, the most at this size.
Only the page-table module is in the proof. The players, the RAMs and the
repair engine are free inputs. The same properties run as concurrent
assertions in every simulation.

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
