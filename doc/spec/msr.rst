Multi-scaled store (bs_msr)
===========================

Every stream has one ``bs_msr``. It samples the stream's integral image on the coarse
grids of the four detection scales, keeps the recent rows of each grid in a scaled
integral ring (SII ring) and derives a second ring of side-2 Haar responses from it.
The engines read both rings through ``bs_sri`` while the frame is still arriving, so
every read checks that its row is live before it touches a RAM.
The store also publishes, per scale, how far each ring has advanced, which is what
``bs_adm`` and ``bs_sched`` use to time their points.

Scale ``s`` (0 to 3) has cell size ``s0 = s + 2``. With ``OCTAVE2_EN`` = 0 only scales
0 and 1 are built; the watermarks of scales 2 and 3 are held at zero and their read
ports never answer.

Frame geometry
--------------

A frame starts with the start-of-frame token on ``int_i`` and takes its width W and
height H from ``cfg[tok.epoch[0]]`` in that cycle. Its frame tag is ``tok.frame``. The
store relies on the ingress limits of the front end (W even and at least 64, H at least
32). It does not use the ``rows`` and ``truncated`` fields of the end-of-frame token and
counts rows itself.

At scale ``s0`` the grid has ``C = ceil(W / s0)`` columns. Grid column ``u`` is sampled
at pixel column ``x(u) = s0*u + s0 - 1`` for ``u < C - 1``, and the last column at
``x(C-1) = W - 1``. Rows work the same way, ``y(v) = s0*v + s0 - 1`` and
``y(R-1) = H - 1`` with ``R = ceil(H / s0)``. The last column and row therefore cover a
partial block when W or H is not a multiple of ``s0``. A grid value is the full
integral ``I`` of the front end at the sampled pixel:

``S(u, v) = I(x(u), y(v))``, 28 bits (``SII_W``), modulo 2\ :sup:`28` like ``I``.

For example W = 100 at ``s0`` = 3 gives C = 34, columns 2, 5, ... 98 and column 33 at
pixel 99. The store finds ``C`` by multiplying ``W + s0 - 1`` with a constant
reciprocal, never by dividing.

A grid row is *complete* when the beat at column W-1 of its sampled line has been
stored. A frame is *whole* when its row R-1 is complete. Otherwise it was cut short
(short line or early start of frame), and only its first ``R'`` complete rows count,
where ``R'`` is the number of sampled lines that completed. Lines after the last
complete sampled line are not stored. We write ``Rf`` for the number of rows a frame ends
with: R for a whole frame, ``R'`` for a cut one.

Border rule
-----------

Pixels outside the frame are zero. The SII left of or above the frame is therefore
zero, and right of or below it equals the value at the last column or row. In grid
terms, for any integers ``u``, ``v``:

``S(u, v) = 0`` when ``u < 0`` or ``v < 0``, otherwise ``S(min(u, C-1), min(v, Rf-1))``.

When ``Rf`` = 0 every value of the frame is zero. The clamp column ``C`` and clamp row
``Rf`` are never written. A read past the last column or row is answered from column
``C-1`` or row ``Rf-1``.

A cut frame is different below its last row, because the image went on there but its
lines were not stored. The Haar responses still follow the rule, so the flushed row of a
cut frame (next section) takes the lines below its last complete sampled line as zero,
as at the end of a whole frame. Reads of rows below the frame are not answered from the
rule, though: every SII row and every Haar row from ``Rf`` on is reported lost (next
sections), and the engine drops the point with reason ``ROW_LOST``. Only points whose
window reaches past the last complete sampled line are affected. Lines received after
that line, in a partial block or a line cut short, are not used.

Haar responses
--------------

The Haar ring holds, at grid point ``(u, v)``, the side-2 responses on the scaled grid,
centred on the grid point. The box spans grid columns ``u-1`` to ``u+1`` and rows
``v-1`` to ``v+1`` of the SII (2 ``s0`` pixels each way):

``HX(u, v) = [S(u+1,v+1) - 2 S(u,v+1) + S(u-1,v+1)] - [S(u+1,v-1) - 2 S(u,v-1) + S(u-1,v-1)]``

