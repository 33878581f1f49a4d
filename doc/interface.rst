Interface
=========

Lintel-ATTN is one block on one clock (``clk_i``) with one synchronous,
active-low reset (``rst_ni``). Features come in on an AXI4-Stream port, masks
leave on another, weights are read through an AXI4 read manager, and the host
reaches the registers through APB4 and gets one level interrupt. Every input
is sampled on the rising edge of ``clk_i``, and every output is driven from
that edge.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - clock, 533 MHz
   * - ``rst_ni``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_axis_feat_tdata``
     - in
     - 128
     - feature beat, 16 LNS8 bands
   * - ``s_axis_feat_tuser``
     - in
     - 16
     - frame sequence number
   * - ``s_axis_feat_tlast``
     - in
     - 1
     - last beat of a frame
   * - ``s_axis_feat_tvalid``
     - in
     - 1
     - beat valid
   * - ``s_axis_feat_tready``
     - out
     - 1
     - beat accepted
   * - ``m_axis_mask_tdata``
     - out
     - 128
     - mask beat, 16 LNS8 band gains
   * - ``m_axis_mask_tuser``
     - out
     - 17
     - bit 16 fallback flag, bits 15:0 frame sequence number
   * - ``m_axis_mask_tlast``
     - out
     - 1
     - fourth beat of a mask
   * - ``m_axis_mask_tvalid``
     - out
     - 1
     - beat valid
   * - ``m_axis_mask_tready``
     - in
     - 1
     - beat accepted by the sink
   * - ``m_axi_arid``
     - out
     - 4
     - read ID, constant
   * - ``m_axi_araddr``
     - out
     - 32
     - burst byte address
   * - ``m_axi_arlen``
     - out
     - 8
     - beats in the burst minus one
   * - ``m_axi_arsize``
     - out
     - 3
     - always 3 (8-byte beats)
   * - ``m_axi_arburst``
     - out
     - 2
     - always 1 (INCR)
   * - ``m_axi_arcache``
     - out
     - 4
     - always 4'b0011
   * - ``m_axi_arprot``
     - out
     - 3
     - always 0
   * - ``m_axi_arvalid``
     - out
     - 1
     - read address valid
   * - ``m_axi_arready``
     - in
     - 1
     - read address accepted
   * - ``m_axi_rid``
     - in
     - 4
     - read data ID
   * - ``m_axi_rdata``
     - in
     - 64
     - read data beat
   * - ``m_axi_rresp``
     - in
     - 2
     - read response, anything but OKAY fails the load
   * - ``m_axi_rlast``
     - in
     - 1
     - last beat of a burst
   * - ``m_axi_rvalid``
     - in
     - 1
     - read data valid
   * - ``m_axi_rready``
     - out
     - 1
     - read data accepted
   * - ``s_apb_psel``
     - in
     - 1
     - APB select
   * - ``s_apb_penable``
     - in
     - 1
     - APB access phase
   * - ``s_apb_pwrite``
     - in
     - 1
     - APB write
   * - ``s_apb_paddr``
     - in
     - 12
     - register byte address, bits 1:0 ignored
   * - ``s_apb_pwdata``
     - in
     - 32
     - write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - write byte strobes
   * - ``s_apb_pprot``
     - in
     - 3
     - ignored
   * - ``s_apb_prdata``
     - out
     - 32
     - read data
   * - ``s_apb_pready``
     - out
     - 1
     - transfer complete
   * - ``s_apb_pslverr``
     - out
     - 1
     - transfer error
   * - ``irq_o``
     - out
     - 1
     - interrupt, level, active high

Feature stream
--------------

A frame is four 128-bit beats. Beat b carries bands 16b to 16b + 15, band
16b + m in bits 8m + 7 to 8m. A band is an LNS8 byte: bit 7 is the sign and
bits 6:0 a two's-complement exponent e, for the value (-1)^s 2^(e/8). TLAST is
set on the fourth beat. TUSER carries the frame sequence number and must be
held for every beat of the frame.

