Register file (bs_regs)
=======================

The register file is the APB4 slave of the block. It holds one shadow set of settings per
stream, turns an armed shadow set into active settings at a frame boundary, passes the
consumer indices of the record and match rings to the writer, keeps the statistics
counters and drives one interrupt per stream. Offsets, fields and access types
are listed in the register map of the interface description, and this section gives the
behaviour behind them.

APB timing
----------

Every transfer completes without wait states, with ``pready`` high in its access phase.
``pready`` is low in every cycle in which ``rst_n`` is low, including the cycle before the
first reset edge, and in the first cycle after ``rst_n`` rises. It is high from then on. A
transfer whose access phase sees ``pready`` low simply waits, so an access that starts in
the first cycle after reset completes one cycle later and is otherwise normal.

Read data is taken in the setup phase of the transfer. A read therefore returns the
register as it stood in the cycle where ``psel`` rose, and a read right after a write to
the same register returns the new value. The exceptions are ``RING_CONS`` and
``MATCH_CONS``, which read the writer's index. A write that the writer takes shows in
reads set up from the second cycle after the write's access phase on. A write takes
effect at the clock edge that ends its access phase. Strobes are honoured on read-write
registers. On registers written for an action (``ARM``, ``RING_CONS``, ``MATCH_CONS``,
``STAT_CLEAR`` and the W1C registers) a byte whose strobe is low is taken as zero.

An address that maps no register, including stream registers of streams beyond
``NUM_STREAMS`` and ``ENG_BUSY`` of engines beyond ``NUM_ENGINES``, reads zero and completes
with ``pslverr``. A write to a read-only register is ignored and completes with ``pslverr``.
Unused bits read zero and ignore writes.

Shadow and active settings
--------------------------

Each stream has a shadow set (``CFG`` to ``WIN_LIMIT_HI`` and ``MATCH_CFG`` to
``MATCH_SIZE``) that software writes freely and reads back, and two active banks that the
rest of the block uses, ``cfg[k][0]`` and ``cfg[k][1]``. A frame runs under a configuration
epoch, and the bank of epoch E is ``cfg[k][E mod 2]``. At most two epochs of a stream are
live, the one being ingested and the one whose points are still draining, so the bank of the
older epoch stays untouched while it drains.

Writing 1 to ``ARM`` arms the shadow set. ``arm_pending[k]`` is high while the stream is
armed and its previous switch has drained, that is while ``in_epoch[k]`` equals
``out_epoch[k]``. The ingress unit takes the arm at the next start of frame and pulses
``epoch_switch[k]``, with ``in_epoch[k]`` still at the old epoch in that cycle. On the clock
edge that ends the pulse, the ingress epoch moves on, the shadow set is copied into bank
``(out_epoch[k] + 1) mod 2``, which is the bank of the new epoch, and the arm is cleared.
Software sees the arm taken when ``ARM`` reads 0 and ``EPOCH`` shows the new ingest epoch.

A set with ``ENABLE`` = 0 stops the stream from the frame that takes its arm. That frame
sends an epoch-only start token, so ``out_epoch[k]`` follows once the older points have
drained, and a later arm with ``ENABLE`` = 1 is taken at a start of frame as usual.

After reset both banks are zero, so no stream is enabled until its first arm is taken.
Shadow registers reset to zero except ``WEIGHT`` (1) and ``GRID`` (1 by 1). ``MATCH_CFG``
resets to zero too, although 0 is outside the range of three of its fields, and a set
armed without a write to it has matching off.

The output settings (ring, window, weight, the match settings and the match ring) of
stream k are those of bank ``out_epoch[k] mod 2``. The record writer and the matcher
switch to them when ``out_epoch[k]`` changes, as described for those units.

Match settings
--------------