``HY(u, v) = [S(u+1,v+1) - S(u-1,v+1)] - 2 [S(u+1,v) - S(u-1,v)] + [S(u+1,v-1) - S(u-1,v-1)]``

``HX`` is the right half minus the left half and ``HY`` the lower half minus the upper
half. ``S`` follows the border rule above. A half box covers at most ``2 s0 * s0``
pixels, at most 12,750 at ``s0`` = 5, so the low 16 bits of the modular sums are the
exact signed responses. A read returns ``HX`` in bits [15:0] and ``HY`` in bits [31:16].

Responses are stored for columns -1 to C-1 and rows -1 to ``Rf``-1. In a whole frame
everything outside that range reads zero. Note that the border rule itself makes ``HX``
and ``HY`` zero in column C and row R of a whole frame, so only the top and left margins
hold nonzero responses. Row ``Rf-1`` is the flushed row: it uses the clamp row as its
lower neighbour. In a whole frame it is written during the last line, and in a cut frame
by a replay of SII row ``Rf-1`` after the end of frame (see write side timing). Every
Haar row of a cut frame from ``Rf`` on is reported lost, like the SII rows from ``Rf`` on.
A cut frame with ``Rf`` = 0 stores nothing, and its row -1 is never completed.

For example, at ``s0`` = 2 and W = 64, column -1 of the Haar ring holds
``HX(-1, v) = S(0, v+1) - S(0, v-1)``, the sum of pixels 0 and 1 over the four lines
``2v`` to ``2v+3``.

Row sequence numbers
--------------------

Rows are numbered continuously per scale across frames, modulo 2\ :sup:`16`. Frame row
``v`` of frame tag ``f`` has sequence number ``fbase[f] + v``. The first frame after
reset has ``fbase`` = 2, and each frame's ``fbase`` is the previous one plus ``Rf + 2``.
Both rings use the same numbers:

.. list-table::
   :header-rows: 1

   * - Sequence number
     - SII ring
     - Haar ring
   * - ``fbase - 1``
     - gap row, never written
     - upper margin row -1
   * - ``fbase`` to ``fbase + Rf - 1``
     - grid rows 0 to Rf-1
     - Haar rows 0 to Rf-1
   * - ``fbase + Rf``
     - clamp row, never written
     - lower margin row, never written

The gap row of the next frame is ``fbase + Rf + 1``. A row that is never written
still passes through the ring, so it takes a slot and retires the row held there.

Rings
-----

Every ring has ``RING_ROWS`` slots (``SII_ROWS`` = 42, ``HAAR_ROWS`` = 50).
Consecutive sequence numbers take consecutive slots, so row ``q`` shares its slot with
rows ``q - RING_ROWS`` and ``q + RING_ROWS``. The store tracks slots by counting, never
by a modulo, and the slot numbers themselves are not visible outside. A row passes
through three events:

* *start*: the slot is retired. Its live flag is cleared, so that no read can reach
  the old row any more.
* *writes*: the row's values go into the slot, one column per write.
* *complete*: the slot's live flag is set and its tag takes the row's frame tag, and
  the row becomes readable.

A row is *live* from its completion to its slot's next start. The ring contains four
banks, one RAM per combination of slot parity and column parity, so the four
values of a 2x2 read always come from four different banks. Each bank holds
``RING_ROWS / 2`` slots of ``ceil(COLS / 2)`` words, where COLS is ``ceil(MAX_WIDTH /
s0)`` for the SII ring and one more for the Haar ring (column -1). At ``MAX_WIDTH`` =
1280 and ``s0`` = 2 that is 21 x 320 words of 28 bits and 25 x 321 words of 32 bits.

The store keeps no row number per slot. A row is found by its sequence number, and a
row among the last ``RING_ROWS`` started rows can only be in the slot its number maps
to. The frame tag is kept all the same, so that a request that names the wrong frame
(for example a frame whose rows ran past the sequence numbers of the next one) can never
reach the next frame's data. The ring checker keeps full tags (frame tag and frame row
of every completed row) and asserts on every bank read that the slot holds the row
requested.

