Lintel-BF interface
===================

Lintel-BF is one block on one clock (``clk_i``) with one synchronous,
active-low reset (``rst_ni``). The two microphone signals of one ear come in
on one AXI4-Stream port and the output samples leave on another. Link
packets to and from the other ear's instance use two 32-bit AXI4-Stream ports
with TLAST. The host reaches the registers through APB4 and gets one level
interrupt. Every input is sampled on the rising edge of ``clk_i`` and every
output is driven from that edge. The behaviour behind the ports is in the BF
specification (``doc/bf_specification.rst``).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 28 8 8 56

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
   * - ``s_axis_mic_tdata``
     - in
     - 32
     - x_f in bits 15:0, x_r in bits 31:16, Q1.15
   * - ``s_axis_mic_tvalid``, ``s_axis_mic_tready``
     - in, out
     - 1, 1
     - one transfer is one tick
   * - ``m_axis_out_tdata``
     - out
     - 16
     - output sample o, Q1.15
   * - ``m_axis_out_tvalid``, ``m_axis_out_tready``
     - out, in
     - 1, 1
     - one transfer per tick, in order
   * - ``m_axis_link_tx_tdata``
     - out
     - 32
     - packet word
   * - ``m_axis_link_tx_tvalid``, ``m_axis_link_tx_tready``,
       ``m_axis_link_tx_tlast``
     - out, in, out
     - 1, 1, 1
     - TLAST on the CRC word
   * - ``s_axis_link_rx_tdata``
     - in
     - 32
     - packet word
   * - ``s_axis_link_rx_tvalid``, ``s_axis_link_rx_tready``,
       ``s_axis_link_rx_tlast``
     - in, out, in
     - 1, 1, 1
     - TLAST on the last word of a packet
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``s_apb_paddr``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``s_apb_pwdata``, ``s_apb_prdata``
     - in, out
     - 32
     - write and read data
   * - ``s_apb_pstrb``, ``s_apb_pprot``
     - in
     - 4, 3
     - ignored, every write takes all 32 bits
   * - ``s_apb_pready``, ``s_apb_pslverr``
     - out
     - 1
     - transfer end, error response
   * - ``irq_o``
     - out
     - 1
     - level interrupt, registered

The streams carry no TUSER, TKEEP or TSTRB. Once TVALID is raised on an
output stream, TDATA and TLAST stay stable until the transfer.

Streams
-------

- ``s_axis_mic`` is ready when the block is out of reset and its clear walk,
  the previous pass has ended and the output FIFO has a free entry. The
  transfer is tick n, and the pass of tick n starts in the same cycle.
- ``m_axis_out`` carries o[n] for every tick, in order. The output FIFO holds
  4 samples. o[n] is offered at most 256 cycles after the transfer of tick n
  when the output is not stalled.
- ``m_axis_link_tx`` sends one packet per local frame while CTRL.LINK_EN is
  set. A packet is 25 words, or 41 with CTRL.REDUNDANT set. The header takes
  the state that the queueing pass left, and the PREV fields when TVALID of
  its first word rises.
- ``s_axis_link_rx`` takes packets of any length into two staging buffers of
  41 words. TREADY is low only while both buffers hold a packet, in reset and
  in the clear walk. A packet longer than 41 words is dropped at its 42nd
  word and the words up to its TLAST are taken and discarded.

Packet format
-------------

Words are sent in order, and the CRC is the last word. Reserved bits are sent
as zero and ignored on receipt.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Word
     - Fields
   * - 0
     - bits 3:0 VERSION (1), bit 4 SIDE (1 left), bit 5 FRESH, bit 6
       REDUNDANT, bits 8:7 LINK_STATE of the sender, bit 9 PREV_VALID, bit 10
       ECHO_VALID, bit 11 PENDING_VALID, bits 31:16 SEQ
   * - 1
     - bits 7:0 D of the sender, bits 31:16 PENDING_FRAME (T of the pending)
   * - 2
     - PREV_TX_TIME, the sender's local time at the first beat of the packet
       it sent before this one
   * - 3
     - bits 15:0 PREV_SEQ, the sequence number of that packet, bits 31:16
       ECHO_SEQ, the packet that was newest before the newest accepted one
       was accepted (see the specification, Offset and rate)
   * - 4
     - ECHO_RX_TIME, the sender's local time at the first beat of packet
       ECHO_SEQ
   * - 5
     - bits 23:0 the sender's active settings
   * - 6
     - bits 15:0 the active epoch, bits 31:16 the pending epoch
   * - 7
     - bits 23:0 the pending settings
   * - 8 to 23
     - payload of frame SEQ: word 8 + j holds y[32 SEQ + 2j] in bits 15:0
       and y[32 SEQ + 2j + 1] in bits 31:16
   * - 24 to 39
     - with REDUNDANT only: the payload of frame SEQ - 1 in the same layout
   * - 24 or 40
     - CRC-32 of the words before it

