Design review
=============

The plan was reviewed before design work by reviewers who had not written it
and who read only the requirements and the plan. They worked concrete cases
through it and reported faults they could show. A second reading of the plan
added four cases (S1 to S4). Readings of the RTL against the specification
added four more (D1 to D4), which changed the specification, and a reading of
the abort path added D5. D6 was found by synthesis and D7 by the latency of
an expired frame. A last reading of the RTL against the interface notes added
D8 to D10, the deadline boundary test added D11, and synthesis of the final
RTL added D12. Every row names the tests and proofs that reach
the case. Where part of a case is known to be untested, the row says so. The
status of each test is in the known-issues list of the README.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - R1
     - The zero code was not zero. ReLU gives u_j the zero code, and a W2
       weight of exponent +8 turned it into 2^-7. Padded bands, underflowed
       softmax weights and the linear value of zero did the same, and an
       all-zero x made RMSNorm 0/0.
     - high
     - Zero is absorbing in the multiply, the linear conversion and the
       division. RMSNorm of an all-zero vector is zero.
     - ``make test-model`` (zero cases in ``test_lns8``);
       ``test_top.silent_and_short``
   * - R2
     - The softmax numerator saturated before the division. Identical keys
       give a denominator near 128, and with values of 4 the sum 512 clipped
       to 2^7.875, so o was 1.83 instead of 4.
     - high
     - Numerator and denominator are converted with unsaturated exponents,
       subtracted, and only then saturated.
     - ``test_smax.test_equal_scores_large_values``;
       ``test_top.stationary_tone``
   * - R3
     - A residual stream in LNS8 compounds nine roundings, and the 2 dB
       maximum mask error fails near z = 0.
     - high
     - x is held as 64 signed 32-bit linear values. Wo and W2 sums are added
       linearly, and x is converted only as the input of RMSNorm.
     - ``test_top_accuracy.accuracy``; ``test_top.main``
   * - R4
     - A bad ping met commit and skip. A double-bit error in the pong
       committed in frame F is found in F+1. The commit returned the old ping
       to the pool while it was retired, and the picker handed it out again. On
       a skip a retired page stayed the read copy.
     - high
     - Retirement takes precedence and a bad page never returns to the pool.
       Its good slots are remapped (the pong on a commit, a copy into a spare
       after a skip or for a closed page), and only the failing slot leaves
       the window.
     - ``test_top_errors.kv_rotated_page_commit``,
       ``kv_rotated_page_abort`` and ``kv_pong_in_flight``;
       ``test_kvpage.test_ue_rotated_page_commit`` and ``_abort``; pool
       assertion in the KV cache checker; pool proof of
       ``make formal-table-prove`` with every error mark and repair handshake
       free
   * - R5
     - An abort could cut the cache bookkeeping. A deadline during a begin
       left a page allocated but in no table, and a commit before the mask
       handoff followed by an abort freed the new read copy or wrote a second
       mask.
     - high
     - Begin, commit, skip, retirement and remap are transactions that an abort
       never cuts. The commit happens in the cycle of the mask handoff, where
       the watchdog stops, and an abort replaces the commit with exactly one
       skip.
     - ``test_top_errors.deadline_phases`` (during begin, in the last
       feed-forward pass, at the commit cycle);
       ``test_top_review_deadline.deadline_sweep``;
       ``test_top_review.flush_on_aborted_frame``; ``make formal-kvpage-begin``
       and ``formal-kvpage-drain`` (begin and frame-end bounds, idle in the
       cycle after an abort while the tables rest, at four pages and one
       layer); ``make formal-post_mask-prove`` (one mask per reserved slot)
   * - R6
     - The scrubber met never-written lines and the loader. Lines 4,370 to
       4,479 hold power-up contents, so scrubbing them forced a bypass that no
       reload clears. A queued scrubber write-back could land after the loader
       had written the new line.
     - high
     - The scrubber walks only lines 0 to 4,369 and only while the weights are
       valid. A load start stops it, empties the weight write-back queue and
       drops a pending scrubber bypass.
     - ``test_top_errors.weight_scrub_errors`` (scrubbing from random RAM
       state); ``test_top_review.scrub_error_meets_load``. A reload with a
       scrubber write-back still queued is not yet tested at the top level
       (README, known issues)
   * - R7
     - The framing rules contradicted each other when a frame without TLAST
       was followed by a good frame.
     - medium
     - A frame ends at TLAST or the fourth beat. Later beats are dropped up to
       TLAST only while TUSER equals the frame's number, and TUSER is held for
       the whole frame.
     - ``test_top_errors.framing``; ``test_top_regs.intake_framing``
   * - R8
     - The begin bound was 10 page operations per layer, not 8. After slot 15
       a gap of 127 releases seven closed pages and the old read copy, closes
       the open page and allocates a pong.
     - medium
     - The bound is 8 releases, 1 close and 1 allocation per layer.
     - ``test_top_errors.sequence_gaps``; ``test_kvpage.test_gap_bound``;
       ``make formal-kvpage-begin`` (at most ``WindowLen + 2`` page operations
       per layer, unbounded, at four pages and one layer);
       ``make formal-kvpage-cover``
   * - R9
     - The frame's own slot as a separate block filled both smax score buffers
       at each head boundary and stalled the MAC about 16 cycles a head.
     - low
     - The own slot joins the ping's block (up to 17 scores), and each head in
       flight has its own maximum.
     - lane utilization of ``test_top.main``;
       ``test_smax.test_score_rate_full_window``
   * - S1
     - A KV line with a one-bit error in slot 4's word and a two-bit error in
       slot 5's word. A write-back rewrites all four words, because the RAM has
       no write mask, and gives the bad word valid check bits over wrong data.
     - high
     - Write-backs to a bad page are skipped. A write-back re-read that finds
       an uncorrectable word in a valid slot leaves the line alone and marks
       the page bad for retirement before the next begin.
     - ``test_top_errors.kv_mixed_line``;
       ``test_kvpage.test_write_back_finds_ue``
   * - S2
     - A host flush with frames 100 and 101 buffered and the output stalled,
       followed by frame 96. Frame 96 set the expectation, saw no backward
       step, and read slots 4 and 5 of frames from its future.
     - high
     - A host flush is attached to the next frame that ingress starts to
       accept and applied at its begin. Every accepted frame sets the expected
       number.
     - ``test_top_errors.host_flush_buffered``
   * - S3
     - A fade-in that moved one code a frame toward a network mask alternating
       between -8 and 0 never ended, leaving every second frame 4.5 dB wrong.
     - high
     - On the k-th network frame after bypass each band is clamped to within
       8 - k codes of the network code, so the fade-in ends by the eighth frame.
       A band can then step by more than one code when the network mask itself
       moves (README, known issues).
     - ``test_top_errors.weight_stream_errors`` (fade-in within 8 - k codes
       and equal from the eighth frame); ``test_model.test_fade_in_after_reload``
   * - S4
     - A frame cut off after two beats without TLAST, followed by a good
       frame. The good frame's first two beats completed the cut-off frame and
       its bands were shifted.
     - medium
     - A frame also ends when TUSER changes before its fourth beat. The short
       frame is padded and counted, and the new beat starts the next frame.
     - ``test_top_errors.framing``; ``test_top_regs.intake_framing``
   * - D1
     - A scrubber uncorrectable word whose report reaches the sequencer one
       cycle after the load start set the pending bypass again, so the first
       frame after a good reload was a fallback frame.
     - medium
     - An uncorrectable word that the scrubber reports while a load runs is
       dropped. The load start also drops a request raised in its own cycle
       and discards a scrubber read in flight.
     - ``test_top_review.scrub_error_meets_load`` (LOAD write swept across
       the scrubber's read, the same-cycle request and the read in flight
       logged and required)
   * - D2
     - A deadline that expired while the cache was still busy with the
       previous frame's write-backs aborted the frame before its begin was
       taken. The frame then never aged the pages, and a host flush it carried
       was lost.
     - medium
     - After the drain the sequencer issues the begin that was not taken, then
       the skip, so every dispatched frame is a cache frame with its flush
       applied.
     - ``test_top_review.flush_on_aborted_frame``;
       ``test_top_review.flush_abort_sweep`` (the abort in every cycle from
       six before the begin is taken to two after its last page operation)
   * - D3
     - An uncorrectable weight word stayed in the RAM until the next load, and
       the scrubber reported it again on every pass, so the counter, the log
       and the interrupt repeated without end while the host reloaded.
     - medium
     - The first uncorrectable word after a good load clears WEIGHTS_VALID,
       which stops the scrubber, and no further one is reported until a load
       with a matching CRC. The scrubber then starts again at line 0.
     - ``test_top_review.weight_ue_reported_once``;
       ``test_top_weight_errors.scrub_ue_reported_once`` and
       ``stream_ue_reported_once``
   * - D4
     - A weight command with more corrected lines than the four-entry
       write-back queue drops the extra write-backs (W_WB_DROP), so those
       lines keep their single-bit error in the RAM.
     - low
     - No change to the RAM path. The scrubber corrects and writes back each
       such line when it next reaches it, and every stream read corrects and
       queues it again until then. The weight-store notes state this.
     - ``test_top_weight_errors.write_back_queue_full``
   * - D5
     - The drain after an abort waited for every unit to report idle, with no
       bound in the specification or the hardware. Only the sequencer checker
       limited it, at 4,096 cycles, and it was not stated whether a stalled
       mask output could hold the drain. A release must have no possible hang.
     - high
     - Each unit's drain is bounded from its structure and stated once in the
       specification: one cycle for the MAC, softmax, post and the weight
       stream, and 2,354 cycles for the KV cache (eight write-backs and 32
       bad pages in the previous frame's frame-end work). Every checker
       asserts its bound, and the sequencer checker asserts the largest one and
       a handoff at most 47 cycles later. The mask slot is reserved at
       dispatch and no idle depends on the output. No RTL change was needed.
     - ``test_top_abort`` (abort during write-backs, retirement copies, the
       last layer's attention with the output stalled, and a weight command
       with corrected words in every line); the drain assertions in every
       simulation
   * - D6
     - Synthesis at the slow corner and 533 MHz met setup only by the
       synthesis tool's layout estimate. With ideal clocks and no buffering
       the softmax accumulate and the second stage of the LNS8 output
       converter missed by about 55 ps.
     - medium
     - The output converter takes three stages (magnitude, leading one,
       rounding). The MAC's final add is split into two 16-bit halves. The
       softmax sums each block from zero in carry-save form and merges it into
       the head sums over two half-width stages, with block ends at least three
       cycles apart. Latency and lane utilization were measured again.
     - ``make synth`` (+5.7 ps with ideal clocks, after D12); ``make pnr``;
       ``test_smax.test_short_blocks``; ``test_top.main`` (latency 11,482
       cycles, utilization 93.8%)
   * - D7
     - With the reset value of DEADLINE at 18,000 cycles, a frame that
       expires hands over its fallback mask about 12 cycles after the
       deadline, so its last mask beat left later than the 18,000-cycle
       latency target.
     - low
     - DEADLINE resets to 17,000 cycles, which is above the longest network
       frame by about 5,500 cycles and keeps an expired frame's last mask beat
       near 17,012 cycles.
     - ``test_top_abort`` (last mask beat DEADLINE + 12 cycles after the last
       input beat); ``test_top_regs`` (reset value)
   * - D8
     - LOG_LOST counted one lost record a cycle per unit. When a dropped
       weight write-back, its corrected word and a stray R beat met in one
       cycle, two records were lost and one was counted, so the records kept
       plus LOG_LOST fell short of the event counters.
     - medium
     - ``log_drop`` carries the number of records a unit lost in the cycle
       (up to seven in the weight store), and the log adds the counts. The
       intake's queue of pending drop pulses is gone.
     - ``test_top_review2.weight_records_three_in_one_cycle``;
       ``test_top_coverage.lost_count_saturation``
   * - D9
     - The KV event queue relied on three unchecked rules: no push meets a
       full queue, at most one event source a cycle, and a dropped
       write-back arrives with a result. A break would lose events from the
       counters without a trace.
     - low
     - No RTL change. The KV cache checker asserts all three in every
       simulation. They are not proved.
     - ``lntl_kvpage_chk`` (``a_event_push_room``, ``a_event_sources_apart``,
       ``a_writeback_drop_carried``) in every top-level module
   * - D10
     - The interface notes said the intake takes one more beat with both
       buffers full, and that ``irq_o`` is the OR of IRQ_STATUS and
       IRQ_ENABLE. The register header gave LOG_LOST as RW.
     - low
     - The notes now say TREADY is low while both buffers are full and that
       ``irq_o`` is the OR of the enabled status bits. The header gives WC.
     - ``test_top_regs.intake_buffer``; ``test_top_regs.interrupts``
   * - D11
     - The frame-control notes gave the pages in use as the only cause of a
       one-cycle change in frame length. The same frame from the same state
       also changes by a cycle with the parity of its last input beat, so a
       deadline test that measured one frame and aborted another did not
       test the boundary.
     - low
     - The notes name both causes. The boundary test repeats one frame from
       reset for its measurement, its abort at DEADLINE - 1 and its commit at
       DEADLINE.
     - ``test_top_deadline_boundary.deadline_boundary_from_reset`` (kills mutant 28)
   * - D12
     - With ideal clocks and no buffering, the fade-in of the mask unit missed
       533 MHz by 84 ps: the reach 8 - k was formed from the sequencer's fade
       index and fanned out to all 64 bands in the cycle of the mask command.
       The KV table's release decision missed by 25 ps, because the layer
       select sat ahead of the window-age subtraction.
     - medium
     - The mask unit registers the reach a cycle before the command, and the
       post checker asserts that the fade index is stable in the command
       cycle. The KV table subtracts for every layer and then selects, which
       ABC's ``dsec`` showed equivalent to the old table. The mask change is
       checked by the top-level tests, whose masks match the model
       bit-exactly, the fade-in frames after each bypass included.
     - ``make synth`` (+5.7 ps with ideal clocks); ``make formal``;
       ``test_top.main``; ``test_top_recovery_deadline``

Lintel-AFC
----------

The plan of the feedback canceller was reviewed in one round, before its
design work, by a reviewer who had not written it and who read only the
requirements and the plan. The reviewer worked ticks, limits and mode changes
through the plan, recomputed its budgets, and ran short float64 simulations of
the algorithm. The plan was fixed as below before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - A1
     - The first no-bias target, the tone at e within 1 dB of its input level
       after 10 s, failed at the plan's own settings. A float64 simulation of
       the tonal open-loop set gave -3.9 to +5.5 dB over 18 path and seed
       cases, and two tonal paths still stood at -2.3 and -1.4 dB
       misalignment at 10 s. The tone drives the estimation noise into its
       own frequency, and the forward gain of +30 dB magnifies the residual
       there.
     - high
     - The tonal case is judged by a contrast. The tone at e must stay within
       6 dB of its input level while a float64 canceller that adapts against
       u attenuates it by more than 20 dB. The -15 dB convergence target
       applies to white incoming sound, and tonal misalignment is reported
       without a target.
     - ``make afc-accuracy`` (tonal and white sets, fixed-point and float64,
       with the contrast canceller). Outcome: the contrast canceller
       attenuates the tone by 70.2 to 73.3 dB, and the tone at e stays
       within 6 dB on 9 of 12 fixed-point channels. It misses on ``tone_a``
       channel 0 (8.2 dB below x) and both ``tone_c`` channels (15.3 and
       12.5 dB below), for the cause found here. The float64 model misses on
       four channels. The misses are known issues and the target stands.
   * - A2
     - P_w lagged the update window by one sample. When the probe starts
       after silence, the first update window holds one non-zero w while P_w
       still covers silence, so the step is mu w^2 / delta. With the probe at
       -30 dBFS and a floor at -90 dBFS, tap 0 moved by about 14.5 and
       saturated. A delta of zero also left P_w + delta with no leading one.
     - medium
     - The previous pass sums w^2 at its u read positions, which are exactly
       the next update window, so P_w is exact. A delta of zero is taken as
       one LSB.
     - ``test_afc_review.a2_probe_after_reset``,
       ``a2_probe_toggled`` and ``a2_delta_zero``; ``make test-model``
       (``test_afc_model``)
   * - A3
     - Rounding a coefficient to 18 bits for the filter wrapped at the
       positive limit. A coefficient of 0x7FFFE000 or above rounds to +2.0,
       which reads as -2.0 in 18 bits, so a saturated coefficient entered the
       filter with its sign turned. That is positive feedback, and a model
       with unbounded integers disagreed with the RTL.
     - medium
     - The rounded coefficient saturates to the 18-bit limits, and the rules
       module states it.
     - ``test_afc_review.a3_coefficient_limits``; ``test_afc_lane``;
       ``make test-model`` (``test_afc_rules``)
   * - A4
     - Re-enabling used a stale estimate. With no pass while EN = 0, the
       first enabled tick after 4,000 disabled ticks subtracted the estimate
       formed for the last enabled tick, one uncorrelated sample at the full
       feedback level, and the model had no defined value for it.
     - medium
     - The pass runs on every tick with zero steps while EN = 0, so yhat and
       P_w stay current.
     - ``test_afc_review.a4_enable_switch``; ``test_afc_corners.mode_toggles``
   * - A5
     - A host coefficient access could wait forever. PREADY is low during a
       pass, and with ticks back to back the microphone stream won the cycle
       in which a pass ended. The order of a host write against the next tick
       was also undefined, so readback had no bit-exact rule.
     - medium
     - A waiting host access is served first when a pass ends, and the
       microphone stream is held for that cycle. A host write applies from
       the next pass.
     - ``test_afc_review.a5_window_back_to_back``; ``test_afc_corners.window_at_pass_end``

The budgets that held on recomputation were a pass of about 147 cycles
against 256, e two cycles after the transfer, the 40-bit filter sum, P_w below
2^36, Q2.30 updates near 2^-17.7 with no stall, and white-noise convergence
crossing -15 dB at 8 to 9 s. The 4-cycle latency of u holds only because w[n]
uses the envelope through g[n-1], which the plan states.

Lintel-BF
---------

The plan of the binaural beamformer was reviewed in one round, before its
design work, by a reviewer who had not written it and who read only the
requirements and the plan. The reviewer worked startup, streaming, proposals,
losses, resets and wraps through the plan, and recomputed its budgets with
short simulations of the synchronization loop and of the two-ear scene. The
plan was fixed as below before the RTL was written. B6 to B10 come from a
later reading of the four-gear acquisition that worked cases through the
specification and the interface notes alone. B11 is the echo bias that the
echo of the packet before the newest mends, B12 a steady offset that the
synchronization sweep showed, and B13 to B17 come from a reading of the
changed specification and interface alone that worked resets, LOST, loss,
reordering and the agreement through the echo rule.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - Id
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - B1
     - An epoch could be issued twice. The right side proposes S1 at epoch 2
       and both ears apply it. The right aid resets, and its boot firmware
       proposes S2 before any packet from the left arrives. One above the
       highest counter seen gives epoch 2 again, each side sees the other's
       epoch 2 as not newer, and the ears rest on S1 and S2 for good, both
       at epoch 2.
     - high
     - While a side is fresh and the link is enabled, a PROPOSE is held until
       a peer packet is accepted or LINK_TIMEOUT frames pass. Equal epochs
       with different settings make the side that does not own the epoch
       take the owner's settings, counted in EPOCH_CONFLICTS.
     - ``make model`` (messages model, reset followed at once by a
       PROPOSE); ``test_bf_review.b1_propose_after_peer_reset`` (both orders
       of arrival)
   * - B2
     - Blanking b over a lost packet missed the loss target. The near ear's
       filter converges to a first tap near 1.0, so when 39 ticks get b = 0
       the cancelled noise returns at once, 13 to 20 dB above the residual,
       and the other taps see zeros for 64 more ticks. A float64 NLMS with
       shadow filtering lost 1.6 to 2.6 dB over the next 4,096 ticks against
       a 1 dB target.
     - high
     - Optional redundancy (CTRL.REDUNDANT): each packet also carries the
       previous frame, and D must cover two frames. The target is now an
       unchanged output through one lost packet with redundancy on, and
       the loss without redundancy is reported.
     - ``make bf-accuracy`` (loss with and without redundancy);
       ``test_bf_review.b2_loss_with_redundancy``
   * - B3
     - Replacing a pending near its apply frame split the ears with no loss.
       The left proposes P1 for frame 1008 and the right adopts it. The
       left host proposes P2 in frame 1011, which replaced P1 on the left
       only. The right applied P1 at tick 32,384, the left never did, and
       the ears differed for 11 frames.
     - medium
     - One proposal in flight: PROPOSE is refused while any pending is held.
       Only a crossing proposal with the same counter replaces a pending, by
       the side bit, and a higher counter first applies the held one.
     - ``make model`` (messages model); ``test_bf_review.b3_propose_refused``
       and ``b3_crossing_proposals``
   * - B4
     - A fade of 9 or more frames was taken for a restart of the other side.
       Packets 1000 to 1009 are lost, 1010 is judged a jump and 1011
       confirms it, so the state goes LOST, the jitter buffer is cleared and
       theta is set from one noisy measurement, which costs about 96 frames
       of local output. A LINK_TIMEOUT above 9 frames had no effect.
     - medium
     - A packet is judged against the frame that theta and the latency
       predict for its arrival. Only a packet more than 8 frames from it, or
       a FRESH flag after packets without it, is a restart candidate.
     - ``test_bf_review.b4_fade_and_restart`` (20-frame fade while locked,
       then a real restart of the other side)
   * - B5
     - A duplicate overwrote its original's RX timestamp. A duplicate of
       packet 2000 arriving 16 ticks later made the next forward sample 16
       ticks too large and theta_meas 8 ticks off. One duplicate gave a 0.39
       tick peak error with gains that meet the target, and two or three in
       a row 0.61 to 0.98 tick, past the 0.5 tick target.
     - medium
     - An RX time is recorded only for a packet newer than every packet
       before it, and a matching entry is never overwritten. While locked, a
       measurement beyond UNLOCK_TOL is an outlier, counted and not fed to
       the loop.
     - ``test_bf_review.b5_duplicates_and_retries``
   * - B6
     - The tracking gains (5, 16) leave a stationary theta error of about
       0.063 tick RMS under the 0.41 tick measurement noise, with a time
       constant near 64 frames, so the RMS over 100 frames varies widely
       between seeds. A float simulation of the loop equations (one
       measurement per frame at a fixed age, not the bit-exact model) gave
       more than 0.1 tick RMS over the first 100 frames after LOCKED on 43
       of 500 seeds at +250 ppm and 4 ms (up to 0.178) and on 31 of 500 at
       0 ppm and 0.5 ms, with a median near 0.06.
     - high
     - No gain change is made, because narrower tracking gains slow gear 3
       against the 256-frame lock budget. With 0.41 tick of noise per
       measurement and one measurement per frame, the error of a
       least-squares line at its newest point has a standard deviation of
       about 2 x 0.41 / sqrt(N), 0.065 tick at N = 160, so no loop that
       averages this measurement meets the target in every case. An
       estimator that uses the bound of the jitter, or more measurements per
       frame, would change the measurement and the packet, and is not made.
     - open, the share of missed cases is reported by ``make
       bf-sync-sweep``
   * - B7
     - Loop settings are sampled when they are used, but no step of a pass
       has a cycle. With ACQ_COUNT 160 and m = 79, a write of ACQ_COUNT 158
       during the pass that measures gives m = 80 gear 2 (5, 15) or gear 3
       (5, 16), and with e = 1 tick epsilon moves by 2^17 or 2^16. A write
       in the transfer cycle gets the old value by the rule for requests
       that meet a pass and the new one by the register notes. If the gear
       and the lock check see different values (160 and then 40 at m = 40
       with a run of 16), LOCKED is declared on a gear 1 measurement.
     - medium
     - The interface notes state the outcome as free between the old and
       the new value, with the gear and the lock check of one measurement
       taken from one value of ACQ_COUNT, which the design does. Sampling
       at the microphone transfer, as proposed, was not adopted.
     - the sync loop checker (``a_lock_condition``,
       ``a_lock_in_tracking``) in every BF simulation; no test writes these
       registers during a pass
   * - B8
     - The gears also apply while LOCKED. With ACQ_COUNT 16 the link locks
       at m = 16, and a later write of ACQ_COUNT 255 gives bounds of 31, 63
       and 127, so measurements 17 to 31 of the locked loop run at (3, 11),
       32 to 63 at (4, 13) and 64 to 127 at (5, 15). The register table
       calls KP and KI the tracking gains and ACQ_COUNT a count before
       LOCKED, so a design that tracks at (KP, KI) differs in EPSILON from
       the next measurement on.
     - medium
     - Proposed: while LOCKED every fed measurement uses gear 3. At (3, 11)
       the noise alone moves epsilon by about 200 ppm RMS per measurement.
       Not made. The gains followed m against ACQ_COUNT while LOCKED under
       the rule before the gears as well.
     - open, needs an ACQ_COUNT write while LOCKED with m below 128
   * - B9
     - The lock target counts from the first packet without saying which.
       The left enables the link at frame 0 and the right at frame 100. At
       4 ms the left accepts its first packet near frame 103, snaps two
       frames later and locks near frame 266 at the reset ACQ_COUNT, which is
       about 163 frames after the first packet it accepted but 265 after its
       own first packet.
     - low
     - The target names the first packet that the instance accepts. The
       figure is unchanged.
     - wording; ``make bf-accuracy`` and ``test_bf_pair.sync_after_lock``
       count from each ear's own first packet
   * - B10
     - Two sentences on the gears are false for legal values. With KP_ACQ 6
       and KP 5, gear 1 takes kp 5, wider than gear 0, although the gains
       are said to narrow. With ACQ_COUNT 160, m = 30 and a run of 16, a
       write of ACQ_COUNT 20 makes m = 31 gear 3 and locks at once, after
       one measurement at the tracking gains instead of ACQ_COUNT / 2.
     - low
     - The specification says the gains step toward (KP, KI) and narrow
       when KP_ACQ <= KP and KI_ACQ <= KI, and that the half at the
       tracking gains holds while ACQ_COUNT is unchanged since the snap.
     - wording
   * - B11
     - The peer echoed its newest accepted packet. At -198 ppm and 2.34 ms
       with the right ear 0.93 tick after the left, the right ear's packets
       reach the left ear within the jitter of its frame-end pass, so the
       early ones are echoed and the late ones are not. The right ear's b is
       then short on average, and its theta is offset by more than the 0.1
       tick target for hundreds of frames.
     - high
     - A header echoes the packet that was newest before the newest
       accepted one. Which packet that is depends on a later packet's
       arrival, not on the echoed packet's own.
     - ``make bf-accuracy`` (the four draws with their own phase and link
       seed), ``test_bf_pair.sync_after_lock`` at +30 ppm and 2.64 ms, the
       sync checker (``a_echo_before_newest``) and the independent TX check
       of ``test_bf_top``
   * - B12
     - The loop compares theta_meas, which measures theta at the middle of
       two transits about the latency and a frame ago, with theta now. At a
       rate offset theta therefore lags by the rate times that age. Without
       jitter the pair model keeps a steady error of about 0.027 tick at
       +-250 ppm and 4 ms and 0.012 tick at 0.5 ms.
     - medium
     - Proposed: add epsilon times the age of the measurement, known from
       the local timestamps, to theta_meas. Not made. The offset adds to
       the wander of B6 at the corners.
     - open, ``make bf-sync-sweep`` reports the steady error of the four
       corners
   * - B13
     - When a measurement makes the state LOST, the packet's later steps
       still run. The specification did not say whether the echo record
       follows the last accepted sequence number, which LOST clears, or the
       RX table entry, which is written after the clearing. The two readings
       differ in words 0, 3 and 4 of the next header.
     - medium
     - The echo record is written with the RX table entry in step 4, after
       the clearing, so the packet is the newest and no echo is held. This
       is what the model and the design do.
     - wording; the TX words are compared with the model in every BF
       top-level test
   * - B14
     - The TX table has 8 entries and the echo is a frame older than
       before. At 4 ms with every other packet of one direction lost, a
       lookup can find its entry overwritten by a newer packet of the same
       low sequence bits, so the measurement and the confirmation of that
       packet are lost at some phases of the two ears.
     - low
     - The specification states the reach of the table. A 16-entry table
       was not adopted, because loss of every other packet already halves
       the measurements.
     - wording
   * - B15
     - Sequence numbers of a new life can repeat those of the old one. A
       side that resets and restarts its frame count below the peer's last
       accepted number, while the peer is not SNAPPED, is not caught by the
       restart check, and the peer's echo of an old packet matches a new TX
       entry. The side is confirmed early and measures b against the wrong
       packet, and the snap is off by frames. The rule before the echo
       change had the same fault.
     - medium
     - Stated in the specification. Proposed: make a FRESH packet far
       behind the last accepted one a restart candidate. Not made.
     - open
   * - B16
     - Confirmation needs two of this side's packets at the peer. After a
       reset, at 4 ms and with a peer that was LOCKED, it comes about nine
       frame starts after the first packet, so a LINK_TIMEOUT of nine or
       less issues a held PROPOSE unconfirmed.
     - low
     - Stated in the specification. The reset LINK_TIMEOUT is 32.
     - wording
   * - B17
     - With LINK_TIMEOUT 1 a side enters LOST at nearly every frame start
       and rarely holds two accepted packets, so its headers carry no echo
       and the peer cannot snap either.
     - low
     - Stated in the specification. No lower bound is enforced.
     - wording

The review also found that a pass needs two products per adaptive tap, so
the lane has two multipliers as in Lintel-AFC (about 110 cycles against
256), and that the far ear, which starts with the noise 6 dB down, has a
least-squares optimum of 10.2 dB without an equalizer, so its target is 6 dB
and the near ear's 10 dB. The budgets that held on recomputation were a
jitter buffer span of D minus the latency plus 4 slots (251 of 256 at D =
255 and 0.5 ms), the fixed-beam sum in 37 of its 40 bits and P_b in 37 of
38, a TICK_RECIP of 504 within 0.07% at 33,312 cycles a tick, and the
synchronization target with the default gains (0.087 to 0.094 tick RMS and
0.31 to 0.39 tick peak, lock within 256 frames at +-250 ppm and 4 ms),
narrowly missed with KP 4 and KI 13 (0.106 tick RMS).
