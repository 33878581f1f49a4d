KV cache
========

``lntl_kvpage`` keeps the keys and values of the last 128 frames of every
layer in 40 pages of ECC lines, plays them to the MAC and to smax during a
layer's pass, and writes the frame's own key and value into the write copy of
the open page. The rules it follows (page geometry, window, begin, commit,
skip, pass order, remapping) are in the KV cache section of
:doc:`specification`. This note describes how the unit implements them.

The unit is split as follows. The banks, the store access multiplexers and the
decoders sit in ``lntl_kvpage`` itself, so the testbench reaches line ``row``
of bank ``b`` at ``u_kvpage.g_kbank[b].u_ram.u_data.mem[row]`` and
``.u_check.mem[row]`` (likewise ``g_vbank``).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``lntl_kv_table``
     - per-layer page tables, free and retired bitmaps, the bad-page bitmap,
       the begin, commit and skip sequencer and the frame-end retirement
   * - ``lntl_kv_pass``
     - one player, instantiated for K and for V: page walk, read tags,
       half-line FIFO, stream tags
   * - ``lntl_kv_fill``
     - pong writer of one store
   * - ``lntl_kv_repair``
     - write-back queue, write-back re-reads and the remap copy
   * - ``lntl_kv_event``
     - event queue: one counter pulse and one log record per faulty word

Parameters ``NumPages``, ``NumLayers`` and ``WindowLen`` (40, 4 and 8) size the
tables, so that the proof runs at four pages, one layer and a window of one
closed page plus the open page.

Page tables and pool
--------------------

Each layer keeps its closed pages in a flop list ordered oldest first, with a
count. A page that leaves the window is always the oldest, so a release pops
the head and a close appends at the tail. The list has ``WindowLen - 1``
entries. We release the pages that left the window before the ping is closed,
which gives the same tables as the specification's order and never needs an
eighth entry. A ping whose logical page is already outside the window is
released instead of appended.

The pool is two 40-bit registers, ``free_q`` and ``retired_q``. A page is in
use when a table entry (closed, ping or pong) holds it. The picker is a
priority encoder on ``free_q & ~retired_q`` whose result is registered, so an
allocation uses the search of the previous cycle. A page released in that
cycle is merged in by comparing two page numbers. No allocation directly
follows another allocation or a retirement, so the merged result is the lowest
free page of the current pool and a begin takes no extra cycle. Every
sequencer step does at most one release, one allocation and one retirement, on
different pages, so the bitmaps are updated with one-hot masks and no search.

Frame transactions
------------------

The sequencer takes one page operation per cycle and walks the layers in
order. Begin, commit and skip are accepted only while the unit is idle
(``cmd.ready``), and ``cmd.busy`` stays high until the transaction and any
frame-end work are over. An abort never stops the sequencer.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Transaction
     - Steps per layer
     - Cycles per layer
   * - begin
     - pop every closed page that left the window (or all on a flush), close
       or release the ping, allocate the pong (with the pool empty, pop the
       oldest closed page first)
     - at most ``WindowLen + 3``, so 44 for a begin
   * - commit
     - pong to ping with the new mask, old ping released, or retired if bad
     - 1
   * - skip
     - pong released
     - 1

The checker asserts that a begin ends within 46 cycles of its handshake.

Passes
------

A pass command is taken at once and waits until the ``kvwr`` buffer holds the
same layer. When the command is taken, the layer's table entries are copied
into view registers that both players read. The tables do not change during a
pass, and the copy keeps the layer multiplexer out of the read address path. The buffer holds one layer's own key and value, and ``kvwr.ready``
is low from its arrival until the pass that plays it is over.

The K and V stores each give one access a cycle. The K store reads in even
cycles and writes in odd ones, the V store the other way round. A player
issues one line read every second cycle, and each read line gives two
half-lines, so a stream sustains one half-line a cycle while its consumer is
ready. The other cycles of a store carry the pong writes during a pass and the
write-backs and copies after the frame.

