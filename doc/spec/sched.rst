Dispatch (bs_sched)
===================

``bs_sched`` hands queued points to the engines. Every cycle it looks at the four queue
heads of every stream, drops the heads that can no longer finish before their store rows
retire, and gives one eligible head to a free engine, choosing the stream by weighted
virtual time and the head within the stream by earliest deadline. It also owns the
claim table, the record slots of every engine, the ring space of every stream and the
ledger that decides when a frame is done and when a stream's output may move to a new
configuration epoch.

A point dispatched to an engine is never stalled afterwards, so everything that could
make it late is checked before dispatch.

Constants
---------

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``SCHED_EVAL_LAT``
     - 8
     - Cycles a head must be valid and unpopped before its flags are used
   * - ``SCHED_MARGIN``
     - 16
     - Cycles added to the service time for the path from the watermarks to dispatch
   * - ``T_ORI``
     - 1576
     - Worst-case time to the last read of an oriented point:
       ``ENG_ORI_CYCLES_MAX + 2 * ENG_DESC_CYCLES_MAX + SCHED_MARGIN``
   * - ``T_UPRIGHT``
     - 1256
     - The same for an upright point: ``2 * ENG_DESC_CYCLES_MAX + SCHED_MARGIN``
   * - ``CREDIT_POINTS``
     - 8
     - Points a stream may bank, each at its own weight
   * - ``MIN_FRAME_LINES``
     - 32
     - Shortest frame the deadline count covers
   * - ``LATER_ENDS``
     - 6
     - Later frame ends the deadline count looks for
   * - ``VT_W``
     - 24
     - Width of the virtual times, compared modulo 2\ :sup:`24`

``ENG_ORI_CYCLES_MAX`` (320) and ``ENG_DESC_CYCLES_MAX`` (620) are the engine's own
bounds, kept in ``bs_pkg``: dispatch to the orientation result, and descriptor start to
the return of its last Haar read. ``T_ORI`` and ``T_UPRIGHT`` in ``bs_sched_pkg`` follow
them, so an engine whose latency grows only needs those two raised. The bound checker
measures every point from dispatch to ``haar_done`` against ``T_ORI - SCHED_MARGIN`` (or
``T_UPRIGHT - SCHED_MARGIN``) in every simulation (``a_service_time``), so an engine that
outgrows its bound fails there before any point is lost. A build in which the descriptor's
own timing exceeds ``ENG_DESC_CYCLES_MAX`` (see the descriptor specification, Timing), or
``ORI_LAT`` exceeds ``ENG_ORI_CYCLES_MAX``, stops at elaboration of that unit.

Sequence numbers are compared modulo 2\ :sup:`16`: ``a >= b`` means that ``a - b``,
read as a 16-bit signed number, is not negative.

Head flags
----------

A head of stream ``k`` and scale ``s`` with frame tag ``f`` and epoch ``p`` is upright when
``ORIENT_EN`` is 0 or ``cfg[k][p[0]].upright`` is set. Its flags are computed in a
eight-stage pipeline from the head, the stream's watermarks ``wm[k]`` and the
configuration, and are used only once the head has been valid and unpopped for
``SCHED_EVAL_LAT`` cycles: a head first shown in cycle t can take part in a decision from
cycle t + 8.

**Ready.** The Haar window is ready when ``haar_any[s]`` is set and
``haar_newest[s] >= desc_bot``, or when ``closed[s][f]`` is set and
``haar_newest[s] >= last_seq[s][f]``. The SII window is ready by the same rule with
``sii_any``, ``sii_newest`` and ``ori_bot``. An upright head needs only the Haar window,
an oriented head needs both.

**Deadline.** The Haar ring's slot for the point's top row ``r = desc_top`` is retired
no earlier than the start of writing row ``r + HAAR_ROWS``. The SII ring advances with the
Haar ring, one row ahead, so its slot for row ``x`` is retired together with Haar row
``x - 9`` (``HAAR_ROWS - SII_ROWS + 1``). Inside a frame the orientation window starts at
least 9 rows below the descriptor window, so the Haar ring binds. Near the top of a frame
it does not: a point in the first scaled rows has its orientation window clamped to row 0
and its descriptor window to row -1, and its SII row 0 is retired 8 rows before its Haar
row -1. The binding row is therefore ``R = min(desc_top + HAAR_ROWS - 1, ori_top +
SII_ROWS - 2)`` for an oriented head and ``R = desc_top + HAAR_ROWS - 1`` for an upright
one, compared as sequence numbers. With the newest complete Haar row
``N = haar_newest[s]``, at least ``R - N`` rows must still complete before the binding
slot is retired. Rows
complete at least ``P = s0 * min(line_period of bank 0, line_period of bank 1)``
cycles apart, except for ``FAST_ROWS`` = 3 rows at a frame boundary (the short last
row, the flush row and the row passed at the end of the frame), and the newest one
completed ``haar_age[s]`` cycles ago. The first row of the next frame then follows the
passed row by at least ``P``, which needs the one line of vertical blanking that the
ingress contract asks for, because the passed row completes about 12 cycles after the
frame's last pixel. The time left is therefore at least