The CRC is the IEEE 802.3 CRC-32 (reflected, initial value 0xFFFFFFFF, final
inversion, the zlib value) over the bytes of the words before it, each word
least significant byte first. Fields that are not valid (PREV_TX_TIME
without PREV_VALID, the echo fields without ECHO_VALID, the pending fields
without PENDING_VALID) are sent as zero.

A received packet is dropped and counted when its CRC does not match
(RX_BAD_CRC), when its length is not 25 words with REDUNDANT clear or 41
words with REDUNDANT set (RX_BAD_LENGTH), or when VERSION is not 1
(RX_BAD_VERSION). The length check comes first, then the CRC, then the
version.

Registers
---------

Registers are 32 bits at word addresses, and PADDR bits 1:0 are ignored. A
read returns the register as it stood in the setup cycle of the transfer.
Every access completes with no wait state, except COEF_DATA and PROPOSE,
which wait while a pass runs (see below), and any access during reset or the
clear walk, which waits until the walk ends.
Bits not listed read as zero and are ignored on write. A read of an unmapped
address, a write to one, and a write to a read-only register end with
PSLVERR and have no effect. So does each write that the table marks as
refused. Every setting is sampled at the microphone transfer, except those of
the link and the loop, which are sampled when they are used.

.. list-table::
   :header-rows: 1
   :widths: 8 15 8 13 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x42460001
     - block code 0x4246, major version 0, minor version 1
   * - 0x004
     - CTRL
     - RW
     - 0
     - bit 0 LINK_EN, bit 1 SIDE (1 left, 0 right), bit 2 REDUNDANT. A write
       that changes SIDE while LINK_EN is set is refused.
   * - 0x008
     - STATUS
     - RO
     - 0x20
     - bits 1:0 LINK_STATE (0 OFF, 1 ACQUIRE, 2 LOCKED, 3 LOST), bits 3:2
       EFFECTIVE_MODE, bit 4 FADING, bit 5 FRESH, bit 6 PENDING, bit 7
       PENDING_OWN, bit 8 PROPOSE_HELD, bit 9 BUSY (a pass runs), bit 10
       SNAPPED (theta holds a measurement)
   * - 0x00C
     - IRQ_STATUS
     - W1C
     - 0
     - bit 0 LINK_LOST, bit 1 PEER_RESTART, bit 2 D_MISMATCH, bit 3
       PROPOSAL_LOST, bit 4 APPLIED
   * - 0x010
     - IRQ_ENABLE
     - RW
     - 0
     - bits 4:0, as IRQ_STATUS
   * - 0x014
     - DELAY
     - RW
     - 128
     - bits 7:0, alignment delay D in ticks, 64 to 255. A write while
       LINK_EN is set or outside 64 to 255 is refused.
   * - 0x018
     - TICK_RECIP
     - RW
     - 504
     - bits 15:0, round(2^24 / P) for a tick period of P cycles
   * - 0x01C
     - TICK_COUNT
     - RW
     - 0
     - bits 23:0, the index of the next tick. A write while LINK_EN is set is
       refused.
   * - 0x020
     - LEAD
     - RW
     - 8
     - bits 7:0, frames from a proposal to its apply frame
   * - 0x024
     - LOOP_GAINS
     - RW
     - 0x10050B03
     - bits 4:0 KP_ACQ, bits 12:8 KI_ACQ (gear 0), bits 20:16 KP, bits 28:24
       KI (tracking, and the cap of gears 1 and 2)
   * - 0x028
     - ACQ_COUNT
     - RW
     - 160
     - bits 7:0, measurements after the snap before LOCKED is possible. Its
       eighth, quarter and half are the gear bounds of the loop.
   * - 0x02C
     - LINK_TIMEOUT
     - RW
     - 32
     - bits 7:0, frames without an accepted packet before LOST, 0 taken as 1
   * - 0x030
     - TOLERANCE
     - RW
     - 0x04000180
     - bits 15:0 LOCK_TOL, bits 31:16 UNLOCK_TOL, units of 2^-8 tick
   * - 0x034
     - SETTINGS
     - RW
     - 0x00000040
     - the settings word of the next PROPOSE (see below). A write with MODE
       3 is refused.
   * - 0x038
     - PROPOSE
     - WO
     - none
     - any write proposes SETTINGS. Refused while a pending is held or a
       PROPOSE is held.
   * - 0x03C
     - ACTIVE
     - RO
     - 0x00000040
     - bits 23:0, the active settings word
   * - 0x040
     - EPOCHS
     - RO
     - 0
     - bits 15:0 the active epoch, bits 31:16 the pending epoch (0 without
       a pending)
   * - 0x044
     - PENDING
     - RO
     - 0
     - bits 23:0 the pending settings word
   * - 0x048
     - PENDING_FRAME
     - RO
     - 0
     - bits 15:0, the apply frame T of the pending, in its owner's frames
   * - 0x04C
     - PEER
     - RO
     - 0
     - bits 15:0 the active epoch and bits 31:16 the pending epoch of the
       newest packet accepted from the other side
   * - 0x050
     - THETA_INT
     - RO
     - 0
     - bits 23:0, the integer part of theta. The read also copies the
       fraction into THETA_FRAC.
   * - 0x054
     - THETA_FRAC
     - RO
     - 0
     - bits 23:0, the fraction of theta at the last THETA_INT read
   * - 0x058
     - EPSILON
     - RO
     - 0
     - bits 31:0, epsilon in units of 2^-32 tick per tick, sign-extended
   * - 0x05C
     - LATENCY
     - RO
     - 0
     - bits 31:0, the last one-way latency (a + b) / 2 in units of 2^-8
       tick, signed
   * - 0x060
     - COEF_ADDR
     - RW
     - 0
     - bits 7:0: 0x00 to 0x0F h_f[k], 0x10 to 0x1F h_r[k], 0x40 to 0x7F
       w[k]
   * - 0x064
     - COEF_DATA
     - RW
     - none
     - the coefficient at COEF_ADDR: h in bits 15:0 (reads sign-extended),
       w in bits 31:0
   * - 0x068
     - DELTA
     - RW
     - 0x00010000
     - bits 31:0, regularization of the step in units of 2^-30, 0 taken
       as 1
   * - 0x080
     - TICKS
     - RO
     - 0
     - microphone transfers
   * - 0x084
     - TX_PACKETS
     - RO
     - 0
     - packets whose last word was sent
   * - 0x088
     - TX_REPLACED
     - RO
     - 0
     - waiting packets replaced by a newer one
   * - 0x08C
     - RX_PACKETS
     - RO
     - 0
     - packets accepted (checks passed, not a restart candidate)
   * - 0x090
     - RX_BAD_CRC
     - RO
     - 0
     - packets dropped for their CRC
   * - 0x094
     - RX_BAD_LENGTH
     - RO
     - 0
     - packets dropped for their length
   * - 0x098
     - RX_BAD_VERSION
     - RO
     - 0
     - packets dropped for their version
   * - 0x09C
     - RX_DUPLICATE
     - RO
     - 0
     - accepted packets classed duplicate
   * - 0x0A0
     - RX_LATE
     - RO
     - 0
     - accepted packets classed late (outside the write window)
   * - 0x0A4
     - RX_REORDERED
     - RO
     - 0
     - accepted packets classed reordered
   * - 0x0A8
     - RX_LOST_FRAMES
     - RO
     - 0
     - frames missing at a gap
   * - 0x0AC
     - RX_REFILLED
     - RO
     - 0
     - packets whose redundant copy wrote at least one slot
   * - 0x0B0
     - RESTARTS
     - RO
     - 0
     - confirmed restarts of the other side
   * - 0x0B4
     - LINK_LOSSES
     - RO
     - 0
     - entries into LOST for any cause
   * - 0x0B8
     - OUTLIERS
     - RO
     - 0
     - measurements beyond UNLOCK_TOL while locked
   * - 0x0BC
     - CONCEALED
     - RO
     - 0
     - ticks while locked whose resampler window met an invalid slot
   * - 0x0C0
     - EPOCH_CONFLICTS
     - RO
     - 0
     - equal epochs with different settings resolved
   * - 0x0C4
     - LATE_APPLIES
     - RO
     - 0
     - peer actives applied without their pending
   * - 0x0C8
     - SAT_UPDATE
     - RO
     - 0
     - saturated coefficient updates
   * - 0x0CC
     - SAT_OUTPUT
     - RO
     - 0
     - ticks with y, v, b, z or o saturated

