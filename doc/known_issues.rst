Known issues
============

Every failing test, missed target and missing feature is listed here with its reason.
The test runner and the CI script read the table under Failing tests and report those
tests and targets as known failures, which do not fail CI. Everything else in this file
is a known limit or weakness of the block.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``top_share_small_high_octave1``
     - Pool utilization is 0.837 on the one-octave build, below the target of 0.90, with
       the overloaded stream at weight 3 on small frames (Missed targets, Pool
       utilization on small frames).

Missed targets and missing features
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Reason
   * - Match accuracy on grating sequences
     - The sequences of the suite are texture, mixed and blobs, and they meet the third
       matching target on the model and on the block. On gratings, whose repeated bars
       give many keypoints of nearly equal descriptors, the int8 entries and the float
       matcher are both mostly wrong, and the gap between their precisions can pass
       0.02. We ran ``tb_match_accuracy`` outside the suite with ``+kind=grating``, 320 x
       240, 3 frames and a radius of 32 on six seeds. At seed 41 (threshold 1048576) the
       entries by the matching rules had a precision of 0.203 on 306 ratio-passing
       matches and the float matcher 0.168 on 399, a gap of 0.035. At seed 45 (threshold 65536) the gap was
       0.027 on 136 and 140 matches, too few for the script to judge. Seeds 42 to 44 and
       46 stayed within 0.02, at precisions of 0.11 to 0.34. Agreement of the int8 and
       int16 best matches held on all six (0.9925 at the lowest). No test of the suite
       runs a grating sequence.
   * - Pool utilization on small frames
     - With one stream overloaded, weights 3, 1, 2 and 2, the overloaded stream on 128 x
       64 frames with its points at cell sizes 2 and 3 and the others on 64 x 64 frames
       offered 0.60 of their shares, all at a line period of 248 cycles, utilization is
       below 0.90 in most runs. On the default build it was 0.853 to 0.926 at weight 3
       (3.88 to 4.33 shares offered, 3 of 13 seeds at 0.90 or more) and 0.871 to 0.914
       at weight 1 (5.03 to 5.08 shares, 6 of 13), and on the one-octave build 0.793 to
       0.848 at weight 3 (3.93 to 4.42 shares, none of 13). The seeds of
       ``top_share_small_high`` and ``top_share_small_low`` give 0.925 and 0.907, so
       those tests pass. The figures of every seed are in Top-level test plan, Features
       and tests. The streams within their shares lost no point in any run. The
       overloaded stream can hold at most two engines, because a claim on a stream and
       scale is exclusive (Dispatch specification, Bounded wait) and its points lie at
       two scales. The third engine then runs only the points of the other streams,
       which at 60 % of their shares fill 1.1 engines on average at weight 3 and 1.6 at
       weight 1 but arrive in bursts at the top of each band of cells, so it idles
       between bursts. On the one-octave build, whose overloaded stream has no point at
       another scale, the least busy engine of a run was at 0.57 to 0.78. On the default
       build about one point in 15 of the overloaded stream lies at cell size 5 at
       weight 3, which gives it a third claim now and then. The claim follows from the
       single read port of a store, so the scheduler cannot give the third engine to the
       overloaded stream.
   * - Layout runs not made again
     - ``make pnr`` lays out the 45 runs of ``syn/pnr_runs.txt`` and fails if any of
       them misses a check. Every input of a run is driven by a ``BUFx2`` and every
       output drives 10 fF (Implementation, Constraints). With them, 31 runs pass at the
       current RTL and configuration (Implementation, Layout runs): 20 laid out by
       ``make pnr`` at ``f4cc0de`` and ``f7434d8``, and those of ``bs_iig``,
       ``bs_regs``, ``bs_wr``, the ``bs_sched`` glue, ``bs_ori_sector`` and the six runs
       of ``bs_match`` at earlier commits. The 13 runs of ``bs_det_filter9``,
       ``bs_det_filter39``, ``bs_det_filter51``, ``bs_det_read``, ``bs_det_glue``,
       ``bs_nms_rows``, ``bs_nms_glue``, ``bs_msr_scale2``, ``bs_msr_scale4``,
       ``bs_msr_scale5``, ``bs_ori_haar``, ``bs_desc_acc_prod`` and ``bs_sri`` passed at
       earlier commits with an ideal input edge and no load and have not been laid out
       again with the port drive and load, so ``make pnr`` may fail on them. The
       ``bs_nms`` glue run of ``02a3c75`` also had the solve cut after stage 8, so its
       ports are not those of the current RTL. ``bs_sri`` and ``bs_desc_acc_prod`` were
       started at ``f7434d8`` and stopped by the kernel for lack of memory in detailed
       routing. ``bs_nms_solve_cof`` holds stages 1 to 9 since the solve was cut after
       its products (51,943 cells). Its run at ``f7434d8`` ended global routing at -2.6
       ps of setup at WC, from the entry port ``ent[274]`` through the ripple carry of
       the magnitudes of stage 1 to ``mag1[8]``, and was stopped in detailed routing to
       free memory. ``e80a19f`` made that negation a prefix OR, which took the path from
       +211.8 to +288.6 ps after floorplan, but that RTL has not been laid out, so
       ``make pnr`` fails on ``bs_nms_solve_cof`` until it has. Its last passing layout,
       at ``73cf453`` with +39.5 ps, had the cut after stage 8. The ``bs_sched_e3``
       netlist of the gate-level runs has not been made again since ``02a3c75``, and of
       the solve halves only the ``bs_nms_solve_quot`` netlist of ``f7434d8`` has run
       (``make gate`` passes).
   * - Paths between layout runs
     - A pin cut between two runs has the budget of a block port on each side, 30 % of
       the period outside it, except the pins between the matcher's glue and its RAM runs,
       whose two parts add up to one period (Implementation, Constraints). A path that
       crosses any other cut is therefore timed only in halves, whose sum may reach 140 %
       of the period, and no run times the wire between two runs. The assembled block is
       not shown to meet 425 MHz on such paths.
   * - CI time, ``make ci``
     - The aim is half an hour. At ``46ad2c5`` a full run with three jobs on a clean
       clone and an empty ``HOME`` took 70.4 minutes and 12,465 processor seconds, while
       other work kept the eight cores at a mean load of 9.7 (Top-level test plan, Time
       of a full run). That is about 104 minutes of work for two cores, over the 90
       minutes that CI allows, so a two-core machine would not finish it in time. The 100
       tests of the default top-level build take about half of it (6,122 processor
       seconds), and the compiles another quarter. At ``5bc0659`` ``.ci/run`` on a clean
       clone with an empty ``HOME`` passed in 36.5 minutes on eight cores and used 16,924
       processor seconds (user and system time), about 141 minutes for two cores. It has
       not been run on two cores, and how much of the processor time is due to the load
       has not been measured.
   * - Gate level, ``make gate``
     - Every run passed at its own commit, all of them on a finished layout except the
       whole units ``bs_sched``, ``bs_nms`` and ``bs_match``, which pass on a synthesis
       (Implementation, Gate-level simulation). Of the units changed at ``53fc8fd``,
       ``bs_wr``, ``bs_regs`` and ``bs_iig`` pass on their new layouts and ``bs_sched``
       and ``bs_match`` on their syntheses at that commit. ``bs_sched_e3`` (three engines)
       was not synthesized again and has not run on the current RTL.
       ``tb_nms_gate`` sends a single frame with one peak, so the ``bs_nms`` netlist is
       not run with more than one stream, a threshold or a reset in mid-traffic. The glue
       runs have no testbench of their own. The sub-unit testbenches compare the netlist
       with the RTL, so they find a netlist that differs from the RTL and not an error
       that both share. The top-level test on the synthesized layout build and its limits
       are listed under Limits and weaknesses.
   * - Formal depth
     - ``bs_match`` has no proof task. Its bound checkers (``bs_match_sva``,
       ``bs_match_engine_sva``) run in simulation only, and a SymbiYosys harness of the
       unit at a small size has not yet closed its induction.
       Fifteen proof tasks of eight files are unbounded, by k-induction. No sample is
       read from a retired row
       of one store ring at 6 slots and 4 columns, for both ring kinds. The admission
       queues pop every admitted point once, in order. On ``bs_sched``, claims are
       exclusive, every pop is accounted for, and the wait is bounded at the design's
       bank of 8 points. In ``bs_wr`` at two streams and one or two engines, every
       accepted record's slot is released once and the record is resolved once, with a
       writer's reason. ``wr reset`` and ``wr reset2`` prove the same with reset free in
       any cycle. They assume that the engines, the scheduler's credits and the
       interconnect share the writer's reset, so that no record is resumed, every slot
       is free and no burst from before a reset is answered after it. ``bs_norm`` gives
       exactly one record for every vector of sums, also with reset free in any cycle
       (``norm reset``), where ``bs_desc`` is assumed to share the reset and start the
       next vector at beat 0.
       ``bs_desc`` gives every point it accepts one ``haar_done`` pulse and either one
       abort or one vector, in acceptance order (``desc prove``). That proof takes the
       whole unit, but its sums, read positions and response data are not checked, and
       the lane is assumed to answer in order with at most 40 reads outstanding.
       ``desc reset`` proves the same with reset free in any cycle, where the lane is
       also assumed to answer no read made before a reset. ``bs_ori`` offers every
       point it accepts to ``bs_desc`` once, in order, with its own slot and fields, and with ``lost`` set
       exactly when one of its responses failed (``ori prove``), under the same lane
       assumption and reset. In that proof the final CORDIC's results are free, so the
       angle, cosine and sine of an oriented point are not checked, and neither are the
       lattice read positions or anything computed from the response data. Only the
       upright point's angle, cosine and sine are. ``ori reset`` proves the same with
       reset free in any cycle. It assumes that the lane answers no read made before a
       reset, because ``bs_ori`` passes every lane response into its pipeline and into
       ``lost_q`` whether it holds a point or not.
       ``bs_sri`` shares the engine's reset and clears its valid flags with it, but
       that is read from its RTL and not proved. ``bs_adm`` with ``bs_sched`` is a
       bounded proof to 40 cycles. The point register of the upright build is proved
       with reset free in any cycle and the ready of ``bs_desc`` free
       (``engine_upright prove``), so each link of the engine's part of the
       exactly-once chain, from dispatch to the vector or the abort, is proved in both
       builds. The links are joined by argument and not in one proof. That the
       neighbours share the reset of ``bs_desc``, ``bs_norm`` and ``bs_wr`` is read
       from the RTL and the integration, not proved. The reset covers of ``desc``,
       ``norm`` and ``wr`` reach a reset in mid-traffic and the first cycles after it
       with free stimulus, but not the vector, record or resolve of a point or record
       taken after the reset. The orientation
       cover, like the descriptor cover, reaches its statements only with a
       fixed stimulus, because an oriented point takes 319 cycles to its result. The
       descriptor cover
       reaches its statements only with a fixed stimulus (the lane at its 11 cycles,
       one point accepted out of reset and a second one at a set cycle), because one
       point takes 617 cycles to its last beat. The writer proof runs at one and at two
       engines (``wr prove`` and ``wr prove2``), so records of two engines that end in
       the same cycle are proved in ``make formal``, but three engines, as in the
       default build, are not. The ring room, halt, the ring address and the window
       check are free in the writer proof, which covers every drop decision but proves
       nothing about the address arithmetic. The writer cover reaches an ``EMITTED``
       resolve of the watched record at cycle 32 only with a narrowed stimulus (one
       record, a fixed configuration, two ring addresses and responses as soon as they
       are due). With the stimulus of the proof, btormc slowed to about 15 s of wall
       clock a step on shared cores and was stopped at step 28, and smtbmc with Yices
       took over a minute a step past step 25. The ``norm`` cover starts a vector
       whenever the unit is idle, so it reaches its records only with back-to-back
       vectors. The writer, normalization, descriptor, orientation and store proofs
       take their neighbours' behaviour as assumptions, asserted in simulation only.