Write side timing
-----------------

Cycle numbers below count from the cycle in which a beat or token is on ``int_i``.

SII ring. The beat at column 0 of the sampled line of row ``v`` starts the row at
cycle +2. Each sampled column is written at cycle +2 of its beat. The beat at column
W-1 completes the row at cycle +2, so the row can be read from cycle +3.

Haar ring. The Haar producer computes Haar row ``v-1`` while SII row ``v`` arrives,
from SII rows ``v-2`` and ``v-1``, which it keeps in its own buffer, and row ``v``. The
buffer has three lanes and row ``v`` is written to lane ``v mod 3``, so a line that is
cut short overwrites only the row that is no longer needed.
On the last line of the frame (y = H-1) it also computes the flushed row ``R-1`` from
rows ``R-2``, ``R-1`` and ``R-1`` again, and writes both rows side by side. The column-0
beat of the sampled line starts Haar row ``v-1`` at cycle +2 (and on the last line the
flushed row at cycle +3). The Haar value of column ``u-1`` is written at cycle +6 of the
beat of SII column ``u``, and column ``C-1`` one cycle after column ``C-2``. Haar row
``v-1`` completes at cycle +7 of the column W-1 beat, and the flushed row at cycle +8.

End of frame. From cycle +12 of the end-of-frame token, one row per cycle, every SII row
up to ``fbase + Rf + 1`` that is not complete is started if needed and completed without
a tag: the clamp and gap rows, and in a cut frame the row of the line that was cut. The
SII ring reaches ``fbase + Rf + 1`` at cycle +14, whether the frame was cut or not. The
Haar side takes the end of frame at cycle +3. In a whole frame ``closed[f]`` and
``last_seq[f] = fbase + Rf - 1`` are visible from cycle +12, and from there, again one row
per cycle, every Haar row up to the lower margin row ``fbase + Rf`` that is not complete
passes the same way, so the Haar ring reaches ``fbase + Rf`` at +13. The Haar side is busy
from the cycle it takes the end until two cycles after the closure. The next frame cannot
start an SII row before the SII end rows have passed, because its first sampled line
starts at least W' beats after its start of frame (W' being the new width, at least 64).

Replay. A cut frame with ``Rf`` >= 1 gets its flushed row from a replay of SII row
``Rf-1``, which the Haar producer reads back from its buffer together with row ``Rf-2``.
At cycle +4 of the end-of-frame token Haar row ``Rf-1`` is started, unless the line that
was cut had already started it. The replay feeds one column per cycle from cycle +5 to
``+C+4``, the row's values are written as in a last line, and it completes at cycle
``+C+10``. The closure and the Haar end rows then follow ``C + 3`` cycles later than in a
whole frame: ``closed`` and ``last_seq`` are visible from cycle ``+C+15``, the lower
margin row passes at ``+C+16``, and the Haar side is free again from ``+C+17``. Unless
the queue in front of the Haar side is full (see Full queue), a replay always runs to its
end, so a cut frame gets its flushed row and its closure.

Haar side queue. A narrow next frame can start its first sampled line long before the
replay ends. Its SII rows are still stored as its lines arrive, but its Haar events (row
starts, flushed row starts and samples) wait in a queue in front of the Haar producer
(``bs_msr_hold``) while the Haar side is busy, and so does its end of frame. They leave in
arrival order, one per cycle, from the cycle after the Haar side is free. An event that
finds the Haar side free and nothing queued passes in the same cycle, so a frame that
follows a whole frame (or a cut one after the replay is over) sees the timing above
unchanged. A next frame that ends while its events wait is closed after them, with its own
replay if it was cut. Its Haar rows start and complete late by the time its first event
waited, and catch up at one event per cycle, because its sampled lines bring at most one
event per s0 beats.

For example, take a cut frame as wide as ``MAX_WIDTH`` and a 64-pixel next frame at its
smallest line period, 64 cycles, whose start of frame comes in cycle +1. Its line ``y``
starts at cycle ``1 + 64 y``, and its first sampled line ``y = s0 - 1`` sends its first
event two cycles later.

