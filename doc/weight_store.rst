Weight store
============

``lntl_wmem`` holds the 139,840-byte weight image in 4,480 lines of 256 data
bits and 32 check bits, protected by the (72,64) SECDED code. It streams
weight lines to the MAC and gain vectors to post, loads the image over AXI4
with a CRC-32 check, repairs corrected lines, and scrubs the image in the
background. The unit is split into the stream reader (``lntl_wmem_stream``),
the loader (``lntl_wmem_loader`` with ``lntl_crc32``) and the write-back and
scrub engine (``lntl_wmem_scrub``). The banks, the access arbiter and the
decoders sit in ``lntl_wmem`` itself.

Banks
-----

The store is 18 banks (``g_bank[0]`` to ``g_bank[17]``), each one
``lntl_ram_line`` of 256 rows. Line L sits in bank L/256 at row L%256. The
image fills lines 0 to 4,369, and bank 17 only uses rows 0 to 127. Lines 4,370
to 4,479 are never written and hold whatever the macros powered up with.

Word w of a line is data bits 64w+63 to 64w, and its check bits are bits
8w+7 to 8w of the check half. The testbench reaches a line through
``u_wmem.g_bank[b].u_ram.u_data.mem[row]`` and
``u_wmem.g_bank[b].u_ram.u_check.mem[row]``.

We give the whole store one access a cycle, on one address and write bus
shared by the banks. The traffic needs no more, and a single bus keeps the
arbiter and the read mux small. Every write goes through four ``lntl_secded_enc`` encoders, so
check bits are always computed from the data being written.

The granted access is registered ahead of the banks. The bank requests are
decoded before that register, one flop per bank. The row, write enable, data
and check bits are held in three copies, one for each group of six banks
(12 macros), so that no register drives all 36 macros. The copies carry a
``keep`` attribute, because synthesis would otherwise merge them. A read is
then registered at the macro, and in the cycle after that the bank is
selected by a registered one-hot mask and four ``lntl_secded_dec`` decoders
correct it. The result is registered in the prefetch FIFO or in the engine,
so a decoded line is available two cycles after its access was granted.

Weight stream
-------------

A command names the first line, a line count from 1 to 256 and a destination
(``WdestMac`` or ``WdestPost``). A count of 0 reads one line. The lines are sent in order as 16-byte slices,
bits 127:0 of a line first, on ``wgt`` for the MAC or on ``gain`` for post.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Signal
     - Meaning
   * - ``data``
     - one half of a line, the low half first
   * - ``fin``
     - the last slice of the command
   * - ``last``
     - equal to ``fin``. The store does not know row lengths, and the MAC
       takes the end of a dot product from ``act.last``

The reader keeps a command queue of two entries and a prefetch FIFO of three
decoded lines. It reads a line when the FIFO has room for it and for the two
reads that can be in flight, and we limit it to one read every second cycle. Two slices leave per line, so the stream sustains 16 bytes a
cycle while the consumer is ready, and every bank has at least one free cycle
in any two. The first slice of a command is valid four cycles after the
command handshake on an idle stream. The next command's first line is read
two cycles after the previous command's last line, so commands queued back to
back leave no bubble between them.

The stream holds its reads while a load runs. Commands are still accepted
then and wait in the queue.

Errors in the stream
~~~~~~~~~~~~~~~~~~~~

- A line with a corrected word is delivered corrected, counted once as
  ``EvWCe`` and queued for write-back.
- A line with an uncorrectable word pulses ``ctl.stream_ue`` one cycle after
  the decode and logs ``EvWUe``. Its slices are still delivered, and the
  sequencer aborts the frame. Such a line is not queued for write-back. The
  word also clears ``weights_valid`` (see below).

Abort
~~~~~

