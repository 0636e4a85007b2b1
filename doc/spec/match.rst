Previous-frame matching (bs_match)
==================================

``bs_match`` finds, for every record of frame n of a stream, the nearest keypoint of
frame n - 1 of the same stream within a search radius, and hands one 16-byte match entry
per record to ``bs_wr``, which writes it into the stream's match ring. It is one unit
shared by the streams. It takes the records from the writer's W channel as they leave,
keeps each until the writer reports its commit or its discard, inserts the committed
keypoints into a table of frame regions with a bucket index, and answers the queries in
commit order on one compare engine that visits one table entry per clock.

What software sees (settings, match ring, entry layout, statistics, ``MATCH_DONE``) is in
the interface specification, section Previous-frame matching. This section gives the
rules a model needs and the unit's structure.

Matching rules
--------------

These rules decide the content of every entry. They depend on the order of the records
in the ring and on the frames' settings alone, never on timing.

Keypoints
^^^^^^^^^

The keypoint of a record is its x, y (12.4), the Laplacian sign (flags bit 0), the frame
number, the epoch of its output settings and its 64 descriptor components, each reduced
from int16 to int8:

``c8 = clamp((c16 + 64) >>> 7, -128, 127)``

that is an arithmetic right shift by ``MATCH_DESC_SHIFT`` = 7 with rounding half up and
saturation. Unit length (32767) becomes 256, so a component below 0.496 of the vector's
length never saturates. For example -64 gives 0, -65 gives -1, 16320 gives 127 and 16352
saturates to 127.

The distance of two keypoints is the exact sum of the 64 squared differences of their
int8 components, at most 64 x 255\ :sup:`2` = 4,161,600, 22 bits.

Stored keypoints and regions
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each stream has three frame regions of ``MATCH_PTS`` entries. Only records of streams
whose output settings have ``MATCH_EN`` set are taken. A frame takes a free region of its
stream with its first committed record, and stores its committed records in ring order at
slots 0, 1, 2, and so on, up to ``MATCH_PTS``. Frames need not take regions in frame order,
because the first record of frame n can commit after a record of frame n + 1. A
record committed after the frame has stored ``MATCH_PTS`` is not stored. It gets no
entry, it counts in ``STAT_MATCH_NOT_STORED``, and its frame is marked cut, so that the
entries of the next frame carry ``PREV_CUT``.

A region is released when the frame after its own (by frame number) has been done for
matching and every query of that frame has finished its walk. Releasing a region clears its
bucket heads, which takes ``2^(BX_W + BY_W)`` cycles. A frame whose first record finds no
region free waits in the stream's pending queue (below). It also waits until the done
marker of frame n - 2 has entered the stream's query order (Query order).

A region also belongs to the output settings under which its frame took it. When the
stream's output epoch moves (``out_epoch`` of the scheduler's ledger), every region of the
stream is marked as one of older settings. The ledger moves the output epoch one step per
arm and only while the matcher holds no record of the stream (``match_busy``), so no
record or query of the older settings is left when the mark is made.

Which frame is the previous one
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Frame n of a stream is matched against the keypoints stored for frame n - 1 (frame
numbers modulo 65536) when frame n - 1 holds a region of the current output settings.
Otherwise the entries of frame n have ``NO_PREV`` set, ``PREV_CUT`` clear, and no walk is
made. This covers:

- the first frame after reset (frame 0, whose frame n - 1 = 65535 holds no region),
- the first frame of new output settings, after any number of arms,
- a frame whose previous frame had no committed record.

A frame that the front end refuses gets no frame number, so the frames before and after
it are consecutive here, and a frame of a disabled stream always comes with new settings.
For example, a stream armed once, then three times with ``ENABLE`` = 0 and once more with
the first settings has the same 2-bit epoch on its frames before and after, and the first
frame after the fifth arm still has ``NO_PREV`` set.