Limits and weaknesses
---------------------

Tests:

- The float and recall tests of the model each pool pairs of fixed seeds (``seed``,
  ``seed + 100`` and so on), from 2 pairs of 320 x 240 pixels to 90 pairs of 160 x 120.
  ``compare.py`` fails a set with fewer than 200 matched points or 500 correspondences.
  On the seeds of the suite every set has at least 1,144 matched points and 549
  correspondences, so one match moves recall by less than 0.002, and every set meets
  every target.
- The recall of the small sets stays close to its target. We ran every set outside the
  suite on four other seed bases, with each seed 30, 50, 1,000 or 2,000 higher (the last
  two share some seeds with ``tlm_float_blobs``, ``tlm_float_texture`` and
  ``tlm_float_upright``). Of these 36 runs, 34 met every target. ``tlm_float_blobs``
  with seeds 50 higher missed recall by 0.038 at precision 0.8 and by 0.031 at 0.9 on
  534 correspondences, and on all five bases the engine's recall on blob pairs is below
  the float model's at precision 0.7, by 0.009 to 0.019. ``tlm_float_texture`` with
  seeds 1,000 higher missed by 0.111 at precision 0.9 (engine 0.017, float 0.128 on 587
  correspondences). Both models' precision stays close to 0.9 over their first hundred
  matches there, and one wrong match among the engine's first ten moves the largest
  recall at that precision from 75 matches to 10.
