Detection front end (bs_iig, bs_det, bs_nms)
============================================

Every stream has its own ``bs_iig``, which takes the camera's pixels, builds the
integral image and keeps its most recent rows in a line buffer. One ``bs_det`` serves
all streams. It picks one (stream, row) at a time, reads the row's filter window from
that stream's line buffer and streams six Hessian response maps to ``bs_nms``, which
finds the 3x3x3 maxima, refines them to sub-pixel position and scale and hands them to
the stream's ``bs_adm``. Frame tokens travel with the data through all three units, so
each unit works under the configuration of the frame it is processing.

All arithmetic below is on integers. ``>>>`` is an arithmetic (flooring) right shift,
``bitlen(v)`` is the number of bits of the non-negative integer ``v`` (``bitlen(0) = 0``)
and ``|v|`` is the magnitude.

Ingress (bs_iig)
----------------

``s_axis_tready`` is high whenever ``rst_n`` is high. Every beat is accepted. Beats are
pixels ``p`` in 0 to 255.

Epoch and frame start
~~~~~~~~~~~~~~~~~~~~~

A beat with ``tuser`` starts a frame. If ``arm_pending`` is high in the cycle of that
beat, ``epoch_switch`` is high in the same cycle and ``epoch`` increments at the end of
it (modulo 4). The frame runs under bank ``cfg[epoch[0]]`` with the epoch after the
switch. Its ``enable``, ``width`` (W), ``height`` (H) and ``line_period`` (P) are latched
for the whole frame. The legal ranges are 64 <= W <= ``MAX_WIDTH`` (W even), 32 <= H <=
``MAX_HEIGHT`` and P >= W.

A frame with ``enable`` = 0 is accepted and discarded. It produces no data and no event.
An enabled frame gets the next frame number ``frame_num`` (16 bits, 0 for the
first enabled frame after reset) and the frame tag ``frame = frame_num[1:0]``.

A disabled frame still sends one start token when its epoch differs from the epoch of the
stream's last start token (0 after reset), which is the case when it took an arm. This
epoch-only token has ``epoch_only`` = 1, the new epoch and the frame number and tag of the
stream's last enabled frame. It stands for no frame, so no end token follows, the detector
starts no rows for it and ``int_o`` does not carry it. We need it because the output epoch
only moves on a start token at admission. Without it a stream stopped with ``ENABLE`` = 0
would never see its arm taken again. For example, a stream at epoch 1 is armed with
``ENABLE`` = 0, and its next frame takes the arm, runs at epoch 2 and sends an epoch-only
token with epoch 2. Once the points of epoch 1 have drained, the output epoch is 2, and an
arm with ``ENABLE`` = 1 is taken at the following start of frame, which runs at epoch 3.

Lines, errors and end of frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Within an enabled frame the pixels fill rows 0, 1, ... from column 0. A row is complete
when its W-th pixel is accepted. The frame ends in one of four ways:

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - Row H-1 completes
     - End of frame with ``rows`` = H, ``truncated`` = 0, no error unless it is a long line
   * - ``tlast`` on a pixel before column W-1 (short line)
     - One ingress error. End of frame after this pixel with ``rows`` = the number of
       complete rows, ``truncated`` = 1
   * - ``tuser`` while the frame is open (early start of frame)
     - One ingress error. End of frame just before the ``tuser`` beat, as for a short
       line. The ``tuser`` beat starts the next frame.
   * - Reset
     - The frame is dropped without a token

A row that completes without ``tlast`` is a long line. One ingress error is counted and
the beats up to and including the next ``tlast`` are discarded. If this is row H-1, the
frame still ends normally, and the beats after it up to the next ``tuser`` count no
further error. After the end of a frame all beats up to the next ``tuser`` are discarded.
The first such beat after a frame whose row H-1 ended with ``tlast`` counts one ingress
error, later ones count nothing. After reset or a short line no error is counted for
these beats. A ``tuser`` beat that is followed immediately by another ``tuser`` beat is
discarded with one ingress error and no tokens.

The ``tuser`` beat can also end its own frame, for example when it carries ``tlast`` on a
first line that should be longer. Such a frame of 0 rows still takes a pending arm, gets
its frame number and sends its start token, so the next frame of its epoch continues it.