When a frame is complete for matching
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Frame n - 1 is complete for matching once its ``FRAME_DONE`` has arrived from the ledger,
or a record of frame n + 1 or later has committed, and every record of frame n - 1
committed before that has passed the insert pipeline (its head write has landed, or it
was not stored). The queries of frame n wait for that. Every frame that the front end
numbers gets exactly one ``FRAME_DONE``, records or not, and the frame done of frame 65535
counts as taken from reset on, so frame 0 waits for nothing.

The commit of a later frame counts because every record of frame n - 1 comes before the
first record of frame n + 1 (Load contract). It matters after a long write stall, when the
ledger's ``FRAME_DONE`` of frame n - 1 can wait for records that the writer holds back
until a region of the stream is released (Load contract).

Buckets
^^^^^^^

The stream's ``BUCKET_SHIFT`` k (5 to 7) sets square buckets of B = 2\ :sup:`k` pixels.
The bucket of a keypoint is column ``bx = x >> (4 + k)`` and row ``by = y >> (4 + k)`` of
its 12.4 position. Within a bucket the entries form a list, newest first.

Walk
^^^^

A query walks the buckets of the previous frame's region in rows ``by - 1``, ``by``,
``by + 1`` and, in each row, columns ``bx - 1``, ``bx``, ``bx + 1``, where (bx, by) is
the query's own bucket. A bucket is skipped when its row or column is negative, or when
it does not meet the query's square: column c is walked only if
``16 * B * c <= x + 16 * R`` and ``16 * B * (c + 1) > x - 16 * R``, and rows likewise
with y, all in 12.4 units. Because R <= B, the walked buckets cover every point within R.

Every entry of a walked bucket is visited, newest first, bucket after bucket, until
``VISIT_MAX`` entries have been visited. If the walked buckets hold more than
``VISIT_MAX`` entries the walk is capped and the entry has ``CAPPED`` set.

A visited entry is a candidate when

- ``dx^2 + dy^2 <= (16 * R)^2``, with dx and dy the differences of the 12.4 positions, and
- its Laplacian sign equals the query's, when ``SIGN`` is set.

Candidates are counted, saturating at 255.

Best and second best
^^^^^^^^^^^^^^^^^^^^

Candidates are taken in visit order. The best distance starts at none, and so does the
second. A candidate of distance d becomes the best when there is none or d is below the
best, and the old best becomes the second. Otherwise it becomes the second when there is
none or d is below the second. A tie with the best therefore keeps the earlier candidate
as best and makes the later one the second, at equal distance.

The entry reports the ring index of the best candidate's record, ``FOUND`` when there is
a best, and ``RATIO`` when there is a best and either there is no second or
``256 * best < RATIO * second``. ``RATIO`` compares squared distances, so a ratio r of
Euclidean distances is ``RATIO = round(256 * r^2)``, and 0.8 is 164.

Query order
^^^^^^^^^^^

Entries of a stream are handed to the writer in the order of their records in the ring.
The queries of a stream run in that order. A query waits until its previous frame is
complete for matching, and the queries behind it wait too. Streams with a query ready
are served in round robin, one query at a time on the compare engine. ``HALT`` stops new
queries. The running query finishes and its entry is handed over.

The queue of keypoints waiting for their insert (the pending queue) has 16 places per
stream, shared with the records whose beats have left and whose commit has not come
back. The writer picks a record of the stream only while the queue has a place for it
(``tap.room``) and reserves the place when it issues the record (``tap.issue``), so a
record's first beat always finds one. A frame that waits for its region therefore holds
the stream's later records in the writer, and no committed keypoint is lost however long
the wait.

Frame n takes its region only once the done marker of frame n - 2 is in the query order,
because otherwise the regions could deadlock. Suppose frames n - 2 and n - 1 hold regions
and a record of frame n + 1 commits first and takes the third. Frame n now needs the
region of frame n - 2, which the done marker of frame n - 1 releases. The queries of frame
n + 1 wait for frame n, so a query of frame n + 1 ahead of that marker in the order would
never let it leave. With the rule every query of frame n + 1 follows the marker of frame
n - 1. The marker itself never waits for frame n or n + 1, because every record of frame
n - 1 precedes the first record of frame n + 1 (Load contract) and that record's commit
makes frame n - 1 complete for matching.