Ingress keeps two frame buffers and takes one beat a cycle while a buffer is
free. The sequencer takes a buffered frame when the output has a free mask
slot, so a stalled mask stream backs up into the frame buffers and then into
TREADY. A one-beat input stage sits ahead of the buffers. TREADY is low while
both buffers are full, and a beat that entered the stage before then is held
there until a buffer frees. A beat whose TUSER ends a
frame early, or ends the dropping of extra beats, costs one more cycle in
which TREADY is low. A beat with another TUSER right after a fourth beat
without TLAST costs that cycle too. TREADY never depends on TVALID, TDATA or TUSER in the
same cycle.

Malformed frames
~~~~~~~~~~~~~~~~

A frame ends on TLAST, on its fourth beat, or on a beat whose TUSER differs
from the frame's number before the fourth beat. Bands that did not arrive are
filled with the zero code 0x40. Every malformed frame is still handed on and
yields one mask.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Input
     - Outcome
   * - TLAST on the first, second or third beat
     - The frame ends there, is padded and is counted in FRAME_BAD.
   * - TUSER changes before the fourth beat
     - The frame ends before that beat, is padded and is counted in
       FRAME_BAD. The beat with the new number is the first beat of the next
       frame.
   * - no TLAST on the fourth beat
     - The frame ends on the fourth beat and is counted in FRAME_BAD. Later
       beats with the same TUSER are dropped up to and including TLAST.
   * - a beat with another TUSER while beats are being dropped
     - Dropping stops, and the beat is the first beat of the next frame.

Sequence check
~~~~~~~~~~~~~~

The sequence number of a frame is TUSER of its first beat. The gap G is
(seq - expected) mod 2^16, where expected is the number of the previous frame
plus one. The first frame after reset, and the frame that takes a host flush,
set the expectation without a check.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - G
     - Counter
     - Outcome
   * - 0
     - none
     - normal frame
   * - 1 to 127
     - SEQ_GAP
     - the missed frames' cache slots stay invalid
   * - 128 to 32,767
     - SEQ_FLUSH
     - the frame flushes the cache
   * - 32,768 to 65,535
     - SEQ_BACK
     - the frame flushes the cache (duplicate or restart)

A host flush (CTRL.FLUSH) goes to the first frame whose first beat is
transferred at least one cycle after the access phase of the CTRL write. That
frame sees an empty cache. Frames already buffered or running keep the cache.
Several FLUSH writes before that frame act as one.

Mask stream
-----------

A mask is four beats in the layout of a feature frame, with TLAST on the
fourth beat and TUSER = {fallback, seq} on every beat. The seq field repeats
the frame's sequence number and the fallback bit is set when the mask comes
from the bypass path instead of the network. Every band byte is the gain
2^(c/8) with a code c from -8 to 0, so a byte is 0x78 to 0x7F or 0x00 (unity).
Masks leave in the order of the frames, exactly one for every frame that
ingress handed on. TVALID, TDATA and TUSER are held while TREADY is low.

Weight load
-----------

The host writes LOAD_ADDR and CRC_EXPECT and then sets CTRL.LOAD. The
sequencer starts the load when the frame in flight (if any) has written its
mask, and the engine enters bypass at that point. The loader reads the
139,840-byte image from LOAD_ADDR upwards (17,480 beats).

- LOAD_ADDR is 32-byte aligned. Its bits 4:0 are ignored.
- Bursts are INCR with 64-bit beats (ARSIZE 3), ARCACHE 4'b0011 and ARPROT 0,
  all with one constant ARID. No burst crosses a 4 KiB boundary. Several
  bursts can be outstanding, and their data must return in order.
- Beat k carries image bytes 8k to 8k + 7, byte 8k + i in bits 8i + 7 to 8i
  (little-endian).
- The CRC is zlib's CRC-32 over the 139,840 image bytes in order. CRC_VALUE
  shows the value of the last load.
- A load succeeds when every RRESP was OKAY and the CRC equals CRC_EXPECT.
  The weights become valid and the engine leaves bypass.
