Reference models
================

We check the engine against two models. The transaction-level model (``dv/tlm``) is a
bit-exact copy of the algorithm as the unit specifications state it, written in
SystemVerilog classes so that the top-level scoreboard can predict every record. The float
model (``dv/model/surf_float.py``) runs the same algorithm in double precision with the
same geometry, and ``dv/model/compare.py`` measures the requirements' accuracy and recall
targets against it. Test frames come from ``dv/model/gen_frames.py``. Both models were
written from the specification, ``bs_pkg`` and the top-level ports only.

Test frames
-----------

``gen_frames.py`` draws a scene of Gaussian blobs, sine gratings or a fine texture of
small blobs (``--kind blobs``, ``grating``, ``texture``, ``mixed`` or ``flat``) from a seed
and renders it at every pixel centre. A warped copy (``--rotate`` degrees
counter-clockwise on screen, ``--scale``) renders the same scene through the inverse of
its homography, so no resampling blur enters the pair. ``--pair`` also writes the unwarped
frame as ``<out>_ref``, and ``--noise`` adds Gaussian noise with its own seed per frame.
The same arguments always give the same bytes.

Each frame is two files. ``<out>.hex`` holds one byte per line in row-major order, ready
for ``$readmemh`` or ``$fscanf``. ``<out>.txt`` holds one ``key value`` line each:

.. list-table::
   :header-rows: 1

   * - Key
     - Value
   * - ``width``, ``height``
     - Frame size in pixels
   * - ``kind``, ``seed``
     - Generator arguments
   * - ``homography``
     - Nine numbers, row-major, mapping pixel coordinates of the reference frame into
       this frame
   * - ``reference``
     - File name of the reference frame, or ``none``

Tests generate their frames at run time into their build folder, so nothing generated is
committed.

Record dump and manifest
------------------------

Both the top-level testbench and the model's self-tests write the records they see in one
format, one record per line: the stream number, a space, and the 144 record bytes as 288
hex digits, byte 0 first. A manifest names the frames, one line each: stream, frame
number (as in the record header) and the frame's path without suffix. ``compare.py`` reads
these two files and nothing else.

Float model
-----------

The float model follows the specification step by step and leaves out only the number
formats. The integral image, the box filters at L = 9 to 51, the 0.912 weight, the
3x3x3 maxima and the scaled store with its border rule are those of the front end and
store sections. Refinement solves the 3x3 system exactly. Orientation reads the scaled
integral with bilinear interpolation at the 109 samples, weights by exp(-r2 / 12.5),
bins by atan2 into 36 bins and takes the largest sector of six. The descriptor samples
the 24 x 24 rotated grid of side-2 Haar responses with bilinear interpolation, uses the
exact Gaussian weights of the descriptor section and normalizes to unit length, which
maps to 32767.

Accuracy and recall
-------------------

``compare.py --records R --manifest M --threshold T`` prints its figures and exits with 0
only when every target below is met. T is the detection threshold in float units, that is
the register value divided by 65536.

.. list-table::
   :header-rows: 1

   * - Figure
     - How it is measured
     - Target
   * - Position
     - Each record is matched to the nearest float maximum of the same frame and scale
       within 1 pixel. The distance counts.
     - 99% within 0.1 pixel
   * - Descriptor
     - The float descriptor is computed at the record's own x, y and scale, with the float
       model's own orientation at that position, and rounded to int16. Every component of
       every matched record counts.
     - 99% within 2 LSB
   * - Recall
     - See below, on every frame whose sidecar names a reference frame in the manifest
     - Within 0.03 of the float model at each precision level the float model reaches

We judge the descriptor at the record's position because the position target already
allows 0.1 pixel, and a shift of 0.02 pixel alone moves components by tens of LSB.
``compare.py`` also prints two diagnostics. The first is the share of angles within one
degree of the float model and the descriptor figure at the record's own angle, which
separates orientation errors from descriptor arithmetic. The second is the descriptor
figure at the record's angle with the position floored to the engine's lane step of
1/4096 cell and every sample position rounded to that step, which separates the rounding
of positions from the rest of the arithmetic.