Three regions are enough. When frame n takes its region, the stream's other regions
hold at most frames n - 1 and n + 1 once the region of frame n - 2 is released, which
needs only that marker of frame n - 1 and the queries ahead of it. Frame numbers are
compared modulo 65536, and the frames that hold regions are never more than three
apart.

Load contract
^^^^^^^^^^^^^

Within the ingress contract, the stale rule keeps at most two frames of a stream live,
and every record of frame n - 1 is issued before the first record of frame n + 1, so
apart from the clears after reset (below) a frame's first record finds a region
released. When the first record of frame n commits after a record of frame n + 1, frame n
can wait for the release of frame n - 2's region (Query order). The pending queue then holds the records in flight, at most eight, because the
writer has at most eight bursts outstanding, and the few committed ones that the insert
stage has not reached yet. The insert stage takes one record every nine cycles, the rate
at which records leave on W, so that backlog does not grow.

After reset the three regions of a stream are cleared one after the other, and no record
waits for these clears within the ingress contract. Region r of a stream is free for
inserts ``(r + 1) * (2^(BX_W + BY_W) + 1)`` cycles after the first cycle with ``rst_n``
high, because each clear writes one head per cycle and the next one starts a cycle after
it. Every head write of an insert of the same stream during a clear delays it by one
cycle. Inserts take the write port at most once in nine cycles and only after the
stream's first commit (cycle 2,828 at the earliest, below), so at full size region 1 is
free by cycle 4,257 and region 2 by cycle 6,563.

The records come later. A frame has at least 32 lines and one line of blanking at a line
period of at least 64 cycles, so it lasts at least 2,112 cycles, and the frame that takes
region r starts at least ``2,112 * r`` cycles after reset. Its first point cannot be
dispatched before line 31 of the frame has arrived, at least 2,048 cycles after the
frame's start, because every descriptor window reaches row 16 of its scale (``desc_bot``
of a point at y = 0), which lies below line 31, or waits for the end of the frame. An
upright point's record then leaves ``bs_norm`` with beat 0 at least 771 cycles and beat 8
at least 779 cycles after the descriptor took the point, and an oriented point's later.
The first beat of the frame's first record therefore reaches the matcher at least 2,819
cycles after the frame's start, and its commit, which needs the write response, comes at
least 2,828 cycles after it.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Cycles after reset
     - Region 0
     - Region 1
     - Region 2
   * - Free at full size, no inserts (``match_clear_time``)
     - 2,049
     - 4,098
     - 6,147
   * - Free at full size, at most
     - 2,049
     - 4,257
     - 6,563
   * - Free in the layout build (``MAX_WIDTH`` = 320)
     - 513
     - 1,026
     - 1,539
   * - First record of the frame, no earlier than
     - 2,819
     - 4,931
     - 7,043

The narrowest margin is 480 cycles, at region 2 of the full-size build. ``MATCH_PTS``
and the number of streams do not change these figures, because each stream clears its own
regions. In the layout build every clear has finished before the first record can come,
so no insert competes with them.

``top_match_reset_fast`` sends upright 64 x 32 frames from reset on at a line period of
64 cycles and one line of blanking (the camera model adds about one cycle a line, so the
frames start 2,144 cycles apart). Their first records committed 3,263 to 3,303 cycles
after the frames' first lines. The frames that took regions 1 and 2 committed their
first records at cycles 5,499 and 7,667, which is 1,242 and 1,104 cycles after the
latest free times in the table.

A write stall can hold the records of several frames in the writer and then let them
commit back to back, ahead of the frame dones of their frames. For example, the records of
frames 2 to 6 commit in turn, and the records of frame 4 wait for the region of frame 1,
which the done marker of frame 2 releases. The done of frame 2 waits only for the
committed records of frame 2 itself (Insert pipeline), so the records of frames 3 to 6
never hold it, and the stream goes on however long the stall was.

