Record writer (bs_wr)
=====================

The writer takes finished records from the engines, gives each one the next index of its
stream's ring and writes it to memory through the AXI4 write manager. It holds the ring
producer and consumer indices, checks every write against the stream's address window,
and reports the end of every record to the scheduler and the statistics. It also writes
the matcher's 16-byte entries into a second ring of each stream, the match ring, and
passes every record it sends, and the end of each, to the matcher on a tap.

Record buffer
-------------

Every engine owns four record slots, numbered 0 to 3, so the buffer holds
``4 * NUM_ENGINES`` records. The scheduler reserves a slot when it dispatches a point, and
the engine writes the record's nine beats into that slot over ``bs_rec_if``, one beat per
cycle at most and with no backpressure. Beat 0 is the header and beat 8 the last
descriptor beat. The stream, frame tag and epoch are taken from the interface with beat 8.
A record is complete, and can be picked for output, from the cycle after its beat 8 is
written.

A slot is released to the scheduler (``credit.release_valid[e]`` with
``credit.release_slot[e]``, one cycle) in the cycle after the handshake of the record's
last W beat, or in the cycle after the record is dropped. The engine may refill the slot
from the cycle after the release.

Each engine's slots are one 64-word by 128-bit two-port RAM addressed by ``{slot, beat}``
with four bits of beat, so words 9 to 15 of every slot are unused. It is read with two
cycles of latency.

Ring indices
------------

Every stream writes a ring of ``N = RING_SIZE`` records of 144 bytes starting at
``RING_BASE``. N must be 2 to 32768 and the base must be 16-byte aligned. Ring indices count
records modulo 2N, and record index i is stored in slot ``i mod N`` (that is, i if i is below
N, otherwise i - N) at byte address

``address = RING_BASE + (i mod N) * 144``

which the writer forms as ``RING_BASE + (slot << 7) + (slot << 4)``. For example, with
N = 100 and base ``0x8_4000_0000``, index 150 is slot 50 at ``0x8_4000_1C20``.

The producer index P is the index the next emitted record will take. The consumer index C
is written by software and names the oldest record it has not yet read. The fill level is
``(P - C) mod 2N`` and the ring is full when the fill level equals N. Counting modulo 2N
rather than N lets full and empty be told apart without a spare slot, and still leaves the
slot of an index obvious to software.

P advances by one, in ring order, only when every write response of the record is OKAY.
Software may write any C in ring order between its last value and P. Other values are
taken as written, give a meaningless fill level and can stall the stream's output, but a
write outside the window is still impossible.

Output order and arbitration
----------------------------

Within a stream, records are written in the order in which they became complete. Records
of two engines that complete in the same cycle go in engine order, lower engine first.
Record index, address and the ring contents follow from that order alone, so a reference
model needs only the cycle of each record's beat 8.

Between streams, the writer runs a weighted round robin over the streams with a complete
record. The stream being served keeps the turn for up to ``WEIGHT`` records (a weight of 0
counts as 1), while it has complete records, and then the turn passes to the next stream in
increasing stream order, wrapping at the last stream. When the turn passes, a stream with
a record in the issue pipeline or in its two cycles after an issue is passed over for that
turn. The first turn after reset belongs to stream 0.

A record is picked only while its stream's ring has room for it, counting the records of
the stream already issued and not yet resolved, and while the matcher has a place for it
in the stream's pending queue (``tap.room[k]``). In normal operation there is always room,
because the scheduler reserves ring space at dispatch and the matcher inserts keypoints
as fast as records leave. If software moves C backwards, or a frame's keypoints wait for
their region after a write stall (matcher unit specification, Load contract), the
stream's records wait. While ``HALT`` is set such a record is picked anyway and dropped
with reason ``RING_FULL``, so that the writer can always drain. Records of a stream halted
by a bus error are picked without room too, and dropped at the address check.

Address check and bursts
------------------------

Each picked record passes a six-stage issue pipeline. It forms the slot address A as above
and checks the record's whole byte range against the stream's window:

``WIN_BASE <= A`` and ``A + 144 <= WIN_LIMIT`` (41-bit sum, no wrap)

Each stream has at most one record in the issue pipeline, and a stream that has just
issued a record waits two more cycles before its next pick so that its ring room is up to
date. One stream alone can thus start a record every eight cycles, which is more than the
W channel's nine beats per record can carry.

A record that fails the check is dropped with reason ``WINDOW``. Nothing is issued for it,
its index is not used (the next record of the stream takes the same index), its slot is
released and ``out_error[k]`` pulses. Both bursts of a split record lie inside the record's range, so the
record check covers every burst.

A record that passes is written as one burst of nine beats, or as two bursts when its 144
bytes cross a 4 KB boundary. With ``a = A[11:4]``, the record crosses when ``a > 247``. The
first burst then has ``256 - a`` beats at A and the second ``a - 247`` beats at the next
4 KB boundary. For example, A = ``0x...0FA0`` gives a = 250, a first burst of 6 beats
(``awlen`` 5) and a second of 3 beats at ``0x...1000``.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``awid``
     - stream number
   * - ``awaddr``
     - burst start address
   * - ``awlen``
     - beats minus one (8 for a whole record)
   * - ``awsize``, ``awburst``
     - 4 (16 bytes), INCR
   * - ``awlock``, ``awcache``, ``awprot``, ``awqos``
     - 0, ``0011``, ``000``, 0
   * - ``wdata``
     - record bytes in address order, byte 0 of a beat in bits 7:0
   * - ``wstrb``
     - all ones

At most 8 bursts are outstanding, counted from the AW handshake to the B handshake. The W
beats of a burst are sent in AW order, never before the burst's AW handshake. ``bready``
is high whenever the writer is out of reset. AXI returns the responses of one ID in order,
and the ID is the stream, so the writer pairs each response with its stream's oldest
outstanding burst.

Match entries
-------------

The matcher offers one entry at a time on ``bs_mentry_if``, with its stream, and holds it
with its data stable until ``ready``. We work on the entry where it stands: a four-stage
path takes the slot of the match ring's next index, adds it to the base, forms the end
address with the lower window bound, and checks the upper bound. The entry is taken
(``ready`` high for one cycle) only when it is pushed into the AW queue or dropped, so a
taken entry never needs a buffer of its own. One entry is in the path at a time, and the
path takes five cycles per entry, far more than the matcher's one entry per 144 cycles at
most.

Entry i of stream k is written at

``address = MATCH_BASE + (i mod M) * 16``

with ``M = MATCH_SIZE``, which the writer forms as ``MATCH_BASE + (slot << 4)``. The 16
bytes must lie in the stream's window, ``WIN_BASE <= A`` and ``A + 16 <= WIN_LIMIT``. An
entry is then decided by the first row that applies:

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - The stream's output is halted by a bus error
     - Dropped, ``mring.drop_bus[k]``
   * - The 16 bytes are outside the window
     - Dropped, ``mring.drop_window[k]``
   * - The match ring has no room, counting entries issued and not yet answered
     - Dropped, ``mring.drop_full[k]``
   * - Otherwise
     - One burst of one beat (``awlen`` 0) with the stream's AXI ID

A dropped entry uses no index, so the next entry of the stream takes the same one. For
example, with M = 8, an empty ring and no reads, entries 0 to 7 are written and the ninth
is dropped as full. If the window instead ends at slot 3 of the ring, the entries at
slots 0 to 2 are written and every entry after them is dropped as a window violation.

The data of an issued entry waits in a two-place FIFO from its push into the AW queue to
its W beat, and the W channel takes the beat from there in the place of a RAM read. An
entry that finds the FIFO full waits at the AW queue.

The response of an entry's burst is paired with the stream's oldest outstanding burst,
as for records. If it is OKAY and the stream is not halted, the match ring's producer
index advances and ``mring.written[k]`` pulses, with ``mring.found[k]`` when the entry's
``FOUND`` flag is set. Otherwise the entry counts as ``mring.drop_bus[k]``. An error
response to an entry halts the stream's output exactly as an error to a record does:
later records end as ``BUS_ERROR``, later entries are dropped as ``drop_bus``, and the
match producer index stays at the failed entry.