A write to ``MATCH_CFG`` stores each field of a written byte as the nearest value in its
range: ``BUCKET_SHIFT`` below 5 becomes 5, ``RADIUS`` 0 becomes 1, and ``VISIT_MAX`` 0
becomes 1 and above 128 becomes 128. The clamp applies to the value after the strobes are
merged, and only to fields whose byte strobe is high. A field in a byte that is not written
keeps its value, so a write of ``RATIO`` alone right after reset leaves the other fields at
zero. For example, a full write of ``0x00C8_0040`` reads back as ``0x0080_0150``. The rule that
``RADIUS`` is at most 2\ :sup:`k` depends on two fields and is applied by the matcher when
the settings take effect, so ``MATCH_CFG`` reads back the radius as written.

Ring registers
--------------

``RING_PROD`` and ``RING_CONS`` read the writer's producer and consumer indices with the
ring epoch. A write to ``RING_CONS`` passes the index and the epoch in bits 17:16 to the
writer on the clock edge that ends the access, and the writer takes it only if the epoch
matches its ring epoch. Software therefore reads ``RING_PROD``, processes records up to the
producer index, and writes that index back with the epoch it read.

``RING_FINAL`` holds the last producer index of the previous ring, with that ring's
epoch. It is loaded whenever the ring epoch changes, from the producer index of the cycle
before the change. Its reset value is 0.

``RING_STATUS`` gives the fill level ``(P - C) mod 2N`` and full flag, computed here from
the indices and the ring size of the output bank, two cycles behind the indices. Bit 25
shows that the output is halted. It is set with ``ERR_STATUS`` bit 4, by a record that ends
as ``BUS_ERROR`` or by ``mring.drop_bus[k]``, so an error response to a match entry sets it
as one to a record does. It stays set until ``out_epoch[k]`` changes.

The match ring works the same way through ``bs_mring_if``. ``MATCH_PROD`` and
``MATCH_CONS`` read ``mring.prod_idx[k]`` and ``mring.cons_idx[k]`` with
``mring.ring_epoch[k]``. A write to ``MATCH_CONS`` pulses ``mring.cons_wr[k]`` on the clock
edge that ends the access, with the index and the epoch of bits 17:16, and the writer takes
it only if the epoch matches its match ring epoch, as for ``RING_CONS``. ``MATCH_STATUS``
reads the writer's ``mring.fill[k]`` and ``mring.full[k]`` as they stand in the setup cycle
of the read. There is no final index register for the match ring.

Interrupts
----------

``IRQ_STATUS`` of stream k has four bits:

.. list-table::
   :header-rows: 1

   * - Bit
     - Set by
   * - 0 ``FRAME_DONE``
     - ``frame_done[k]``, the frame's last admitted point ended
   * - 1 ``RING_THRESH``
     - every cycle in which ``ring_thresh[k]`` is high
   * - 2 ``ERROR``
     - any event that sets a bit of ``ERR_STATUS``, and ``out_error[k]``
   * - 3 ``MATCH_DONE``
     - ``match_done[k]``, the matcher has ended every entry of the frames done so far

``RING_THRESH`` follows the level, so writing 1 to clear it only works once the ring has
been drained below the threshold. This way a handler that leaves records behind is
interrupted again.

``ERR_STATUS`` bits are set by these events:

.. list-table::
   :header-rows: 1

   * - Bit
     - Set by
   * - 0
     - ``iig_evt[k].ingress_err``
   * - 1
     - ``iig_evt[k].timing_err``
   * - 2
     - ``det_overrun[k]``
   * - 3
     - a record dropped for ``WINDOW`` (from ``wr_resolve``), or ``mring.drop_window[k]``
   * - 4
     - a record dropped for ``BUS_ERROR`` (from ``wr_resolve``), or ``mring.drop_bus[k]``

Entries are treated like records, so every entry dropped while the output is halted by a
bus error sets bit 4 again, the entry that got the error response included. Bit 4 is not
taken from ``out_error[k]``, because that pulse also comes with records dropped for
``WINDOW``.