While frame 4 waits for the release and the clear of its region, the records behind its
first one fill the stream's pending places, and the writer then holds the stream's next
records until inserts free places again. With the clears of one stream running one at a
time, 2,049 cycles each at full size, that hold can last several clears when the records
of three frames take the three regions at once. The wait never depends on a record held
behind it. The release needs the done marker of frame 2 and the queries of frame 2. Every
record of frame 2 precedes the first record of frame 4 in the ring (above), and neither
the queries nor their entries wait for the writer's records. The ledger's ``FRAME_DONE``
of frame 2 can wait for them, because its count of frame 2 also holds the points of frame
6, which may be among the held records, but the committed records of frame 4 already make
frames 2 and 1 complete for matching. While ``HALT`` is set the queries stop, so the
writer drops a record without a place instead (Record writer, Output order and
arbitration).

Timing and throughput
---------------------

The compare engine visits one entry per clock. A query of V visited entries keeps the
engine for at most V + 16 cycles, counted from its start to the start of the next query
when one is ready. At ``VISIT_MAX`` = 128 that is one query per 144 cycles or better,
faster than the pool's one record per 214 cycles. From a query's start to its entry on
``bs_mentry_if`` takes at most V + 32 cycles, and the entry then waits only for the
writer.

The engine stays within both bounds. The figures below count from the cycle in which
``q_valid`` and ``q_ready`` are both high, with the writer always ready. The next query
can start in the cycle given, and the entry is valid on ``bs_mentry_if`` in the cycle
given.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Query
     - Next start
     - Entry valid
   * - No previous frame
     - 5
     - 17
   * - Nine walked buckets, all empty (V = 0)
     - 15
     - 27
   * - V > 0 visits, all in the last of nine walked buckets
     - V + 14
     - V + 26
   * - 200 entries in one bucket, ``VISIT_MAX`` = 128
     - 142
     - 154

The last two rows are the worst cases, because a bucket's visits cannot start before its
head has arrived. The engine's testbench measured them, and 16 back-to-back queries on
the full bucket took 139.9 cycles each on average, half of them with the full bucket in
the middle of the nine.