Recall follows the evaluation of "SRI-SURF: A Better SURF Powered by Scaled-RAM
Interpolator on FPGA", section V.B: recall is correct matches over correspondences, and
precision is correct matches over all matches. A point of the reference frame has a
correspondence when the homography takes it within 2.5 pixels of a point of the warped
frame. Every reference point is matched to its nearest neighbour in descriptor distance,
and a match is correct when that neighbour lies within 2.5 pixels of the mapped position.
Sweeping the accepted distance gives the recall against precision curve. We pool all pairs
of a run, read the best recall at precision 0.5, 0.6, 0.7, 0.8 and 0.9 on both curves, and
compare them level by level, counting a difference in either direction. The float
model's points for recall are its own maxima above T, so the caps must be off in such
runs.

With ``--targets recall`` the position and descriptor figures are still printed but only
recall decides the exit status. ``--min-correspondences N`` fails a run in which either
model has fewer than N correspondences over all its pairs, because with 25
correspondences one match already moves recall by 0.04 and the 0.03 target cannot be
read. The script also prints how many correspondences land on a point of each octave of
the warped frame, which shows whether a set exercises the second octave.

Transaction-level model
-----------------------

One ``bs_tlm`` object models one stream. The API is fixed for the top-level testbench:

.. list-table::
   :header-rows: 1

   * - Member
     - Use
   * - ``new(int stream)``
     - Model after reset: frame number 0, threshold 0, no configuration armed
   * - ``set_cfg(bs_tlm_cfg cfg)``
     - Arms a copy of ``cfg``. It is taken at the next ``run_frame``, which then starts a
       new epoch and loads ``th_init``. Because the block holds an arm back while the
       previous switch drains, the testbench calls it for the frame at which the block
       takes the arm.
   * - ``run_frame(pix, width, height, pts)``
     - Runs one whole frame and appends every candidate, in the order ``bs_nms`` emits
       them, to ``pts``. Then updates the threshold for the next frame.
   * - ``threshold()``
     - Threshold of the next frame
   * - ``det_lanes``, ``orient_en``, ``octave2_en``
     - Build parameters, set by the testbench after ``new``

Each ``bs_tlm_point`` carries the stream, frame number, scale, x, y and sigma as in the
record header, the response, Laplacian sign, angle, descriptor and the 144 record bytes,
and ``capped`` when the cell or frame cap rejects it (``cap_reason`` 1 or 2). A capped
point gets its descriptor and record like any other, because a record does not depend on
admission.

The model predicts the caps on the assumption that no candidate is rejected for a full
queue, and the threshold update on the assumption that every candidate it admits is
admitted. Queue-full rejections, detector overruns, deadline and ring-full drops depend on
timing and are not predicted, so the scoreboard matches records by stream, frame, scale, x
and y. Every record that matches a candidate is compared byte for byte, whether the model
caps that candidate or not. Which candidates are emitted is left to the count checks. A
queue-full rejection frees cap room in the block that the model still counts as taken, and
a later candidate that the model caps can take it. Each rejection frees one place at
most, so a stream may have at most as many records of capped points as queue-full
rejections, and none on a stream without them, where the block's cap decisions must equal
the model's. Frames cut short, reset in mid-frame and disabled
frames are outside the model, and the testbench stops tracking a stream after such a
frame.

Frame ends at the store
-----------------------

The model also follows one stream's store through its frame ends, with the rules of the
store specification (Write side timing and Full queue). ``bs_tlm_store_ends`` takes the
start and end tokens that reach the store, with their cycles and the frame's width and
height, and works out per scale each frame's ``fbase``, ``Rf`` and ``last_seq``, how it
closes (whole, replayed, replay stopped, not replayed or displaced) and from which cycle the
closure shows in the frame table. It steps the Haar side cycle by cycle from the first end:
an end arrives at cycle +3 of its token, waits while the Haar side replays or closes, and
is taken once the side is free. Four waiting ends stop a running replay, and a fifth
displaces the newest waiting end, whose frame closes at cycle +4 of the displacing token.
A closure that comes after a later frame with the same tag has started is marked as not
visible, because the tag then names the later frame.

A frame whose start token finds four ends of earlier frames waiting at a scale is refused
there. For this count an end waits from the cycle after its own token until it is taken
or displaced, and the count is taken in cycle +1 of the start token. The refused frame
sends no Haar event, ends with ``Rf`` = 0 and closes with ``last_seq = fbase - 1``, and the
frames after it take their ``fbase`` from that. The testbench expects every admitted point
of a refused frame at that scale to be dropped as ``ROW_LOST``.

