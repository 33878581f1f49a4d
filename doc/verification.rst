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
   * - cover points
     - retirements with and without a spare and an empty pool, a KV
       write-back queue overflow, gaps of 1 and 32,767 and a backward step,
       correctable and uncorrectable weight words in every layer, mask
       TREADY held low while frames enter with both mask slots full, a reset
       during a reload of good weights
     - ``make test-top-test_top_cover``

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

The simulator counts no line or branch coverage, so ``make coverage`` runs the
same cocotb tests under Verilator: the three unit benches and every module of
``TOP_MODULES`` in the Makefile. Each bench and each module is a make target
of its own, so ``make -j`` runs them side by side. The top-level modules share
one Verilator model, which is built once. Then the coverage files are merged
and the report is written to ``build/coverage/report/summary.txt``, with
annotated sources beside it.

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
- lines or branches of the shipped RTL (``rtl/lntl_attn.f``), counted over the
  whole design, are below 90%,
- a cover point of the plan is missed and is not a known issue.

Lines left out of the figures are listed with their reason in
``dv/coverage/exclusions.txt``. Only code that cannot be reached in the
product may be excluded.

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