- A CRC mismatch fails the load (CRC_FAIL). An RRESP other than OKAY fails it
  too (AXI_ERR), once the bursts already issued have drained. A burst can
  still be issued in the two cycles after the error beat, and it is drained
  like the others. After a failed load the weights stay invalid and the
  engine stays in bypass.

While no load runs, RREADY is held high. R beats that arrive then are dropped
and counted in STRAY_R.

Weight errors
~~~~~~~~~~~~~

A corrected weight word is counted in W_CE and its line is queued for
write-back. When the queue (four lines) is full the write-back is dropped and
counted in W_WB_DROP. The line then keeps its single-bit error until the
scrubber reaches it, which counts W_CE again and writes it back, and every
frame that reads the line before that counts W_CE and queues it again.

An uncorrectable weight word clears WEIGHTS_VALID wherever it is found: by the
weight stream during a frame, by a scrubber read, or by the re-read of a
write-back. It is reported once, with one W_UE (weight stream) or W_SCRUB_UE
(scrubber or re-read) count, one log record and one ERROR interrupt.

- The scrubber walks only while WEIGHTS_VALID and SCRUB_EN are set, so it
  stops after the failing line.
- While WEIGHTS_VALID is clear no uncorrectable weight word is counted or
  logged, whether the same word is read again or another one is found.
- A word found by the weight stream aborts its frame. A word found by the
  scrubber or a re-read puts the engine in bypass from the next frame. A frame
  that was dispatched before a scrubber report and then streams an
  uncorrectable line is aborted as well, with no further record.
- Only a load with a matching CRC sets WEIGHTS_VALID again. The scrubber then
  starts its next pass at line 0 while SCRUB_EN is set.

Registers
---------

The registers are 32 bits wide at word addresses. Address bits 1:0 and PPROT
are ignored. Every transfer completes with no wait state, except a transfer
whose setup phase fell in reset, which waits one cycle in its access phase. A
read returns the value that the register held in the setup phase of the
transfer. A read of a write-only bit or of an unused bit returns 0. PSLVERR is
asserted for an address outside the map and for a write to a read-only
register, and such a write has no effect. On a write, PSTRB selects the bytes
that change. A write with no strobe set changes nothing, clears nothing and
pulses nothing.

Access types used below: RO read-only, RW read-write, W1P write one for a
one-cycle pulse (reads 0), W1C write one to clear, WC any write clears. A WC
register clears whole on a write with any byte strobe set.

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 14 48

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ID
     - RO
     - 0x4C4E0100
     - block identifier and release version (below)
   * - 0x004
     - CTRL
     - RW
     - 0
     - load, flush and scrub control (below)
   * - 0x008
     - STATUS
     - RO
     - 0x08
     - engine status (below)
   * - 0x00C
     - DEADLINE
     - RW
     - 17,000
     - frame deadline in cycles from dispatch (bits 19:0)
   * - 0x010
     - LOAD_ADDR
     - RW
     - 0
     - byte address of the weight image (bits 31:5)
   * - 0x014
     - CRC_EXPECT
     - RW
     - 0
     - expected CRC-32 of the image
   * - 0x018
     - CRC_VALUE
     - RO
     - 0
     - CRC-32 computed by the last load
   * - 0x01C
     - SCRUB_INTERVAL
     - RW
     - 256
     - idle cycles between two scrub reads (bits 15:0)
   * - 0x020
     - IRQ_STATUS
     - W1C
     - 0
     - interrupt sources (below)
   * - 0x024
     - IRQ_ENABLE
     - RW
     - 0
     - interrupt enables, same bits as IRQ_STATUS
   * - 0x028
     - FRAME_SEQ
     - RO
     - 0
     - sequence number of the frame in flight or the last one (bits 15:0)
   * - 0x040 + 4k
     - COUNT[k]
     - WC
     - 0
     - event counter k (k = 0 to 15), saturating
   * - 0x080
     - LOG_COUNT
     - RO
     - 0
     - records in the error log, 0 to 16 (bits 4:0)
   * - 0x084
     - LOG_DATA0
     - RO
     - 0
     - oldest record, first word (below)
   * - 0x088
     - LOG_DATA1
     - RO
     - 0
     - oldest record, second word, removed by the read
   * - 0x08C
     - LOG_LOST
     - WC
     - 0
     - records lost, saturating
   * - 0x0C0
     - LAT_LAST
     - RO
     - 0
     - cycles from dispatch to mask write of the last frame (bits 19:0)
   * - 0x0C4
     - LAT_WORST
     - RO
     - 0
     - largest LAT_LAST since reset (bits 19:0)
   * - 0x0C8
     - MAC_BUSY
     - RO
     - 0
     - cycles the MAC was busy, since reset
   * - 0x0CC
     - PHASE_CYCLES
     - RO
     - 0
     - cycles of the projection and attention phases, since reset
   * - 0x0D0
     - FRAMES
     - RO
     - 0
     - frames completed since reset