- No row of the mutation table is drawn on ``bs_ram_1r1w_late``, which came after the
  matcher's rows were drawn.

Matching:

- The bound on the switch to new output settings after a write stall (Interface,
  Previous-frame matching) is shown only by ``top_match_write_stall`` and
  ``top_match_bvalid_stall``, which allow one region clear per waiting frame. With
  ``bvalid`` held low for 32,000 cycles the switch came 3,933 cycles after the last record
  of the old settings with two queries waiting. No proof covers it.
- A capped walk visits the newest ``VISIT_MAX`` keypoints of the walked buckets, not the
  nearest. With ``VISIT_MAX`` 32 on 320-pixel frames (``tlm_match_capped``), 1,202 of
  1,344 walks were capped, and the recall of ratio-passing matches against the
  homography was 0.537 where an uncapped float matcher reached 0.901. That test judges
  only the agreement of the int8 and int16 best matches.
- After reset the heads of a stream's regions are cleared one region after the other. At
  full size region 2 is free by cycle 6,563 at the latest, and within the ingress
  contract the first record of the frame that takes it reaches the matcher at cycle 7,043
  at the earliest, so no record waits for these clears. Regions 0 and 1 have larger
  margins, and in the layout build every clear ends before cycle 1,540 (Matcher, Load
  contract, gives every figure). These bounds are worked out from the RTL and the
  specifications. ``match_clear_time`` measures the clears without inserts, and
  ``top_match_reset_fast`` runs the smallest legal frames from reset on, where the first
  records came more than 1,100 cycles after the latest free times of their regions. That
  test has one point a frame, so few inserts slow the clears, and it does not run the
  layout build.