The model does not time the Haar events of the rows that wait in the queue. It runs the
Haar side twice, once without them and once with every event that can have arrived while
the side was busy queued just before its frame's end, and gives each closure as a range of
cycles. A closure or visibility that differs between the two runs is flagged as uncertain,
and the testbench does not judge it. The queue limit of ``DEPTH - 48`` events is not
modelled, since no test comes near it.

Every ``bs_tlm_point`` carries the highest grid row of its scale that its orientation
reads need in the SII ring (``sii_row_max``) and that its descriptor reads need in the Haar
ring (``haar_row_max``), by the read port rules of the store: rows above the frame and
blocks whose columns are all constant do not count. A point of a cut frame reads a lost row
when ``haar_row_max`` is past the frame's last live Haar row (``Rf - 1``, or ``Rf - 2`` when
its flushed row was not written) or ``sii_row_max`` is ``Rf`` or more. Such a point can only
end as ``ROW_LOST`` or be dropped earlier, never emitted.

Frames refused at ingress
-------------------------

The ingress refuses a frame while three or more of the stream's frame tokens wait for the
detector (front-end specification, Ingress, Detector token places). The model does not
time the detector, so ``bs_tb_model`` keeps a token count per stream that the test
moves at the points its stimulus fixes:

.. list-table::
   :header-rows: 1

   * - Member
     - Use
   * - ``hold_end(stream)``
     - After a frame whose end token waits for the detector's last rows: one token held
   * - ``start_frame(stream)``
     - At each frame start after it. Returns 0 and counts the frame in ``refused`` when
       more than two tokens are held, and otherwise adds two and returns 1.
   * - ``drained(stream)``
     - Once the detector has had time to finish every row: no token held

A refused frame gets no frame number, no ``run_empty`` and no expected frame done, so the
scoreboard, the admission replay and the ledger never see it, and the frame manifest
numbers the frames after it without it. Inside the ingress contract no frame is refused,
and only ``top_cut_displaced`` calls these members. It checks from its camera's cycles
that the last short frame started fewer than 15 detector rows of the cut frame after the
cut, so that the detector cannot yet have popped the cut frame's end token.

Self-tests
----------

The tests are listed in ``dv/tlm/tests.txt`` and run with the usual runner.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``tlm_examples``
     - Worked examples of the specification: scaled coordinates, the package's
       ``bs_to_scaled`` against the model over all scales, the lane position in 1/4096
       cell and its agreement with ``bs_to_scaled``, the first descriptor sample, the
       Haar lane's eight fraction bits and their rounding, the rotation of a Haar pair,
       CORDIC at pi/4 and for a zero vector, normalization, grid cells, the Haar margin
       column and the threshold loop with its clamps
   * - ``tlm_ori_example``
     - The orientation section's output examples, (1000000, 1000000), (1000, 1000) and
       (0, -5000000), and its bounds on ``cos_a`` and ``sin_a`` over 200,000 directions at
       magnitudes from 2\ :sup:`10` to 2\ :sup:`25`
   * - ``tlm_caps``
     - Six texture frames with a 4 x 3 grid and ``max_pts`` = 30, replayed in candidate
       order: cell numbers, cell and frame cap decisions, the threshold of every
       candidate, frame numbers and the threshold loop up to its upper clamp
   * - ``tlm_store_ends``
     - The example of the store specification, Full queue: a 1,280-pixel frame cut at
       line 60, three frames of two beats and a 64-pixel frame cut at its line 6 ending
       during its replay, then a two-beat frame 2 cycles later. At s0 = 2 the replay stops
       at +4 of the fourth waiting end's token and closes 11 cycles later, not visible, and
       the 64-pixel frame is displaced, closed at +4 of the last token with ``last_seq =
       fbase + 2``. At s0 = 5 both replays complete.
   * - ``tlm_float_blobs``, ``tlm_float_texture``, ``tlm_float_upright``,
       ``tlm_float_wide``
     - ``compare.py`` on 3 to 90 generated pairs, rotated or scaled, with the model's
       records, every target judged
   * - ``tlm_recall_rot45``, ``tlm_recall_rot90``, ``tlm_recall_rot135``,
       ``tlm_recall_scale14``, ``tlm_recall_scale2``
     - The same on 2 to 10 texture pairs of 320 x 240 pixels, turned and scaled further