Every other offset below 0x1000 is unmapped. Lane utilization is MAC_BUSY
divided by PHASE_CYCLES. The performance registers wrap at 2^32 and belong to
the sequencer.

ID
~~

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Bits
     - Field
     - Value
   * - 31:16
     - BLOCK
     - 0x4C4E, the block's identifier
   * - 15:8
     - MAJOR
     - 1, the release's major version
   * - 7:0
     - MINOR
     - 0, the release's minor version

CTRL
~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 16 10 64

   * - Bit
     - Field
     - Access
     - Meaning
   * - 0
     - LOAD
     - W1P
     - start a weight load, ignored while STATUS.LOAD_PENDING or
       STATUS.LOAD_BUSY is set
   * - 1
     - FLUSH
     - W1P
     - flush the cache at the next frame (see the feature stream)
   * - 2
     - SCRUB_EN
     - RW
     - run the weight scrubber while the weights are valid

Note that CTRL is written as a whole. A write that sets LOAD or FLUSH also
writes SCRUB_EN, so a write of LOAD alone turns the scrubber off. Software
sets SCRUB_EN in the same write as LOAD or FLUSH to keep the scrubber running.

STATUS
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Bit
     - Field
     - Meaning
   * - 0
     - WEIGHTS_VALID
     - the last load completed with a matching CRC and no read error, and no
       uncorrectable weight word was found since
   * - 1
     - LOAD_BUSY
     - a load runs
   * - 2
     - LOAD_FAILED
     - the last completed load failed (cleared by a successful load)
   * - 3
     - BYPASS
     - masks come from the bypass path (set after reset)
   * - 4
     - FRAME_BUSY
     - a frame is dispatched and its mask not yet written
   * - 5
     - LOAD_PENDING
     - LOAD was written and the load has not started yet

LOAD_PENDING is set from the cycle after the CTRL write, stays set until
LOAD_BUSY rises, and clears in the cycle after LOAD_BUSY rises, so one read
can show both bits set.

Interrupt
~~~~~~~~~

A source sets its IRQ_STATUS bit, which stays set until software writes a one
to it. ``irq_o`` is the OR of the bitwise AND of IRQ_STATUS and IRQ_ENABLE.
It is driven from the status and enable flops and is high from the cycle after
an enabled bit is set.

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Bit
     - Field
     - Set by
   * - 0
     - ERROR
     - any event counted in COUNT[0..15]
   * - 1
     - LOAD_DONE
     - a load completed with a matching CRC
   * - 2
     - LOAD_FAIL
     - a load failed (CRC mismatch or read error)
   * - 3
     - BYPASS
     - STATUS.BYPASS going from 0 to 1 (the bypass state after reset does
       not set it)
   * - 4
     - FRAME
     - a mask was written, from the network or the bypass path

Event counters
~~~~~~~~~~~~~~

Each counter adds one for every unit that reports its event in a cycle and
stays at 0xFFFFFFFF once there. Software clears a counter by writing any value.