.. list-table::
   :header-rows: 1

   * - ``MAX_WIDTH``, ``s0``
     - C
     - Flushed row complete
     - Closed
     - First event of the next frame
     - Rows held
     - Events held
     - Longest wait (cycles)
     - Queue depth
   * - 1280, 2
     - 640
     - +650
     - +655
     - +67
     - 5
     - 165
     - 591
     - 256
   * - 1280, 3
     - 427
     - +437
     - +442
     - +131
     - 2
     - 46
     - 314
     - 128
   * - 1280, 4
     - 320
     - +330
     - +335
     - +195
     - 1
     - 17
     - 143
     - 128
   * - 1280, 5
     - 256
     - +266
     - +271
     - +259
     - 1
     - 4
     - 15
     - 64
   * - 320, 2
     - 160
     - +170
     - +175
     - +67
     - 1
     - 33
     - 111
     - 128
   * - 320, 3 to 5
     - 107, 80, 64
     - +117, +90, +74
     - +122, +95, +79
     - +131, +195, +259
     - 0
     - 0
     - 0
     - 64

"Rows held" counts the sampled lines whose first event waits, and "events held" the
largest number waiting at one time. The figures are counted from the timing rules above.
The unit model of ``msr_cut_next`` applies the same rules and reports the longest wait of
the 320-pixel, s0 = 2 row as 111 cycles, and the test checks the store's rows against
that model. Over every even next-frame width from 64 to
``MAX_WIDTH`` at a line period equal to the width, the largest number waiting is 167 at
s0 = 2 and 1280 pixels (a 66-pixel frame), and at most 51, 22 and 4 at the other scales.
A next frame that is itself cut during the replay adds its own replay but not to that
largest number, because its end comes before its last events. The queue depth is

``2^ceil(log2((ceil(MAX_WIDTH / s0) + 24) / s0^2 + 48))``

entries, which leaves 48 entries above these figures.

A ring can hold up to three started rows that are not yet complete. This happens when
the last line follows the previous sampled line directly (a partial block of one line):
the Haar row of the previous line is still being written when the last line starts
both of its rows.

Full queue
----------

Four frame ends can wait in the queue. The queue is *full* in a cycle in which it holds
``DEPTH - 48`` events or more, or four ends wait. Within the ingress contract it never
is. An event is counted from the cycle after it arrives to the cycle before the Haar side
takes it, and an end from the cycle after it arrives to the cycle in which it is taken.
An event or end that passes in its own cycle is never counted. While the queue is full
no replay runs:

* a replay that is waiting to start or running in the first full cycle x stops there,
  and its frame is closed from cycle x + 11;
* a cut frame whose end is taken in a full cycle is not replayed, and it closes like a
  whole frame, from the ninth cycle after its end is taken.

The flushed row of such a frame then passes without a tag like the other end rows, so it
reads as lost. The fourth waiting end arrives at cycle +3 of its token, so the queue is
full from +4 and a replay in progress stops at +4 of that token.

An end that arrives while four ends wait (an end taken in that cycle still counts)
*displaces* the newest waiting end. It takes that end's place in the queue, and the frame
of the displaced end is closed at once: its ``closed`` and ``last_seq`` (``fbase + Rf -
1``) are visible from cycle +4 of the displacing token, and the read ports apply its
``Rf`` from the same cycle. The displaced frame is never replayed. If it was cut, its
flushed row and every row after it read as lost, and its earlier rows are still written
from its queued events and become live as they complete. Its flushed row and lower margin
row pass without a tag when the displacing end is taken, because that end's rows lie past
them, so the rings stay in step.