Every float and recall test also checks the bound on ``abs(cos_a) + abs(sin_a)`` and that
every descriptor read stays inside the Haar rows that admission works out for the point.
``+pairs=N`` makes N pairs, the pair k from seed ``seed + k * seed_step`` (``seed_step`` is
1 unless given, and 100 in every set of the list) and turned by ``rotate + k *
rotate_step`` degrees. The run pools them for every figure, and ``compare.py`` fails a set
with fewer than ``+min_matched`` matched points (200 in every set) or ``+min_corr``
correspondences (500), so that one point or match cannot decide a target.

Results of the last run (``BS_BUILD=build/tests python3 dv/scripts/run_tests.py --list
dv/tlm/tests.txt --jobs 2``), with lane positions in 1/4096 cell. Everything passes:

.. list-table::
   :header-rows: 1

   * - Test
     - Pairs
     - Matched points
     - Position within 0.1 px
     - Components within 2 LSB
     - At the record's angle
     - Correspondences
     - Recall gap, largest
   * - ``tlm_float_blobs`` (160x120, 30 degrees)
     - 90
     - 1,844
     - 0.9995
     - 0.9916
     - 0.9988
     - 549
     - 0.014
   * - ``tlm_float_texture`` (128x96, scale 1.2)
     - 24
     - 2,107
     - 0.9995
     - 0.9969
     - 0.9990
     - 593
     - 0.005
   * - ``tlm_float_upright`` (96x64)
     - 32
     - 1,144
     - 1.0000
     - 1.0000
     - 1.0000
     - 574
     - 0.000
   * - ``tlm_float_wide`` (320x240, 45 degrees, scale 1.1, noise)
     - 3
     - 2,635
     - 0.9992
     - 0.9966
     - 0.9998
     - 737
     - 0.008
   * - ``tlm_recall_rot45`` (45 degrees)
     - 3
     - 2,425
     - 1.0000
     - 0.9983
     - 0.9995
     - 762
     - 0.009
   * - ``tlm_recall_rot90`` (90 and 180 degrees)
     - 2
     - 1,601
     - 1.0000
     - 0.9957
     - 0.9996
     - 690
     - 0.003
   * - ``tlm_recall_rot135`` (135 degrees, noise)
     - 3
     - 2,529
     - 0.9996
     - 0.9983
     - 0.9995
     - 796
     - 0.008
   * - ``tlm_recall_scale14`` (scale 1.41 at 30, 225, 60 and 255 degrees)
     - 4
     - 3,071
     - 0.9997
     - 0.9966
     - 0.9995
     - 575
     - 0.014
   * - ``tlm_recall_scale2`` (scale 2 at 0 to 405 degrees in steps of 45)
     - 10
     - 6,142
     - 0.9998
     - 0.9976
     - 0.9995
     - 605
     - 0.004

Correspondences are the model's, and the float model's differ by at most seven. In
``tlm_recall_scale2`` 582 of the 605 correspondences land on octave 2 points of the
warped frame, in the other recall sets 100 to 211. Run one at a time beside another run
of the list on a loaded machine, the list took 57 processor seconds to compile and 109
to run, against 51 and 112 for the single-pair sets before them. The pooled sets cost
no more because the float model describes all points of a scale at once and the frame
generator evaluates each blob only on the tiles it reaches, with the same results as
before. ``tlm_float_blobs`` (23 s) and ``tlm_recall_scale2`` (26 s) are the longest.

The descriptor figure depends mostly on how finely the engine places its samples. A
shift of a few thousandths of a pixel moves components of a low-contrast window by a few
LSB, and a point's position at cell sizes 3 and 5 is not a whole number of lane steps, so
the engine floors it. With the lane at 1/256 cell the four float tests gave 0.847 to
0.972 within 2 LSB, with 1/1024 cell 0.9873 (``tlm_float_texture``) and 0.9876
(``tlm_float_wide``), and at 1/4096 cell every set is at 0.9916 or better. At the coarser
steps the position also moves the orientation. A point whose best two sectors are almost
equal can take the other sector. In the blob pair of ``top_accuracy`` (seed 3000) one
point has two sectors 128 degrees apart whose squared sums differ by 0.09% at the
record's position, and at the position floored to 1/256 cell the float model picks the
same sector as the engine did. Angle differences of a hundredth of a degree already cost
components.