Every entry taken ends with one ``mentry.ended[k]`` pulse, together with exactly one of
``written``, ``drop_full``, ``drop_window`` and ``drop_bus``, one cycle after the
decision or after the response. The ends of a stream's entries come in the order of the
entries, because a drop waits until every issued entry of its stream has its response.
``out_error[k]`` pulses with every ``drop_window`` and ``drop_bus``, in the same cycle,
and a record's error in that cycle gives one pulse for both. The register file takes
``ERR_STATUS`` bits 3 and 4 of entries from ``mring.drop_window`` and ``mring.drop_bus``,
because entries have no resolve.

Records and entries at the AW queue
-----------------------------------

Records leave the issue path and entries the entry path into the same AW queue, one push
per cycle. When both wait in the same cycle they take turns: a flag set by every record
push and cleared by every entry push gives the next contested push to the other kind. A
record or an entry is therefore never refused twice in a row. A split record is a single
queue element that issues its two bursts back to back, so no entry comes between them,
and the tap never sees the beats of two records interleave. Entry bursts count towards
the limit of 8 outstanding bursts.

An entry costs the W channel one beat against a record's nine. At the matcher's one
entry per 144 cycles and the pool's one record per 214 cycles, the W channel stays below
a tenth of its capacity, so the record targets are not affected.

Match ring
----------

Each stream has a second ``bs_wr_ring`` for its match ring, with the base
``MATCH_BASE``, the size ``MATCH_SIZE`` and no threshold, taken from the same output
settings as the record ring. Its indices count modulo 2M, its fill level and full flag
follow the record ring's rules and timing, and ``MATCH_CONS`` writes arrive on
``mring.cons_wr`` with the match ring epoch. At a switch of the output settings the
match ring keeps or restarts its indices, and keeps or advances its ring epoch, by
comparing its own base and size, so a re-arm can move one ring and keep the other.

The halt is shared. An error response to a record or to an entry halts both rings of the
stream, and the switch lifts both. The match ring's own halt copy is therefore left
unused.

.. list-table::
   :header-rows: 1

   * - Output
     - Meaning
   * - ``mring.prod_idx[k]``, ``mring.cons_idx[k]``, ``mring.ring_epoch[k]``
     - Match producer and consumer index and the match ring epoch
   * - ``mring.fill[k]``, ``mring.full[k]``
     - Fill level, two cycles after an index changes, and full as a level
   * - ``mring.written[k]``, ``mring.found[k]``
     - Pulse per entry written and acknowledged, and per such entry with ``FOUND``
   * - ``mring.drop_full[k]``, ``mring.drop_window[k]``, ``mring.drop_bus[k]``
     - Pulse per entry dropped for each reason

Matcher tap
-----------

The matcher reads the records off the W channel instead of having a port of its own.
Every tap output is registered except ``tap.issue``, which the matcher registers itself.

.. list-table::
   :header-rows: 1

   * - Output
     - Meaning
   * - ``tap.issue[k]``
     - In the cycle in which a record of stream k passes the decision and goes into the AW
       queue, the cycle in which the ring's next index advances. That is at least five
       cycles after the pick, and the record's beat 0 follows at least six cycles later.
       A record dropped at the decision sends none.
   * - ``tap.beat_valid``, ``tap.beat_stream``, ``tap.beat_epoch``, ``tap.beat``,
       ``tap.beat_data``
     - A record beat, one cycle after its W handshake, with the record's stream, output
       epoch and beat number 0 to 8, counted on across the two bursts of a split record.
       Entry beats never appear.
   * - ``tap.commit[k]``, ``tap.commit_idx[k]``
     - One cycle after the B handshake that commits a record of stream k, in the cycle in
       which ``prod_idx[k]`` shows the advance. ``commit_idx`` is the record's index.
   * - ``tap.discard[k]``
     - One cycle after the B handshake of the last burst of a record that ends as
       ``BUS_ERROR``
   * - ``tap.done[k]``, ``tap.done_tag[k]``
     - ``frame_done[k]`` and ``frame_done_tag[k]`` of the ledger, one cycle later