.. list-table::
   :header-rows: 1
   :widths: 8 10 16 12 54

   * - k
     - Offset
     - Name
     - Unit
     - Event
   * - 0
     - 0x040
     - KV_CE
     - kvpage
     - corrected KV word
   * - 1
     - 0x044
     - KV_UE
     - kvpage
     - uncorrectable KV word
   * - 2
     - 0x048
     - KV_RETIRE
     - kvpage
     - page retired
   * - 3
     - 0x04C
     - KV_WB_DROP
     - kvpage
     - KV write-back dropped, queue full
   * - 4
     - 0x050
     - W_CE
     - wmem
     - corrected weight word, in a frame or by the scrubber
   * - 5
     - 0x054
     - W_UE
     - wmem
     - uncorrectable weight word in a frame
   * - 6
     - 0x058
     - W_SCRUB_UE
     - wmem
     - uncorrectable weight word found by the scrubber
   * - 7
     - 0x05C
     - W_WB_DROP
     - wmem
     - weight write-back dropped
   * - 8
     - 0x060
     - CRC_FAIL
     - wmem
     - CRC mismatch at the end of a load
   * - 9
     - 0x064
     - AXI_ERR
     - wmem
     - RRESP error during a load
   * - 10
     - 0x068
     - STRAY_R
     - wmem
     - R beat while no load runs
   * - 11
     - 0x06C
     - DEADLINE
     - seq
     - deadline expiry
   * - 12
     - 0x070
     - SEQ_GAP
     - ingress
     - gap of 1 to 127 frames
   * - 13
     - 0x074
     - SEQ_FLUSH
     - ingress
     - gap of 128 to 32,767 frames
   * - 14
     - 0x078
     - SEQ_BACK
     - ingress
     - backward step
   * - 15
     - 0x07C
     - FRAME_BAD
     - ingress
     - short or long frame

Error log
---------

Every unit reports its errors as records. The log keeps the 16 oldest records
that software has not yet read. Software reads LOG_DATA0 and then LOG_DATA1,
and the read of LOG_DATA1 removes the record. Both words have a VALID bit, and
with an empty log both read as 0 and nothing is removed.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Word
     - Bits
     - Field
   * - LOG_DATA0
     - 1:0
     - LAYER, layer of the page table for KV kinds and layer in progress for
       DEADLINE, 0 for every other kind (a weight record is located by its
       line)
   * - LOG_DATA0
     - 5:4
     - WORD, 64-bit word within the line (0 where it has none)
   * - LOG_DATA0
     - 11:8
     - KIND, the counter index k of the event
   * - LOG_DATA0
     - 24:12
     - WHERE, a location that depends on the kind (below)
   * - LOG_DATA0
     - 31
     - VALID, the log holds a record
   * - LOG_DATA1
     - 15:0
     - SEQ, sequence number of the frame in flight or the frame concerned
   * - LOG_DATA1
     - 31
     - VALID, the log holds a record

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Kind
     - WHERE
   * - KV_CE, KV_UE, KV_RETIRE, KV_WB_DROP
     - physical page in bits 10:5, page line in bits 4:0
   * - W_CE, W_UE, W_SCRUB_UE, W_WB_DROP, AXI_ERR
     - weight line
   * - SEQ_GAP, SEQ_FLUSH, SEQ_BACK
     - bits 12:0 of the gap G
   * - FRAME_BAD
     - bits 2:0 the beats kept (1 to 4), bit 3 set when the fourth beat had
       no TLAST, bit 4 set when a TUSER change ended the frame
   * - CRC_FAIL, STRAY_R
     - 0
   * - DEADLINE
     - microprogram step in progress when the deadline expired