Every line start (the first pixel of a row of an enabled frame) is compared with the
previous one, of the same frame or not. If the previous line start was fewer than P
cycles earlier (P of the new line's frame), ``evt.timing_err`` pulses. The line is still
accepted. ``evt.ingress_err`` pulses once per ingress error.

The errors of an early start of frame and of a ``tuser`` beat followed at once by another
are found when the (second) ``tuser`` beat is at the port, so they pulse one cycle after
that beat instead of two (Interfaces and latency). ``evt.ingress_err`` pulses at most once
a cycle, and when two errors are due in the same cycle the second pulses one cycle later.
For example, a long line whose last pixel is followed at once by an early ``tuser`` pulses
it in the second and third cycles after that pixel. A short line on the ``tuser`` beat
itself pulses two cycles after that beat, like any other short line.

Detector token places
~~~~~~~~~~~~~~~~~~~~~

The detector keeps each stream's frame tokens in a queue of four places, and a frame's
end token stays there until every row of the frame has started, which can be 15 rows
after the frame ended. We make sure it never overflows by counting at the
ingress. ``tok_held`` counts the start, end and epoch-only tokens that ``bs_iig`` has sent
to the line buffer and that the detector has not yet returned on ``lb.tok_pop``, so the
tokens still in the pipeline count as well. Two flags are registered from the next value of the
count, ``room_frame`` (at most two held) and ``room_token`` (at most three held). The
decision on a start of frame is taken in the cycle after its ``tuser`` beat reaches the
port, from the flags as they stood at the end of the beat's own cycle. A ``tok_pop`` in
the same cycle as the ``tuser`` beat therefore counts for the frame, and one a cycle later
does not. The count also includes the end token that an early start of frame sends just
before its ``tuser`` beat.

At a ``tuser`` beat that is not followed at once by another ``tuser`` beat, the frame is
refused when

- it is enabled and ``room_frame`` is low, or
- it is disabled, would send an epoch-only token, and ``room_token`` is low.

A refused frame is discarded like a ``tuser`` beat followed by another one: one ingress
error, no token, no frame number and no line start, and the beats up to the next ``tuser``
are discarded without further errors. An arm pending at its ``tuser`` beat is still taken
(``epoch_switch`` and ``epoch`` behave as for any start of frame), and because the last
token's epoch stays as it was, the next start token carries the new epoch. An accepted
frame has reserved the place of its end token, so every accepted frame is closed. The
count restarts at reset with the detector's queue.

Inside the ingress contract no frame is refused. Every frame has at least 32 lines, and
the detector finishes the previous frame's last rows within them, so a frame start finds
at most one token held, the end token of the frame before it. For example, a 1280-pixel
frame cut at line 60 leaves the detector rows 35 to 49, about 10,000 cycles at two lanes.
A frame of a few beats that starts meanwhile is accepted and brings the count to three,
so every further frame that starts before those rows are done is refused.

Integral image
~~~~~~~~~~~~~~

Pixels outside the frame are zero. For the pixels of the frame

``C(x, y) = C(x, y-1) + p(x, y)`` with ``C(x, -1) = 0``

``I(x, y) = I(x-1, y) + C(x, y)`` with ``I(-1, y) = 0``

C is kept exactly in a private 18-bit column-sum RAM, I exactly in 28 bits
(``SII_W``). Every accepted pixel of an enabled frame leaves on ``int_o`` in arrival
order as ``(x, y, I(x, y))``, with ``eol`` on column W-1. The pixels of a short or
interrupted line are sent as well. The start-of-frame token is sent in the cycle of the
frame's first pixel (it applies before it) and the end-of-frame token in the cycle of
the frame's last pixel (after it), or alone if the frame ended between pixels. When the
``tuser`` beat also ends the frame, the end token follows alone in the next cycle, so the
two never share a cycle. That cycle has no token of its own, because a ``tuser`` beat
right behind would have discarded the first one. Epoch-only tokens are not sent on
``int_o``.

Line buffer
~~~~~~~~~~~

The line buffer holds ``LB_SLOTS`` = 57 rows: the 52 rows of the largest filter window,
four rows of detector lag and the row being written. A value is ``I(x, y) mod 2^19``
(19 bits is ``LB_W``). The detector reads one column pair w of every slot at once, so
the slots are grouped three to a RAM word: group g holds slots 3g, 3g+1 and 3g+2, and
has two RAMs of ``MAX_WIDTH/2`` words, one for the even column 2w and one for the odd
column 2w+1. Slot 3g+i takes bits 19i+18:19i of the word. The 38 RAMs are two-port
RAMs with a bit write mask (``bs_ram_1r1w_mask``, RD_LAT 2), so each pixel is written
alone and the other two slots of the word keep their values. In the layout build
(``MAX_WIDTH`` = 320) each RAM is two ``fakeregfile_128x64`` macros, 76 per stream.

The write value and word address are registered once, in copies that each serve five
groups, and so is the read address from the detector. The lane select of the write mask
is registered in one copy per RAM and half lane. A line that ends on an even
column also writes 0 to the odd column of its last word. Read data of every slot
appears three cycles after ``rd_en``. Only ``bs_det`` reads the line buffer.

Every line start takes the next line sequence number (16 bits, counting on across frames
from 0 at reset) and the next slot (sequence modulo 57 in effect, counted on from 0 at
reset). A line that is cut short still uses its number and slot. ``bs_iig`` shows the
detector the number of the last line started (``line_seq``), the number one past the
last complete row (``done_seq``), the frame's P, and frame tokens. The start token
carries the sequence number and slot of the frame's row 0 and its W and H. The line
buffer token of a row and ``done_seq`` are updated after the row's last word is written.

Detector (bs_det)
-----------------

Box filters
~~~~~~~~~~~

The detector evaluates the filters L = 9, 15, 21, 27, 39 and 51 (maps 0 to 5). With
``l = L / 3``, ``R = (L - 1) / 2`` and ``h = (l - 1) / 2`` the filter centred on pixel
(x, y) uses the box sums

``box(x0, x1, y0, y1) = I(x1, y1) - I(x0-1, y1) - I(x1, y0-1) + I(x0-1, y0-1)``

taken modulo 2^19 as unsigned values, which is exact because every box sum is below
2^19:

.. list-table::
   :header-rows: 1

   * - Term
     - Columns
     - Rows
   * - ``Yf``
     - x-l+1 .. x+l-1
     - y-R .. y+R
   * - ``Ym``
     - x-l+1 .. x+l-1
     - y-h .. y+h
   * - ``Xf``
     - x-R .. x+R
     - y-l+1 .. y+l-1
   * - ``Xm``
     - x-h .. x+h
     - y-l+1 .. y+l-1
   * - ``TL``, ``TR``
     - x-l .. x-1, x+1 .. x+l
     - y-l .. y-1
   * - ``BL``, ``BR``
     - x-l .. x-1, x+1 .. x+l
     - y+1 .. y+l

``Dyy = Yf - 3 Ym``, ``Dxx = Xf - 3 Xm``, ``Dxy = TL + BR - TR - BL``.

Each is normalized by the filter area with the constants below:

``N = (D * M + 2^(S-1)) >>> S``

.. list-table::
   :header-rows: 1

   * - Map
     - L
     - R
     - M
     - S
     - Sampled at
   * - 0
     - 9
     - 4
     - 25891
     - 13
     - every pixel
   * - 1
     - 15
     - 7
     - 18641
     - 14
     - every pixel
   * - 2
     - 21
     - 10
     - 19022
     - 15
     - every pixel
   * - 3
     - 27
     - 13
     - 23014
     - 16
     - every pixel
   * - 4
     - 39
     - 19
     - 22061
     - 17
     - even x and even y
   * - 5
     - 51
     - 25
     - 25801
     - 18
     - even x and even y

M is ``round(2^(S+8) / L^2)``, so N has 8 fraction bits and fits 16 bits signed. Then

``W = (Nxy * 934 + 512) >>> 10``

``resp = Nxx * Nyy - W * W`` (32 bits signed, 16 fraction bits)

``lap = 1`` when ``Nxx + Nyy < 0`` (a bright blob), else 0.

The weight 934/1024 = 0.912 is the Frobenius-norm correction of the box filters. The
response is in units of 2^-16 of the squared, area-normalized second derivative of the
8-bit image, and this is the value compared with the threshold.

A response is valid (``ok``) when its filter lies inside the frame:
``R <= x <= W-1-R`` and ``R <= y <= T-1-R``, where T is the number of complete rows of
the frame (H unless it was truncated), and for maps 4 and 5 x and y are even. Invalid
responses carry no meaning.

Rows and output
~~~~~~~~~~~~~~~

The detector emits rows y = 10 to T-11 of every enabled frame (no row can hold a maximum
outside that range), in increasing order per stream, each as ``ceil(W / DET_LANES)``
beats of ``DET_LANES`` columns from x = 0 (column ``x + j`` on lane j). Columns at or
past W are invalid. The last beat of a row has ``eol``. A start-of-frame token is
emitted before the frame's first row and an end-of-frame token after its last row. An
epoch-only token is passed on in its place among the stream's tokens and opens no frame.
The tokens are copied from the line buffer tokens. Rows of different streams interleave
freely, rows of one stream never.

Row y of a frame is ready when its window, rows ``y-26`` to ``y+25`` clipped to the
frame, is complete: ``done_seq - base >= min(y + 26, H)``, or the frame's end token has
arrived and ``y <= T - 11``. Rows above the frame read as zero.

Scheduling and overrun
~~~~~~~~~~~~~~~~~~~~~~

A row of width W occupies the detector for ``ROW_CYCLES(W) = ceil(W / DET_LANES) +
26 / DET_LANES + 3`` cycles. The first row of a stream's window, ``t = max(y - 26, 0)``,
is lost when line ``seq(t) + 57`` starts. The detector computes for every stream with a
ready row

``n = seq(t) + 57 - line_seq``

``deadline = (n - 1) * P`` (0 if n < 1)

which is the least number of cycles until that line can start under the ingress
contract. The detector samples ``line_seq`` and ``done_seq`` up to three cycles before it
decides, which the margin below covers. If ``deadline < ROW_CYCLES(W) + 8``, the row is skipped: ``overrun[k]``
pulses once and the stream moves on to the next row. Otherwise the row is a candidate,
and the detector starts the candidate with the smallest deadline (lowest stream index
on a tie). This is earliest-deadline-first: a narrow stream with a short line period
is not held behind older rows of wide streams. A row that has started is always read
completely, so a row is never read while it is written as long as the ingress contract
holds.

Capacity. The detector keeps up with every stream when

``sum over enabled streams of ROW_CYCLES(W_k) / P_k <= 1``

so the overhead per row is 16 cycles at ``DET_LANES`` = 2 and 29 cycles at 1. Four
1280-wide streams at P = 5,300 load it to 4 x 656 / 5,300 = 0.50.

Because a started row is not interrupted, a ready row may wait for one row of the widest
stream, ``B = ROW_CYCLES(max W)``. The four lag rows cover this when every enabled
stream meets

``6 * P_k >= W_k + B + ROW_CYCLES(W_k) + 24``

Three streams of 1,280 pixels at P = 5,300 with a stream of 160 pixels at P = 240 load
the detector to 0.77, and the narrow stream passes with 1,440 >= 160 + 656 + 96 + 24. A
160-pixel stream at P = 160 (960 cycles) also passes, a 64-pixel stream at P = 64 does
not.

At the end of a frame up to 15 rows, whose windows reach the last row, become ready
together, and they are finished while the next frame arrives. A stream therefore also
needs ``P >= ROW_CYCLES(W)`` of its previous frame when its width grows or its period
shrinks at a frame boundary.

Software must keep these rules. Input that breaks them is not corrupted for other
streams: the late rows are skipped and counted as overruns. A stream that breaks the
line period itself can have a row overwritten during its read, which only corrupts that
stream's responses and is counted as a timing error at ingress.

Each stream's tokens wait in a queue of four places. A start or epoch-only token is
taken when the stream has no frame open, and an end token once every row of its frame
has started or been skipped. Two cycles after the cycle in which a token is taken,
``tok_pop`` of the stream's line buffer port pulses for one cycle. The ingress counts
against it and refuses frames that would not fit (Ingress, Detector token places), so the
queue never overflows.

The detector waits before starting a row or token while ``bs_nms`` holds ``hold`` (see
below). This only happens when a row carries more maxima than the suppression stage can
refine in real time.

Suppression (bs_nms)
--------------------

Maxima
~~~~~~

Octave 1 looks for maxima in maps 1 and 2 (scales 0 and 1, L = 15 and 21) with the
neighbouring maps 0 to 3 at every pixel, step ``st`` = 1. Octave 2 looks for maxima in
maps 3 and 4 (scales 2 and 3, L = 27 and 39) with maps 1, 3, 4 and 5 at even x and even
y, step ``st`` = 2. Centre c at (x, y) in map m is a maximum when all 27 responses
``v(ds, dy, dx)`` of maps m-1 .. m+1 (m+ds in the octave's list), rows ``y + st*dy``
and columns ``x + st*dx`` are valid, and c is larger (signed) than each of the other 26,
and c > 0. Responses of a row missing at the detector (skipped) make the rows next to it
hold no maxima.

Sub-pixel solve
~~~~~~~~~~~~~~~

``Gx = v(0,0,1) - v(0,0,-1)``, likewise ``Gy`` (dy) and ``Gs`` (ds)

``Axx = v(0,0,1) + v(0,0,-1) - 2c``, likewise ``Ayy`` and ``Ass``

``Bxy = v(0,1,1) - v(0,1,-1) - v(0,-1,1) + v(0,-1,-1)``, likewise ``Bxs`` (dx, ds) and
``Bys`` (dy, ds)

The system is ``M d = r`` with the symmetric matrix
``M = [[4Axx, Bxy, Bxs], [Bxy, 4Ayy, Bys], [Bxs, Bys, 4Ass]]`` and ``r = (-2Gx, -2Gy,
-2Gs)``, which is the Hessian system scaled by 4. It is solved in three normalized
steps:

1. ``e1 = max(0, bitlen(m1) - 15)`` where m1 is the largest magnitude among the six
   distinct entries of M and the three of r. ``M' = M >>> e1``, ``r' = r >>> e1``.
2. Cofactors ``C00 = M'11 M'22 - M'12^2``, ``C11 = M'00 M'22 - M'02^2``,
   ``C22 = M'00 M'11 - M'01^2``, ``C01 = M'02 M'12 - M'01 M'22``,
   ``C02 = M'01 M'12 - M'02 M'11``, ``C12 = M'01 M'02 - M'00 M'12`` (and ``Cji = Cij``).
   ``e2 = max(0, bitlen(m2) - 15)`` with m2 the largest ``|Cij|``, ``C' = C >>> e2``.
3. ``det = M'00 C'00 + M'01 C'01 + M'02 C'02`` and ``num_i = C'i0 r'0 + C'i1 r'1 +
   C'i2 r'2``.

The maximum is rejected unless ``det < 0`` and ``2 |num_i| <= |det|`` for i = x, y, s
(no offset beyond half a sample). For an accepted maximum let ``k = bitlen(|det|) - 16``
and shift ``|det|`` and every ``|num_i|`` right by k (left by -k if k < 0) to ``d`` and
``n_i``. Then

``q_i = floor(256 * n_i / d)`` and ``delta_i = -q_i`` if ``num_i > 0``, else ``q_i``

in units of 1/256 sample. The hardware forms the quotient with a reciprocal table and
one Newton step and corrects it to the exact floor.

The solve takes one queue entry a clock and has 24 stages, split after the products of
the determinant and numerators (stage 9). The derivative terms G, A and B (303 bits of the entry) are read by stage 1
only and go no further. Only what the candidate, the token and the threshold need
travels on with the solve:

.. list-table::
   :header-rows: 1

   * - Fields
     - Bits
     - Carried through
   * - ``is_tok``, ``stream``, ``scale``, ``c``, ``lap`` and the token
     - 73
     - stages 1 to 24, and out of the solve to the frame state and candidate registers
   * - ``x``, ``y``
     - 24
     - stages 1 to 23, then stage 24 adds the offsets to them

The queue's own valid flag is not carried, because the solve has a valid bit per stage.

Candidate
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``x``, ``y``
     - ``16 x + ((delta_x * st + 8) >>> 4)``, likewise y, unsigned 12.4
   * - ``scale``
     - 0, 1 (octave 1, maps 1, 2), 2, 3 (octave 2, maps 3, 4)
   * - ``sigma``
     - ``sc + ((delta_s * ds + 128) >>> 8)`` with ``sc`` = 512, 717, 922, 1331 and ``ds``
       = 205, 205, 410, 410 by scale, unsigned 8.8
   * - ``response``
     - c
   * - ``lap_sign``
     - ``lap`` of the centre
   * - ``frame``
     - frame tag of the frame's start token

A candidate is emitted only when ``c > threshold`` (c and the 32-bit threshold taken as
unsigned). The threshold of a frame is the ``th_init`` of its epoch's bank when the
frame starts a new epoch (its epoch differs from that of the stream's previous start
token, epoch-only tokens included, or it is the first frame after reset), and otherwise
``th.threshold`` as ``bs_adm`` leaves it after the previous frame's end token.

To make sure of that, the queue ahead of the solve stops when it reads out an end token of
frame f of stream k, and it starts again once ``th[k].frame`` reads f + 1 (modulo 4),
which ``bs_adm`` sets together with the new threshold. Nothing of any stream leaves in
between, and whatever leaves next still has the 24 stages of the solve ahead of it, so
``bs_nms`` emits nothing for any stream in the 24 cycles after an end token, and the
next candidate of stream k is compared with
the new threshold however long the token waits inside ``bs_adm``. The outputs are quiet
for 34 to 44 cycles after each end token in ``fe_threshold_backlog`` (the solve pipeline,
the token's path through ``bs_adm`` and the restart), against rows of several hundred
cycles, and the queue's ``hold`` covers the entries that arrive meanwhile.

Order and timing
~~~~~~~~~~~~~~~~

A maximum is found when the detector beat that completes its neighbourhood arrives: the
beat of row y + 1 holding column x + 1 for octave 1, and the beat of row y + 2 holding
column x + 2 for octave 2. Candidates of one stream leave in that order, octave 1 before
octave 2 within one beat, so within one scale they are in raster order. Tokens and
candidates of a stream keep their order. At most one candidate or token leaves per
clock in total.

A detector beat can hold at most one octave 1 maximum and one octave 2 maximum, because
two maxima never lie within each other's 3x3x3 neighbourhood. Found maxima and tokens
wait in a queue ahead of the sub-pixel pipeline, which takes one entry a clock. With two
lanes a row can bring up to one entry a beat more than that, so ``hold`` is raised while
fewer than ``MAX_WIDTH / 2 + 64`` entries are free (64 with one lane). The queue holds
the next power of two at or above that plus 256 entries (1,024 in the default build), so
it never overflows. Filtered images stay far below this density.

Interfaces and latency
----------------------

.. list-table::
   :header-rows: 1

   * - Path
     - Latency
   * - Pixel beat to its value on ``int_o``
     - 5 cycles
   * - Beat at the port to the ``evt.ingress_err`` or ``evt.timing_err`` it causes
     - 2 cycles
   * - Last pixel of a row to the row's line buffer word and ``done_seq``
     - 6 cycles
   * - Token taken from the detector's queue to ``tok_pop``
     - 2 cycles
   * - ``tok_pop`` to ``room_frame`` and ``room_token``
     - 1 cycle

When a row is detected and when its candidates leave depends on the detector's schedule,
so only their order is specified, not their timing.

``bs_lb_if`` carries the line buffer read port (``rd_en``, ``rd_word``, read data of all
57 slots three cycles later), ``line_seq``, ``done_seq``, the frame's P as ``period``, and
the tokens with ``tok_seq``, ``tok_slot``, ``tok_width`` and ``tok_height``, and
``tok_pop`` back to the ingress.
``bs_resp_if`` carries one beat (``valid``, ``stream``, ``y``, ``x`` of lane 0, ``eol``
and per lane and map ``resp``, ``lap``, ``ok``) or one token (``tok_valid``,
``tok_stream``, ``tok``) per cycle, never both, and ``hold`` back to the detector.

Reset
-----

A reset clears every frame state, counter and queue of the three units. The line buffer
and response RAM contents are not cleared and are not used before they are written
again. ``bs_iig`` discards pixels until the next ``tuser`` beat, ``bs_det`` and
``bs_nms`` start empty, and the line and slot numbers restart from 0.