A player walks closed pages, ping and own slot per head. The next line to read
is the lowest set bit of the page's line mask (a line is set if either of its
slots is valid), so lines without a valid slot cost no cycle. A closed page
with an empty mask is skipped in one cycle and forms no block. The own slot
goes through the read pipeline as a token without a RAM access, which keeps it
in order behind the ping's lines.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Work
   * - 0
     - read request, tags into the pipeline
   * - 1
     - macro output, bank select by a registered one-hot, SECDED decode of
       four words
   * - 2
     - decoded line registered: stream tags, pong write data, error marks,
       write-back push, event push, two half-lines into the FIFO
   * - 3
     - first half-line offered, pong write (encoded) issued

Each player has a FIFO of eight half-lines and reads only while the FIFO and
the reads in flight leave room for two more. Moving from one page to the next
costs no cycle. A head without a ping spends one cycle stepping past it.

The streams are coupled only through a key status queue of 128 entries. The K
player pushes the ``ok`` bit of every half-line it decodes, and the V player
reads a line only after the K player has decoded it. The V half-line's ``ok``
is then the slot's validity and both its key and value words decoded, and the
value words of a slot whose key failed are neither counted nor marked. smax
takes a block's values only after the block's last score, so the V player never
waits for a line that the MAC still needs. The K player stops only when the
status queue is full, 128 half-lines ahead of the V player's reads. That is
more than two blocks of 17 entries, the MAC's result queue and both FIFOs.

Pong fill
---------

When a ping line is decoded, ``lntl_kv_fill`` writes the corrected line to the
same line of the layer's pong one cycle later, in the store's write cycle. If
the line holds the own slot, the own 16 bytes replace that half. When the own
slot's line is not read (the ping's other slot is invalid or there is no ping),
the own token writes the own slot with zero data in the other half. Every write
computes fresh check bits, so the pong never inherits a correctable error. A
layer without a pong writes nothing.

Errors
------

Only words of valid slots are looked at. For the V stream a slot is live only
if its key half-line decoded.

- A corrected word is used corrected and gives one ``EvKvCe``. A line of a
  closed page with a corrected word is pushed into the write-back queue
  (eight entries of store, layer, page, line and the line's two slot-valid
  bits). When the queue is full the push is dropped and gives ``EvKvWbDrop``.
- An uncorrectable word gives one ``EvKvUe``, its slot leaves the stream with
  ``ok = 0``, its page is marked in the bad bitmap, and in a ping its slot is
  marked in the layer's failed-slot mask that commit removes from the new
  ping.

Events
~~~~~~

Every line result, write-back result and retirement pushes one entry into
the event queue (16 entries). The queue emits one event a cycle, word by word,
as an ``events.inc`` pulse and a log record (layer, ``where = {page, line}``,
word, frame sequence number). A record that meets a pending one which csr has
not taken is lost and counted on ``log_drop``. The players stop reading while
the queue holds more than ten entries, so pass results can always be queued. A
push into a full queue is lost with its events. No counter sees them, but
``log_drop`` counts their records, so LOG_LOST still shows the loss. The
checker asserts in simulation that no push meets a full queue.

Frame-end work
--------------

After the last layer of a commit or skip the sequencer runs the write-backs,
then the retirements, and only then takes the next command.

#. Write-back: every queued line whose page is not bad is re-read and decoded.
   If no valid slot has an uncorrectable word, the corrected line is written
   back. Otherwise the line stays unwritten, the page is marked bad and each
   failed word gives ``EvKvUe``.