What remains at 1/4096 cell comes from the orientation. At the record's own angle the
model agrees with the float model to 0.9988 or better in every set. Of the 22,492
oriented records of the sets, 17 have an angle more than 1 degree off and 5 more than 10
degrees, up to 137.5 degrees in ``tlm_float_wide``. Either a heavily weighted Haar sample
lies on a bin edge and falls in the other bin, or two sectors far apart have nearly
equal sums and the engine's rounding picks the other one (Known issues, Limits and
weaknesses).

Assumptions
-----------

The specification now answers most questions that were open in this model. A frame uses
the Gaussian weights of the orientation table, which agree with its formula. The grid
cells use ``width`` and ``height`` of the frame's own bank (admission section), and the
model has no ``enable`` because both banks are zero after reset, so that no stream is
enabled before its first arm is taken (register section). The testbench arms every
stream before its first frame. One assumption remains:

.. list-table::
   :header-rows: 1

   * - Section
     - Question
     - Assumption
   * - Front end, ``OCTAVE2_EN`` = 0
     - The front-end section does not say whether octave 2 maxima are still emitted.
       The parameter table of the interface description leaves the second octave out.
     - None are emitted

Matcher model
-------------

``bs_tlm_match`` (``dv/tlm/bs_tlm_match.svh``, in package ``bs_tlm_match_pkg``) predicts
every match entry of one stream from the records in the order they were committed to the
ring and from the stream's frame done events. It follows the matching rules of the matcher
specification and none of the unit's structure. Instead of three regions with bucket lists
it keeps the stored keypoints of each live frame per bucket, oldest first, and walks them
newest first. A query is answered as soon as the done of its previous frame has been
taken, so the entries come out in ring order whatever the timing of the block.

.. list-table::
   :header-rows: 1

   * - Member
     - Use
   * - ``new(match_pts)``
     - Model after reset, with the build's ``MATCH_PTS``
   * - ``commit(rec)``
     - A committed record, in ring order. ``rec`` (``bs_tlm_match_rec``) carries the ring
       index, frame number, x, y, Laplacian sign, 64 int16 components, the record's epoch
       and the match settings of that epoch's bank. Returns ``MATCH_STORED``,
       ``MATCH_NOT_STORED`` or ``MATCH_IGNORED`` (matching off in that epoch).
   * - ``frame_done(frame_num)``
     - Frame done of the ledger. Frames are done in number order, frame 0 first after
       reset.
   * - ``out``
     - Expected entries in order, each a ``bs_match_entry_t`` with the number of entries
       its walk visited and the number its walked buckets held
   * - ``not_stored``
     - Records counted as not stored since ``new``
   * - ``reset()``
     - Reset of the unit: frames, waiting queries and expected entries are dropped
   * - ``errors``
     - Stimulus outside the rules, for example a record of a frame already done or a
       frame done out of order
   * - ``waiting()``, ``region_count()``
     - Queries waiting for their previous frame, and regions taken since reset

A testbench calls ``commit`` at each commit and ``frame_done`` at each frame done, in the
order they reach the matcher, and compares every entry that the block hands over with
``out.pop_front().entry``. Discarded records never reach the model. Frame numbers are
unwrapped by counting the done events, so a frame number that returns after 65,536 frames
is a new frame.

Where the specification leaves a case open, the model takes these readings:

.. list-table::
   :header-rows: 1

   * - Section
     - Question
     - Reading
   * - Matcher, Stored keypoints and regions
     - Whether a frame that follows a cut frame under new settings (``NO_PREV``) also has
       ``PREV_CUT``
     - It has both, because the rule names the next frame without a condition
   * - Matcher, Walk
     - The candidate count saturates at 255, which ``VISIT_MAX`` of at most 128 never
       reaches
     - Modelled, and checked only in the model's own examples with a limit of 300

``tb_match_model`` (test ``match_model_examples``) checks the model against entries worked
out by hand: the int8 reduction examples of the specification, radius and sign, best and
second, a capped walk, ties, the walk order at the frame corner, a distance of exactly
16 R and a square that ends on a bucket's first column, ``MATCH_PTS`` with ``PREV_CUT``,
new epochs, also four changes later, and empty frames, matching off, a frame whose first record
comes after the next frame's, the frame number wrap and candidate saturation.