A status bit is set on the clock edge after its event. ``irq[k]`` is a flop, high in the
cycle after any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set. A W1C write and a new event on
the same bit in the same cycle leave the bit set, so no event is lost.

Statistics
----------

Each stream has the counters below, 32 bits each, wrapping. Each is incremented by every
event that hits it in a cycle. For example, a ``ROW_LOST`` from two engines for one stream
in one cycle adds 2.

.. list-table::
   :header-rows: 1

   * - Counter
     - Events
   * - ``STAT_CANDIDATES``
     - ``adm_evt[k].candidate``
   * - ``STAT_ADMITTED``
     - ``adm_evt[k].admitted``
   * - ``STAT_REJ_CELL``, ``_FRAME``, ``_QUEUE``
     - ``adm_evt[k].rej_cell``, ``rej_frame``, ``rej_queue``
   * - ``STAT_EMITTED``, ``STAT_DROP_*``
     - every valid resolve with stream k and that reason, from ``sched_resolve``,
       ``eng_resolve`` and ``wr_resolve`` alike
   * - ``STAT_RING_FULL``
     - ``ring_full_evt[k]``
   * - ``STAT_INGRESS_ERR``, ``_TIMING_ERR``
     - ``iig_evt[k].ingress_err``, ``timing_err``
   * - ``STAT_OVERRUN_ERR``
     - ``det_overrun[k]``
   * - ``STAT_FRAMES``
     - ``frame_done[k]``
   * - ``STAT_MATCH_ENTRIES``, ``_FOUND``
     - ``mring.written[k]``, ``mring.found[k]``
   * - ``STAT_MATCH_NOT_STORED``
     - ``match_not_stored[k]``
   * - ``STAT_MATCH_DROP_FULL``, ``_WINDOW``, ``_BUS``
     - ``mring.drop_full[k]``, ``drop_window[k]``, ``drop_bus[k]``

A resolve is matched by its ``stream`` field, not by the position of the input it came on.
A read whose setup phase is in cycle s returns every event up to cycle s - 2, because an
event is registered once before it is added.

Reading ``STAT_CANDIDATES`` returns its live value and, in the same setup cycle, copies
every other counter of the stream into a snapshot, and the reads of ``0x84`` to ``0xC0`` and
``0xE4`` to ``0xF8`` return the snapshot. A read of ``STAT_CANDIDATES`` and the other
counters in a row thus gives one consistent set, cut at the same cycle s - 2. Later events
show in the next snapshot. Writing 1 to ``STAT_CLEAR`` zeroes the live counters and the
snapshot of the stream, the match counters included, on the edge that ends its access phase.
Events up to the cycle before the access phase are cleared, and events from the access phase
on are counted. ``STAT_CLEAR`` reads zero.

Per engine, ``ENG_BUSY[e]`` counts the cycles in which ``eng_busy[e]`` is high, with the
same two-cycle lag. Reading ``CYCLES`` returns the free-running cycle counter and
snapshots every busy counter. The utilization of engine e over an interval is the change
of ``ENG_BUSY[e]`` divided by the change of ``CYCLES`` between two such reads.

Global control
--------------

``CTRL.HALT`` drives ``halt``. ``STATUS.IDLE`` is ``sched_idle & wr_idle & match_idle``,
taken through a flop, so a read with its setup phase in cycle s returns the terms of cycle
s - 1. The scheduler and the matcher drop their terms in the cycle in which they decide a
dispatch or take a query, so a read right after the ``HALT`` write already sees a start
decided in the write's access phase. To reset the block alone, software sets ``HALT``,
waits until ``IDLE`` reads 1, and then resets. ``PARAM2`` reads the build parameter
``MATCH_PTS``.

``THRESHOLD`` reads ``threshold[k]`` of the admission unit live (Interface, Register
map). ``EPOCH`` reads ``in_epoch[k]`` and ``out_epoch[k]``.