A record whose bursts were issued gets exactly one commit or one discard, after its beat
8 and in the order of its stream's records. A record dropped at the address check sends
no beat and gets neither.

The one input of the tap is ``tap.room[k]``, which the matcher holds high while it has a
pending place for another record of stream k. It must count an issue pulse of cycle d as
a reserved place from cycle d + 3 on. The settle count gives exactly that spacing, because
a stream's next pick comes no earlier than three cycles after its issue pulse.

A frame's done must reach the matcher after the commits of its records. The ledger counts
a record's resolve one cycle after it and raises frame done from the counts in the cycle
after that, so its done comes at least two cycles after the resolve of the frame's last
record, which is itself three cycles after that record's B handshake. The tap's commit
comes one cycle after the B handshake and its done one cycle after the ledger's, so the
matcher sees the done at least five cycles after the last commit. The checker asserts
the ledger's two cycles.

Record end and errors
---------------------

A record ends in one of these ways, each reported once on ``resolve`` with the stream, frame
tag and epoch that came with its beat 8:

.. list-table::
   :header-rows: 1

   * - Reason
     - When
   * - ``RSN_EMITTED``
     - the response of the record's last burst, all of its responses OKAY and the stream
       not halted by a bus error
   * - ``RSN_WINDOW``
     - at the address check, nothing issued
   * - ``RSN_BUS_ERROR``
     - the response of its last burst, if any of its responses was not OKAY or the stream
       was already halted by a bus error, or at the address check if the stream was
       halted by then (nothing issued)
   * - ``RSN_RING_FULL``
     - at the address check, only with ``HALT`` set and the ring full as above

Any response other than OKAY is an error. The first one halts the stream's output
(``credit.out_halted[k]``) from the next cycle. From then on records already issued still
finish their bursts and end as ``BUS_ERROR``, later records are dropped at the address
check, and P stays at the index of the failed record. A record that reached the address
check before the error response arrived is still checked against the window, so it can
end as ``WINDOW``. ``out_error[k]`` pulses together with the resolve of every record that
ends as ``WINDOW`` or ``BUS_ERROR``, and with every entry dropped for the window or a bus
error. The halt is lifted when the stream's output settings
are next switched, that is after software re-arms the stream. Other streams are not
affected.

``resolve`` carries one record per cycle at most. It appears three cycles after the B
handshake that ends the record, or three cycles after the address check drops it. In the
cycle where an ``RSN_EMITTED`` resolve appears, ``credit.ring_fill[k]`` already counts the
record, so the scheduler never sees the record both in flight and in the ring, nor in
neither. ``prod_idx[k]`` advances in the cycle after the B handshake, before the resolve.
The scheduler raises frame done only after the frame's last resolve, so a handler that reads
the producer index after frame done always finds the frame's records counted.

Ring level outputs
------------------

.. list-table::
   :header-rows: 1

   * - Output
     - Meaning
   * - ``credit.ring_fill[k]``
     - ``(P - C) mod 2N`` of the committed records, two cycles after P or C changes
   * - ``ring_full_evt[k]``
     - one-cycle pulse in the cycle after ``ring_fill`` becomes N
   * - ``ring_thresh[k]``
     - level, ``ring_fill >= RING_THRESH`` with a nonzero ``RING_THRESH``, one cycle
       behind ``ring_fill``
   * - ``prod_idx[k]``, ``cons_idx[k]``, ``ring_epoch[k]``
     - P, C and the ring epoch
   * - ``idle``
     - no record in the buffer (from its beat 0 to its release), no record in the issue
       pipeline, no entry in the entry path, no burst queued or outstanding, and no
       resolve or entry end pending

Switching the output settings
-----------------------------