Matcher unit testbench
^^^^^^^^^^^^^^^^^^^^^^

``tb_match`` drives ``bs_match`` on its tap as the writer would and plays the writer on the
entry port, and compares every entry bit for bit with one model per stream. Each stream
runs a plan of records, frame done events and epoch switches in ring order. Records go out
one at a time in 128-bit beats with random gaps, and each is committed or discarded after
its beat 8 with a random delay. Ready has random backpressure, and each entry ends after a
random delay of up to ``+ended_max`` cycles. Every run starts from random RAM contents.

The testbench plays the writer's side of the pending places as the Record writer
specification gives it. A record is picked only while ``tap.room`` of its stream is high,
its issue pulse is on the tap in the next cycle, its first beat follows no earlier than
the cycle after that, and the stream's next pick comes at least three cycles after the
pulse. At most three issued records wait ahead of the beats and at most eight are in
flight from issue to end. Under ``halt`` a record without room is dropped and never sent.

The plan keeps to the load rules of the specification: a record of frame f only after the
done of frame f - 2 (further ahead in the stall tests, ``frames_ahead``), at most
``2 * MATCH_PTS - 4`` unanswered queries per stream (none in ``match_swap_full``, which
picks by room alone), and an epoch's bank written and ``out_epoch`` moved only after the
stream's older records have ended and ``match_busy`` is low. The done of frame f waits
until the unit has taken the done of frame f - 4, because frames without records can end
every few cycles in the plan, far faster than the ingress contract allows. The model takes the done of frame f at the
ledger's done or at the first commit of a taken record of frame f + 2 or later, as the
unit does.

Besides the entries it checks:

.. list-table::
   :header-rows: 1

   * - Output
     - Check
   * - ``not_stored``
     - One pulse per record that the model did not store, and no other
   * - ``match_busy``
     - High from 4 cycles after a taken record's first beat until its end (entry ended,
       not-stored pulse or discard), and low once no taken record has had its first beat or
       end in the last 4 cycles
   * - ``match_done``
     - The n-th pulse needs n frame done events whose frame and every earlier frame have
       all their entries ended. The last done of a frame with matching on must be followed
       by such a pulse.
   * - ``idle``
     - Low in reset, never high with an entry waiting, high when halted once the running
       queries are out and at the end
   * - Entry port
     - Valid and data held until ready, nothing in reset, no entry more than 4 x
       (``VISIT_MAX`` + 32) cycles after ``halt`` rose

``match_one_bucket`` measures the compare engine. Frame n - 1 holds 200 keypoints in one
bucket, the queries of frame n are all committed before the done of frame n - 1, and ready
is always high, so every entry leaves in the cycle it is offered and the gap between two
entries is the engine's time for the later query. The test fails when a gap exceeds that
query's visits + 16 cycles, or with four streams at once when the span from the first to
the last entry exceeds the sum of visits + 16 over the entries after the first.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``match_random_1s`` to ``_4s``
     - Random streams on 1 to 4 streams over three epochs, with varied backpressure and
       delays
   * - ``match_one_bucket``
     - The compare engine's time per query, above, at ``VISIT_MAX`` 128 and 16
   * - ``match_interleave``
     - Frames n and n + 1 interleaved in ring order, done of n after records of n + 1
   * - ``match_done_race``
     - The last record of frame n - 1 committed one cycle before its done, its exact match
       a query of frame n waiting in the same bucket (design review M5)
   * - ``match_cut``, ``match_cut_interleave``
     - ``MATCH_PTS`` of 16, frames of up to 40 records (M1)
   * - ``match_cut_epoch``
     - A cut frame followed by new settings, and one followed by a frame of its settings
   * - ``match_sparse``
     - Frames with records between empty frames
   * - ``match_capped``, ``match_ties``, ``match_border``
     - Dense buckets with small ``VISIT_MAX``, repeated keypoints, keypoints at the frame
       edges
   * - ``match_epochs``, ``match_discard``
     - Many epochs, some with matching off, and empty frames; 30 % discards
   * - ``match_halt``
     - Four halts with queries waiting
   * - ``match_reset``, ``match_reset_small``
     - Reset with queries waiting and a record in flight, then a run whose keypoints lie
       only in the buckets between those of the first run (M3)
   * - ``match_wrap``
     - Frames with records, 65,529 empty frames, then frames across the frame number wrap
   * - ``match_stall``
     - The records of frames 2 to 6 committed back to back ahead of their dones, as after
       a long write stall, so that records of frame n + 4 wait while the done of frame n
       is due
   * - ``match_backlog``
     - Records of several frames committed back to back after a stall, so that frames wait
       for their regions, the pending places of the stream run out and records wait for
       room. No record within ``MATCH_PTS`` may go unstored
   * - ``match_done_alias``, ``match_done_alias_lag8``
     - The done of frame f held until the last record of frame f + 4 (f + 8 in the second),
       as the ledger gives it when frames share a tag, with frames waiting for their
       regions and records waiting for room. The dones must be taken from the commits of
       later frames, or the run stops
   * - ``match_swap``, ``match_swap_late_done``, ``match_swap_full``,
       ``match_swap_random``, ``match_swap_random_3s``
     - The first record of frame n committed after a record of frame n + 1 (Test plan,
       Previous-frame matching)
   * - ``match_arms``
     - Four or eight output epoch moves with no records between two frames whose 2-bit
       epochs are equal. The later frame must have ``NO_PREV``
   * - ``match_clear_time``
     - Reset with no traffic. Region r of every stream must be free within r + 1 head
       clears of ``2^(BX_W + BY_W)`` cycles and one cycle each, and the test prints when
       each region became free.