#. Retirement, lowest bad page first: the page is retired (``EvKvRetire``).
   The lowest bad page and its table entry are looked up in two register
   stages, one search each. A cycle that changes a table or the bad bitmap
   makes the lookup stale for two cycles, so the sequencer waits two cycles
   after each retirement. The table update after the last write-back comes
   early enough that a frame end without bad pages waits for nothing.
   If a table still holds it, the lowest free page is taken as the copy, the
   table entry points at the copy at once, and the 32 K and 32 V lines are
   copied with every line re-decoded. The copy counts no events. When it ends,
   every slot with an uncorrectable word in a valid slot loses its valid bit.
   With no free page the entry is removed and its slots leave the window.

An old ping that is bad at commit is retired by the commit itself. The work
takes at most 10 + 5 Q + 72 B cycles after the commit or skip handshake, for Q
queued write-backs (at most 8) and B bad pages. ``make formal-kvpage-drain``
proves it at one layer (see Verification). An abort that comes before the next
begin waits for this work, so the abort drain table of :doc:`specification`
takes its bound from here.

Abort and reset
---------------

``abort.abort`` stops both players, empties their pipelines, FIFOs and the key
status queue, and frees the ``kvwr`` buffer. Pong writes already issued
complete, which is harmless because the following skip releases the pong. A
begin, commit, skip or frame-end step in progress runs to its end, and the
write-back queue is kept for the frame end of the skip. The page tables have no
abort input, so a begin that is taken in the abort cycle, runs its page
operations through the drain, or is issued after the drain applies its flush
as in any other frame. ``abort.idle`` is high when no command, pass or
frame-end work is in progress, and nothing outside the unit can hold it low.

Reset clears the tables, the pool (every page free, none retired) and all
control state, and leaves the RAM contents alone. While ``rst_ni`` is low
``cmd.ready``, ``kvwr.ready`` and both stream valids are low.

Verification
------------

``dv/checkers/lntl_kvpage_chk.sv`` is bound into every simulation of the unit.
It asserts that every page is exactly one of free, in use and retired; that no
page is both read and written between a begin and the following commit or
skip; that every pass read hits a closed page or the ping of the pass layer
with a valid slot in the line and is neither free nor retired; that every
allocation takes the lowest free page of the pool; that pong
writes go only to the pass layer's pong; that closed pages stay inside the
window and the ping holds no future slot; that each store sees one access a
cycle in its phase; the stream and log handshakes; the queue bounds; the
begin bound and at most ``WindowLen + 2`` page operations per layer in a
begin; the frame-end bound; idle within 10 + 5 x 8 + 72 ``NumPages`` cycles
of an abort, and within the tighter drain bound of the specification, which
counts only the pages a frame reads, with no more bad pages than that.

The proofs run at ``NumPages`` 4, ``NumLayers`` 1 and ``WindowLen`` 2. The
line RAM is replaced by a stand-in with free read data, so every decode
outcome is possible on every read, and the storage of the event, write-back and
key status queues is cut free while their counts stay exact.

- ``dv/formal/table.sby`` proves on ``lntl_kv_table`` alone, with every error
  mark and repair handshake free, that every page is exactly one of free, in
  use and retired, that no page is both read and written between a begin and
  the following commit or skip, and that the tables hold only slots of the
  window. Because the inputs from the players and the repair engine are free,
  the result holds whatever those units do.
- ``dv/formal/kvpage.sby`` proves on the whole unit that every pass read hits a
  valid slot of a closed page or the ping of the pass layer, that a decoded
  half-line is marked valid only for such a slot, that no page is
  read and written through the stores in one frame, the begin bound, and that
  the frame-end work after a commit or skip ends within 10 + 5 Q + 72 B cycles.
  The last is proved with a count of the remaining work of 5 cycles per
  write-back and 69 per bad page. An abort while the tables rest leaves the
  unit idle in the next cycle, and an abort during a begin or the frame-end
  work waits for that work, so the abort bound follows from the two others.

The bound of 10 + 5 Q + 72 B was proved at one layer only. At four layers it is
read off the state machines (four commit cycles instead of one) and checked by
the ``a_frame_end_bound`` assertion in simulation.