The settings word has MODE in bits 1:0 (0 local, 1 binaural, 2 bypass), ADAPT
in bit 2, MU_SHIFT in bits 7:4, LEAK_SHIFT in bits 12:8 (0 for no leak) and
ETA in bits 23:16 (Q0.8). Its reset value 0x00000040 is local mode, no
adaptation, MU_SHIFT 4, no leak and ETA 0.

The counters are 32 bits, saturate at 0xFFFFFFFF and are cleared only by
reset. An interrupt status bit is set by its event and cleared by writing 1
to it. When an event and a clearing write meet in one cycle, the bit stays
set. irq_o is registered and rises the cycle after a status bit and its
enable bit are both set.

Coefficient window and PROPOSE
------------------------------

A PROPOSE write waits, with PREADY low, while a pass runs, and is served
between passes within 3 cycles, against the agreement state that the last
pass left. A COEF_DATA access waits, with PREADY low, while a pass runs, and is served
between passes within 3 cycles. A read returns the coefficient that COEF_ADDR
names, a write replaces it, and either moves COEF_ADDR on by one (255 wraps
to 0). A COEF_DATA access at an address outside the three ranges ends with
PSLVERR, has no effect and still moves COEF_ADDR on. A COEF_ADDR access
completes at once.

Reset
-----