``T = rows * P - age``

with ``rows = R - N - F``, where ``F`` counts the fast rows that may still fall before
row ``R + 1`` starts. Let ``E`` be the last row of the point's frame: ``last_seq[s][f]`` if
the frame is closed, else ``fbase[s][f] + nrows - 1`` with ``nrows = ceil(height / s0)`` of
the point's epoch, computed as in the admission section. The frame's fast rows are
``E - 1``, ``E`` and ``E + 1`` (the lower margin row). Let ``D = R - E + FAST_ROWS - 1``,
``a = E + 1 - N`` (own fast rows not yet complete) and ``c = D + 1`` (own fast rows not past
``R + 1``), both limited to 0 .. 3. The own frame adds ``max(0, a + c - 3)`` to ``F``, the
fast rows that are both ahead and in reach. Let ``L`` be the shortest frame in sequence
numbers, ``min(nrows of bank 0, nrows of bank 1) + 2``. Each later frame adds
``FAST_ROWS`` to ``F`` for each ``m`` = 1 to ``LATER_ENDS`` with ``D >= m * L``, because its
end lies at least ``m * L`` rows further on. ``rows`` is limited to 0 .. 255 before the
product, which can only shorten ``T``. When ``haar_any[s]`` is clear the head is taken to
have time enough, and ``T`` is shown as all ones.

``age`` is ``min(haar_age[s], P)``, except while the next row ``N + 1`` is one of the own
fast rows counted in ``F`` (``a`` from 1 to 3 before the limit, and ``a + c > 3``), when it is
0. The completion of such a row takes one from both ``R - N`` and ``F``, so ``rows`` stays
as it is, and the full periods that follow count from that completion (the store's
deadline contract taken at that row). Until it comes the head therefore keeps
``rows * P``. Taking the age off there would let ``T`` rise by up to one row period when
the row completes, and a head within one row period of its service time would be dropped
just before the last rows of its frame, although it still had time.

A bank whose ``enable`` is clear while the other bank's is set has never carried this
stream's frames since its last arm (after reset both banks are zero), so it takes the
other bank's ``line_period`` and ``height`` here. Without that, the first arm after reset
would leave bank 0 at zero and every point would be dropped.

The head is dead when ``T < T_ORI`` (oriented) or ``T < T_UPRIGHT`` (upright). A dead head
is dropped at once, which is right because ``T`` does not grow while the head waits under
one configuration. A row's completion either takes one row period off ``T`` and gives back
at most the age that was taken off, or, for a counted fast row, changes neither ``rows``
nor the age taken off. Holding the SII row to ``T_ORI`` as well is more than the
orientation needs, which reads its top rows first, and it drops a point near the frame's
top less than one row period earlier than a separate SII bound would. The unit test
``sched_frame_top`` runs such points on one engine at its latency bounds.

For example at ``s0`` = 2 with a line period of 1280 cycles (``P`` = 2560), a head with
``desc_top`` = 100 and newest row 140 has ``R`` = 149 and 9 rows left. Half a row period
after row 140 completed, ``T`` = 9 * 2560 - 1280 = 21760 cycles, well above ``T_ORI``.

At a frame end, take ``s0`` = 2, H = 800, a line period of 5,300 cycles (``P`` = 10,600)
and an upright head with ``R = last_seq + 4``. With ``N = last_seq - 2`` all three fast
rows are ahead and ``rows`` = 6 - 3 = 3. The short last row, the flushed row and the lower
margin row (13 cycles after the end of frame) leave ``rows`` at 3, and it falls only with
the rows of the next frame, whose row 2 retires the head's top slot about 46,000 cycles
later. The unit test ``sched_frame_end`` holds such a head through the frame end.

