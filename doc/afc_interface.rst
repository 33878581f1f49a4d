Lintel-AFC interface
====================

Lintel-AFC is one block on one clock (``clk_i``) with one synchronous,
active-low reset (``rst_ni``). Microphone samples and forward samples come in
on two AXI4-Stream ports, error samples and receiver samples leave on two
more, and the host reaches the registers through APB4 and gets one level
interrupt. Every input is sampled on the rising edge of ``clk_i``, and every
output is driven from that edge. The streams carry no TLAST, TUSER, TKEEP or
TSTRB. The behaviour behind the ports is in the AFC specification
(``doc/afc_specification.rst``).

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
   * - ``s_axis_mic_tdata``
     - in
     - 32
     - y_0 in bits 15:0, y_1 in bits 31:16, Q1.15
   * - ``s_axis_mic_tvalid``, ``s_axis_mic_tready``
     - in, out
     - 1, 1
     - one transfer is one tick
   * - ``s_axis_fwd_tdata``
     - in
     - 16
     - forward sample g, Q1.15
   * - ``s_axis_fwd_tvalid``, ``s_axis_fwd_tready``
     - in, out
     - 1, 1
     - ready while the forward FIFO is not full
   * - ``m_axis_err_tdata``
     - out
     - 32
     - e_0 in bits 15:0, e_1 in bits 31:16, Q1.15
   * - ``m_axis_err_tvalid``, ``m_axis_err_tready``
     - out, in
     - 1, 1
     - one transfer per tick
   * - ``m_axis_rcv_tdata``
     - out
     - 16
     - receiver sample u, Q1.15
   * - ``m_axis_rcv_tvalid``, ``m_axis_rcv_tready``
     - out, in
     - 1, 1
     - one transfer per tick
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
     - transfer end and error
   * - ``irq_o``
     - out
     - 1
     - level interrupt, IRQ_STATUS and IRQ_ENABLE have a common bit set

Streams
-------

- A microphone transfer is accepted only when the previous pass has ended, no
  coefficient window access waits, the probe sample is formed, both output
  FIFOs have a free entry, and the block is out of reset and done clearing.
  The pass ends within 256 cycles of the transfer.
- A forward sample is accepted whenever the forward FIFO (64 entries) is not
  full and the block is out of reset and done clearing. The forward path may
  deliver its samples in blocks of up to 32.
- The error and receiver samples of a tick enter their 4-entry output FIFOs
  together, and each leaves within 4 cycles of the microphone transfer when
  its output is not stalled. The two outputs drain independently.
- Every microphone transfer yields exactly one error transfer and one
  receiver transfer, in order.

Registers
---------

Registers are 32 bits at word addresses, and PADDR bits 1:0 are ignored. A
read returns the register as it stood in the setup cycle of the transfer.
Every access completes with no wait state, except COEF_DATA (see below) and any access during reset or the clear
walk, which waits until the walk ends. Bits not listed read as zero and are
ignored on write. A read of an unmapped address, a write to one, and a write
to a read-only register end with PSLVERR and have no effect. A write of DELAY
outside 1 to 64 or of PREFILL above 64 also ends with PSLVERR and leaves the
register as it was. Every setting is sampled at the microphone transfer.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 14 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x41460100
     - block code 0x4146, major version 1, minor version 0
   * - 0x004
     - CTRL
     - RW
     - 0
     - bit 0 EN, bit 1 PROBE, bit 2 ADAPT, bits 5:4 RESTORE1..0 (write 1 to
       request a restore of the channel in the next pass, reads 1 until a
       tick takes it, writing 0 has no effect)
   * - 0x008
     - STATUS
     - RO
     - see fields
     - bit 0 PREFILL (forward path in prefill, 1 after reset), bit 1 BUSY (a
       pass runs), bits 14:8 FWD_LEVEL (forward FIFO fill)
   * - 0x00C
     - DELAY
     - RW
     - 8
     - bits 6:0, bulk delay D in ticks, 1 to 64
   * - 0x010
     - MU_SHIFT
     - RW
     - 10
     - bits 4:0, mu = 2^-MU_SHIFT
   * - 0x014
     - DELTA
     - RW
     - 0x00005555
     - bits 31:0, regularization in units of 2^-30, 0 taken as 1
   * - 0x018
     - PROBE_SEED
     - RW
     - 1
     - bits 31:0, a write reseeds the generator at the next tick, 0 taken
       as 0x9E3779B9
   * - 0x01C
     - PROBE_RATIO
     - RW
     - 0x3000
     - bits 15:0, probe level over envelope, Q0.16
   * - 0x020
     - PROBE_MIN
     - RW
     - 32
     - bits 14:0, lowest probe level, Q0.15
   * - 0x024
     - PROBE_MAX
     - RW
     - 0x2000
     - bits 14:0, highest probe level, Q0.15
   * - 0x028
     - ENV_SHIFT
     - RW
     - 0x00000A04
     - bits 4:0 ATTACK, bits 12:8 RELEASE
   * - 0x02C
     - PREFILL
     - RW
     - 32
     - bits 6:0, forward samples held before the path runs, 0 to 64
   * - 0x030
     - POW_SHIFT
     - RW
     - 7
     - bits 4:0, shift of the power averages
   * - 0x034
     - DIV_SHIFT
     - RW
     - 2
     - bits 2:0, divergence ratio 2^DIV_SHIFT
   * - 0x038
     - DIV_FLOOR
     - RW
     - 0x00004000
     - bits 30:0, Py above which divergence is judged
   * - 0x03C
     - DIV_HOLD
     - RW
     - 64
     - bits 15:0, ticks of divergence before a restore, 0 taken as 1
   * - 0x040
     - SNAP_INTERVAL
     - RW
     - 1600
     - bits 15:0, ticks per snapshot interval, 0 for no snapshots
   * - 0x044
     - IRQ_STATUS
     - W1C
     - 0
     - bit 0 UNDERRUN, bit 1 DIVERGE0, bit 2 DIVERGE1
   * - 0x048
     - IRQ_ENABLE
     - RW
     - 0
     - bits 2:0, as IRQ_STATUS
   * - 0x04C
     - COEF_ADDR
     - RW
     - 0
     - bits 5:0 TAP, bit 6 CHANNEL, bit 7 BANK (0 live, 1 snapshot)
   * - 0x050
     - COEF_DATA
     - RW
     - none
     - bits 31:0, the coefficient at COEF_ADDR, Q2.30
   * - 0x060
     - TICKS
     - RO
     - 0
     - microphone transfers
   * - 0x064
     - UNDERRUN
     - RO
     - 0
     - underruns
   * - 0x068, 0x06C
     - DIVERGE0, DIVERGE1
     - RO
     - 0
     - divergences per channel
   * - 0x070
     - SAT
     - RO
     - 0
     - saturated coefficient updates
   * - 0x074
     - CLIP
     - RO
     - 0
     - ticks with e_0, e_1 or u saturated
   * - 0x080, 0x084
     - PY0, PE0
     - RO
     - 0
     - bits 30:0, Py_0 and Pe_0
   * - 0x088, 0x08C
     - PY1, PE1
     - RO
     - 0
     - bits 30:0, Py_1 and Pe_1

