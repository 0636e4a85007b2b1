Admission (bs_adm)
==================

Each stream has its own ``bs_adm``. It takes the stream's candidates and frame tokens
from ``bs_nms`` in order, decides for each candidate whether it is admitted, and keeps the
admitted points in four queues, one per scale. The queue heads go to ``bs_sched``. At the
end of every frame it updates the detection threshold that ``bs_nms`` uses for the next
frame.

A scale's candidates arrive in raster order, so the order of one queue is also the
order in which the points' store rows retire. ``bs_sched`` therefore only ever looks at
the four heads.

Frame context
-------------

A start-of-frame token opens a frame context: the frame tag, the epoch, the frame number
and the configuration bank ``cfg[epoch[0]]``. The context stays in force until the next
start-of-frame token, so candidates of a frame are always judged by the settings of
their own epoch even when ingress has already moved on. Candidates that arrive before the
first start-of-frame token after reset are ignored. They raise no event and are not
counted.

When a token that starts a new epoch enters the pipeline, the unit derives the grid
bounds, the cell cap and the scaled row counts of the epoch's bank (next section). For the
``ADM_DERIVE_CYCLES`` = 10 cycles after that, nothing else enters the pipeline, and
candidates and tokens that arrive meanwhile wait in the holding queue (section Holding
queue). A bank is only written when its epoch begins, so a frame that continues its epoch
keeps the grid already derived, and its candidates may follow the token in the next cycle.

A frame's epoch starts a new epoch when it differs from the epoch of the previous
start-of-frame token, or when it is the first frame after reset.

An epoch-only start token (``epoch_only`` = 1, sent for a disabled frame that took an arm)
opens no frame. It only sets the context's epoch, so that the next frame is compared with
it, and passes to the ledger as ``sof``. It derives no grid, leaves the counts and the
threshold as they are and raises no event, so ``THRESHOLD`` does not change.

Grid and caps
-------------

Let ``gx`` and ``gy`` be ``grid_x`` and ``grid_y`` of the frame's bank, with 0 read as 1
and values above 16 read as 16. The image is split into ``gx`` columns and ``gy`` rows of
cells. The column bounds are

``bx[i] = floor(i * width / gx)`` for ``i = 1 .. gx - 1``

and the row bounds ``by[j]`` likewise with ``height`` and ``gy``. A candidate with
integer pixel position ``xi = x >> 4``, ``yi = y >> 4`` lies in cell column ``cx``, the
number of bounds ``bx[i] <= xi``, and in cell row ``cy``, the number of bounds
``by[j] <= yi``. For example ``width`` = 100 and ``gx`` = 3 give bounds 33 and 66, so
pixel columns 0 to 32 are cell column 0, 33 to 65 column 1 and 66 and above column 2.

The cell cap is ``ceil(max_pts / (gx * gy))`` and the frame cap is ``max_pts``.

No divide operator is used. A quotient ``floor(a / n)`` by a grid size ``n`` is found as
``(a * r[n]) >> 21`` with the constant ``r[n] = ceil(2^21 / n)``, which is exact for every
``a`` below 2\ :sup:`17`. The bounds are ``(i * P) >> 21`` with ``P = width * r[gx]``
(likewise for rows), accumulated for odd and even ``i`` side by side, so two bounds of
each axis are ready per cycle. The cell cap is found as
``ceil(ceil(max_pts / gx) / gy)``, which equals ``ceil(max_pts / (gx * gy))`` for positive
integers, each ceiling being ``floor((a + n - 1) / n)``. The four products share one
multiplier. Counted from the cycle after the start token enters stage 1, the last row
bound is written in cycle 10, and the cell cap and row counts take their new values when
the token reaches the decision stage or later, because the candidates of the previous
frame still ahead of it are decided with the old ones.

Holding queue
-------------

Candidates and tokens reach ``bs_adm`` on ``cand`` at most one per cycle, and the
interface has no backpressure. They enter stage 1 of the pipeline through a holding queue
of ``ADM_HOLD_DEPTH`` = 10 entries. While the queue is empty and the pipeline is free, an
arrival enters stage 1 in the cycle it is on ``cand``, so in normal operation the queue
adds no latency. In the ``ADM_DERIVE_CYCLES`` cycles after a new epoch's start token has
entered stage 1, arrivals are written to the queue in order. After that the queue sends its
head into stage 1 every cycle, with new arrivals joining its tail, until it is empty.