In the same frame, an upright head with ``R = last_seq + 2`` has ``rows`` = 4 - 3 = 1 at
``N = last_seq - 2``, and the next row is a counted fast row, so ``T`` = 10,600 until row
``last_seq - 1`` completes about one row period later. ``T`` stays at 10,600 through the
three fast rows and falls only from the completion of the lower margin row. The head is
dead 9,344 cycles (``P - T_UPRIGHT``) after that, where taking the age off would have
killed it 9,344 cycles into the wait for row ``last_seq - 1``. The unit test
``sched_frame_end_age`` runs this case and checks that ``T`` never rises.

The count of later ends assumes that no frame of the stream is shorter than ``L``. It looks
for ``LATER_ENDS`` = 6 later frame ends, which is every end that fits within ``HAAR_ROWS +
FAST_ROWS`` rows for frames of at least ``MIN_FRAME_LINES`` = 32 lines, the front end's
own limit (9 sequence numbers at ``s0`` = 5). Later ends are counted even when they have
passed, so ``T`` can be short by ``FAST_ROWS`` rows per later frame, which only drops a
head earlier.

**Stale.** Once a start-of-frame token with frame tag ``n`` has reached ``bs_adm``
(``q.sof``), a head with ``(n - f) mod 4 >= 2`` is stale.

**Epoch.** A head may be dispatched only when ``p`` equals ``out_epoch[k]``.

Stale and epoch are registered, one cycle behind the ledger, and the flags are used only
from flops, so no path runs from the head ports to ``pop``.

Drops
-----

Every cycle, each stream decides to drop at most one head whose flags are valid and that
is stale or dead, taking the lowest such scale. In the next cycle the head is popped and
``resolve[k]`` pulses with its frame tag, epoch and reason:

.. list-table::
   :header-rows: 1

   * - Condition
     - Reason
   * - stale
     - ``STALE``
   * - dead, and the stream has no ring space
     - ``RING_FULL``
   * - dead, and the stream has ring space
     - ``DEADLINE``

A head chosen for dispatch in the same cycle is dispatched, not dropped. Because drops
happen in every cycle, halted or not, a dead head never blocks the heads behind it.

Dispatch
--------

An engine must keep ``ready`` high, once it has raised it, until it is dispatched to,
because the dispatch pulse leaves one cycle after the decision that saw ``ready``. An
engine ``e`` is open when ``disp[e].ready`` is high, fewer than two points are in
flight on it, one of its four record slots is free, it was not dispatched to in the
previous cycle and ``halt`` is low. A point is in flight on an engine from its dispatch
until its ``haar_done``.

A head of stream ``k`` is eligible for engine ``e`` when its flags are valid, it is
ready, not dead, not stale, of epoch ``out_epoch[k]``, and

- ``(k, s)`` is unclaimed or claimed by ``e``,
- the stream has ring space: ``ring_records - ring_fill[k] - inflight[k] > 0``, with
  ``ring_records`` from ``cfg[k][out_epoch[k][0]]`` and ``inflight[k]`` the points of
  stream ``k`` dispatched and not yet resolved.

The decision takes two stages. A pointer steps through the engines, one per cycle. In
the first stage, for the engine under the pointer, each stream picks among its eligible
heads the one with the smallest ``T`` (lowest scale on a tie). In the second stage, if
that engine is still open, the stream chosen by the fair-share rule below wins. The
point is sent to the engine with ``disp[e].valid`` in the next cycle, together with the
lowest free record slot and the upright flag, and the head is popped in that same cycle.
No decision is made in the two cycles after a dispatch. After reset the pointer is at
engine 0. The second stage reads ``ready`` and ``halt`` in its own cycle, and the engine
must be open in both stages. A ``haar_done``, a slot release or an abort counts for the
claims, the points in flight and the free slots from the cycle after it.

``q.pop`` leaves from a flop. The queue therefore sees the pop one cycle after the
decision, in the cycle of the dispatch or the drop, and the head's flags are cleared
from the decision on so that it is not chosen twice.

Claims and slots
----------------

A dispatch of ``(k, s)`` to engine ``e`` sets the claim of ``(k, s)`` to ``e`` and adds one
to its count. ``disp[e].haar_done`` for ``(haar_stream, haar_scale)`` subtracts one, and
the claim is released when the count reaches 0. The claim table drives ``claim`` to
``bs_sri``, and a new claim shows there in the same cycle as the dispatch pulse. Since an engine holds at most two points, it holds at most two claims.

Each engine has four record slots. The lowest free slot is reserved at dispatch. A slot
is freed by ``credit.release_valid[e]`` with ``release_slot[e]`` or by
``disp[e].abort_valid`` with ``abort_slot``, and both may come in one cycle.