While ``rst_ni`` is low, and during the 256-cycle clear walk that follows,
every TREADY and PREADY is low, no TVALID is raised, and irq_o is low once a
clock edge has passed in reset. TVALID of ``m_axis_link_tx`` is low from the
first clock edge in reset, and TVALID of ``m_axis_out`` while ``rst_ni`` is
low. The walk clears the delay store. After the walk every register holds its reset
value, the histories, the jitter buffer, the coefficients, the loop and both
timestamp tables are clear, the side is fresh and the link is OFF. A
transfer offered in the first cycle after the walk is accepted, unless a
COEF_DATA access waits, which goes first.

The block has one clock domain and one reset. A reset of one ear's instance
alone is seen by the other instance only through the link: its packets stop,
and the first packets after the reset show FRESH and a new sequence.

Meeting requests
----------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests that meet
     - Outcome
   * - a COEF_DATA access waits when a pass ends, and a microphone transfer is
       offered
     - the access is served first and the microphone stream is held for that
       cycle, the tick follows
   * - a register write completing in the cycle of a microphone transfer
     - the tick uses the old value, the new one applies from the next tick
   * - a write of LOOP_GAINS, ACQ_COUNT or TOLERANCE while a pass runs
     - a measurement of that pass takes the old or the new value, and it
       takes its gear and its lock check from the same value of ACQ_COUNT
   * - a packet whose last word arrives in the cycle of a microphone
       transfer, or later
     - it is processed in the pass of the next tick
   * - a packet complete before a microphone transfer
     - it is processed at the start of that tick's pass, before the
       resampler reads the jitter buffer, so the payload commit never meets
       a pass read
   * - a PROPOSE write while a pass runs
     - it waits with PREADY low and is served between passes, after the pass
       has processed its packets and its apply point, so it never meets
       either
   * - a PROPOSE and a COEF_DATA access both waiting
     - cannot happen, because APB carries one transfer at a time
   * - a peer proposal, the release of a held PROPOSE and an apply point in
       one pass
     - packets first, in arrival order, then the release, then the apply
       point, as the specification's agreement rules give
   * - an accepted packet and the LINK_TIMEOUT expiry at the same frame
       boundary
     - the packet is processed first and restarts the count, so no LOST
   * - a TX packet due while another waits and has not started
     - the waiting one is replaced and counted, the one in progress is
       finished
   * - both RX staging buffers full
     - TREADY is low until a pass has processed one of them
   * - an interrupt event and a write of 1 to its status bit in one cycle
     - the bit stays set