``abort.abort`` clears the command queue, the current command, the read in
flight and the prefetch FIFO. ``abort.idle`` is high in the next cycle, even
when every line of the command had a corrected word and the write-back queue
is full. A command handed over in the abort cycle is dropped with the rest. A
load and the write-back engine are not affected by an abort, and
``abort.idle`` only reflects the stream. No abort can meet a load, because a
load keeps the engine in bypass, so the drain never waits for the AXI read
data. The checker asserts both.

Loader
------

``ctl.load_start`` clears ``weights_valid``, stops the engine, empties the
write-back queue and sets the scrubber back to line 0. The loader then reads
the image from ``regs.load_addr`` with bits 4:0 cleared.

- Each burst is INCR with ARSIZE 3 and as long as the smallest of 256 beats,
  the beats left to the next 4 KiB boundary, and the beats left in the image.
  The start address is line aligned, so every burst covers whole lines.
- At most four bursts are outstanding. ARID is 0, ARCACHE 4'b0011 and ARPROT
  3'b000.
- RREADY is high whenever ``rst_ni`` is high, and R is never stalled. Each
  beat is registered, then fed to the CRC and to the line buffer. The line is
  written, with its check bits, in the cycle its fourth beat leaves the
  register.
- The CRC is zlib's CRC-32, 64 bits a cycle in one stage. The cycle after the
  last beat compares it with ``regs.crc_expect``.
- ``load_done`` pulses one cycle later with ``load_ok``, and
  ``weights_valid`` and ``crc_value`` change in the same cycle.

An RRESP other than OKAY stops the issue of bursts. A request already on AR
stays there until it is accepted. Once every outstanding burst has returned
its last beat, the load ends with ``load_ok`` low and ``EvAxiErr``, logged
with the line and word of the first failing beat. A CRC mismatch on a load
with no read error logs ``EvCrcFail``. After a failed load the weights stay
invalid, and ``crc_value`` shows the CRC of the beats taken before the error.

A burst cut short by an early RLAST leaves the image incomplete when every
burst has ended. The load then fails the same way, and ``EvAxiErr`` carries
the line and word that the beat count had reached.

A load start during a load stops the issue of bursts, discards the data of
the outstanding ones, and starts again from the new address once they have
drained. The first load reports no ``load_done``.

An R beat that arrives while no burst is outstanding, or with an RID other
than 0, is dropped and counted as ``EvStrayR``. In reset ARVALID and RREADY
are low.

Write-backs and scrubbing
-------------------------

One read-correct-write engine serves the write-back queue and the scrubber,
one line at a time. We queue line numbers rather than corrected data, because
the engine has to read the line anyway for the scrubber, and four 13-bit
entries are far cheaper than four lines. It reads the line, waits for the decode, and writes the
corrected data back with new check bits when the line had a corrected word
and no uncorrectable one. A line with an uncorrectable word is left as it is.

- The write-back queue holds four line numbers. A write-back request that
  finds it full is dropped and counted as ``EvWWbDrop``. The engine takes
  six to eight cycles per line under a full stream, and the stream can
  deliver a line every two cycles, so a long run of corrected lines in one
  command can overflow the queue.
- A dropped line keeps its single-bit error in the RAM. While the scrubber
  runs, it corrects the line when it next reaches it, within one pass, and
  counts that as a new ``EvWCe``. Until then every stream read of the line
  delivers it corrected, counts ``EvWCe`` and queues it again. With
  ``regs.scrub_en`` clear only those stream reads repair it.
- The re-read of a queued line does not count its corrected word again.
  An uncorrectable word found by the re-read is reported like one found by
  the scrubber.
- The scrubber runs while ``weights_valid`` and ``regs.scrub_en`` are both
  set. It counts the cycles in which the bank of its next line is not taken by
  the stream or the loader. After ``regs.scrub_interval`` such cycles (a value
  of 0 acts as 1) it hands the line to the engine, then moves to the next
  line, from 0 to 4,369 and back to 0.
- A corrected word found by the scrubber is written back in place and logged
  as ``EvWCe``. An uncorrectable word pulses ``ctl.scrub_ue`` and logs
  ``EvWScrubUe``.