Ring space counts points in flight as if they were already in the ring. ``bs_wr`` must
raise ``ring_fill[k]`` no later than the cycle in which ``wr_resolve`` reports the
record as emitted, or one point too many may be dispatched.

Fair share
----------

Each stream has a virtual time ``vt[k]`` and the scheduler a system time ``V``, all
``VT_W`` bits and reset to 0. Dispatching a point of stream ``k`` adds
``inc(w) = floor(65536 / w)`` to ``vt[k]`` and raises ``V`` to the old ``vt[k]`` if that is
higher, so ``V`` never falls. ``w`` is ``weight`` of ``cfg[k][out_epoch[k][0]]`` with 0 read
as 1. Oriented and upright points cost the same, because an engine finishes one point per
descriptor-stage time in either mode. The increments come from a constant table indexed
by the weight.

A stream may bank up to ``CREDIT_POINTS`` of its own points: whenever ``vt[k]`` is below
``V - CREDIT_POINTS * inc(w_k)`` (with ``V`` and ``w_k`` of the previous cycle) it is raised
to that value. The rule is the same for every stream, whether it is idle, backlogged or
held back by a claim, a busy engine or its ring. This is what keeps a stream within its
share on time while another stream floods. The grid caps admit a frame's points in bursts
at the top of each band of cells, and a stream that has been quiet since its last burst
wins every decision it is a candidate in until it has used its bank, so its burst is served
at the rate its claims allow rather than at its weighted rate. Idle service beyond the
bank goes to the other streams. The bank is counted in points, not in virtual time, because
a bank of fixed virtual time holds 8 * w points at weight w. Three streams of weight 40
would then each bank 320 points and keep a stream of weight 1 waiting for over a thousand
decisions, well past its deadline.

The winner of a decision is the candidate with the smallest virtual time, compared
modulo 2\ :sup:`24`. On equal virtual times the stream served least recently wins, and
after reset a lower stream number counts as served less recently. All
pairs are compared at once. No decision is made in the two cycles after a dispatch, so
every decision sees the claims, slots and virtual times of the previous one and the
floor of its own ``V``.

Take four streams of equal weight and three engines, where stream A has only scale 2
points. Once A's point runs on engine 1, its claim keeps A off engines 2 and 3 while B, C
and D are dispatched there and their virtual times grow. A keeps its lower virtual time,
up to the bank, and wins the next decision for engine 1, so it gets one dispatch in four,
which its one engine can supply. The unit test ``sched_claim_share`` runs this case.

Bounded wait
------------

A stream is backlogged while it has a head that is ready, not dead, not stale and of its
output epoch. Call a decision contested for stream ``k`` when ``k`` has a pick in the
first stage and another stream wins. While the weights do not change and ``k`` stays
backlogged, ``k`` loses at most

``n(k, j) = floor(c_k / inc(w_j)) + CREDIT_POINTS + 1``

contested decisions to stream ``j`` before it wins one, and at most the sum of
``n(k, j)`` over the other streams in all. Here ``c_k`` is the larger of ``inc(w_k)`` and the
increment ``k`` was charged at its last dispatch, which is larger after a weight increase.
The reason is short. At every decision ``vt[j] >= V - CREDIT_POINTS * inc(w_j)`` for every
stream, and ``vt[k] <= V + c_k``. Take ``V0``, the system time when ``k``'s wait starts.
While ``k`` waits, ``vt[k]`` stays at or below ``V0 + c_k``, because raising ``k`` to its
floor puts it below ``V``, and no winner has a virtual time above ``vt[k]``. Each win of
``j`` over ``k`` needs ``vt[j] <= vt[k]`` and adds ``inc(w_j)`` to ``vt[j]``, which starts no
lower than ``V0 - CREDIT_POINTS * inc(w_j)``. Once the gap is closed ``k`` wins the tie,
because ``j`` has been served since ``k`` was.

.. list-table::
   :header-rows: 1

   * - ``w_k``
     - ``w_j``
     - ``n(k, j)``
   * - 1
     - 1
     - 10
   * - 1
     - 3
     - 12
   * - 3
     - 1
     - 9
   * - 2
     - 2
     - 10
   * - 1
     - 40
     - 49

With one stream of weight 1 against three of weight 40, the first waits at most 147
decisions. If a stream of weight 1 leaves with ``vt[k] = V + 65,536`` and then moves to
weight 15, ``c_k`` stays 65,536 until its next dispatch, and it can lose 24 decisions in a
row to a stream of weight 15 on its floor, where ``n(15, 15)`` alone would allow 10. The
unit tests ``sched_bank_weights`` and ``sched_weight_raise`` run these two cases.