The output settings of a stream switch (``out_epoch`` of the scheduler's ledger) only
when the matcher holds no record of the stream that it took and that has not yet ended
(``match_busy[k]`` low). A record ends when its entry is written or dropped by the
writer, when it is not stored, or when it is discarded. ``match_busy[k]`` falls two
cycles after the ``ended`` pulse of the stream's last entry. The switch cannot be bounded
in cycles from the last commit, because the entries wait for the writer, which waits for
the interconnect, and the four-place entry FIFO then stops the compare engine. With the
writer taking every entry as it is offered, and the frame done of the previous frame
arrived, the last entry is handed over within ``VISIT_MAX`` + 16 cycles for each query
then waiting in every stream.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Job
   * - ``bs_match``
     - Instances, the table RAMs and their port multiplexers
   * - ``bs_match_pkg``
     - Widths, table words, queue elements and the query descriptor
   * - ``bs_match_capture``
     - int8 reduction of the W beats, the pending queue in one RAM, commit and discard
       marks, the reserved places and ``tap.room``, the committed places, ``match_busy``
   * - ``bs_match_frames``
     - Regions per stream (frame, epoch, settings mark, stored count, cut, state), region
       take and release, head clearing after reset and at release, frame done processing
   * - ``bs_match_insert``
     - One insert at a time: reads the nine words of the pending queue head, writes the
       table entry and the bucket head, pushes the query into the order
   * - ``bs_match_order``
     - Query order per stream in one RAM, readiness, round robin, ``HALT``, release and
       ``MATCH_DONE`` at the done markers
   * - ``bs_match_engine``
     - The compare engine: walker, distance pipeline and best stage
   * - ``bs_match_walk``
     - Reads the query's own entry and the heads of the walked buckets, then one entry per
       clock alternating the two chains of a bucket, ``VISIT_MAX``
   * - ``bs_match_dist``
     - Radius and sign test, squared differences and the adder tree
   * - ``bs_match_best``
     - Best and second best, candidate count, flags, the entry and its hand-over FIFO
   * - ``bs_match_sva``
     - Bound checker

Table
^^^^^

Each stream has its own two RAMs, both behind ``bs_ram_1r1w_late`` with a read latency
of two cycles. That wrapper delays every access by one cycle inside, so that the macros
can take their addresses from registers of their own (Implementation, Full-size
synthesis). Seen from the matcher it behaves exactly like ``bs_ram_1r1w``, and a read of
the row written in the same cycle returns the old data.

The entry RAM has ``3 * MATCH_PTS`` rows, one per region and slot (address ``region *
MATCH_PTS + slot``). A row holds x (16 bits), y (16), the sign (1), the record's ring
index (16), the 64 int8 components (512) and the link (``SLOT_W`` =
``clog2(MATCH_PTS)`` bits), which names the entry two places further down the same
bucket's list. The insert writes it, the walker reads it.

The head RAM has ``3 * 2^(BX_W + BY_W)`` rows, one per region and bucket (address
``{region, by, bx}``), with ``BX_W = clog2(MAX_WIDTH / 32 + 2)`` and ``BY_W =
clog2(MAX_HEIGHT / 32 + 2)`` (6 and 5 at full size, so that ``bx + 1`` and ``by + 1`` of
any keypoint at k = 5 are still addresses). A head holds the bucket's entry count
(``SLOT_W + 1`` bits) and its two newest slots h0 and h1. Buckets past the frame's edge
are never written and stay empty.

An insert of slot s into bucket b reads the head {count, h0, h1}, writes the entry with
link h1 and writes the head {count + 1, s, h0}. The walk of a bucket of count c visits
h0, h1, link(h0), link(h1), link(link(h0)), and so on, c entries in all. Entry i + 2 of
the list is the link of entry i, and a link read in cycle t is usable in cycle t + 2, so
alternating the two chains gives one visit per clock. The count tells the walker where a
bucket ends, so the next bucket's first entry follows the last one of the bucket before
without a gap.

Head clearing
^^^^^^^^^^^^^

RAM contents survive reset. After reset every region of every stream is cleared, the
three regions of a stream one after the other, one head per cycle, and a region takes no
insert before its clear has finished. A released region is cleared as soon as the
stream's earlier clears have finished. The clear writes share the head RAM's write port
with the inserts, which go first.

Insert pipeline
^^^^^^^^^^^^^^^

The insert stage takes the oldest committed keypoint of the streams in round robin, reads
its nine words from the pending queue, finds or takes its frame's region, reads the
bucket head, and writes the entry and the head in one cycle. The next insert starts
reading its words with the last word read of the one before, once that one's head read
has gone out. Its own head read then comes at least two cycles after the earlier head
write, so two inserts into one bucket never overlap, and the stage starts an insert every
nine cycles when the compare engine leaves the head port free.

A frame done is taken by the frames module once no committed record with that frame
number waits in the pending queue or in the insert stage, and it pushes a done marker into
the stream's query order behind the frame's queries. Committed records of later frames
do not hold it, whatever their frame tag. Each place of the pending queue has a flag that
is set at the record's commit and cleared at its pop, and the frames module compares the
frame numbers of the flagged places and of the two inserts under way with the frame next
to be done. That compare is registered, so the done is taken at the earliest three cycles
after the last head write of its frame, and a stream takes at most one done every three
cycles.

The dones of a stream are taken in frame order. The ledger can report frame n + 1 before
frame n when their tags differ (a record of frame n held long in the writer), and the done
of frame n + 1 then waits for that of frame n. Frames four apart share a tag, and the
ledger reports the done of frame n + 4 no earlier than that of frame n (Scheduler,
Ledger), so a count per tag of the dones that arrived and were not yet taken tells which
frames are done. A done taken from a later commit counts the tag below zero until the
ledger's own arrives. The count is signed with 15 bits, enough for every frame number
both ways, because a write stall can hold the done of one frame while the dones of the
frames with other tags keep arriving.

The frames module keeps the newest frame number among each stream's commits and compares
it with the frame next to be done in a registered stage, like the flagged places. A commit
of frame n + 1 or later lets the done of frame n - 1 be taken three cycles after it at the
earliest. It is the newest, not the latest, because a record of frame n can commit after
one of frame n + 1.

Query order
^^^^^^^^^^^

One RAM holds a FIFO per stream of ``2 * MATCH_PTS + 6`` elements, each a query (the
region and slot of the record) or a done marker (the frame number). An insert waits while
its stream's FIFO has fewer than six free places, and a done marker waits while the free
places would not cover the inserts under way, so the last four places are left to
markers and no push ever finds the FIFO full. The depth lets every record of frames n and
n + 1 in, because while the last record of frame n waits for its insert, the FIFO holds
at most ``2 * MATCH_PTS - 1`` queries of the two frames behind a query of frame n + 1
that waits for the done of frame n, and no marker. A query at the head is ready
when its previous frame is complete for matching. Ready heads are judged a cycle ahead,
and a query reaches the compare engine's input two cycles after it became ready at the
head. A done marker of frame n leaves the head once it gets there and the compare engine
holds no query, neither walking nor waiting at its input, releases every region
of the stream whose frame is n - 1 or older, and arms ``MATCH_DONE`` of the stream
(below). ``HALT`` holds queries, not markers.

``MATCH_DONE[k]`` is set when, for the newest done marker that has left stream k's
order, every entry of a query that started before it has ended in the writer.

Compare engine
^^^^^^^^^^^^^^

The walker takes a query in cycle 0 and reads the query's own entry (position, sign, ring
index and components) in cycle 1. The row arrives in cycle 3, when the walker works out
the query's bucket and which of its nine neighbours are walked, with the settings of the
query's stream and epoch as they were in cycle 0. From cycle 4 it reads the heads of the
walked buckets in walk order, one per cycle, and no other heads. A bucket's first visit
can come in the cycle its head arrives, so cycle 6 at the earliest, and visits then
follow one per clock. Heads that arrive while a bucket is still being visited wait in an
eight-place buffer, so the next bucket starts in the cycle after the last visit of the
one before, and an empty bucket costs no visit cycle. The walk ends in the cycle of its
last read, its last visit or the arrival of its last head, whichever comes later, and
``q_ready`` can rise in the next cycle. ``walking`` is high from the cycle after the
start to the end of the walk. A query without a previous frame reads only its own entry
and ends in cycle 4.

