Design review
=============

The plan was reviewed before design work by reviewers who had not written it
and who read only the requirements and the plan. They worked concrete cases
through it and reported faults they could show. A second reading of the plan
added four cases (S1 to S4). Every row names the test that covers it. The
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
     - ``test-model`` (zero cases of the rules module); top test
       ``test_silent_and_short_frames``
   * - R2
     - The softmax numerator saturated before the division. Identical keys
       give a denominator near 128, and with values of 4 the sum 512 clipped
       to 2^7.875, so o was 1.83 instead of 4.
     - high
     - Numerator and denominator are converted with unsaturated exponents,
       subtracted, and only then saturated.
     - smax bench ``test_equal_scores_large_values``; top test
       ``test_stationary_tone``
   * - R3
     - A residual stream in LNS8 compounds nine roundings, and the 2 dB
       maximum mask error fails near z = 0.
     - high
     - x is held as 64 signed 32-bit linear values. Wo and W2 sums are added
       linearly, and x is converted only as the input of RMSNorm.
     - top test ``test_accuracy``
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
     - top tests ``test_kv_ue_rotating_commit`` and
       ``test_kv_ue_rotating_abort``; pool assertion in the KV cache checker;
       ``formal``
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
     - top test ``test_deadline_sweep`` (during begin, in the last
       feed-forward pass, at the commit cycle)
   * - R6
     - The scrubber met never-written lines and the loader. Lines 4,370 to
       4,479 hold power-up contents, so scrubbing them forced a bypass that no
       reload clears. A queued scrubber write-back could land after the loader
       had written the new line.
     - high
     - The scrubber walks only lines 0 to 4,369 and only while the weights are
       valid. A load start stops it, empties the weight write-back queue and
       drops a pending scrubber bypass.
     - top tests ``test_scrub_random_state`` and
       ``test_reload_with_queued_writeback``
   * - R7
     - The framing rules contradicted each other when a frame without TLAST
       was followed by a good frame.
     - medium
     - A frame ends at TLAST or the fourth beat. Later beats are dropped up to
       TLAST only while TUSER equals the frame's number, and TUSER is held for
       the whole frame.
     - top test ``test_tlast_faults``
   * - R8
     - The begin bound was 10 page operations per layer, not 8. After slot 15
       a gap of 127 releases seven closed pages and the old read copy, closes
       the open page and allocates a pong.
     - medium
     - The bound is 8 releases, 1 close and 1 allocation per layer.
     - top test ``test_gap_sizes``; proof depth of ``formal``
   * - R9
     - The frame's own slot as a separate block filled both smax score buffers
       at each head boundary and stalled the MAC about 16 cycles a head.
     - low
     - The own slot joins the ping's block (up to 17 scores), and each head in
       flight has its own maximum.
     - lane utilization measured by ``test_main``
   * - S1
     - A KV line with a one-bit error in slot 4's word and a two-bit error in
       slot 5's word. A write-back rewrites all four words, because the RAM has
       no write mask, and gives the bad word valid check bits over wrong data.
     - high
     - Write-backs to a bad page are skipped. A write-back re-read that finds
       an uncorrectable word in a valid slot leaves the line alone and marks
       the page bad for retirement before the next begin.
     - top test ``test_kv_mixed_errors_one_line``
   * - S2
     - A host flush with frames 100 and 101 buffered and the output stalled,
       followed by frame 96. Frame 96 set the expectation, saw no backward
       step, and read slots 4 and 5 of frames from its future.
     - high
     - A host flush is attached to the next frame that ingress starts to
       accept and applied at its begin. Every accepted frame sets the expected
       number.
     - top test ``test_host_flush_buffered``
   * - S3
     - A fade-in that moved one code a frame toward a network mask alternating
       between -8 and 0 never ended, leaving every second frame 4.5 dB wrong.
     - high
     - On the k-th network frame after bypass each band is clamped to within
       8 - k codes of the network code, so the fade-in ends by the eighth frame.
     - top test ``test_fade_in_ends``
   * - S4
     - A frame cut off after two beats without TLAST, followed by a good
       frame. The good frame's first two beats completed the cut-off frame and
       its bands were shifted.
     - medium
     - A frame also ends when TUSER changes before its fourth beat. The short
       frame is padded and counted, and the new beat starts the next frame.
     - top test ``test_tlast_faults``