A held candidate is handled exactly as if it had arrived on ``cand`` in the cycle it leaves
the queue. Its cell, the counts it is judged by, the queue occupancy and every latency
given below count from that cycle. For example, a new epoch's start token arrives in
cycle 0 with the queue empty and enters stage 1. Candidates then arrive back to back. The
ones of cycles 1 to 10 are held, the candidate of cycle 1 enters stage 1 in cycle 11 and
is decided in cycle 16, and each later candidate of the burst enters 10 cycles after it
arrived, until the input has a free cycle.

The queue only grows while the pipeline is stalled, by at most one entry a cycle, so one
stall fills at most ``ADM_DERIVE_CYCLES`` entries. Afterwards it sends one entry every
cycle and receives at most one, so it never grows again. The sum of its entries and the
stall cycles left falls by one in every cycle without an arrival. Every new-epoch start
token except the first after reset comes after the end token of the previous frame, and
``bs_nms`` sends nothing in the 24 cycles after an end token (detection front end,
section Order and timing). Because 24 is at least ``ADM_DERIVE_CYCLES``, those cycles
leave the queue empty and the pipeline free before the next new-epoch start token
arrives. That token then enters stage 1 at once, so no stall starts with entries already
waiting and ``ADM_HOLD_DEPTH`` = ``ADM_DERIVE_CYCLES`` entries are enough. A checker
asserts that nothing arrives while the queue is full and stalled, that nothing enters
stage 1 during a stall and that a candidate and a token never arrive in the same cycle.

An end token that waits in the queue delays the threshold update by its wait. This is
up to ``ADM_DERIVE_CYCLES`` cycles when a frame that starts a new epoch brings its end
token within that many cycles of its start token, which takes a backlog in the
suppression queue. ``bs_nms`` sends nothing until the update is made, so the wait
delays the next frame but never changes its threshold (section Threshold loop).

Admission decision
------------------

Each candidate is tested in this order, and the first test that fails names the
rejection:

.. list-table::
   :header-rows: 1

   * - Test
     - Rejection
     - Event
   * - admitted points of its cell in this frame < cell cap
     - cell cap
     - ``rej_cell``
   * - admitted points of this frame < ``max_pts``
     - frame cap
     - ``rej_frame``
   * - entries of its scale's queue < ``QUEUE_DEPTH``
     - queue full
     - ``rej_queue``

The decision is made 5 cycles after the candidate enters stage 1, with the counts and
queue occupancy left by every earlier decision and every pop before that cycle, and its
events are visible 6 cycles after it entered. A candidate that passes all three is admitted, and the cell count, the frame count and
the queue occupancy each go up by one. Only admitted points count towards the caps. The
queue occupancy counts every entry from its admission until ``bs_sched`` pops it, head
included. Every candidate pulses ``evt.candidate`` and exactly one of ``evt.admitted``,
``evt.rej_cell``, ``evt.rej_frame`` and ``evt.rej_queue``, in the same cycle. The cell
and frame counts restart at zero with each start-of-frame token, and this holds for
candidates on the cycles right before and after the token.

Cell counts
-----------

The 256 cell counts are kept in a ``bs_ram_1r1w`` of 256 x 17 bits, indexed by
``cy * 16 + cx``. A candidate reads its cell's count two stages ahead of the decision,
and the decision writes the new count back. The three decisions that land between a
read and its use are forwarded from the decision register and a two-entry write
history. Instead of clearing the RAM at a start of frame we keep one flag per cell,
set when the cell is written and cleared together at the start-of-frame token, and a
count whose flag is clear reads as zero. A candidate whose read came before a
start-of-frame token that passed the decision stage ahead of it ignores the value read,
and the write history is emptied by the token, so no count of the old frame reaches a
candidate of the new one.

Window rows
-----------

For an admitted point at scale ``s`` (cell size ``s0 = s + 2``) let ``v`` be
``bs_to_scaled(y, s)``, a signed value in units of 1/256 scaled row, and ``fv = v >>> 8``
its floor. The frame has ``nrows = ceil(height / s0)`` scaled rows of the frame's
configured height, found as ``height >> 1`` rounded up for ``s0`` = 2,
``(height + 2) * 21846 >> 16`` for 3, ``height >> 2`` rounded up for 4 and
``(height + 4) * 13108 >> 16`` for 5. These are exact for every 12-bit height.

.. list-table::
   :header-rows: 1

   * - Row
     - Frame-relative value
     - Clamped to
   * - ``ori_top``
     - ``fv - 7``
     - 0 .. ``nrows``
   * - ``ori_bot``
     - ``fv + 8``
     - 0 .. ``nrows``
   * - ``desc_top``
     - ``(v - 4164) >>> 8``
     - -1 .. ``nrows``
   * - ``desc_bot``
     - ``((v + 4164) >>> 8) + 1``
     - -1 .. ``nrows``