The counters are 32 bits, saturate at 0xFFFFFFFF and are cleared only by
reset. The counters, IRQ_STATUS, STATUS and the averages take the events of a
tick during its pass, at cycles that depend on the event, so they are exact
for the ticks before a read only when no pass runs between the read's setup
cycle and its end. An interrupt status bit is set by its event and cleared by writing 1
to it. When an event and a clearing write meet in one cycle, the bit stays
set. irq_o is registered and rises the cycle after the status bit and the
enable bit are both set.

Coefficient window
------------------

A COEF_DATA access waits, with PREADY low, while a pass runs, and is served
between passes within 3 cycles. A read returns the coefficient that COEF_ADDR
names, a write replaces it, and either moves COEF_ADDR on by one (255 wraps
to 0). A COEF_ADDR access completes at once. A write to COEF_ADDR while a
COEF_DATA access waits cannot happen, because APB carries one transfer at a
time.

Reset
-----

While ``rst_ni`` is low, and during the 128-cycle clear walk that follows,
every TREADY and PREADY is low, no TVALID is raised and irq_o is low. Every
TVALID is low while ``rst_ni`` is low, from the first reset cycle on. After
the walk every register holds its reset value, the forward path is in
prefill, the histories and both coefficient banks are zero, and the FIFOs are
empty. A transfer offered in the first cycle after the walk is accepted,
unless a COEF_DATA access waits, which goes first.
There is one clock domain and one reset, so there is no partial reset.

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
   * - a COEF_DATA access and a microphone transfer offered together while no
       pass runs
     - as above, the access first
   * - a COEF_DATA write and the next tick
     - the write applies from the pass of that tick
   * - a register write completing in the cycle of a microphone transfer
     - the tick uses the old value, the new one applies from the next tick
   * - a probe setting (PROBE_SEED, PROBE_RATIO, PROBE_MIN, PROBE_MAX)
       written, and a microphone transfer offered within 8 cycles after
     - the transfer waits until the probe sample is formed with the new value
   * - a forward sample accepted in the cycle of a microphone transfer
     - the tick does not see it, the next tick does
   * - an underrun at a tick while the forward path runs
     - g = 0, the path returns to prefill, later samples fill it again
   * - the first tick whose fill reaches PREFILL
     - that tick takes the head sample
   * - divergence on a channel at the tick that ends a snapshot interval
     - no snapshot for that channel (the interval was not clean), restore in
       the next pass
   * - divergence on both channels at one tick
     - both restore in the next pass, both counters count, both status bits
       are set
   * - a host restore request and a divergence of the same channel for the
       same pass
     - one restore
   * - a restore and a due snapshot of the same channel in one pass
     - the restore, the snapshot bank keeps its value
   * - an interrupt event and a write of 1 to its status bit in one cycle
     - the bit stays set
   * - a write of 1 to an IRQ_STATUS bit while a pass runs, and that pass's
       event of the same bit
     - the order is free, so software clears status bits between passes
   * - a CTRL.RESTORE write in the cycle of a microphone transfer
     - the request waits for the next tick