Each visited entry goes through the radius and sign test and the distance pipeline,
eight stages in all, which never stall. The descriptor side takes the 64 differences,
their squares, then a 64-input adder tree with one add per stage. The radius side drops
an entry whose ``|dx|`` or ``|dy|`` is above 16R, squares the 12-bit magnitudes, adds
them and compares the sum with (16R)\ :sup:`2`. The best stage keeps best and second
best, the candidate count and the capped flag. In the cycle after the query's last visit
leaves the pipeline it multiplies ``RATIO`` by the second distance, and in the next it
builds the entry and writes it into a four-place FIFO, 13 cycles after the end of the
walk. The entry waits there for ``bs_mentry_if.ready``. A place in that FIFO is reserved
when a query starts and freed when its entry leaves, and ``q_ready`` is low while all
four are reserved, so nothing before the FIFO ever waits.

The candidate count cannot reach its saturation at 255 within the settings, because
``VISIT_MAX`` is at most 128.

Reset
-----

Reset empties the pending queues, the query orders, the regions, the compare engine and
the entry FIFO, and starts the head clearing. Queries that were waiting are lost.
``idle`` is low during reset, and high when no query is in the compare engine and no
entry waits for the writer. A query counts from the cycle in which it is taken
(``q_valid`` and ``q_ready`` both high), one cycle before it reserves its FIFO place, so
a ``HALT`` that rises on the next edge never finds ``idle`` high with the query still to
run. Queries held by ``HALT`` or waiting for their previous frame do not hold ``idle``
low.