The writer takes the ring, window and weight of stream k from ``cfg[k][out_epoch[k][0]]``.
The scheduler changes ``out_epoch[k]`` only when every point of the old epoch has ended
and the matcher holds no record of the stream, so no record or entry of stream k is in
the writer when it changes. The ring epoch counts the changes of the ring's base or size.
It is 0 after reset, and unlike the output epoch it does not move at an arm that keeps the
ring.

In the cycle ``out_epoch[k]`` changes, the writer compares the new ring base and size with
those in use:

* If both are unchanged, P, C and the ring epoch are kept. Records simply go on from P, and
  a consumer write of the old epoch is still good.
* If either changed, P and C become 0 and the ring epoch advances by one, modulo 4. The
  register file keeps the old ring's final P, with the old ring epoch, in ``RING_FINAL``, so
  that software can drain the old ring.

Either way the bus error halt is lifted and the stream starts again from P.

A consumer write (``cons_wr[k]``) carries the ring epoch it was meant for. It is taken only
if that epoch equals the ring epoch in effect after the cycle, and is dropped otherwise. A
write in the cycle of a switch that changes the ring is therefore dropped, unless it already
carries the new epoch.

This closes the race of a re-arm at the end of a frame. Say stream 2 is re-armed, software
has consumed up to index 500 and the old frame's last 40 records bring P to 540. Frame done
follows the resolve of the 540th record, so the handler reads 540 and not 0. If the ring is
unchanged the indices keep running, the new frame's records start at 540, and nothing
unread is overwritten. If the ring moved, ``RING_FINAL`` reads 540 with the old epoch, and
a consumer write of 540 made after the switch with the old epoch is ignored instead of
setting the new ring's consumer index. This holds however many arms kept the old ring,
because only ring changes advance the ring epoch. Ring epochs are two bits wide, so a
write must not be held back across four ring changes. Frames take far longer than that.

Halt and reset
--------------

``HALT`` does not stop the writer. It finishes every record in its buffer, every record that
engines still deliver for points dispatched before the halt, every entry the matcher still
hands over and every accepted burst, and ``idle`` then rises. The only change under ``HALT`` is the ``RING_FULL`` drop above, which
keeps a stalled ring or a waiting matcher from holding the writer busy.

AXI4 cannot abandon a burst. A reset of the block while bursts are outstanding is
therefore only legal when the interconnect is reset with it. To reset the block alone,
software sets ``HALT`` and waits until ``STATUS.IDLE`` reads 1. ``awvalid``, ``wvalid``,
``bready`` and ``mentry.ready`` are low in every cycle in which ``rst_n`` is low, and the
reset returns all indices, epochs and halts to 0.
The slot release, the resolve to the scheduler, the entry ends and the tap come from
flops with a synchronous reset, so they can still pulse in the first cycle of a reset,
which the scheduler and the matcher ignore because they share the reset. They are low
from the second cycle on.

Modules
-------

The writer is split by function. ``bs_wr`` holds the rings, the issue pipeline, the
address check and the AW queue, and instantiates the rest.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Contents
   * - ``bs_wr_slots``
     - Record RAMs, slot held and complete flags, slot metadata and age order
   * - ``bs_wr_arb``
     - Oldest complete record per stream, weighted round robin, one record per stream
       in the issue path
   * - ``bs_wr_ring``
     - Indices, fill level, room and ring events of one record or match ring
   * - ``bs_wr_entry``
     - Entry path, entry decision, turns at the AW queue, entry ends
   * - ``bs_wr_tap``
     - Issue pulses, and registered record beats, commits, discards and frame done for the
       matcher
   * - ``bs_wr_wch``
     - W channel: burst commands, RAM reads ahead of the W handshake, entry data FIFO,
       slot release at the last beat
   * - ``bs_wr_resp``
     - B queues per stream, record resolve, entry commit and failure, bus error and
       slot release outputs
   * - ``bs_wr_fifo``
     - Small FIFO of the AW and B queues
   * - ``bs_wr_pkg``
     - Slot numbering, record tags and queue entries