The value 4164 is ``DESC_RADIUS_Q``. Rows above the frame read zero (SII) or the upper
margin row -1 (Haar), and rows below it the clamp row or the lower margin row, which is
index ``nrows`` in both rings, so no window waits for a row that will never be written.
Each row is turned into a sequence number by adding ``wm.fbase[s][frame]`` modulo
2\ :sup:`16` as the entry moves into the head register. For example ``y`` = 100.0 at
``s`` = 0 gives ``v`` = 12608 (49.25 rows), ``fv`` = 49, orientation rows 42 to 57 and
descriptor rows 32 to 66.

Queues
------

The four queues share one ``bs_ram_1r1w`` of ``4 * QUEUE_DEPTH`` entries (read latency
2). Scale ``s`` owns entries ``s * QUEUE_DEPTH`` onwards as a circular buffer. An entry
holds the frame tag, epoch, frame number, x, y, sigma, response, Laplacian sign and the
four frame-relative rows.

Each queue has a head register that ``bs_sched`` sees as ``q.head[s]`` with
``q.head_valid[s]``. One RAM read is issued per cycle, round robin among the scales whose
head register is empty (or popped in that cycle) and whose RAM part holds an entry. The
read data is registered, the frame base is added in the next stage, and the result is
written to the head register. A head therefore appears 4 cycles after it is written to
an empty queue or after the previous head is popped, and at most
``ADM_HEAD_REFILL_MAX`` = 7 cycles after a pop when all four scales refill together.
Several heads of one stream may be popped in the same cycle.

``q.head[s].stream`` is the stream index and ``q.head[s].scale`` is ``s``.

Threshold loop
--------------

The unit keeps the current threshold ``th``, reset to 0, shown on ``threshold`` and on
``th.threshold``. At a start-of-frame token that starts a new epoch, ``th`` becomes the
bank's ``th_init`` and ``th.frame`` becomes the token's frame tag. At an end-of-frame token
of frame ``f`` with ``A`` points admitted in that frame the next threshold is

``d = A - min_pts`` (17-bit signed)

``t = d >>> th_gain`` (arithmetic shift, so -1 stays -1)

``u = th + t`` (34-bit signed, no overflow)

``th_next = min(max(u, th_min), th_max)``

with ``min_pts``, ``th_min``, ``th_max`` and ``th_gain`` from the bank of the frame
that ended. If ``th_min`` exceeds ``th_max``, ``th_max`` wins. ``th`` and
``th.threshold`` take ``th_next`` and ``th.frame`` becomes ``f + 1`` (modulo 4) 7 cycles
after the token enters stage 1. A start-of-frame token that starts a new epoch shows
``th_init`` 6 cycles after it enters stage 1, and wins over an update in the same cycle. Because the threshold is the integrator state itself and is clamped
every frame, the loop cannot wind up beyond its limits.

Every candidate of a frame is compared with the threshold that the loop gives that
frame: ``th_init`` of its bank if the frame starts a new epoch, and otherwise ``th_next``
of the frame before it. ``bs_nms`` makes the comparison, so the two units keep in step
through ``th.frame``. After it sends the end token of frame f, ``bs_nms`` sends nothing
of any stream until ``th.frame`` of that stream reads f + 1. Nothing of the stream
follows the token in that time, so only the update of frame f can move ``th.frame``
there. For example, with ``min_pts`` = 200, ``th_gain`` = 0 and 14 points admitted in
a frame at threshold 5000, the next frame is compared with 4814 however long the end
token waited in the holding queue.

``bs_nms`` sees a start-of-frame token before ``bs_adm`` does. For the first frame of a
new epoch it must use ``th_init`` of that epoch's bank itself, because ``bs_adm`` can
only publish that value when the token reaches it.

Ledger events
-------------

``bs_adm`` tells ``bs_sched`` about each frame's points on ``bs_q_if``. All three pulses
are in token order, so every ``admit`` of a frame comes before its ``eof``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Pulse
   * - ``admit``, ``admit_frame``, ``admit_epoch``
     - A candidate was admitted, in the cycle of ``evt.admitted``
   * - ``sof``, ``sof_frame``, ``sof_epoch``
     - A start-of-frame token, epoch-only or not, passed the admission stage
   * - ``eof``, ``eof_frame``
     - An end-of-frame token passed the admission stage

Reset
-----

Reset empties the holding queue and the scale queues, closes the frame context, clears every count and sets the
threshold to 0. No head is valid and no event is raised while ``rst_n`` is low.