Checked properties
------------------

The bound checker states these properties, and a model of the unit must satisfy them:

- Every record whose beats were captured ends exactly once: an entry handed over, a
  count of not stored, or a discard.
- A committed record is not stored only when its frame has stored ``MATCH_PTS`` records,
  and a frame holds at most one region.
- A frame takes a free region, and only once the done marker of the frame two before it
  is in the query order. Every query of a frame enters the order after that marker.
- The first beat of a record of a matching epoch always finds a free place in its
  stream's pending queue, and its epoch is the stream's ``out_epoch``.
- No commit carries a frame whose done has been taken, and the count of a tag equals
  the ledger's dones received and not yet taken less the dones taken ahead of the
  ledger.
- Entries of a stream leave in the order of their record ring indices.
- A walk reads only the region of the query's previous frame, of the current output
  settings, and only slots below that region's stored count.
- No head of a region is read by an insert or a walk before the region's clear has
  finished since reset or since its release.
- A query starts only when its previous frame is complete for matching, never while
  ``halt`` is high.
- If ``idle`` was high in the previous cycle and ``halt`` is high, ``idle`` is high, no
  query walks and no entry waits. ``idle`` is never high in a cycle in which a query is
  taken.
- The pending queue, the query order and the entry FIFO never overflow or underflow, and
  ``bs_mentry_if.valid`` holds with its data stable until ``ready``.
- A query of V visits keeps the compare engine at most V + 16 cycles.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 10 64

   * - Port
     - Dir
     - Meaning
   * - ``cfg[k][b]``
     - in
     - Both settings banks of every stream. A record of epoch e uses bank ``e[0]``.
   * - ``halt``
     - in
     - No new query starts while high
   * - ``idle``
     - out
     - No query taken in this cycle or in the compare engine, and no entry waiting for the
       writer
   * - ``tap``
     - in
     - ``bs_mtap_if.dst``: the issue of each record, record beats as they leave on W,
       commits and discards per stream in ring order, frame done with its tag, and
       ``room[k]`` back to the writer
   * - ``out_epoch[k]``
     - in
     - The scheduler ledger's output epoch of each stream
   * - ``entry``
     - out
     - ``bs_mentry_if.src``: entries to the writer, and the end of each entry back
   * - ``match_busy[k]``
     - out
     - The matcher holds a record of stream k that has not ended. The ledger's output
       epoch waits for it to be low.
   * - ``not_stored[k]``
     - out
     - Pulse per committed record that is not stored
   * - ``match_done[k]``
     - out
     - Pulse that sets ``MATCH_DONE`` of stream k

Parameters are ``NUM_STREAMS``, ``MAX_WIDTH``, ``MAX_HEIGHT`` and ``MATCH_PTS``. The
record beats arrive as on the W channel: beat 0 carries x, y, flags and the frame number
(record layout of the interface specification), beats 1 to 8 carry components 8(b - 1)
to 8(b - 1) + 7, component j of a beat in bits 16j + 15 to 16j. A record's beats arrive in
order, not always in consecutive cycles, and records of different streams never
interleave. Every record whose beats arrived gets exactly one commit or one discard on its
stream, in the order of the records, after its beat 8. ``commit_idx[k]`` is the record's
ring index. A frame done follows the commit of the frame's last record by at least one
cycle. The records of one stream that are in flight, from their beat 0 to their commit or
discard, all belong to one epoch, because the output settings switch only when none of
the stream's records is in the writer. Records of an epoch whose settings bank has
``MATCH_EN`` clear are not captured, and their commits and discards are passed over.