- A released region is cleared in the same way, in 2,049 cycles at full size. The load
  contract shows that the last record of frame n - 1 comes before the first record of
  frame n + 1, but not that the region of frame n - 2, which frame n + 1 takes, has been
  released and cleared by then. Its release waits for the done marker of frame n - 1 and
  the queries ahead of it, and its clear follows. A first record that comes earlier
  waits in the pending queue with the records behind it, and once the stream's 16 places
  are taken or reserved the writer holds its next records. Whether that can happen
  within the ingress contract without a write stall, and so slow the stream's output,
  has not been worked out. With a monitor outside the suite, over 24 default-build
  tests with matching on, a stream had at most 3 places in use without a write stall and
  7, counting reservations, in ``top_match_capped`` under AXI backpressure.
- A done marker leaves a stream's query order only when the compare engine holds no query
  of any stream (Matcher, Query order). While other streams keep the engine busy, the
  marker waits, and so do the queries behind it and the release of a region. Neither
  specification bounds that wait. In ``match_table_streams`` with seed 2007, where four
  streams send a record about every ten cycles, far above the pool's rate, the marker of
  frame 2 of stream 0 waited about 1,400 cycles after its frame's last query. A frame
  that then finds its region still held waits, and the stream's later records wait in
  the writer once its pending places are used. The table testbench sends a record of
  frame f only once the marker of frame f - 2 has left, which it reads inside the unit,
  so its paced tests do not run into this.
- The unit testbench holds the done of frame f until the unit has taken the done of frame
  f - 4, because its frames are far shorter than the ingress contract allows. In
  ``match_wrap`` the dones of empty frames come every 4 to 12 cycles, and with seed 1000
  the records of frame 3 waited about 4,000 cycles for their region's clear after reset.
  Only ``match_done_alias`` and ``match_done_alias_lag8`` give the matcher the done of
  frame f after the records of frame f + 4 or f + 8, as the ledger can after a long write
  stall (Scheduler, Ledger). The count of waiting dones is wide enough for every frame
  number (Matcher, Insert pipeline), and ``a_pending_done_range`` and
  ``a_pending_done_count`` check it.

Layout:

- The thinnest hold margins with the port drive and load are 4.1 ps at BC on
  ``bs_iig`` and 4.6 ps on ``bs_nms_fifo``, both into a macro, the second from an input
  port. ``bs_nms_rows`` needs 15 ps more hold margin on its input ports in the repair
  (``HOLD_PORT_MARGIN``), and its detailed route peaked at 14.9 GB, so ``make pnr`` can
  run it beside little else on a 24 GB machine.
- ``make pnr``'s memory rule (Implementation, Running the flow) does not keep runs
  started close together from reaching their detailed routes together, and a test
  build or synthesis beside it takes memory it does not know of. The kernel then stops
  a run, which fails and must be run again (``make pnr PNR_RUNS=<run>``).

Front end:

- A stream that breaks its own line period can have rows overwritten while the
  detector reads them. Only that stream's responses are affected, and it shows as
  timing errors rather than detector overruns.
- A stream's line period must be at least the detector row time of its previous frame,
  because up to 15 tail rows of that frame finish under the new period. Frames must be
  at least 32 lines high.
- The suppression row RAMs take 320 ``fakeregfile_128x64`` macros at full size, which
  are many to place.