Match accuracy
--------------

The third target of previous-frame matching compares the block's int8 entries with two
references on frame sequences whose motion is known. We measure it on the model's records,
which are bit-exact with the block's, so that a run takes seconds, and on the block's own
records and entries in two top-level tests, which take 2 to 3.5 minutes of processor time
each.

``dv/model/gen_sequence.py`` draws one scene from a seed, as ``gen_frames.py`` does, and
renders a sequence from it. Each frame is the one before turned by up to ``--rotate``
degrees, scaled by up to ``--scale`` (relative) and shifted by up to ``--shift`` pixels on
each axis, about the frame centre, with every step drawn from the seed. The scene reaches
half a frame past every edge, so that content moving into view is as dense as the rest, and
every frame is rendered through its whole chain of homographies from the scene, so that no
resampling blur builds up. The sidecar of frame k holds the homography from frame k - 1 into
frame k and names frame k - 1 as its reference, and ``manifest.txt`` lists the frames in the
manifest format above.

``tb_match_accuracy`` runs the model on every frame of a sequence with the caps off and a
fixed threshold, and writes the records in candidate order with ring indices from 0. That
order stands for the ring order. ``dv/model/match_float.py`` then works out every entry by
the matching rules of the matcher specification (buckets, walk order, ``VISIT_MAX``,
radius, sign, ties and ``RATIO``) and measures:

.. list-table::
   :header-rows: 1

   * - Figure
     - How it is measured
     - Target
   * - Agreement
     - Over the queries whose best candidate by exact int16 distance (the sum of squared
       int16 differences over the same visited candidates, with the same tie rule) passes
       the ratio test, the share whose entry names that same record as best
     - 0.99 or more
   * - Precision and recall
     - Entries with ``RATIO`` set, against a float matcher. The float matcher takes the float
       model's descriptors at the records' positions and scales, with its own orientation,
       compares each query with every record of the previous frame within the radius and
       of the required sign, and applies the same ratio rule to squared distances. A match
       is correct when the homography takes the matched keypoint within 2 pixels of the
       query. Recall divides by the queries that have such a keypoint within reach.
     - Both within 0.02 of the float matcher's

The float matcher has no visit cap and no ``MATCH_PTS`` limit. A figure that rests on fewer
than 300 queries, correspondences or ratio-passing matches (``--min-queries``) fails the
run, because one query should never decide it. The script also checks that every walk that
is not capped finds every stored keypoint within the radius, and refuses a radius larger
than the buckets.

With ``--entries E`` the figures use the given entries, one per line as ``<stream> <32 hex
digits>`` with byte 0 first, and every field of every entry is also compared with the rules,
so that any difference fails the run. Record lines may carry the ring index between the
stream and the bytes. The top-level tests ``top_match_sequence`` and
``top_match_sequence_2`` call it like this, on the records and entries that the block left
in memory:

.. code-block:: sh

   python3 dv/model/match_float.py --records R --entries E --manifest M \
       --radius 32 --bucket-shift 5 --visit-max 128 --sign 1 --ratio 164 --match-pts 2560 \
       --min-queries 1000

The script treats each stream's dump as one epoch of output settings with frame numbers
counted from reset. ``--write-entries F`` writes the rules' own entries, and ``--targets
agreement`` prints the precision and recall figures without judging them.

The tests are listed in ``dv/tlm/tests_match.txt``. Every set uses a radius of 32 pixels
(24 in ``tlm_match_small``), buckets of 32 pixels, ``RATIO`` = 164, ``SIGN`` set (clear in
``tlm_match_small``) and ``VISIT_MAX`` = 128 (32 in ``tlm_match_capped``). Unless the table
says otherwise, a step turns by up to 3 degrees, scales by up to 3% and shifts by up to 4
pixels, the noise has a sigma of 1.5 grey levels (3 in ``tlm_match_mixed``), and the
threshold is 65536 (16384 in ``tlm_match_texture`` and ``tlm_match_blobs``).

.. list-table::
   :header-rows: 1

   * - Test
     - Sequence
     - Agreement
     - Entries, precision and recall
     - Float, precision and recall
   * - ``tlm_match_texture``
     - texture, 320 x 240, 4 frames, seed 31
     - 989 of 989
     - 0.927, 0.848 (991 matches)
     - 0.929, 0.848 (989)
   * - ``tlm_match_mixed``
     - mixed, 320 x 240, 4 frames, seed 32, up to 4 degrees and 5%
     - 879 of 879
     - 0.904, 0.857 (878)
     - 0.903, 0.857 (879)
   * - ``tlm_match_blobs``
     - blobs, 320 x 240, 9 frames, seed 33
     - 470 of 470
     - 0.826, 0.905 (471)
     - 0.826, 0.902 (470)
   * - ``tlm_match_small``
     - texture, 160 x 120, 8 frames, seed 34, up to 5%
     - 426 of 426
     - 0.916, 0.907 (428)
     - 0.918, 0.905 (426)
   * - ``tlm_match_upright``
     - mixed, 240 x 180, 6 frames, seed 35, upright, up to 1 degree
     - 994 of 994
     - 0.931, 0.971 (995)
     - 0.933, 0.972 (994)
   * - ``tlm_match_capped``
     - texture, 320 x 240, 4 frames, seed 36
     - 676 of 676
     - 0.833, 0.537 (677), not judged
     - 0.954, 0.901 (993)

Correspondences number 1,084, 927, 430, 432, 954 and 1,051 in the order of the table. The
six tests take about 45 s of processor time after a build of about 30 s.

``tlm_match_capped`` shows what the cap costs. With ``VISIT_MAX`` = 32, 1,202 of its 1,344
walks are capped, and a capped walk, which takes the bucket rows from the top, often stops
before it reaches the true match. Agreement still holds there, because the
int16 reference walks the same capped candidates, but recall falls to 0.537 against the
float matcher's 0.901. The precision and recall target is therefore met only where walks are
not capped, and at ``VISIT_MAX`` = 128 no walk of these sets is.

We chose the shift of 7 from the same data. On the queries of the agreement figure, shifts
of 6, 7 and 8 all agree on every query, so the target alone does not separate them. Over
every query with two or more candidates, ratio test or not, shift 7 agrees at least as well
as the other two in every set, as the table shows. A shift of 6 saturates components above 0.248 of the vector's
length, and a shift of 8 loses resolution.

.. list-table::
   :header-rows: 1

   * - Test
     - Queries
     - Shift 6
     - Shift 7
     - Shift 8
   * - ``tlm_match_texture``
     - 1,454
     - 0.959
     - 0.994
     - 0.989
   * - ``tlm_match_mixed``
     - 1,358
     - 0.953
     - 0.993
     - 0.985
   * - ``tlm_match_blobs``
     - 470
     - 0.985
     - 0.996
     - 0.996
   * - ``tlm_match_small``
     - 569
     - 0.961
     - 0.998
     - 0.996
   * - ``tlm_match_upright``
     - 1,240
     - 0.969
     - 0.998
     - 0.996
   * - ``tlm_match_capped``
     - 1,285
     - 0.925
     - 0.993
     - 0.986