For example, take ``MAX_WIDTH`` = 1280 at s0 = 2. A full-width frame is cut, and during
its replay three frames of two beats end, then a 64-pixel frame at a 64-cycle line period
that is cut at its line 6 (``Rf`` = 3), then another two-beat frame, 2 cycles after it.
The 64-pixel frame's end is the fourth to wait, so the replay stops 4 cycles after its
token and the full-width frame loses its flushed row. The last end displaces the
64-pixel frame, which is closed from cycle +4 of the last token with ``last_seq = fbase +
2``. Its Haar rows 0 and 1 are written when its events leave the queue, and its row 2
reads as lost. A point of that frame whose window reaches row 2 becomes ready for the
scheduler once ``haar_newest`` reaches ``fbase + 2``, which happens when the last frame's
end rows pass, and is then dropped as ``ROW_LOST``.

A closure that comes after a later frame with the same frame tag has started leaves the
frame table as it is, because the tag then names the later frame. The store tells the
two apart by sequence number: the closing frame's lower margin row lies before the
``fbase`` that the tag holds. This happens when four frames start during one replay, as
in the example, where the full-width frame closes after the 64-pixel frame, which has
the same tag, has started and has been closed.

Refused frames
^^^^^^^^^^^^^^

A scale refuses a frame whose start of frame finds four frame ends of earlier frames
waiting. Here an end waits from the cycle after its end-of-frame token until the cycle
in which the Haar side takes it or it is displaced, and the count is taken in cycle +1 of
the start-of-frame token, so an end taken in that cycle still counts. The scale ignores
every beat of a refused frame. The frame therefore sends no Haar event, starts no row and
ends with ``Rf`` = 0 like a frame cut before its first sampled line. Its end waits and is
taken (or displaced) like any other, it closes with ``last_seq = fbase - 1``, the next
frame's ``fbase`` is its own plus 2, and every needed row of it reads as lost, so the
engine drops its points as ``ROW_LOST``. Each scale decides on its own, and a frame that
starts while fewer than four ends wait is stored as usual.

Because a stream's frames reach the scale in order, an end that arrives while four ends
wait always belongs to a refused frame. The displacing end has therefore no event
between it and the end it displaces, and the checker asserts both facts. Within the
ingress contract at most the previous frame's end waits at a start of frame, so no frame
is refused. In the example above the last two-beat frame is refused at s0 = 2, which
changes nothing because it has no sampled line. With a fifth frame that has a sampled
line instead, for example when the first waiting frame's events keep the Haar side from
taking its end, that frame is refused and its points are dropped as ``ROW_LOST``.

Deadline contract
-----------------

What ``bs_sched`` relies on is this: when the newest complete row of a ring is ``n``
and completed at cycle ``t_n``, the slot of every row ``r`` is retired no earlier than

``t_n + (r + RING_ROWS - n - 1 - FAST_ROWS) * s0 * Pmin``

where ``Pmin`` is the smaller ``line_period`` of the two configuration banks, and the
``FAST_ROWS`` term (3) may be left out when none of the rows ``n + 1`` to
``r + RING_ROWS`` is within the last three rows of a frame or its clamp, gap or margin
rows. The reason is that a row starts at the first beat of a sampled line that comes at
least ``s0`` line periods after the sampled line that completed row ``n``, and the
difference between a line's start and its completion (under W cycles plus the pipeline)
is covered by the ``- 1``. Exactly, Haar row ``m`` starts no earlier than
``t_n + (m - n - 1) * s0 * line_period + (k * line_period - W - 4)``, where ``k`` is the
number of lines of the block whose sampled line starts it (``s0``, or fewer in the
partial last block). Only a one-line last block with a line period equal to W leaves a
negative term, 4 cycles, which the scheduler's margin covers. Three rows can lose the
spacing at the end of a frame:

* the partial last block, whose sampled line can follow the previous one after a
  single line period;
* the flushed Haar row, which starts together with row ``R-2`` on the last line;
* the clamp and gap rows of the SII ring and the lower margin of the Haar ring, which
  pass within a few cycles at the end of frame.