A unit holds one record until the log takes it. A record that meets a full log
is discarded, and a record that a unit cannot hold because its previous one
still waits is lost in the unit. LOG_LOST counts every record lost either way,
however many are lost in one cycle. The event counters count every event
whether or not its record was kept, so the records read plus those still in
the log plus LOG_LOST equal the sum of the counters while none of them has
saturated or been cleared. The exception is a push lost at the full event
queue of the KV cache (KV cache, Events), whose records count in LOG_LOST
although no counter sees its events. LOG_LOST shows a loss one cycle later
than an event counter shows its event, because the losses are registered ahead
of its adder, and a write clears only what it shows.

Each unit reports to the log over ``lntl_event_if``.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Signal
     - Bits
     - Meaning
   * - ``inc``
     - 16
     - one-cycle pulse per event kind k
   * - ``log_valid``, ``log_ready``
     - 1
     - the unit holds a record, the log takes it
   * - ``log_rec``
     - 37
     - the record, fields as in LOG_DATA0 and LOG_DATA1
   * - ``log_drop``
     - 3
     - records the unit lost in the cycle, 0 to 7

Reset
-----

Reset clears all control state and leaves the RAM contents alone. The table
gives what each port does while ``rst_ni`` is low and in the first cycle after
it rises.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Port
     - In reset
     - After reset
   * - feature stream
     - TREADY is low. Buffered and partial frames are lost.
     - TREADY is high from the first cycle. The first frame sets the
       expected sequence number with no gap event. A host flush written
       before reset and not yet taken by a frame is dropped, and the cache
       is empty.
   * - mask stream
     - TVALID is low. A mask in progress is lost.
     - No mask leaves before a frame has been taken in. The engine is in
       bypass with unity masks.
   * - weight load
     - ARVALID and RREADY are low. A load in flight is abandoned.
     - RREADY is high while no load runs, so beats of bursts issued before
       reset are dropped and counted in STRAY_R. The weights are invalid.
   * - APB
     - PREADY is low and no transfer completes.
     - A transfer set up in the first cycle completes normally. Every
       register has its reset value.
   * - ``irq_o``
     - low once a clock edge has passed in reset
     - low, because IRQ_ENABLE is 0

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - APB read of a register that changes during the transfer
     - The read returns the value of the setup phase.
   * - APB write to COUNT[k] in a cycle with event k
     - the counter holds that cycle's events after the write
   * - W1C of an IRQ_STATUS bit in the cycle its source sets it
     - the bit stays set
   * - write to LOG_LOST in a cycle with a lost record
     - LOG_LOST holds that cycle's losses after the write, and also those of
       the cycle before, which it did not show yet
   * - read of LOG_DATA1 in the cycle a record arrives
     - Both happen, and a full log takes the new record because of the pop.
   * - a record arrives after the setup phase of a LOG_DATA1 read of an
       empty log
     - the read returns 0 and the record stays in the log
   * - records from several units in one cycle
     - The log takes one record a cycle, round-robin from the unit after the
       one last served. The others wait in their units, and the records of
       one unit keep their order.
   * - LOAD while a frame runs
     - the load starts after that frame's mask is written
   * - LOAD while a load is pending or running
     - ignored
   * - FLUSH while a frame runs or frames are buffered
     - Those frames keep the cache. The flush goes to the next frame whose
       first beat arrives later.
   * - LOAD and FLUSH in one CTRL write
     - both take effect as above
   * - DEADLINE write while a frame runs
     - the sequencer samples DEADLINE at dispatch, so the new value applies
       from the next frame
   * - SCRUB_INTERVAL or SCRUB_EN write while the scrubber runs
     - the scrubber reads both registers every cycle
   * - an uncorrectable weight word reported in the cycle of a load start or
       in the cycle before
     - It is counted and logged. The load start drops the bypass request it
       raises, so the first frame after a good load runs the network.
   * - a scrubber read in flight at a load start
     - A result that arrives in the cycle of the load start is reported as
       above. A later result is discarded and not reported.
   * - reset while a load runs
     - The load is abandoned and the weights are invalid. Late R beats are
       stray beats.
   * - a new frame while both frame buffers are full
     - TREADY stays low until the sequencer takes a frame
   * - the deadline expires in the cycle the mask is written
     - the frame completes normally