- With one detector lane, as in the layout build, ``bs_nms_rows`` takes the last column
  of the previous beat as the left neighbour of a centre in column 0, because its two
  held window columns count as live from the beat at column 1 on. A response marked
  valid in column 0 can then win against a column of another row or stream. The
  detector never marks column 0 valid (its smallest filter radius is 4), so no output
  of the block is affected, and with two lanes column 0 is never a centre. We found
  this by reasoning and saw it on the RTL with a directed probe outside the suite: in
  a frame of 8 x 4 with every response 1 and valid, a response of 100 in map 1 at
  column 0, row 2 leaves as a maximum at x = 0, y = 2. ``tb_nms_rows_gate`` keeps
  column 0 invalid.
- ``fe_reset_open`` catches a stale suppression entry after reset only when that entry
  passes the sub-pixel check, so it resets right after an octave 1 candidate leaves.
- The epoch-only start token of a disabled frame is checked at the top level
  (``top_rearm_disabled``, ``top_rearm_discarded``, ``top_rearm_wrap``) and, in the
  front-end testbench, only by ``fe_refuse_disabled`` and ``fe_refuse_reset``.
- ``fe_tb`` has no ``bs_adm``, so ``fe_one_beat_frame`` moves the threshold after the
  frame that ends on its ``tuser`` beat with the testbench's own copy of the admission
  loop. ``THRESHOLD`` after such a frame is read only at the top level
  (``top_sof_short_line``).

Store and dispatch:

- A point dispatched less than ``FAST_ROWS`` (3) row periods ahead of its deadline can
  lose a row to a cut that comes after its dispatch, and is dropped as ``ROW_LOST``,
  because the scheduler cannot know the cut frame's last row in advance (Design review,
  S10). In two cut frames of ``msr_cut_deadline``, 11 of 11,241 stored rows read at the
  end of the time left by that rule were lost.
- A narrow frame that follows a cut frame has its Haar rows held back while the cut
  frame's last row is replayed, and they start in a burst once the Haar side queue
  drains: five rows within about 220 cycles at s0 = 2 and ``MAX_WIDTH`` = 1280 after a
  64-pixel frame at a 64-cycle line period. They retire the cut frame's rows faster than
  the deadline contract allows, by two rows more than ``FAST_ROWS`` covers, so a point
  of the cut frame dispatched less than five row periods ahead of its deadline can be
  dropped as ``ROW_LOST`` (Interface, Pixel ingress, gives both bounds). No test measures the burst's losses (``msr_cut_next`` reads
  the cut frame's rows only at its closure).
- The Haar side queue stops and skips replays when it comes within 48 entries of full,
  which no next frame of any width reaches at a line period equal to its width (the store
  specification gives the counts), or when four frame ends wait, which takes four frames
  ending during one replay. Their flushed rows are then lost. A frame end that finds all
  four places taken displaces the newest waiting end, whose frame is closed at once
  without its flushed row. ``msr_cut_fill`` fills the queue of s0 = 2 to 167 of the 208
  events at which it is full, ``msr_cut_overfill`` passes that level at s0 = 5 with
  frames of two lines, and ``msr_cut_displace`` and ``msr_cut_displace_drain`` displace
  an end. At the top level only s0 = 2 can be reached within the line period and blanking
  rules, and only behind a cut frame of about 1,000 pixels or more. At best the first of
  the five frames that end during the replay cuts the frame with its ``tuser``, and each
  of the others starts at least two line periods (128 cycles at a width of 64) after the
  one before. The last one therefore starts at least 512 cycles after the cut, and the
  replay lasts about C + 17 cycles (657 at 1,280 pixels and s0 = 2, 444 at s0 = 3). The
  cut frame must have at most 21 complete lines. Otherwise its end token waits in the
  detector for at least one of its rows, about as long as the replay, and the ingress
  takes only the first frame after it (Interface, Pixel ingress). None of these frames
  has a point, so a displacement never drops a point at the top level.
  ``top_cut_displace_store`` displaces an end in this way. Run once with ``+periods=1``,
  which puts the short frames one line period apart against the blanking rule, it
  displaces the same end at s0 = 2, 3 and 4 and matches the model. At s0 = 5 the replay
  is over before the fifth end, because the second short frame waits for the arm of the
  64-cycle line period and starts 106 cycles after the first, not 64.