For example, at ``s0`` = 2, H = 800 and a 5,300-cycle line period, Haar rows 398 and
399 are both written during line 799, so the slot of row 349 is retired at the start of
line 799. A point whose top row is 349 sees newest row 397 until the end of line 799,
and the formula gives ``(349 + 50 - 397 - 1 - 3)`` = -2 row periods, so the point can no
longer be dispatched at that time, although one full row period seems to remain. At
``s0`` = 3 and H = 800 the last block holds two lines (798 and 799), so its row comes
one line period after the previous one instead of three. Both cases fall under
``FAST_ROWS``.

A frame that is cut short ends without notice. Its flushed and margin rows start within
``C + 17`` cycles of the cut, and the next frame's rows start with its own lines, so rows
can start up to about two row periods earlier than the contract above allows for a frame
that was still open. For a cut frame the contract holds with ``Rf`` in place of R, that
is with the ``FAST_ROWS`` term wherever one of rows ``n + 1`` to ``r + RING_ROWS`` is
within its last three rows ``Rf-3`` to ``Rf-1`` or past them. The scheduler cannot know
``Rf`` before the frame is closed, so a point dispatched before then without the
``FAST_ROWS`` term can lose a row to the cut, and the engine drops it as ``ROW_LOST``.
This can only happen to a point that was dispatched less than ``FAST_ROWS`` row periods
ahead of its deadline. The store does not hold the rows back, because the next frame's
first SII rows must be written when its lines arrive, and a cut frame is outside the
ingress contract.

A narrow frame after a cut adds to this. Its Haar rows that waited in the Haar side queue
start one after another as the queue drains, up to five rows within about 220 cycles at
s0 = 2 and ``MAX_WIDTH`` = 1280 (the table under write side timing), where the contract
allows one row per ``s0 * Pmin``. They retire the slots of the cut frame's rows. The
``FAST_ROWS`` term covers three of them, so a point of the cut frame that is dispatched
less than one row period per held row ahead of its deadline can lose a row to them and is
dropped as ``ROW_LOST``. The SII rows of the next frame keep their spacing.

For example (the geometry of ``msr_cut_deadline``), at ``s0`` = 2, W = 64 and a
200-cycle line period, an early start of frame at line 151 cuts the frame to ``Rf`` =
75. Haar row 73 completed at the end of line 149, and the end rows pass rows 74 and 75
about 50 cycles after the cut. A point with top row 25 that went out 1,576 cycles before
its open-frame deadline, when row 70 was the newest, finds row 25 retired when row 75
starts. With ``Rf`` known, rows 72 to 74 bring in the ``FAST_ROWS`` term and the point
would not have been dispatched.

The SII ring never binds. A point's orientation rows start at ``floor(v) - 7``, so its
first SII slot is taken back when SII row ``floor(v) + 35`` starts. Its Haar window
starts at ``floor(v) - 17`` or ``floor(v) - 16``, so its first Haar slot is taken back by
Haar row ``floor(v) + 33`` or ``+ 34``, which starts with the sampled line of SII row
``floor(v) + 34`` or ``+ 35``, never later.

Input that breaks the line period contract can retire rows earlier than this. The tags
make it safe: the read reports the lost row.

Watermarks
----------

``wm`` is registered and changes in the cycle after the event.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Signal
     - Value per scale
   * - ``sii_any``, ``haar_any``
     - Set once the ring has completed a row since reset
   * - ``sii_newest``, ``haar_newest``
     - Sequence number of the newest complete row, including rows completed without a
       tag at the end of a frame
   * - ``sii_oldest``, ``haar_oldest``
     - The oldest row whose slot has not been retired since: ``top - RING_ROWS + 1``,
       where ``top`` is the newest started row, or the first row after reset while fewer
       than ``RING_ROWS`` rows have started
   * - ``haar_age``
     - Cycles since the newest Haar row completed, saturating at 2\ :sup:`19` - 1. It is
       0 in the cycle after a completion.
   * - ``fbase_valid[f]``, ``fbase[f]``
     - Set at the start-of-frame token of frame tag ``f`` (visible two cycles later) and
       kept until reset
   * - ``closed[f]``, ``last_seq[f]``
     - Set at end of frame as above, or at once for a displaced end, cleared by the next
       start of frame of tag ``f``

Read ports
----------