Uncorrectable words
~~~~~~~~~~~~~~~~~~~

An uncorrectable word is reported once per image. The first one found after a
load with a matching CRC, by a stream read, a scrub read or a write-back
re-read, sets ``word_lost_q``, and ``weights_valid`` is the loader's result
with that flag clear. The scrubber therefore stops after the line that failed,
and the sequencer runs no network frame after the current one.

- While ``weights_valid`` is clear no uncorrectable word is counted, logged
  or pulsed on ``ctl.scrub_ue``, so the host sees one count, one record and
  one ERROR interrupt however often the word is read.
- ``ctl.stream_ue`` is pulsed for every stream line with an uncorrectable
  word, reported or not. A network frame that was dispatched before a scrub
  read found a bad word, and then streams a bad line itself, is still aborted,
  without a second record.
- A word found in the cycle of a load start is still reported, because
  ``weights_valid`` clears one cycle later. The sequencer drops the bypass
  request that it raises, as for any request during a load.
- The load start clears ``word_lost_q`` and sets the scrubber back to line 0.
  A load with a matching CRC then sets ``weights_valid``, and the scrubber
  starts its pass at line 0 if ``regs.scrub_en`` is set. A failed load leaves
  the weights invalid and the scrubber stopped.

Collisions
----------

The store is one resource with one access a cycle, taken in this order.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Request
     - Outcome
   * - load write
     - always granted. The stream holds its reads during a load, and the
       engine is stopped by the load start, so nothing else waits
   * - stream read
     - granted unless a load write takes the cycle
   * - engine access (write-back write, write-back re-read, scrub read)
     - granted in a cycle with no load write and no stream read, so it waits
       at most one cycle behind the stream
   * - write-back against scrub
     - the engine takes the queue first and runs one line at a time, so a
       scrub read waits until the queue is empty and the engine is free

A write-back, a scrub read and a stream read meeting on one bank in one cycle
therefore resolve as follows. The stream read is granted. The write-back's
access goes in the next cycle, which the stream leaves free. The scrub read is
issued only after the write-back has finished and the queue is empty.

A stream read of a line that the engine writes in the next cycle returns the
old data, which still decodes to the same corrected value. A load start
during an engine operation drops that operation and its read in flight, so
no write-back of the old image can land after the loader has written the new
one.

Events
------

Counter pulses on ``events.inc`` come one cycle after the cause. Records
carry layer 0, ``where`` = line, ``word`` = word index, and ``seq`` =
``regs.frame_seq``.

.. list-table::
   :header-rows: 1
   :widths: 18 52 15 15

   * - Kind
     - Cause
     - ``where``
     - ``word``
   * - ``EvWCe``
     - stream line with a corrected word, or scrubbed line with a corrected
       word and no uncorrectable one, once per line
     - line
     - lowest corrected word
   * - ``EvWUe``
     - stream line with an uncorrectable word, while the weights are valid
     - line
     - lowest failing word
   * - ``EvWScrubUe``
     - scrub read or write-back re-read with an uncorrectable word, while the
       weights are valid
     - line
     - lowest failing word
   * - ``EvWWbDrop``
     - write-back request with the queue full
     - line
     - lowest corrected word
   * - ``EvCrcFail``
     - CRC mismatch at the end of a load
     - 0
     - 0
   * - ``EvAxiErr``
     - RRESP other than OKAY during a load
     - line
     - beat in the line
   * - ``EvStrayR``
     - R beat with no burst outstanding or a foreign RID
     - 0
     - 0

Only one record is taken per cycle. The order is ``EvWUe``, ``EvWScrubUe``,
``EvAxiErr``, ``EvCrcFail``, ``EvWWbDrop``, ``EvWCe`` and ``EvStrayR``. Any
other record of the same cycle, and a record that arrives while the pending
one still waits, is lost. ``events.log_drop`` gives the number lost in the
cycle, up to seven.