- A frame that starts at a store scale while four frame ends wait there is refused by
  that scale, so that a frame end that displaces another never follows events of its own
  frame (store specification, Full queue, Refused frames). The scale stores nothing of
  it, and its points of that scale are dropped as ``ROW_LOST``. This needs four frames
  ending during one replay and a fifth one starting before the Haar side takes the first
  of their ends. ``msr_cut_refuse`` refuses a 64-pixel frame with a sampled line at
  s0 = 2 in this way. ``top_cut_displace_events`` reaches the refusal at the top level at
  s0 = 2, with stream 0 breaking only the blanking rule, and matches the model. Within
  the line period and blanking rules no start of frame finds four ends waiting. No
  top-level test has a refused frame's end displace a waiting end, because that needs
  frames closer than one line period, which the detector's token places can refuse. The
  frames refused at the top level have fewer than 22 lines and so no points, so no
  top-level test counts a ``ROW_LOST`` from a refusal.
- In ``top_cut_replay`` a 640-pixel frame cut at line 60 by a 64-pixel frame at the
  smallest legal line period keeps 31 of the 44 records that the same cut frame has when
  a whole frame of its own width follows. The other 13 are dropped as ``DEADLINE``,
  because the narrow frame's line period shortens their deadlines, and ``ROW_LOST`` (39)
  stays below the reference (74). Followed by a 64-pixel frame that ends during the
  replay, the cut frame has all 44 records and is done with no frame after it.
- Points that find their stream's ring full wait in their queues for as long as their
  rows are kept, and rows are only retired by later lines of the same stream. When the
  camera stops after a frame while software leaves the ring full, those points are never
  dropped and the frame's ``FRAME_DONE`` does not come until software reads the ring. With a
  ring of 6 left full, 18 of a frame's 24 admitted points stay queued 400,000 cycles
  after the frame, so ``top_ring_thresh`` caps that frame at the ring size. This follows
  from the interface, which drops such points only once they can no longer meet their
  deadline.
- Lines received after a cut frame's last complete sampled line (a partial block or the
  line that was cut) are not used, and the flushed row takes them as zero.
- A start of frame writes the tag's column count into the frame table three cycles
  after the tag's ``fbase_valid`` rises. A read of that tag in those cycles judges its
  columns by the tag's previous frame (by zero after reset). A row can then be judged
  not needed, with ``rsp_row_ok`` set and zero data, where the new frame's own column
  count makes it needed and not live, or the other way round. The store specification
  decides from the new frame's geometry. No row of the new frame is live that early and
  none of its points has been detected yet, so an engine never meets the window, but
  the free-running reads of ``tb_msr_scale_gate`` do.
- Store slots keep a live flag and a frame tag but no row number. The full tags are
  kept and checked by the ring checker in simulation only. The read port is right
  because a row completes live at least two cycles after its start, so that a read
  checked against the old tag of a slot never meets the slot's new row. A line of one or
  two beats would break that. Such a frame has no points, and a read for another frame
  fails the tag compare, so no read depends on it.
- The ledger counts by 2-bit frame tag, so a record held in ``bs_wr`` by a very long
  write stall across four 32-line frames shares its count with a later frame, and the
  two frames report done together. ``top_ledger_stall`` holds ``wready`` low for six
  frame times over nine 32-line frames and passes. The testbench's own ledger counts by
  frame number. Up to 16,382 frame ends can wait on one tag (``sched_ledger_stall``
  reaches 12), which is a stall of more than 65,000 frames.

Engines and writer:

- A ring holds at most 32,768 records, because indices count modulo 2N in 16 bits. The
  ring epoch is 2 bits, so a consumer write held back across four ring changes would
  be taken.
- With 300 cycles of write response latency the writer manages about one record per 25
  cycles, limited by 8 outstanding bursts. The pool needs one per 214.
- One engine is 181,442 standard cells after synthesis (``bs_ori`` 83,159, ``bs_desc``
  65,379, ``bs_norm`` 32,902), large for the reduced layout build, and its synthesis
  takes over half an hour on a loaded machine.