The bound checker counts these losses per pair in every simulation and asserts the bound
(``a_wait_bound``), starting the count again when a weight changes. It takes ``c_k`` as the
largest increment of ``k`` since its last dispatch. The formal harness proves the bound
for every depth, by k-induction, at weights 3 and 1 and the bank of 8 points, where it is
9 for the stream of weight 3 and 12 for the stream of weight 1. The invariants of the
argument above are assertions of the harness.

Claim exclusivity limits one stream to one engine per scale, so a stream alone can use at
most ``1 / f`` engines, where ``f`` is the largest fraction of its points at one scale.

Ledger
------

The ledger counts, per stream and frame tag and per stream and epoch, the points
admitted (``q.admit``) and not yet resolved. A point is resolved by a drop of this unit,
by ``eng_resolve[e]`` (``ROW_LOST``) or by ``wr_resolve`` (``EMITTED``, ``WINDOW``,
``BUS_ERROR``), each of which carries the point's stream, frame tag and epoch.

``frame_done[k]`` pulses for one cycle once ``q.eof`` has arrived for a frame and that
frame's count is 0, and ``frame_done_tag[k]`` gives that frame's tag in the same cycle.
When several frames of one stream become done together, they pulse in successive cycles.
Frames four apart share a tag. If records of frame f are still held
(for example by a long write stall) when the end of frame f + 4 arrives, both ends wait
for the shared count to reach 0 and then pulse in successive cycles, so frame f can
be reported late but is never lost. Up to 16,382 ends can wait on one tag
(``LEDGER_PEND_W`` = 14), which is a stall of more than 65,000 frames.

``out_epoch[k]`` starts at 0. After ``q.sof`` with epoch ``p`` it moves to ``p`` in the cycle
after the counts of every other epoch of the stream are all 0 and ``match_busy[k]`` is
low. Until then, heads of epoch ``p`` are not dispatched. A disabled frame that took an arm
sends an epoch-only start token, which arrives here as ``q.sof`` with the new epoch and the
tag of the stream's last frame. The stale rule sees no new frame in it, and the output
epoch of a stopped stream follows its ingest epoch as it does for a running one.

``match_busy[k]`` is high while the matcher holds a record of the stream whose entry has
not ended, so the wait keeps the old match ring in use until its last entry is written or
dropped. The matcher must raise it no later than the cycle in which the record's resolve
reaches the ledger, or the old epoch could look drained for a cycle.

``idle`` is high when ``inflight[k]`` is 0 for every stream and the second decision stage
holds no decision. The second stage holds one when ``halt`` is low and, in the previous
cycle, the engine under the pointer was open and the first stage found an eligible head
for it. Every dispatch is decided in such a cycle, so ``idle`` is already low in the cycle
of the decision, one cycle before the point shows in ``inflight``. With ``halt`` high
nothing is dispatched, and once ``idle`` is high it stays high until ``halt`` falls.

Checked properties
------------------

The bound checker of the unit and the formal harnesses state these properties, which a
model of the unit must also satisfy:

- No two engines hold points of one stream and scale at the same time, counting a point
  from its dispatch to its ``haar_done``.
- Every pop of a valid head is, in the same cycle, exactly one dispatch or exactly one
  drop on ``resolve``, and there is no dispatch or drop without a pop.
- A head that is dead or stale is popped within ``NUM_SCALES`` cycles of its flags
  becoming valid.
- No dispatch while ``halt`` is high, to an engine that is not open, into a busy record
  slot, or of a stream and scale claimed by another engine.
- If ``idle`` was high in the previous cycle and ``halt`` is high, ``idle`` is high and no
  ``disp[e].valid`` is set (simulation only, because the formal harnesses do not check
  ``idle``).
- Stream ``k`` loses at most ``n(k, j)`` contested decisions in a row to stream ``j``
  (see Bounded wait).
- ``out_epoch[k]`` does not change in the cycle after one in which ``match_busy[k]`` is
  high. The formal harnesses tie ``match_busy`` low, so this one is checked only in
  simulations that drive it.
- Every point reaches ``haar_done`` within ``T_ORI - SCHED_MARGIN`` cycles of its
  dispatch, or ``T_UPRIGHT - SCHED_MARGIN`` upright (simulation only, because the formal
  harness lets its engines finish at free times).

Reset
-----

Reset clears the claims, the slots, the in-flight counts, the ledger, the virtual times,
the service order and the pointers. No dispatch, pop or resolution is given while ``rst_n`` is low.