Each scale has one SII port and one Haar port (``bs_srd_if``). A request gives the frame
tag and the top-left grid point ``(row, col)`` of a 2x2 block. Exactly
``STORE_RD_LAT`` = 4 cycles later the response holds ``rsp_data[i][j]``, the value at
``(row + i, col + j)``, and ``rsp_row_ok[i]`` for row ``row + i``. A request can be
given every cycle.

For each of the two rows the store decides, from the frame tag's geometry at the time of
the request:

* the row is *outside* when the border rule gives constant values for it. SII rows
  above the frame are outside, and so are Haar rows above -1 and, in a whole frame,
  Haar rows below the last stored row. Rows below an open frame are not outside,
  because the frame's end is not yet known.
* otherwise the row maps to a stored row (for SII rows below a whole frame, row
  ``Rf-1``).
  It is *needed* when at least one of the two columns is not constant, that is inside
  -1 .. C-1 for the Haar ring or at least 0 for the SII ring.
* a needed row of a cut frame past its last stored row is *lost*.
* any other needed row is *live* when its sequence number is one of the last
  ``RING_ROWS`` started rows, its slot's live flag is set and the slot's tag equals
  the requested frame tag. This is decided in the
  cycle after the request, against the rows started up to the request's own cycle.

``rsp_row_ok[i]`` is 0 exactly when row ``i`` is needed and not live. A value is zero
when its row or column is constant by the border rule, or when its row is needed and not
live. Every other value is read from its bank. Only needed and live rows enable a RAM,
so a request whose values are all constant enables none. A request for a frame tag
whose ``fbase_valid`` is clear answers ``rsp_row_ok`` = 0 and zero data and enables no
RAM.

A write and a read of the same bank address in one cycle cannot happen for a live row,
because a slot is retired at least one cycle before its first write.

Parameters and memories
-----------------------

.. list-table::
   :header-rows: 1

   * - Memory, per scale
     - Words
     - Width
   * - SII bank (4)
     - 21 * ceil(ceil(MAX_WIDTH / s0) / 2)
     - 28
   * - Haar bank (4)
     - 25 * ceil((ceil(MAX_WIDTH / s0) + 1) / 2)
     - 32
   * - Haar producer buffer
     - max(ceil(MAX_WIDTH / s0), 86)
     - 48 (low 16 bits of SII rows v, v-1 and v-2, one lane each)
   * - Haar side queue
     - ``2^ceil(log2((ceil(MAX_WIDTH / s0) + 24) / s0^2 + 48))``
     - 37 + ``ceil(log2(ceil(MAX_WIDTH / s0) + 2))`` (one event)

At ``MAX_WIDTH`` = 1280 the queues of the four scales hold 256, 128, 128 and 64 events of
47, 46, 46 and 46 bits, 26,752 bits per stream, and at 320 pixels 128, 64, 64 and 64
events of 45 and 44 bits, 14,208 bits. They sit behind ``bs_ram_1r1w_small`` with one
cycle of read latency.

The banks sit behind ``bs_ram_1r1w_pack``, which puts two words in one 64-bit macro
word and writes one of them under the macro's write mask, so a bank of 28- or 32-bit
words takes half the macros it would take one word to a macro word. The Haar producer
buffer sits behind ``bs_ram_1r1w_mask``, which writes one lane under the mask. Its depth
is at least 86 words, so that the wrapper builds it from a macro even at 320 pixels,
because a read port on flops is a full multiplexer.

Reset
-----

Reset clears every live flag and the frame table, and closes the open frame without a token.
The store ignores beats until the next start of frame. After reset ``sii_newest`` is 1
and ``sii_oldest`` 2, ``haar_newest`` is 0 and ``haar_oldest`` 1, the ``any`` flags and
every ``fbase_valid`` and ``closed`` bit are clear, ``fbase`` and ``last_seq`` are zero,
and ``haar_age`` is saturated. Because
``rsp_valid`` is a delayed copy of ``req_valid`` behind reset-cleared registers, no
response leaves in the first cycles after reset unless a request came in.