- In the pooled model sets, 17 of 22,492 oriented records have an angle more than 1
  degree off the float model's, 5 of them more than 10 degrees and the largest 137.5
  degrees (``tlm_float_wide``). Either a heavily weighted Haar sample lies on a bin edge
  and falls in the other bin, or two sectors far apart have nearly equal sums and the
  engine's rounding picks the other one. Such a point loses most of its 64 components,
  which is most of what ``tlm_float_blobs`` loses (0.9916 of components within 2 LSB,
  0.9988 at the record's own angle).

Testbench:

- ``top_reg_reset`` writes every read-write register with ``pstrb`` 0101, which always
  strobes byte 0, so it cannot see unstrobed bytes lost in a register whose fields all
  lie in byte 0 (``IRQ_ENABLE``, ``CTRL``, ``CFG``). ``regs_rw_strobes`` covers
  ``IRQ_ENABLE`` and ``CTRL`` in ``tb_regs``, and ``regs_apb_s1`` and ``regs_apb_s2``
  write the shadow registers with random strobes.
- In the ``top_match_*`` tests a frame with more records than its record ring has
  indices holds a ring index twice. The scoreboard's rule check then skips the position,
  sign and distance of the best match for the entries concerned and reports their count.
  Those entries are still compared bit for bit with the model.
- ``top_match_random`` arms new settings on a stream in half of its frames after the
  first, and the first frame of new settings has no previous frame. Over 38 runs of it
  outside the suite (default, layout and one-engine builds), 4,330 of 6,306 entries had
  ``NO_PREV`` set and 1,305 found a match.
- ``make gate-top`` runs ``top_streams`` and ``top_match_streams`` on the synthesized
  layout build in Verilator with the netlist rewritten by
  ``dv/gate/netlist_assigns.py``, one assignment per cell, because Verilator needs about
  14 GB for the cell instances. The rewriting is run only by ``make gate-top`` and
  ``make gate-verilator``, and checked cell by cell against the platform's models by
  ``make gate-cells``, all outside CI. The reset check in Icarus uses the cell models
  themselves but needed 8.8 GB without the matcher, so ``make gate-top`` must be given
  ``GATE_TOP_MEM_KB=12000000``. With the matcher the verilation alone needs more than 6
  GB (about 7.6 GB) and Icarus about 9.8 GB. The netlist build of the testbench leaves
  out the bound checkers, the admission replay and the frame ledger, which read
  ``bs_top`` inside (Implementation, Top-level netlist).
- In the standalone ``bs_msr_scale`` runs the Haar read port has the interface's default
  width of 28 bits a value, and the four 32-bit values of a response are cut to their
  low 112 bits, so ``tb_msr_scale_gate`` never compares HY of value (1, 1) of a Haar
  read, on the netlist or on the RTL.
- In the checker of a store scale (``bs_msr_scale_sva``), ``a_refuse_at_four`` and
  ``a_refused_silent`` are bound to the refusal of the same cycle (``cur_refused``), so
  they restate the two lines that set and apply it and cannot fire on a wrong count of
  waiting frame ends. A copy of the RTL without the decrement for a displaced end passes
  ``msr_cut_refuse``, ``msr_cut_displace`` and ``msr_cut_displace_drain`` with the
  testbench of ``8d1d31d``, and ``a_ends_bound`` does not fire. The store testbench
  now compares the count in every cycle with the ends waiting in ``bs_msr_hold`` and
  the one on its way there, and fails that copy in ``msr_cut_refuse`` and
  ``msr_refuse_displaced``. ``msr_refuse_take`` passes on it, because no end is
  displaced there.
- The top-level model does not time the detector, so it predicts a frame refused at
  ingress only from the points a test gives it (Reference models, Frames refused at
  ingress). Only ``top_cut_displaced`` refuses frames at the top level, only
  ``fe_refuse_short``, ``fe_refuse_disabled`` and ``fe_refuse_reset`` in unit tests, and
  ``tb_iig_gate`` at gate level. Of these, only ``fe_refuse_reset`` resets the ingress
  while tokens are held, and it runs in the two-lane build only. None of its three
  resets comes near a ``tok_pop``. A copy of its testbench that keeps the resets in
  mid-traffic from ``bs_iig`` or from ``bs_det`` fails the test. Kept from ``bs_nms``
  alone they let it pass, so this test does not show that suppression is reset. No RTL
  fault of the token count has been run against it.
- The orientation testbench does not check that ``bs_sri`` sends no store read while in
  reset. Only ``tb_sri_gate`` does, on the netlist in ``make gate``, on the RTL in
  ``make gate-rtl`` and as ``sri_gate_rtl`` in mutant runs (row 41).
- The admission replay needs the model's candidates, so on a stream it stops at the
  first frame with an ingress fault that the model does not follow (every one but the
  cuts of ``send_cut`` and the frames without a complete row), until the next reset.
  There, as before, a record of a point that the model caps is accepted while the stream
  has as many queue-full rejections.
- The model's threshold loop counts the points its own caps admit. On a stream with
  queue-full rejections and a threshold that moves, its later thresholds differ from
  the block's, and the replay reports candidates the model does not predict, a limit of
  the model rather than of the block.
- The probes of the admission replay and the frame ledger read ``bs_cand_if``,
  ``bs_q_if``, ``bs_disp_if`` and ``bs_credit_if`` by their instance names in
  ``bs_top``, and every test fails if they are not found.
- The recall of ``top_accuracy`` is read from 95 correspondences, where one match is
  worth 0.011.
- A unit synthesized on its own gets the default widths of its interface ports, so the
  ``bs_sri`` netlist reads a Haar block as 112 bits zero-extended into four 32-bit
  words. ``tb_sri_gate`` checks that netlist as it is, and no gate-level run covers the
  Haar port that ``bs_top`` builds.
- ``tb_sri_gate`` sends reads that are not constant only to stores its engine holds,
  because the checker of ``bs_sri`` asserts that, so ``rsp_ok`` = 0 for a read that is
  not granted is not tested at gate level.
- ``tb_sched_gate`` runs the one engine of the layout build. With one engine every
  claim belongs to engine 0, so exclusive claims between engines are tested at gate
  level only by ``tb_sched_pool_gate`` on its three-engine synthesis. On a full-size
  netlist (``make synth``, 4 streams and 3 engines) its pool traffic uses engine 0
  only and accepts any position of the engine pointer after reset. That case has not
  been run, although ``make synth`` at ``525495e`` made a full-size ``bs_sched``
  netlist of the current RTL.
- ``tb_sched_pool_gate`` checks the one reading of the dispatch rule that the
  specification gives (Test plan, Assumptions). Its watermarks and ring space stay
  fixed, both banks stay enabled, no head goes stale and no engine aborts a point.
  Heads of a new epoch are shown only once ``out_epoch`` has moved, so the epoch flag
  and the cycle in which a new weight applies are not seen by a decision at gate level.
  ``tb_sched_gate`` has a full ring, a stale head and two new epochs with one engine,
  and no gate-level run has watermarks that move, so a time left that changes while a
  head waits is not checked at gate level. No gate-level run of ``bs_sched`` aborts a
  point. Run on the RTL of ``02a3c75`` against the six scheduler rows of the mutation
  table, each applied to a copy, ``tb_sched_pool_gate`` catches all six: rows 37 and 38
  by a predicted dispatch or drop, 7, 54 and 55 by the bound checker, and 31 by the
  check after reset. The mutation table names the unit tests that catch each row.
- At weight 3 the overloaded stream of ``top_share_high`` is offered 2.35 shares, not
  five, because the texture yields about one candidate per 150 pixels and no legal line
  period delivers more with 320-pixel rows. ``top_share_low`` offers 5.09 shares at
  weight 1. The small-frame tests offer 3.88 and 5.08 shares.
- Verilator 5.052 can apply two nonblocking assignments that one process makes to one
  variable in one time step in the wrong order. A small module shows it where a loop's
  body ends with an increment after ``@(posedge clk)`` and the next pass starts with a
  reset, and a task with a set before and a clear after its ``@(posedge clk)`` called
  in a loop loses every set after the first. Every testbench has been searched, and
  each now makes at most one such assignment per variable and time step.
- Icarus 13 can leave an ``always @(negedge clk)`` block in the middle, run another
  process waiting on the same edge, and come back. Every gate-level testbench therefore
  changes reset, inputs and reference state 0.3 ns after a checker's falling edge and
  reads outputs on the falling edge or 0.1 ns after the edge before, never at the
  rising edge that moves them. The testbenches that compare with the RTL sample and
  drive in one process. Every gate-level testbench follows this rule, and
  Implementation, Gate-level simulation gives the netlist on which each passes.
- The match scoreboard knows a committed record by its frame number and ring index, and
  a ring index counts modulo twice the ring size. A frame that commits more records than
  that gives two of them one index, and the scoreboard then pairs written entries with the
  model's wrongly and looks up the wrong record as a best match. We saw this with record
  rings of 2 to 4 and uncapped frames (``top_match_random`` seed 125 with ``+full``):
  all 30 errors were of this kind, and on every stream the written entries were, byte for
  byte and in order, a subsequence of the model's. The ``+full`` runs therefore cap a
  frame at twice its record ring. The other random runs draw rings of 2 to 64 records and
  rely on no frame committing more than twice its ring size.
- In ``top_match_random_1``, ``_2``, ``_reset`` and ``_layout`` no record ring becomes
  full. Most frame boundaries re-arm the stream, so 237 of the 357 entries of ``_1`` and
  ``_2`` have ``NO_PREV``, and a stream's frames alternate between scene kinds, so a
  match that is found is rarely a true one. Full record rings with matching on are
  reached by ``top_match_random_full`` and ``_full_2`` only, where points wait for
  software and none is dropped as ``RING_FULL``.
- The ring reader learns when each arm is taken from ``EPOCH`` read before and after it,
  and gives the arm's ring the next ring epoch when the arm moves the ring. The drain
  time-out that these reads avoid was reproduced only on a build with another engine
  latency, so no test of the current build exercises it.
