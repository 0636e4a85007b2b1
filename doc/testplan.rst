Top-level test plan
===================

The top-level testbench drives ``bs_top`` only through its ports, the way an SoC and its
firmware would, and checks every record against the transaction-level model. It is a
set of plain SystemVerilog classes in ``dv/top`` around one module, ``tb_top``, which
instantiates the block with the parameters of the build. Expected values come from the
model (``dv/tlm``) and from the rules of the Balasore-SURF interface and the unit specifications, never
from the RTL. Besides the ports, the testbench watches a few interfaces between the units
through probes bound into them (``bs_tb_probes.sv``): what reaches admission, what it
queues and pops, what is dispatched to the engines and which record slots come back. It
never drives them.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Component
     - Function and checks
   * - APB driver
     - APB4 transfers with a shared lock, so that tests, the ring reader and the
       interrupt handler can interleave. Register helpers carry the firmware names
       (``bs_stream_config``, ``bs_stream_arm``, ``bs_ring_pop``, ``bs_stream_stats``).
       ``bs_stream_stats_clear`` keeps the counts read just before a ``STAT_CLEAR`` and
       adds them to every later ``bs_stream_stats`` of the stream, as firmware that keeps
       totals would, so that the end-of-test checks still apply.
       Every transfer waits for ``pready`` and fails on an unknown response.
   * - Cameras
     - One per stream. A frame starts a line every ``LINE_PERIOD`` cycles, also across
       frames, and never waits. ``tready`` must be high whenever ``rst_n`` is high and
       low in reset. Faults can be injected: short line, long line, early ``tuser``,
       early line start, extra lines, a row without ``tlast``, a frame that stops after a
       given row (so that the next frame's ``tuser`` cuts it), and lone ``tuser`` beats
       right before the first pixel of a frame.
   * - AXI memory
     - Accepts AW and W with random ``awready`` and ``wready``, answers B after a random
       latency (in order per ID), and can answer chosen bursts with SLVERR. It checks
       the fixed AW fields, 16-byte alignment, at most nine beats, no 4 KB crossing,
       ``wlast`` and ``wstrb``, stable payload while waiting, at most 8 bursts
       outstanding and quiet outputs in reset. Its reset stands for the interconnect's.
   * - Scoreboard
     - Maps every burst to a slot of its own stream's ring (the AXI ID is the stream)
       and checks it against the stream's window. A slot becomes a record when all 144
       bytes are written. Each record is checked for structure (scale code, flags,
       upright angle, position inside the frame, frame number, refined scale within
       half a step, descriptor length 32767, sum of magnitudes at least the magnitude
       of the sum), for duplicates by (stream, frame, scale, x, y), and bit-exact
       against the model's record of the same key. Only a point that the admission
       replay admitted may have a record. Where the replay has stopped (below), a record of
       a point the model rejects by a cap is an error only on a stream whose
       ``STAT_REJ_QUEUE`` is 0, because a queue-full rejection leaves cap room for a later
       candidate, and such records are judged when that count is read.
       A slot may not be rewritten before software has read it. Every record goes to
       ``<test>_records.txt`` and every frame to ``<test>_manifest.txt`` in the build
       folder, in the format of ``dv/model/compare.py``.
   * - Admission replay
     - Replays the admission of every stream the model follows, candidate by candidate,
       from the candidates and tokens seen on ``bs_cand_if`` and the pops seen on
       ``bs_q_if``, with the rules of the admission section: the holding queue and the
       derivation stall of a new epoch, the decision five cycles after stage 1, the cell
       and frame caps of the frame's settings, and the queue occupancy left by the
       decisions and pops before the decision cycle. Every admission must show as an
       ``admit`` pulse six cycles after stage 1, and no other pulse may come. Every
       candidate must be one the model predicts, at the threshold the model's loop set
       for its frame, and every candidate of the model must have arrived when its frame's
       end token is decided. At the end the candidates, admissions and the three
       rejection counts equal the statistics, and the admitted points without a record
       equal the drops. The replay of a stream stops, with a note in the log, when the
       model stops following the stream (a frame that does not reach the block whole) or
       after a candidate the model does not predict, which is an error.
   * - Frame ledger
     - Counts per stream and frame number (not the 2-bit frame tag) the points admitted
       (``admit`` pulses, assigned to frames by the start tokens in order), still queued,
       held by an engine or the writer (from the dispatch to the slot's release or abort),
       and written with responses still due. At every statistics read for a frame-done
       interrupt and at the end, ``STAT_FRAMES`` may not exceed the frames whose end token
       has passed admission and that hold none of these points.
   * - Ring reader
     - Behaves like firmware: reads ``RING_PROD``, takes the records from the consumer
       index up to it, writes ``RING_CONS`` with the ring epoch, and drains the old
       ring up to ``RING_FINAL`` when the ring moves. Each record it takes must be
       complete and acknowledged, and memory must hold exactly the written bytes.
       Draining can be stopped per stream.
   * - Interrupt handler
     - Reacts to ``irq[k]``, reads and clears ``IRQ_STATUS`` and ``ERR_STATUS``, records
       the error bits seen, and runs the accounting check at every frame done. A test can
       take over the interrupts of a stream (``manual``).
   * - Accounting
     - From one statistics snapshot: candidates equal admitted plus the three
       rejections, and admitted minus emitted minus the six drop counts lies between 0
       and the points the queues and engines can hold. At the end of a test the
       difference is 0, ``STAT_EMITTED`` equals the acknowledged records, and
       ``STAT_FRAMES`` the frames sent, and a stream that admitted points must have
       emitted records and found candidates. Drops of a reason the test does not provoke
       are errors, and a test that provokes a reason fails if it never happens. A
       ``ROW_LOST`` drop fails every test whose traffic keeps the ingress contract, and
       the count is also read before every reset, which clears it. With the model, the
       candidate count matches the model's, and the admission replay gives the admitted
       count and the drops.
   * - Watchdog
     - Every test stops with ``TEST FAILED`` after ``+max_cycles`` cycles (2,000,000 by
       default), and the end-of-test drain has its own time-out.

Builds
------

Each build has a file list in ``dv/top`` that includes the RTL list of the build, the
checker list ``rtl/bs_sva.f`` and the testbench. The ``-G`` parameters of the RTL list
set the parameters of ``tb_top``, which passes them on.

.. list-table::
   :header-rows: 1

   * - File list
     - Build
   * - ``tb_default.f``
     - Four streams, three engines
   * - ``tb_one_engine.f``
     - Four streams, one engine
   * - ``tb_upright.f``
     - ``ORIENT_EN`` = 0
   * - ``tb_octave1.f``
     - ``OCTAVE2_EN`` = 0
   * - ``tb_layout.f``
     - Two streams, one engine, 320 pixels, one detector lane
   * - ``tb_netlist.f``
     - The synthesized layout build (``make gate-top``), with ``BS_TB_NETLIST``

``tb_netlist.f`` takes the rewritten netlist from ``make gate-top`` and has no
RTL, no checkers and no probes, because the netlist keeps neither the interfaces nor the
instance names that they bind to. With ``BS_TB_NETLIST`` the test does not count probes,
does not replay admission and does not check the frame ledger. Records are still
compared with the model, and the statistics with the model's counts.

The admission replay and the frame ledger are part of every RTL build. ``tb_files.f`` binds
the probes into every instance of the four interfaces, and a test fails unless it finds
two per stream, one per engine and one for the record slots, which is twelve probes in
the default, upright and one-octave builds, ten in the one-engine build and six in the
layout build. The ledger runs in every test. The replay needs the model's candidates, so
it runs in the tests with ``+tlm``, on each stream until the model stops following it.

All 68 top-level tests of ``dv/top/tests.txt`` pass in the CI run at ``915ae9f``. Both
checks were read on plain builds (no coverage): for the 56 tests of the table below at
``02b41bd``, for the eight from ``top_window_bounds`` to ``top_weight_zero`` at
``c1756e9`` and for ``top_boot_streams`` at ``5ed5d4b``. Every one of them found all its
probes, and in the tests with ``+tlm`` the replay held on every stream to the end. Every
queue-full rejection was replayed exactly, most of them in ``top_random_2`` (251),
``top_random_ring_1`` (223) and ``top_caps_queue`` (174), and the nine later tests had
none. ``top_cut_displaced``, ``top_cut_displace_store`` and ``top_cut_displace_events``
were not run on a plain build. Built with coverage as ``make test`` builds them, the nine
later tests take 233 processor seconds together (14 to 34 s each).

.. list-table::
   :header-rows: 1

   * - Build
     - Tests
     - With ``+tlm``
     - Queue-full rejections replayed
   * - default
     - 46
     - 40
     - 475
   * - one engine
     - 3
     - 2
     - 174
   * - upright
     - 2
     - 2
     - 12
   * - one octave
     - 2
     - 2
     - 0
   * - layout
     - 3
     - 2
     - 0

Only the default build is compiled with coverage in ``make test``. The other four run
the same RTL under other parameters. Code that only their parameters elaborate is in the
merged figure where a unit testbench builds it, all of which have coverage: one detector
lane (``fe_l1.f``), one octave (``fe_oct1.f``), the engine without orientation
(``engine.f``) and one engine with two streams (``sched_small.f``, ``tb_wr_small.f``). We
checked at ``9516caa`` that the four add nothing to the figure, by building them with
coverage and merging their ten tests with the coverage files of the two-core CI run. The
processor times of the four builds come from two runs on the same shared machine.

.. list-table::
   :header-rows: 1

   * - Four builds
     - Lines
     - Branches
     - Compile of the four
     - Their ten tests
   * - Without coverage (``make coverage`` of the CI run)
     - 3,909 of 3,956
     - 1,244 of 1,260
     - 1,740 s
     - 417 s
   * - With coverage
     - 3,909 of 3,956
     - 1,244 of 1,260
     - 1,932 s
     - 558 s

A line that only their tests execute would be counted as missed, so a build that gains
such a test must leave ``PLAIN_BUILDS`` in ``dv/scripts/run_tests.py``.

Frames come from ``dv/model/gen_frames.py``, run at test time into the build folder, or
are drawn by the testbench where a test needs features at known places (blobs near
every border, oriented blobs, blobs in the last rows, dense texture).

Features and tests
------------------

Every test runs on a fixed seed. The model check (``+tlm``) is on wherever the frames
reach the block whole.

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - Feature
     - Test
     - Pass condition
   * - Register reset values, writable bits, strobes, read-only and unmapped
       addresses, W1C, reset of every register by a second reset
     - ``top_reg_reset``, ``top_reg_reset_layout``
     - Values as in the register map, ``pslverr`` where stated
   * - Strobes on the read-write registers outside the shadow set, in the register file
       testbench (``tb_regs``). ``IRQ_ENABLE`` of each stream is written 0xF, then 0 with
       ``pstrb`` 0xE and with no strobe, then byte 0 alone. An ``ARM`` write leaves out
       the strobe of byte 0, and ``CTRL`` is written 0 with ``pstrb`` 0xE.
     - ``regs_rw_strobes``
     - ``IRQ_ENABLE`` reads 0xF after both partial writes and still raises ``irq`` on
       ``FRAME_DONE``, byte 0 alone reads back as written, ``ARM`` reads 0 with
       ``arm_pending`` low, and ``CTRL.HALT`` stays set
   * - Access in the first cycle after reset, ``pready`` low in reset
     - ``top_first_cycle``
     - APB read and write complete, ``tready`` high, a frame then runs normally
   * - Shadow set against the active set
     - ``top_shadow_active``
     - A shadow write without ``ARM`` changes nothing, no ingress error
   * - ``ARM`` in mid-frame takes effect at the next start of frame
     - ``top_arm_sof``
     - ``ARM`` pending and ``EPOCH`` unchanged until the next frame
   * - Stream stopped by an arm with ``ENABLE`` = 0, then armed with ``ENABLE`` = 1
     - ``top_rearm_disabled``
     - Both arms taken, both epochs of ``EPOCH`` follow, the disabled frame counts nothing
       and leaves ``THRESHOLD`` alone, records match the model after the second arm
   * - Arms taken on a start of frame right behind a lone ``tuser`` beat, which is
       discarded: the stream stopped, started again, then one frame without an arm
     - ``top_rearm_discarded``
     - Each lone beat counts one ingress error and no timing error, both arms taken with
       ``EPOCH`` following, the disabled frame counts nothing, records match the model
   * - Four arms with ``ENABLE`` = 0 in a row, each moving the ring, so that the epoch and
       the ring epoch wrap, then an arm with ``ENABLE`` = 1 on a fifth ring
     - ``top_rearm_wrap``
     - ``EPOCH``, ``RING_PROD``, ``RING_FINAL`` and ``RING_STATUS`` follow every arm,
       ``THRESHOLD`` and the statistics stay unchanged while stopped, records match the
       model on the fifth ring
   * - One stream end to end
     - ``top_smoke``
     - Records match the model
   * - Every stream through three engines and through one, widths 64 to 320, weights
       1 to 4, one upright stream
     - ``top_streams``, ``top_streams_one_engine``, ``top_streams_layout``,
       ``top_streams_upright``, ``top_streams_octave1``
     - Records in their own rings, match the model, exact accounting
   * - Ring wrap, records split at 4 KB, ring threshold interrupt
     - ``top_rings``
     - Every ring wraps, no slot overwritten before it was read
   * - Points whose windows cross the border, frame sizes that are not multiples of the
       cell sizes
     - ``top_border``
     - Records match the model, no drop
   * - Orientations at multiples of pi/4 with sub-pixel rows, all engines loaded
     - ``top_diag``
     - Records match the model, no ``ROW_LOST``
   * - End of frame with points queued
     - ``top_eof_queued``
     - At frame done nothing is unresolved and the producer index counts every record
   * - Ends of frame waiting on one frame tag behind a record held in the writer, in the
       scheduler's directed testbench (``tb_sched_directed``). Stream 0 sends 48 frames of
       300 cycles, and the writer holds the only record of frame 2 until all of them have
       ended, so twelve ends wait on tag 2. Frames 1, 5, 9 and so on get a point 20 cycles
       before their end. Only the record's resolve is held, and its slot is released as
       usual.
     - ``sched_ledger_stall``
     - Every frame done has an end waiting on its tag and no unresolved point of that tag.
       The other tags are done in frame order before the next frame starts. The twelve
       waiting frames are done in successive cycles, the first within 16 cycles of the
       write (the testbench's own bound), and ``bs_sched_sva`` reports nothing
   * - Width change while the last points of the old frame drain
     - ``top_width_change``
     - Old and new frames match the model, exact accounting
   * - All engines busy on one stream as another stream's deadline nears
     - ``top_busy_deadline``
     - The light stream drops nothing
   * - Threshold loop
     - ``top_threshold_loop``
     - ``THRESHOLD`` follows the rule of the admission section frame by frame
   * - Reconfiguration at frame boundaries: same ring, moved ring, new size, weight,
       threshold and upright mode
     - ``top_reconfig``
     - Records match the model under each epoch, old rings drained to ``RING_FINAL``
   * - Ingress errors: short line, long line, early ``tuser``, extra lines, early line
       start
     - ``top_ingress_errors``
     - Four ingress errors and one timing error on the stream, none on the other
   * - Address window
     - ``top_window``
     - Exactly the records inside the window written, ``WINDOW`` drops and error bit
   * - Error response
     - ``top_bus_error``
     - Stream halted with ``RING_STATUS[25]`` until re-armed, other streams untouched
   * - Software stops reading a ring
     - ``top_ring_full``
     - Only that stream drops, as ``RING_FULL``, and recovers when read again
   * - Drops of several reasons at once
     - ``top_accounting``
     - Ledger exact at every frame done and at the end
   * - Reset in mid-frame with the interconnect reset alongside
     - ``top_reset_mid_frame``
     - The block runs normally after it
   * - ``HALT``, ``IDLE``, reset of the block alone
     - ``top_halt_reset``
     - ``IDLE`` only with no burst outstanding, normal run after reset
   * - A reset of exactly one cycle in mid-traffic with the interconnect reset alongside,
       every stream matching and B latencies of 100 to 300 cycles
     - ``top_reset_one_cycle``
     - Bursts outstanding at the reset, no assertion fails, the next three frames of
       every stream match the models
   * - Random settings, backpressure, B latency up to 300, ring sizes, re-arms at frame
       boundaries (some changing only the height and the line period, with line periods
       up to about twice those of the other draws), reset in mid-frame
     - ``top_random_1`` to ``top_random_4``, ``top_random_reset``,
       ``top_random_layout``
     - All of the above checks. The random settings keep ``TH_MIN`` between 0x4000 and
       0x40000, ``TH_INIT`` between 0x10000 and 0x80000 and ``TH_MAX`` below 2^24, so
       that the starting threshold lies well below the usual responses of the
       generated frames and every stream carries traffic.
   * - Accuracy and recall against the float model
     - ``top_accuracy``, and on the model ``tlm_float_*`` and ``tlm_recall_*``
     - ``dv/model/compare.py`` reports every target met. Each model set pools generated
       pairs of fixed seeds and fails with fewer than 200 matched points or 500
       correspondences.
   * - 640 cycles per descriptor per engine, B latency 300
     - ``top_perf_engine``
     - Record interval at most 640 cycles
   * - 214 cycles per descriptor across the pool, four streams saturated, B latency 300
     - ``top_perf_pool``
     - Record interval at most 214 cycles
   * - One stream overloaded on 320 x 128 frames, the others offered their full shares,
       weights 3, 1, 2 and 2. The overloaded stream is offered 2.35 shares at weight 3,
       all that its texture gives, and 5.09 shares at weight 1
     - ``top_share_high``, ``top_share_low``
     - No drop and no queue-full rejection on the other streams, pool utilization at
       least 0.90
   * - The same on small frames: the overloaded stream on 128 x 64 frames with its points
       at cell sizes 2 and 3, offered 3.88 shares at weight 3 and 5.08 at weight 1, the
       others on 64 x 64 frames offered 0.60 of their shares, every stream at a line period
       of 248 cycles. Also on the one-octave build at weight 3
     - ``top_share_small_high``, ``top_share_small_low``, ``top_share_small_high_octave1``
     - As above. The one-octave test fails (Known issues)
   * - Frames cut by an early ``tuser`` or a short line while points near the cut are
       queued, the next frame right behind
     - ``top_cut_frames``
     - Records match the model of the lines received, points without a record are
       dropped with a reason, one ingress error per cut
   * - Four streams loading the detector to its capacity with three empty line periods
       between frames, at 320 pixels, at mixed widths and at 1,280 pixels
     - ``top_limits``, ``top_limits_mixed``, ``top_limits_wide``
     - Records match the model, no drop, no ingress, timing or overrun error
   * - Suppression hold, with four 1,280-pixel streams of a tile that brings more than one
       maximum per detector beat in some rows
     - ``top_nms_hold``
     - Hold raised at least once, candidates and records match the model, no ingress,
       timing or overrun error
   * - Cell cap, frame cap and full queue on one stream through one engine
     - ``top_caps_queue``
     - Every rejection reason counted, and the admission replay equals the statistics
   * - Every drop reason but ``ROW_LOST``, every scale index and angle octant, eight
       bursts outstanding: a small ring left unread over three short frames, a window of
       six records, an error response, and ``wready`` held low for 40,000 cycles under
       dense texture
     - ``top_cover``
     - Records match the model, each provoked reason counted, every scale and octant
       seen, eight bursts outstanding
   * - The same without the ``wready`` stall
     - ``top_cover_stale``
     - As ``top_cover``, without the ``DEADLINE`` and burst requirements
   * - The same with a write response latency of 2,500 cycles, three empty line periods
       between the short frames and no ``wready`` stall
     - ``top_cover_latency``
     - As ``top_cover``, without the ``DEADLINE`` requirement
   * - Threshold at a new epoch: each of three epochs starts with a 32-line frame of the
       dense tile at ``TH_INIT`` below ``TH_MIN`` = ``TH_MAX``, whose rows are all
       detected once the frame is in, so that its start token, a burst of candidates and
       its end token reach admission close together while the epoch's grid is derived. A
       frame of texture follows at one empty line period.
     - ``top_threshold_epoch``
     - Every candidate of each frame is one the model predicts at the threshold its loop
       set for that frame, and none is missing
   * - The same with the epoch's first frame cut by an early ``tuser`` at line 12, before
       its first detector row, so that its start and end tokens arrive back to back
     - ``top_threshold_cut``
     - As ``top_threshold_epoch``, and one ingress error per cut
   * - A 640-pixel frame cut at line 60 by the ``tuser`` of a 64-pixel frame at its
       smallest legal line period (the previous frame's detector row time), which starts
       during the cut frame's Haar row replay, then by a 64-pixel frame whose first line is
       short, so that it also ends during the replay, with no frame after it. The same cut
       followed by a whole frame of its own width is the reference.
     - ``top_cut_replay``
     - Each cut frame is done within 60 of its line periods after the cut with every
       point emitted or dropped, records match the model, neither cut frame has more
       ``ROW_LOST`` drops than the reference, and the one that nothing follows has every
       record of the reference. The narrow frame's line period shortens the deadlines of
       the first cut frame's points, so some of them may be dropped as ``DEADLINE``.
   * - A 1,280-pixel frame cut at line 60 by a short line, then five frames of a few beats
       that start while the detector still has the cut frame's last 15 rows to do:
       two-beat frames, and fourth in line a 64-pixel frame with two complete lines. The
       first one takes the detector's token queue to three, so the ingress refuses the
       other four. The stream then sends nothing for three of its frame times and ends
       with one whole frame, while the other three streams send whole frames throughout.
       A probe on ``bs_int_if`` and ``bs_wm_if`` of the stream (``bs_tb_store_probe.sv``)
       records the store's frame tokens, frame bases and closures, and one on
       ``bs_disp_if`` the points that the engines abort.
     - ``top_cut_displaced``
     - The cut frame and the first short frame done, with every point emitted or dropped,
       within 30 of the stream's line periods after the last short frame, and no other
       frame done before the quiet time ends. Six ingress errors (the cut and one per
       short frame, taken or refused) and one line period violation. The last short frame
       starts less than 15 rows of the cut frame (15 x 640 cycles) after the cut, or the
       stimulus does not show a refusal and the test fails. Frame bases, closures and
       their cycles match the model of the end places (Reference models, Frame ends at
       the store). No record or ``ROW_LOST`` of the cut frame contradicts the rows the
       model says the point reads. Records match the model, and the other streams drop
       and reject nothing.
   * - A 1,280-pixel frame cut after 20 lines, before its first detector row, by the
       ``tuser`` of a two-beat frame, and four more frames of a few beats, each two of its
       line periods after the one before, all ending during the cut frame's replay at
       s0 = 2. The fourth short frame's line has no ``tlast``, so its end comes with the
       fifth one's ``tuser``, and the fifth ends two beats later. The first short frame
       runs at the cut frame's detector row time (656 cycles) and the others at 64
       cycles under a second arm. The second short frame waits until ``EPOCH`` shows the
       output epoch equal to the ingest epoch, so that it takes that arm. A whole 64 x 64
       frame of blobs follows at a 192-cycle line period. The store probes are those of
       ``top_cut_displaced``. ``+periods=1`` puts the short frames one line period apart.
     - ``top_cut_displace_store``
     - Every frame taken and done: seven start tokens at the store, ``STAT_FRAMES`` 7, six
       ingress errors and no line period violation. The model of the end places closes
       the fourth short frame as displaced at s0 = 2, and the store publishes its closure
       with its ``last_seq`` 3 to 5 cycles after the fifth one's end token (the
       specification gives 4). Frame bases and closures match the model at every scale,
       the model predicts candidates in the whole frame, and its records match the model
       with nothing dropped.
   * - A frame refused by a store scale, in the store testbench (``tb_msr``). A
       1,280-pixel frame cut at line 51 replays its last row at s0 = 2 while a 160-pixel
       frame of two lines (81 events of s0 = 2 wait before its end) and four 64-pixel
       frames cut two beats into their line 1 end. The fourth of these ends stops the
       replay, and the last one starts while four ends wait and ends before the Haar side
       has taken the 160-pixel frame's events. Three whole frames of 64 to 128 pixels
       follow after a pause.
     - ``msr_cut_refuse``
     - The model (``msr_model.sv``) refuses the last short frame at s0 = 2 and no frame
       elsewhere, and the store's refusal of each frame matches it. Its end displaces the
       newest waiting end at s0 = 2, no assertion fires (``a_end_merge_adjacent`` and
       ``a_displacing_refused`` among them), every closure and every row read matches the
       model, and every point of the burst is resolved within 2,000 cycles of the last
       end, those of the refused frame at s0 = 2 as ``ROW_LOST``. Every point of the whole
       frames is emitted.
   * - The refusal count at the cycle of a take, in ``tb_msr``. The cut frame, the
       160-pixel frame and three of the short frames of ``msr_cut_refuse`` leave four ends
       waiting at s0 = 2. A whole 64 x 40 frame then starts so that its count falls in the
       cycle in which the model's Haar side takes the oldest of them (``+late=0``), or one
       cycle later (``+late=1``).
     - ``msr_refuse_take``, ``msr_refuse_take_late``
     - The model refuses the frame at s0 = 2 in the first test, because the end taken in
       that cycle still counts, and at no scale in the second. The store's refusal
       matches at every scale, every closure and row read matches the model, and the
       frame's points are emitted except those of s0 = 2 in the first test, which are
       dropped as ``ROW_LOST``. In this test and every other one of ``tb_msr``, each
       scale's count of waiting frame ends equals, in every cycle, the ends waiting in
       ``bs_msr_hold`` and the one on its way there.
   * - Reset while a frame is refused, in ``tb_msr``. Four ends wait at s0 = 2 as in
       ``msr_refuse_take``, a whole 64-pixel frame is refused there, and reset comes in its
       line 10. The next frame starts in the first cycle after reset.
     - ``msr_refuse_reset``
     - That frame is stored at every scale, its closure and row reads match a new model,
       and every point of it is emitted.
   * - A refused frame whose end is displaced, in ``tb_msr``. Four ends wait at s0 = 2 as
       in ``msr_refuse_take``. A 64-pixel frame cut two beats into its line 1 is refused
       and its end displaces the newest waiting end. A two-beat frame starts so that its
       count falls in the cycle of that displacement.
     - ``msr_refuse_displaced``
     - The model refuses both frames at s0 = 2 and displaces two ends there, the second
       being the end of the first refused frame. The store's refusals, closures and row
       reads match the model, and the points of both frames at s0 = 2 are dropped as
       ``ROW_LOST``.
   * - A 1,280-pixel frame cut after 20 lines by the ``tuser`` of a 64-pixel frame of six
       complete lines, whose sampled lines 1, 3 and 5 queue about 100 Haar events at
       s0 = 2 behind the replay. Three frames of a few beats follow one line period
       (64 cycles) apart, the third without ``tlast``, so that its end comes with the
       ``tuser`` of a fifth frame of two complete 64-pixel lines and a short third. That
       start finds four ends waiting at s0 = 2 and none at the other scales. Every line
       start keeps the line period, and only the blanking and frame height rules are
       broken. The other three streams send whole 64-pixel frames throughout, and two
       whole 64 x 64 frames of blobs follow on stream 0 at a relaxed line period. The
       store probes are those of ``top_cut_displaced``.
     - ``top_cut_displace_events``
     - The model of the end places refuses the fifth frame at s0 = 2 and no frame anywhere
       else, in both of its event runs. Frame bases and closures match the model at every
       scale, so the store keeps no row of the refused frame at s0 = 2 and the next frame's
       ``fbase`` follows from ``Rf`` = 0. Eight start tokens at the store, ``STAT_FRAMES``
       8, six ingress errors, no line period violation and no overrun. ``ROW_LOST`` equals
       the model's admitted points of refused frames at their scale (none here, because
       frames of fewer than 22 lines have no detector row), and no other drop reason
       counts. The first whole frame has every record the model admits, records match the
       model, the other streams drop and reject nothing, and no assertion fires. The
       refused frame's own end arrives after the first waiting end is taken, so it
       displaces nothing. For its end to come while four wait, the fifth frame has to end
       within about 115 cycles of the fourth one's end, which needs the short frames
       closer than one line period and then depends on the detector's token places
       taking them. This test does not try it.
   * - A disabled frame refused at ingress, in the front-end testbench (``fe_tb``). A
       320-pixel frame cut at line 60 leaves its end token waiting for its last detector
       rows, and a two-beat frame brings the stream's held tokens to three. A disabled
       frame that takes an arm sends its epoch-only token into the fourth place, and a
       second one, armed again, comes while four are held. After the tail, a disabled
       frame without an arm and a whole 96 x 48 frame follow.
     - ``fe_refuse_disabled``
     - Three ingress errors (the cut, the short frame and the refused frame). Counted
       from ``tok_valid`` and ``tok_pop`` of the line buffer port, three tokens are held at
       the first disabled frame and four at the refused one. Every start of frame switches
       the epoch where it takes an arm, the refused one included (epochs 1, 1, 2, 3, 3,
       0). The detector and the suppression output see exactly eight tokens in order,
       none of them between the refused frame and the next, and the frame without an arm
       sends an epoch-only token with the refused frame's epoch 3. Candidates and
       integrals of the taken frames match the model.
   * - Reset of the front end while detector tokens are held, in ``fe_tb``. The first
       three frames of ``fe_refuse_disabled`` fill the four places behind a 320-pixel cut
       frame, and the first reset comes in the fourth line of an enabled frame refused at
       four held. After it come 40 beats without ``tuser``, a disabled frame without an
       arm and the same sequence again, ending with an enabled frame refused at four
       held. Once the tail is done, a second cut frame, a disabled frame with an arm and a
       96 x 48 frame follow, and the second reset comes in the fifth line of the 96 x 48
       frame with three tokens held. A cut frame starts in the first cycle after it, then
       a two-beat frame, a two-beat frame refused at three held, a whole 96 x 48 frame and
       a cut frame. The third reset comes in the cycle after the ``tuser`` beat of a
       96 x 48 frame that finds one token held, and a cut frame starts in the first cycle
       after it. The frames of ``fe_refuse_disabled`` and a whole 96 x 48 frame follow.
     - ``fe_refuse_reset``
     - Four tokens held at the first reset, three at the second and one at the third,
       counted from ``tok_valid`` and ``tok_pop`` of the line buffer port. The count
       restarts at 0, so the starts of frame find 0, 1, 3 and 4 held before the first
       reset, 0, 0, 1, 3, 4, 0, 1 and 2 before the second, 0, 1, 3, 0, 0 and 1 before the
       third and 0, 1, 3, 4 and 0 after it. Each reset brings the epoch back to 0, and the
       disabled frame after the first sends no token. In each part the detector sees
       exactly the tokens of the frames taken, with frame numbers and line numbers
       (``tok_seq``, ``tok_slot``) from 0, and none of the frame that meets the third
       reset. The suppression output shows the same tokens, cut short by the reset in
       the first three parts. Ingress errors are 3, 4, 4 and 3 in the four parts (cuts,
       two-beat frames and refusals), with none for the stray beats, and there is no
       timing error or overrun. ``s_axis_tready`` follows ``rst_n``, nothing leaves the
       three units from the second cycle of reset on, and no integral leaves while no
       frame is taken. Candidates and integrals of the eight frames that finish match the
       model.
   * - Frames whose ``tuser`` beat is also their last beat, in ``fe_tb``. Between whole
       96 x 48 frames, stream 0 takes an arm with a 96 x 48 frame whose first line is one
       pixel long, continues that epoch with a whole frame, and takes an arm with a frame
       of one pixel (W = H = 1). The cut frame's epoch has ``th_init`` T, the median
       response of the frame after it, and the testbench moves the threshold as the
       admission loop does with ``MIN_PTS`` = 40 and ``TH_GAIN`` = 2, counting every
       candidate as admitted.
     - ``fe_one_beat_frame``
     - No assertion fires. The detector and the suppression output see a start and an end
       token for each of the five frames in order, with epochs 1, 2, 2, 3 and 0, frame
       numbers 0 to 4 and ends of 48, 0, 48, 1 and 48 rows. There is one ingress error
       (the cut). The frame after the cut is compared with T - 10 (T + ((0 - 40) >>> 2)),
       so its candidate at T is emitted, and candidates and integrals match the model.
   * - A row without ``tlast`` followed by the next frame's ``tuser``, with and without
       extra beats, the same on the last row, and a long line and an early ``tuser`` apart
     - ``top_ingress_joined``
     - Two ingress errors where a long line meets an early ``tuser``, as when the two
       come apart, one on the last row, no timing error
   * - ``wready`` held low for six frame times over nine 32-line frames of texture, so
       that records wait in ``bs_wr`` across more frames than the frame tag tells apart
     - ``top_ledger_stall``
     - The frame ledger at every frame done, records match the model, exact accounting
   * - Address window edges, one per stream: a limit exactly at the end of record 5, a
       limit 16 bytes short of it, a ring that crosses a 4 GB boundary with an unaligned
       limit above it, and a ring just above a 4 GB boundary with its window base 8 bytes
       below it
     - ``top_window_bounds``
     - Each stream emits exactly the records that lie wholly inside its window (5, 4, 7
       and 3), ``RING_PROD`` stops at that index, every later point is dropped as
       ``WINDOW`` with the error bit, records match the model
   * - Ring threshold with a slow consumer on a ring of 6 and ``RING_THRESH`` 4. The ring
       first fills with the interrupt masked (the first frame is capped at 6 points, because
       points that find the ring full wait for as long as their rows are kept, which
       without a next frame is indefinitely). The test then takes records down to 4 and
       to 3, and after a re-arm that keeps the ring it serves each threshold interrupt by
       taking the ring down to 3 records, over three frames. A second stream has
       ``RING_THRESH`` 0 and is never read.
     - ``top_ring_thresh``
     - The bit is set only once the fill level has reached 4 and stays set after a W1C
       while the level is 4 or more, and a W1C clears it at 3. ``irq`` stays low with
       ``IRQ_ENABLE`` 0 and follows the bit when it is enabled. ``STAT_RING_FULL`` is 1
       after the first fill, every interrupt finds the level at 4 or more, the consumer
       takes at least four ring lengths, and the stream with ``RING_THRESH`` 0 never sets
       the bit. Records match the model.
   * - ``STAT_CLEAR`` of one stream between its frames while the other three are in
       mid-frame, the statistics snapshot held over 20,000 cycles of traffic, and
       ``ENG_BUSY`` held between two ``CYCLES`` reads
     - ``top_stat_clear``
     - The cleared stream reads zero in every counter, its snapshot included, before and
       after a new snapshot, and the other streams lose no count. The totals that the
       testbench keeps across the clear, as firmware would, match the model and the
       admission replay at the end. A snapshot and ``ENG_BUSY`` do not move until the next
       ``STAT_CANDIDATES`` or ``CYCLES`` read, and ``ENG_BUSY`` grows by at most the
       change of ``CYCLES``.
   * - Action registers and read-only registers with live values. One stream runs a frame
       into a window of three records, so that ``FRAME_DONE``, ``ERROR`` and the window
       error bit are set and its counters hold values, and is then quiet. The matcher takes
       every frame done, so ``MATCH_DONE`` is set too, although the stream does not match.
     - ``top_apb_actions``
     - W1C writes and ``STAT_CLEAR`` with the strobe of byte 0 low clear nothing, a W1C
       of one bit leaves the others, writes to ``EPOCH``, the ring and ``THRESHOLD``
       registers and every counter answer ``pslverr`` and change nothing, and an ``ARM``
       with byte 0 not strobed is not pending, so the next frame keeps the epoch
   * - Ring size changed on the same base: four arms of one stream with a frame each, a
       ring of 12, the same base at size 8, the same ring again, and size 8 at a new
       base. Every frame wraps its ring.
     - ``top_ring_resize``
     - The size change and the move restart the producer index and advance the ring
       epoch by one (1, 2, 2, 3 over the four arms), and ``RING_FINAL`` keeps the old
       ring's last index and epoch. The arm that keeps base and size keeps the indices and
       the ring epoch. A ``RING_CONS`` write of the old ring epoch after the size change is
       ignored. Records match the model.
   * - Recovery from a ring that software has stalled: with every stream in traffic,
       ``RING_CONS`` of one stream is moved back by a whole ring, so that its finished
       records find no room, then ``HALT`` is set, and once ``IDLE`` reads 1 the block is
       reset alone and every stream runs a clean frame
     - ``top_halt_stalled``
     - ``IDLE`` rises under ``HALT`` with no burst outstanding, ``CTRL`` reads 0 after the
       reset, and the frames after it match the model with exact accounting
   * - ``HALT`` written 0 to 2 cycles after a ``CTRL`` = 0 write, so that dispatch resumes
       and a point can be decided in the access phase of the ``HALT`` write. Two streams
       of ten 64 x 48 frames of blobs at twice their smallest line period, at most 12
       points a frame. ``STATUS`` is read back to back from the cycle after that access
       phase until ``IDLE`` reads 1 and then for 80 cycles, and the round repeats every 20
       to 200 cycles. The second test runs with matching on.
     - ``top_halt_idle_race``, ``top_halt_idle_race_match``
     - Once ``IDLE`` reads 1 under ``HALT`` it stays 1, no burst is outstanding, and
       ``awvalid`` and ``wvalid`` stay low until ``HALT`` is cleared. Some ``HALT`` write
       meets a dispatch decided in its access phase. Records and entries match the models.
   * - Rings at the ends of the size range, 2, 32768, 3 and 32767 records, with
       ``RING_THRESH`` at 1 or at the ring size
     - ``top_ring_sizes``
     - Records match the model with no drop, the rings of 2 and 3 wrap their indices,
       and at the end ``RING_PROD`` equals the records written modulo 2N and
       ``RING_STATUS`` shows an empty ring
   * - ``WEIGHT`` 0 on two streams, which the scheduler and the writer read as 1, beside
       weights 1 and 2, at the load of the other traffic tests
     - ``top_weight_zero``
     - Every stream is served, records match the model, no drop
   * - Cameras streaming from reset on, before any configuration, as an ISP may at boot.
       Two streams are armed in the middle of their second frame, the other two once
       their cameras have stopped, and every stream then runs two frames.
     - ``top_boot_streams``
     - Halfway through the second frame every counter, ``IRQ_STATUS``, ``ERR_STATUS``,
       ``EPOCH`` and ``RING_PROD`` reads 0 and no burst has been written. Afterwards the
       frames match the model with exact accounting, frame numbers start at 0 with the
       first armed frame, and no ingress or timing error is counted.
   * - Five arms of one matching stream with a frame each. The first places ring A and
       its match ring, the next three keep both, and the fifth moves both to ring B, when
       the 2-bit output epoch is back at its value of the first arm. Software then writes
       ``RING_CONS`` and ``MATCH_CONS`` with ring A's consumer indices and ring epochs,
       and one more frame goes to ring B.
     - ``top_ring_epoch_move``
     - The ring epochs stay and the indices keep running over the arms that keep ring A.
       Ring B and its match ring show ring epochs other than those of ring A,
       ``RING_FINAL`` holds ring A's last index and epoch, and both writes of ring A are
       dropped. Records and entries match the models.
   * - A stream armed with ``TH_INIT`` T, ``MIN_PTS`` 40, ``TH_GAIN`` 2, ``TH_MIN`` 0 and
       ``TH_MAX`` ``0xFFFFFFFF``, whose next frame is one beat with ``tuser`` and ``tlast``
       (row 0 one pixel long), followed by a whole frame
     - ``top_sof_short_line``
     - No assertion fires. ``THRESHOLD`` in the middle of the whole frame is T - 10 (the
       one-beat frame opens the epoch at T and admits nothing), one ingress error and no
       timing error are counted, both frames are done, and records match the model.
   * - Partial strobes on the registers outside the shadow set: ``CTRL`` and every
       ``IRQ_ENABLE``, then ``ARM`` of every stream, then ``RING_CONS`` and ``MATCH_CONS``
       of a stream whose rings of 32768 are placed and empty
     - ``top_irq_enable_strobe``
     - ``CTRL`` and ``IRQ_ENABLE`` keep the bytes whose strobe is low (``IRQ_ENABLE``
       written ``0xF``, then ``0x0`` with ``pstrb`` ``0xE``, reads ``0xF``). The three
       action registers take such bytes as zero, so ``ARM`` without byte 0 is not pending
       and a consumer write without byte 2 carries ring epoch 0.
   * - One point a frame on a matching stream. The entry of the second frame's record gets
       ``SLVERR``, no record follows, and a re-arm and one more frame come later.
     - ``top_entry_error_halt``
     - ``RING_STATUS`` bit 25 is set right after the entry's error response and while the
       stream is quiet, ``ERR_STATUS`` reads ``0x10``, ``ERROR`` is set,
       ``STAT_MATCH_DROP_BUS`` is 1 and no record is dropped. Bit 25 is clear once the
       re-arm has moved the output epoch, and the next record is written.

The performance tests run every stream on dense texture with a B latency of exactly 300
cycles and report the record interval as the best average over any run of 20 records per
engine, which is the steady state once the queues are backlogged. They also print the
average over the whole run and the engine utilization from ``ENG_BUSY`` and ``CYCLES``.

The share tests run four 320 x 128 streams of dense texture with 16 line periods between
frames. A stream's share is its part of the pool by weight, counting 640 cycles per point
and engine, over one of its own frame periods. The three streams within their shares have
the line period of the other tests (960 cycles), five frames each and ``MAX_PTS`` equal to
their share, which at weight 1 of the total 8 is 81 points. Every stream has a grid of
4 x 8 cells, so the cell cap spreads its points over eight bands of rows. The texture
yields only about one candidate per 150 pixels, so the overloaded stream runs on the
shortest line period that keeps the detector within 95% of its capacity, with more frames
over the same time, a lower threshold, no grid, so that sparse cells and the border bands
do not cap its offer, and ``MAX_PTS`` of five shares. It must lose points
(drops or queue-full rejections), which shows that it was backlogged, and the test prints
the shares it was actually offered. Utilization is the mean over the engines of the change
of ``ENG_BUSY`` over the change of ``CYCLES``, read when the streams within their shares
start their second frame and when they have sent their last line.

The small-frame share tests load the pool as a stream of many small features would. All
four streams send four frames of a dot texture, with dots three pixels apart in the left
half and five apart in the right half, so that nearly all maxima lie at cell sizes 2 and
3. Random blobs give only about 35 maxima on a 128 x 64 frame, three shares at weight 1.
Every stream has the line period 248, at which the four streams load the detector to 0.9,
and 16 line periods between frames, so a frame time is 19,840 cycles and a share at weight
1 is 11.6 points per frame. The streams within their shares are 64 x 64 with a grid of
2 x 2 cells and ``MAX_PTS`` of 60 % of their share. The overloaded stream is 128 x 64 with
four bands of cells and ``MAX_PTS`` of five shares. At weight 3 its bands cap it below five
shares. Utilization is read over two frame times, from 1.5 frame times after the first
frames start. The streams within their shares must lose no point, and utilization must
be at least 0.90.

We ran the tests on 12 more seeds each. The streams within their shares were offered 0.60
of their shares and lost no point in any run. Utilization met the target in 2 of 12 runs
at weight 3 and in 5 of 12 at weight 1, and in none on the one-octave build.

.. list-table::
   :header-rows: 1

   * - Case
     - Seed
     - Shares offered to the overloaded stream
     - Utilization
   * - Default build, weight 3 (``top_share_small_high``)
     - 205
     - 3.88
     - 0.925
   * - Default build, weight 3
     - 1 to 12
     - 3.95 to 4.33
     - 0.876, 0.907, 0.866, 0.926, 0.870, 0.887, 0.878, 0.887, 0.853, 0.875, 0.870, 0.883
   * - Default build, weight 1 (``top_share_small_low``)
     - 206
     - 5.08
     - 0.907
   * - Default build, weight 1
     - 1 to 12
     - 5.03 to 5.08
     - 0.902, 0.901, 0.914, 0.883, 0.902, 0.875, 0.880, 0.871, 0.877, 0.905, 0.895, 0.887
   * - One octave, weight 3 (``top_share_small_high_octave1``)
     - 207
     - 3.93
     - 0.837
   * - One octave, weight 3
     - 1 to 12
     - 3.95 to 4.42
     - 0.831, 0.848, 0.813, 0.824, 0.837, 0.816, 0.793, 0.837, 0.820, 0.841, 0.811, 0.815

The seeds of the suite were chosen before these runs. A seed other than those of the suite
runs with ``+seed=N`` on the binary of the build, as in ``build/tests/tb_default_top/sim
+test=top_share_small +seed=N +overload=0``.

The limit tests give each of the four streams the line period ``4 * ROW_CYCLES(W)``, so
that the streams together load the detector to exactly its stated capacity, raised only
where the lag-row rule of the front end asks for more. Frames are 64 lines high and the
next frame starts four line periods after the last line of the previous one started.

The hold test needs the widest frames. The suppression queue gains only where a detector
beat brings two maxima, one of each octave, and the hold needs more than 320 entries queued
in the default build. Our tile of 8 x 8 pixels puts maxima of scales 0 and 1 at every even
column of some rows and octave 2 maxima among them, so that such a row brings more entries
than it has beats. The gain of one row stays well below 320 entries even at 1,280 pixels,
and the next row of that stream has few maxima, so all four streams run the tile on the
same line timing (2,880 cycles) and the detector takes their dense rows back to back. The
test prints how often the hold was raised and for how many cycles. The hold is seen by
``bs_tb_hold_probe``, which is bound into every ``bs_resp_if`` and counts the cycles and
rising edges of ``hold``.

The admission replay of ``top_caps_queue`` walks the model's candidates in the order
``bs_nms`` emits them, with the cell and frame counts of the admitted points, which are
those with a record. A record of a candidate that a cap rejects at its turn is an error. A
candidate without a record that passes both caps was rejected by a full queue. Its decision
comes after the start of line ``y + 24`` of its frame (the last line at most), so the points
of its scale whose records were complete by then had left the queue, and at least
``QUEUE_DEPTH`` others must remain. The replayed admissions and the three rejection counts
must equal the statistics. The stream sends dots three pixels apart on a grid of 4 x 1
cells with ``MAX_PTS`` = 78, so the first rows with candidates fill the queue of scale 0
and three cells, and the fourth cell reaches the frame cap once the engine takes points.

Previous-frame matching
-----------------------

With matching on, the testbench treats the match ring of every stream the way it treats
the record ring: it sees every entry on the write channel and reads the ring as firmware
would. The expected entries come from the matcher model (``dv/tlm``), which we feed per
stream with the records the block committed, in ring order, each with the settings of its
frame. A record counts as committed when every response of its bursts returned OKAY, and
its ring index is its place in the ring's commit order since the ring took effect, so the
model sees the ring order that the block wrote, interleaved frames included. The settings
of a frame are those of the last arm before its camera sent it, as for the record model,
and each arm starts a new settings generation, which stands for the epoch. Frame done
events go to the model right behind the last record of their frame.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Component
     - Function and checks
   * - Match settings
     - ``+match``, or a test that sets ``MATCH_EN``, makes ``bs_stream_config`` write
       ``MATCH_CFG``, ``MATCH_BASE`` and ``MATCH_SIZE`` and makes every statistics
       snapshot read ``0xE4`` to ``0xF8``. With ``+match`` every stream gets ``MATCH_EN``,
       ``SIGN``, k = 5, R = 16, ``VISIT_MAX`` = 128 and ``RATIO`` = 164, and a ring of 64
       entries right behind its record ring. A window that fitted the record ring grows to
       hold it. ``+match_shift``, ``+match_radius`` and ``+match_visit`` change the walk.
   * - Entry scoreboard
     - A single-beat burst into the match ring of the settings of the frame it names is
       an entry, because the rings of settings that follow each other can overlap while
       the old ones drain. It must be one beat, inside the window, and at
       ``MATCH_BASE + 16 * (i mod M)`` in the match ring of its record's settings, with i
       the entries acknowledged and in flight in that ring since it took effect, and it
       may not overwrite an entry that software has not read. An entry is written when its response is OKAY. An error response halts the
       stream for the record scoreboard too, as a record's does.
   * - Entry rules
     - Without the model: every written entry names a committed record of matching
       settings, its ``NO_PREV`` and ``PREV_CUT`` follow from the records committed for
       the previous frame number, ``FOUND``, the candidate count and both distances agree,
       ``RATIO`` follows from the distances and the frame's ``RATIO``, and the best match
       is a record of the previous frame within the radius, of the same sign under
       ``SIGN``, at the int8 distance the entry gives.
   * - Model comparison
     - The written entries must be the model's entries of the same records, byte for byte
       and in order. The model's entries that were not written count as drops. At the end
       ``STAT_MATCH_ENTRIES`` equals the entries written, ``STAT_MATCH_FOUND`` those with
       ``FOUND``, ``STAT_MATCH_NOT_STORED`` the model's count, and the three drop counters
       together the model's entries not written. Drops to a full ring or by the window are
       errors unless the test provokes them. At a reset the entries written so far are
       compared, and the queries the reset lost are not counted.
   * - Match ring reader
     - Reads ``MATCH_PROD``, takes the entries from memory up to it, checks them against
       the entries written there and writes ``MATCH_CONS`` with the match ring epoch. The
       block keeps no final index of a match ring that moved, so the reader takes the old
       ring up to the entries the testbench saw acknowledged in it. Reading can be stopped
       per stream.
   * - ``MATCH_DONE`` handler
     - Polls ``IRQ_STATUS`` (``MATCH_DONE`` is left out of ``IRQ_ENABLE``), and when the bit
       is set clears it, reads ``MATCH_PROD`` (which must lag the entries acknowledged in
       the ring of its epoch by at most 4) and takes a statistics snapshot. After the
       snapshot that first counts a frame of matching settings done, some ``MATCH_DONE``
       cleared after the snapshot before it must be followed by a ``MATCH_PROD`` and drop
       count that cover every entry of the model up to the last record of that frame. A
       frame without records needs its own ``MATCH_DONE`` the same way.
   * - Accounting
     - At every statistics read the entries written, dropped and not stored never exceed
       the records committed, and the drain at the end of a test waits until they equal
       them.

The matching tests below run with ``+tlm``, so every record is also checked against the
transaction-level model as usual. The four target tests run without it, as their rows
without matching do. Frames of a moving camera are the frame generator's
scene turned by a degree or two more in every frame, with noise, so that most keypoints
have a true match within the radius.

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - Feature
     - Test
     - Pass condition
   * - Every stream matching a moving scene, with bucket sizes 32, 64 and 128, radii up
       to 48 and the sign rule on three streams, in the default build and in the layout
       build (two streams), which ``make gate-top`` also runs on the netlist
     - ``top_match_streams``, ``top_match_streams_layout``
     - Entries bit-exact against the model, ``NO_PREV`` on frame 0, matches found on
       every stream
   * - A frame without keypoints between two textured frames
     - ``top_match_prev_empty``
     - The flat frame has no entry and gets its ``MATCH_DONE``, the frame after it has
       ``NO_PREV`` on every entry, the frame after that finds matches
   * - Frames with more records than ``MATCH_PTS`` (256 in the layout build): 320 x 192
       texture with a lattice of bright dots every 5 pixels, up to 406 records a frame
     - ``top_match_over_pts``
     - ``PARAM2`` reads 256, each frame has entries for its first 256 records only,
       ``STAT_MATCH_NOT_STORED`` counts the rest, the next frame's entries carry
       ``PREV_CUT``
   * - A match ring of 4 that software stops reading for two frames, then reads again
     - ``top_match_ring_full``
     - ``MATCH_STATUS`` shows the ring full at 4, entries are dropped and counted as full,
       no record is dropped, and entries flow again once the ring is read
   * - Frames of mixed blobs with a lattice of dots every 6 pixels, back to back on one
       engine, all keypoints in one bucket of 128 pixels. The engine falls behind, so that
       the first points of a frame meet their deadlines before the last large-scale
       points of the frame before it.
     - ``top_match_interleave``
     - Records of consecutive frames interleave in ring order at least once, entries
       bit-exact
   * - 240 keypoints of the previous frame in one bucket of 128 pixels (128 x 128 frames
       of dotted texture) with ``VISIT_MAX`` 128. Twice a frame the memory takes no
       address for 8,000 cycles, so that the finished records commit together and their
       queries wait and run back to back.
     - ``top_match_capped``
     - Every walk after a frame of more than 128 keypoints is ``CAPPED``, entries
       bit-exact. Over the longest run of at least 8 queries of one frame that waited
       (each record committed 64 cycles or more before the entry ahead of it was
       written), the entries take at most the model's visits plus 16 cycles per query,
       plus 16 cycles for a record burst that can delay the last one.
   * - Equal distances: a periodic tile repeated in three frames, ``RATIO`` 255
     - ``top_match_ties``
     - Entries with equal best and second distances exist, none has ``RATIO``, entries
       bit-exact (the model decides which candidate is best)
   * - Keypoints within the radius (32) of every edge on a 98 x 67 frame
     - ``top_match_border``
     - Records near an edge are matched, entries bit-exact
   * - A width change, then a radius change alone, each for two frames
     - ``top_match_width_change``
     - The first frame of each settings has ``NO_PREV`` on every entry, the second finds
       matches
   * - ``HALT`` with queries waiting, ``IDLE``, a reset of the block alone, then a second
       run from random RAM contents (``+verilator+rand+reset+2``) whose frame 0 has keypoints in the left half and
       frames 1 and 2 in the right half
     - ``top_match_halt_reset``
     - ``IDLE`` rises with queries still waiting, no burst outstanding at the reset, and
       the second run's walks of frame 1 far from frame 0's keypoints find no candidate
       (no head of run 1 survives), entries bit-exact
   * - Two matching streams of the layout build with frames in flight, ``HALT``, ``IDLE``,
       then ``rst_n`` low for exactly one cycle and three more frames
     - ``top_match_reset_one_cycle``
     - No assertion fails in the first cycle after the reset, the first frame after it
       has ``NO_PREV`` on every entry, entries bit-exact
   * - Four upright 64 x 32 frames of dotted texture from reset on, at a line period of
       64 and one line of blanking, so that the first records of the frames that take
       regions 1 and 2 come about as early as the ingress contract allows
     - ``top_match_reset_fast``
     - Each frame's first record commits at least 2,828 cycles after its first line, the
       first records of the frames that take regions 0 to 2 after cycles 2,049, 4,257
       and 6,563 (Matcher, Load contract), entries bit-exact
   * - A camera that stops in row 50 of its third frame, then sends one more frame
     - ``top_match_camera_stop``
     - Every record of the stopped frame gets its entry, the next frame ends the cut one
       and is matched against it
   * - One matching stream of upright 64 x 32 frames with one point each, a line period
       of 206 and two lines of blanking (7,004 cycles a frame), R 32. After the second
       frame's record, ``awready`` and ``wready`` are held low for five frame times
       (35,020 cycles), or only ``bvalid`` for 30,000 cycles. The stream is then armed
       with a new ring and match ring and sends three more frames, ten in all.
     - ``top_match_write_stall``, ``top_match_bvalid_stall``
     - Every committed record gets exactly one entry, written or counted as dropped,
       ``MATCH_DONE`` is raised after the stall, and the output epoch moves to the new
       settings, whose rings take records and entries. Counted from the later of the last
       record of the old settings and the start of the first new frame, the move comes
       within ``VISIT_MAX`` + 16 cycles per query still waiting, one region clear
       (2\ :sup:`BX_W + BY_W` + 1 cycles, 2,049 at full size) per frame of those queries,
       and the write of the last entry. Entries bit-exact.
   * - One matching stream of upright 64 x 32 frames at a line period of 66, R 32,
       buckets of 32 pixels, ``VISIT_MAX`` 32, rings of 512. Sparse frames are held in the
       writer by an AW and W stall (or a B stall, or both, in the random runs), and
       denser frames follow, so that after the release several frames wait for their
       regions one clear at a time and the stream's pending places run out. The
       ``_streams`` run does this on two streams at once, ``top_match_stall_tag`` with a
       B stall that puts the points of frame n + 4 behind the ledger's done of frame n.
     - ``top_match_stall_backlog``, ``top_match_stall_backlog_random_1`` to ``_3``,
       ``top_match_stall_backlog_streams``, ``top_match_stall_tag``
     - A record waits for room in the writer (for at least 500 cycles in
       ``top_match_stall_backlog``, 100 in the others, watched on the tap), every entry
       is bit-exact, ``STAT_MATCH_NOT_STORED`` equals the model's count (0 in the directed
       runs) and no entry has ``NO_PREV`` unless its previous frame had no record. The run
       drains within its cycle watchdog
   * - One matching stream of upright 64 x 64 frames at a line period of 80, R 32,
       buckets of 32 pixels, ``VISIT_MAX`` 32, rings of 512, AW and W held low from
       before frame 0: a texture in frame 0 that fills the record slots, one coarse point
       in frame 1 and one fine point near the top of frame 2, so that frame 2's record
       commits before frame 1's after the release. The same on the layout and upright
       builds. ``_halt`` reaches the same order on three upright streams with ``HALT``
       held until ``IDLE``, and the random runs with random stalls over coarse and fine
       points on one to three streams.
     - ``top_match_swap``, ``top_match_swap_layout``, ``top_match_swap_upright``,
       ``top_match_swap_halt``, ``top_match_swap_random_1`` to ``_3``
     - Each run first checks that a frame's first record committed after a record of the
       next frame. Frame n's record is stored with its entry, frame n + 1's entries are
       matched against frame n (``FOUND`` and ``RATIO`` with frame 1's record as best in
       ``top_match_swap``), ``STAT_MATCH_NOT_STORED`` is 0 and every entry is bit-exact
   * - The same backlog with one record in each of frames 0 to 11 held by the stall, then
       a dot texture. ``CTRL.HALT`` is set once a record has waited 500 cycles for room,
       and cleared 2,000 cycles after ``IDLE``
     - ``top_match_stall_backlog_halt``
     - Under ``HALT`` no record waits for room more than 200 cycles, at least one is
       dropped and ``STAT_DROP_RING_FULL`` counts the drops, ``IDLE`` reads 1 within
       6,000 cycles and stays 1, and nothing starts on AW or W. After ``HALT`` the
       entries are bit-exact and no record is counted as not stored
   * - One matching stream of upright 64 x 48 frames, R 32. Arm, frames 0 and 1, three
       arms with ``ENABLE`` = 0 each taken by a discarded frame, then the first settings
       again on frame 2, and frame 3. The ``_ring`` run moves both rings at the fourth
       arm, ``top_match_eight_arms`` takes seven stopped arms and then mixes in arms
       taken by enabled frames without points
     - ``top_match_four_arms``, ``top_match_four_arms_ring``,
       ``top_match_four_arms_layout``, ``top_match_eight_arms``
     - Every entry of the first frame after the arms has ``NO_PREV`` and no candidate,
       the next frame is matched against it, ``EPOCH`` shows every change, ``THRESHOLD``
       is ``TH_INIT`` of the new set in its first frame, and the ring epochs step only
       when their ring moves
   * - A window that ends after five entries of stream 0's match ring, an error response
       to the seventh entry of stream 1, then a re-arm of stream 1
     - ``top_match_window_bus``
     - Stream 0 writes five entries, drops the rest by the window with the window error,
       and drops no record. Stream 1 shows the halt in ``RING_STATUS`` and the bus error
       interrupt, counts entry drops by the bus error, and writes entries again after the
       re-arm.
   * - ``STAT_CLEAR`` of stream 0 in the middle of its second frame
     - ``top_match_stat_clear``
     - The totals kept across the clear match the entries and the model
   * - Homography sequences of ``dv/model/gen_sequence.py`` on all four streams, each
       with its own seed and motion (up to 1 to 4 degrees, 2 to 5 % and 3 to 6 pixels a
       frame), R 32, buckets of 32 pixels, ``VISIT_MAX`` 128, ``SIGN`` and ``RATIO`` 164.
       The first run sends 4 frames of 320 x 240 (texture, mixed, blobs, texture), the
       second 5 frames of 256 x 192 with the kinds moved one stream on and stream 2
       upright.
     - ``top_match_sequence``, ``top_match_sequence_2``
     - Entries bit-exact. The records and entries read back from memory in ring order
       equal those acknowledged, and ``dv/model/match_float.py`` finds every entry as
       the matching rules give it and the third matching target met (Reference models,
       Match accuracy), each figure on at least 1,000 queries, correspondences or
       ratio-passing matches
   * - Random runs: stream settings, match settings (``SIGN``, k, R, ``VISIT_MAX``,
       ``RATIO``), match rings of 2 to 256 entries read at random intervals, AXI
       backpressure, re-arms at frame boundaries, a reset in mid-frame
     - ``top_match_random_1``, ``_2``, ``_reset``, ``_layout``
     - Entries bit-exact, statistics and ``MATCH_DONE`` as above, record checks as in
       ``top_random``
   * - The same with full rings (``+full``): record and match rings of 2 to 4 read every
       10,000 to 30,000 cycles, 5 frames, each stream keeping its scene and, three times in
       four, its settings, a frame capped at twice its record ring
     - ``top_match_random_full``, ``_full_2``
     - As above, and some record ring reaches full, some entry is dropped to a full match
       ring and some entry has a match
   * - Record targets with matching on for every stream at ``VISIT_MAX`` 128, with
       buckets of 128 pixels and a radius of 128, so that a walk takes in the whole
       previous frame up to ``VISIT_MAX``
     - ``top_perf_engine_match``, ``top_perf_pool_match``, ``top_share_high_match``,
       ``top_share_low_match``
     - The thresholds of the same tests without matching (640 and 214 cycles per record,
       no loss within the shares and 90% utilization), and entries bit-exact

The rows of the matching review map to these tests: M1 to ``top_match_over_pts``, M2 to
``top_match_capped``, M3 to ``top_match_halt_reset``, M4 and M5 to
``top_match_interleave``. Three cases of those rows are not reached at the top level and
are left to the matcher's unit testbench:

- Frame n + 1 committing before the queries of frame n - 1 are answered (M4). The stale
  rule has every record of frame n - 1 issued before the first record of frame n + 1, the
  queries of frame n - 1 are ready at the latest when frame n starts, and the compare
  engine answers a query in at most 144 cycles, while an engine spends 576 cycles on the
  reads of each descriptor, so even four engines do not complete records faster than the
  queries are answered. ``HALT`` stops dispatch together with the queries. No traffic at
  the ports therefore keeps those queries waiting until frame n + 1 commits.
- The last record of frame n - 1 committing one cycle before its frame done (M5). The
  ports do not show the frame done to the cycle, so we run dense frames back to back in
  one bucket, where queries of frame n wait on the bucket that the last records of frame
  n - 1 are inserted into.
- A region reused across the frame-number wrap (M3), which takes 65,536 frames.

The commit order of neighbouring frames is tested in the matcher's unit testbench as well,
because there the commits and the frame dones can be placed to the cycle. Every record of
frame n - 1 comes before the first record of frame n + 1 (Matcher, Load contract), but the
first record of frame n can still commit after records of frame n + 1, as it does when
points of both frames wait for dispatch after a write stall or a halt. Both frames must
then be stored, and frame n + 1 must be matched against frame n. The bound checker of
``bs_match`` runs in every test of ``tb_match`` and ``tb_match_table``.

.. list-table::
   :header-rows: 1
   :widths: 40 28 32

   * - Feature
     - Test
     - Pass condition
   * - Four streams of 64 x 64 frames of three records each, R 32, buckets of 32 pixels,
       with the first record of every frame committed 2,548 cycles after the frame done
       before it, longer than a region clear. From frame 2 on, every third frame n commits its first
       record behind the first record of frame n + 1, and the ledger's done of frame
       n - 1 comes after that record, so frames n - 2 and n - 1 still hold two of the
       three regions.
     - ``match_swap``
     - Four frames per stream commit after the next frame, frame n + 1 waits beside a free
       region until the done marker of frame n - 1 is in the query order, and frame n
       waits for a region while frame n + 1 holds one. No record is counted as not
       stored, only the entries of frame 0 have ``NO_PREV``, entries bit-exact.
   * - The same on two streams with every commit prompt and the frames back to back, so
       that each waits for a region clear, the ledger's done of frame f behind the last
       record of frame f + 4, and 16 records in every frame n, enough to fill the
       stream's pending places. The done of frame n - 1 must then come from the commit of
       frame n + 1, and it is still to be taken when frame n commits.
     - ``match_swap_late_done``
     - As above, and some frame n commits before the matcher has taken the done of frame
       n - 1. The run drains within its watchdog of 40,000 cycles without progress.
   * - The same on one stream of the small build (``MATCH_PTS`` 16), with 16 records in
       frame n and 32 in frame n + 1, so that the queries of both frames fill the query
       order behind the first query of frame n + 1, and the writer model picks records by
       room alone
     - ``match_swap_full``
     - As above, with the records past ``MATCH_PTS`` of frame n + 1 counted as not
       stored. It hung at its watchdog with an order of ``2 * MATCH_PTS`` places, and
       drains with the ``2 * MATCH_PTS + 6`` of the design.
   * - Random streams (``+swap``): in 60 % of the frames on one stream and 50 % on three
       streams, the records of frame n that come before the first record of frame n + 1
       move behind it, as far as frame n still ends before frame n + 2 starts. The
       commits of 4 % and 3 % of the records are held back for 1,500 to 3,000 cycles, as
       by a write stall, and the ledger's dones come behind the records of four frames
       later.
     - ``match_swap_random``, ``match_swap_random_3s``
     - Some frame commits after the next frame, entries bit-exact, not-stored pulses
       exactly as the model gives them
   * - The same on two streams with 10 to 20 frames each, 30 % of the commits held back
       and the ledger's dones behind the records of four frames later, so that the done
       of frame n + 4 comes due while the count of its tag is below zero
     - ``match_swap_done_lag``
     - As above, and no commit of a frame whose done was taken (``a_commit_after_done``)
   * - A frame holds at most one region (``a_one_region``), a record is not stored only
       when its frame's region is full (``a_not_stored_full``), a region is taken only
       while it is free (``a_take_free``) and only once the done marker of the frame two
       before is in the query order (``a_take_after_marker``), and no query is pushed
       ahead of that marker (``a_push_after_marker``)
     - Every test of ``tb_match`` and ``tb_match_table``
     - No assertion of ``bs_match_sva`` fails

Code coverage
-------------

``make test`` compiles the unit and model testbenches and the default top-level build
with line and user coverage, and every test leaves its own coverage file. ``make
coverage`` merges the files of the tests that passed and counts lines and branches per
unit, a unit being one folder of ``rtl/``. Checkers and their bindings are not counted.
Every unit must reach 90 % of its lines and 90 % of its branches, and each of these
figures is one check of the report. A region listed in ``dv/coverage/exclusions.txt``
leaves both counts, and its line there gives the reason. With ``--files`` and unit
names, ``dv/scripts/coverage.py`` also prints the figures of every file of those units.

Some code has no figure. Verilator 5.052 never counts a branch that leaves its function
by ``return``, so the report lists such branches as not measured (42 of them, two being
the int8 saturation in ``bs_match_capture``). ``bs_ram_1rw`` and ``bs_ram_1rw_macro``
are in the file lists and the layout configuration, but no module instantiates them, so
no build elaborates them. The 14 tests of the four plain top-level builds add nothing
(Builds), and the coverage of a test that fails is not merged.

We measured the figures with the matcher on the whole test list, with the coverage build
of ``make test`` on three jobs, and then ran the report as CI does:

.. code-block:: sh

   BS_BUILD=$PWD/build/cov taskset -c 2-5 python3 dv/scripts/run_tests.py --jobs 3 --coverage
   BS_BUILD=$PWD/build/cov python3 dv/scripts/coverage.py --no-run --jobs 1 --files match wr regs ram

The first run, at ``525495e``, took 74 minutes on cores that layout runs shared, with
3,295 processor seconds of compiles and 4,138 of tests, and merged 264 tests. The run at
``6770106`` reused the compiled objects and merged 266 tests in 32 minutes (4,191
processor seconds of tests). Every test plan cover point was reached in both runs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines at ``525495e``
     - Branches at ``525495e``
     - Lines at ``6770106``
     - Branches at ``6770106``
   * - ``adm``
     - 447 of 447 (100 %)
     - 145 of 146 (99.3 %)
     - 447 of 447 (100 %)
     - 145 of 146 (99.3 %)
   * - ``desc``
     - 270 of 270 (100 %)
     - 80 of 80 (100 %)
     - 270 of 270 (100 %)
     - 80 of 80 (100 %)
   * - ``det``
     - 286 of 286 (100 %)
     - 69 of 70 (98.6 %)
     - 286 of 286 (100 %)
     - 69 of 70 (98.6 %)
   * - ``engine``
     - 8 of 8 (100 %)
     - 6 of 6 (100 %)
     - 8 of 8 (100 %)
     - 6 of 6 (100 %)
   * - ``iig``
     - 310 of 312 (99.4 %)
     - 66 of 67 (98.5 %)
     - 310 of 312 (99.4 %)
     - 66 of 67 (98.5 %)
   * - ``match``
     - 893 of 895 (99.8 %)
     - 278 of 280 (99.3 %)
     - 894 of 894 (100 %)
     - 278 of 278 (100 %)
   * - ``msr``
     - 546 of 546 (100 %)
     - 255 of 255 (100 %)
     - 546 of 546 (100 %)
     - 255 of 255 (100 %)
   * - ``nms``
     - 515 of 522 (98.7 %)
     - 99 of 99 (100 %)
     - 515 of 515 (100 %)
     - 99 of 99 (100 %)
   * - ``norm``
     - 141 of 141 (100 %)
     - 62 of 62 (100 %)
     - 141 of 141 (100 %)
     - 62 of 62 (100 %)
   * - ``ori``
     - 277 of 277 (100 %)
     - 76 of 76 (100 %)
     - 277 of 277 (100 %)
     - 76 of 76 (100 %)
   * - ``ram``
     - 73 of 105 (69.5 %)
     - 35 of 42 (83.3 %)
     - 75 of 75 (100 %)
     - 36 of 36 (100 %)
   * - ``regs``
     - 353 of 353 (100 %)
     - 154 of 154 (100 %)
     - 353 of 353 (100 %)
     - 154 of 154 (100 %)
   * - ``sched``
     - 389 of 390 (99.7 %)
     - 106 of 106 (100 %)
     - 389 of 389 (100 %)
     - 106 of 106 (100 %)
   * - ``sri``
     - 101 of 101 (100 %)
     - 12 of 12 (100 %)
     - 101 of 101 (100 %)
     - 12 of 12 (100 %)
   * - ``wr``
     - 461 of 461 (100 %)
     - 173 of 173 (100 %)
     - 461 of 461 (100 %)
     - 173 of 173 (100 %)
   * - All units
     - 5,070 of 5,114 (99.1 %)
     - 1,616 of 1,628 (99.3 %)
     - 5,073 of 5,075 (99.96 %)
     - 1,617 of 1,620 (99.8 %)

At ``525495e`` the RAM wrappers were the only unit below 90 %. Each ASAP7 macro wrapper
picks its macro shape in a function that only sets a localparam, and Verilator counts the
function body as code although it runs during elaboration. The store's side queue reads
its RAM only while frame events wait for a replay, and none of the tests on the macro
build made them wait. In the matcher, only ``bs_match_frames`` (117 of 119 lines, 46 of 47
branches) and ``bs_match_best`` (34 of 35 branches) missed anything, and every file of
``bs_wr`` and ``bs_regs`` was fully covered. We added these exclusions and tests:

- The bodies of functions that only compute a localparam are excluded: ``pick_shape`` of
  the three macro wrappers, ``seed_table`` of the suppression's quotient, and the
  declaration line of ``build_inc_table``, whose body was excluded already.
- The saturation of the candidate count in ``bs_match_best`` is excluded. It needs 255
  candidates in one query, and a query visits at most ``VISIT_MAX`` entries, which the
  register file clamps to 128.
- ``msr_cut_next_macros`` runs ``msr_cut_next`` on the macro build, so that the side queue
  reads through the macro wrapper.
- ``match_table_overload_halt`` runs the overload stimulus of ``match_table_overload``
  with a halt of 4,000 cycles early on. The queries pile up until the query order has no
  room and the pending places of a stream are all used, so the testbench's writer model
  holds records for room and, under the halt, drops them. The test fails unless a record
  waited for room and one was dropped. Like ``match_table_overload`` it checks every
  entry and the count of records not stored.

At ``6770106`` every file of ``bs_match``, ``bs_wr``, ``bs_regs`` and the RAM wrappers has
all its lines and branches covered. Three places of the front end are still missed, and
each is reachable: more than three ingress errors of a stream waiting to be counted at
once (``bs_iig``, two lines and a branch), a ``TH_MIN`` above ``TH_MAX`` (``bs_adm``, one
branch of the threshold floor) and one clamp of the free row count in the detector
scheduler (``bs_det_sched``, one branch). No test reaches them.

Cover points
------------

Verilator reports no covergroup figures, so the tests count their cover points and
fail or print them. The coverage run also counts them as cover properties, bound by
``dv/coverage/cover_points.f``: ``bs_cov_ring`` and ``bs_cov_wr`` inside the writer, and
``bs_cov_top`` at the ports of ``bs_top``, which decodes the scale and angle of every record
header on the write channel, counts bursts between address and response, and sees the
drop counters read nonzero over APB (``cp_scale_0`` to ``cp_scale_3``, ``cp_octant_0`` to
``cp_octant_7``, ``cp_outstanding_8``, ``cp_drop_deadline``, ``cp_drop_ring_full``,
``cp_drop_stale``, ``cp_drop_window``, ``cp_drop_bus_error``).

The matcher's corner cases are cover properties as well. ``bs_cov_match`` is bound into
``bs_match``, and ``bs_cov_match_walk`` and ``bs_cov_match_best`` into the compare
engine's walker and best stage. They are not bound into ``bs_match_engine``, because the
table testbench replaces that module with a test double. The drops of match entries and
the error response to an entry are counted in ``bs_cov_wr``. Most of these points are
reached by the matcher's and the writer's unit testbenches, because the top-level tests
cannot time them (see Previous-frame matching).

.. list-table::
   :header-rows: 1

   * - Cover point
     - Where it is reached
   * - Every scale index, every angle octant
     - ``top_cover``, and histograms printed at the end of every test
   * - Record split into two bursts at a 4 KB boundary
     - ``top_rings`` (ring bases below a 4 KB boundary)
   * - Ring wrap, ring full, consumer write of a stale epoch
     - ``top_rings``, ``top_ring_full``, ``top_reg_reset``
   * - Drop reasons ``DEADLINE``, ``RING_FULL``, ``WINDOW``, ``BUS_ERROR``, ``STALE``
     - ``top_cover``, ``top_cover_stale`` (no ``DEADLINE``), ``top_accounting`` (no
       ``DEADLINE`` or ``STALE``)
   * - Eight bursts outstanding
     - ``top_cover``, and the largest count printed at the end of every test
   * - Suppression hold
     - ``top_nms_hold``, counted by ``bs_tb_hold_probe``
   * - Ring moved by a re-arm, ring kept by a re-arm
     - ``top_reconfig``
   * - Walk capped at ``VISIT_MAX`` (``cp_match_capped``), a candidate at the distance of
       the best so far (``cp_match_tie``)
     - ``match_engine_one_bucket``, ``match_engine_ties``, ``top_match_capped``,
       ``top_match_ties``
   * - Record of a frame past ``MATCH_PTS``, not stored (``cp_match_over_pts``)
     - ``match_table_cut``. ``top_match_over_pts`` runs the layout build, which has no
       coverage.
   * - Committed keypoints held in the pending queue while their frame waits for a region,
       with every region of the stream held (``cp_match_wait_held``), with none free and
       one being cleared (``cp_match_wait_clear``), or with one free and the done marker
       of the frame two before not yet in the query order (``cp_match_wait_marker``), a
       frame taking its region while the next frame holds one (``cp_match_take_late``),
       and a stream's pending room falling (``cp_match_pend_full``)
     - ``match_table_streams``, ``match_table_early``, ``match_table_overload``,
       ``match_table_overload_halt``, ``match_table_late_first``, ``match_swap``
   * - Match entry dropped by a full match ring (``cp_match_ring_full``) or by the window
       (``cp_match_window``), error response to an entry (``cp_match_bus_error``)
     - ``top_match_ring_full``, ``top_match_window_bus``, ``wr_entry_full``,
       ``wr_entry_error``
   * - ``MATCH_DONE`` of a frame that sent no record (``cp_match_done_empty``)
     - ``top_match_prev_empty``, ``match_table_empty``
   * - ``HALT`` holding a ready query (``cp_match_halt_query``), ``IDLE`` under ``HALT``
       with queries waiting (``cp_match_halt_idle``)
     - ``match_table_halt``
   * - Reset with queries waiting (``cp_match_reset_waiting``)
     - ``match_table_reset``

Assumptions
-----------

Where the specification leaves a point open, the testbench assumes the following.

- The AXI write latency of the performance targets is taken as the cycles from a
  burst's last W beat to its B response.
- Most tests keep the detector at about 80% load and separate frames by 16 line
  periods. The limit tests take three empty line periods, which is more than the one
  line of blanking that the interface allows.
- A frame cut at a line that is a multiple of 60, with its last five lines black, is
  processed exactly as a whole frame of the lines received, because every cell size then
  samples the last line received, and the store's flushed Haar row of the cut frame is
  the last Haar row of that whole frame. ``top_cut_frames`` relies on this to use the
  model of whole frames.
- ``tb_sched_pool_gate`` (run ``bs_sched_e3``) predicts the pool from the one reading
  of the dispatch rule that the specification gives. A head's flags are used from 8
  cycles after it is first shown, the pointer is at engine 0 in the first cycle out of
  reset, ``ready`` and ``halt`` are read in the cycle of each stage, the engine must be
  open in both stages, and a ``haar_done`` or a slot release counts from the cycle after
  it. Every cycle's dispatch (engine, head, slot and upright flag), pops, drops and
  ``out_epoch`` are compared, and the first mismatch ends the run with its cycle and the
  expected and seen outputs. The testbench assumes that ``out_epoch`` moves two cycles
  after the writer resolves the last point of the old epoch, because the count is 0
  from the cycle after the resolution and the epoch moves in the cycle after that. It
  makes the last points of frame 1 live, so that the move follows a record and not a
  drop.

  Each stream runs frame 1 on bank 0 and frame 2 on bank 1. The weights are 2 and 1 in
  frame 1 and swapped in frame 2, and bank 1 has the longer line period, so a head with
  one row left at scale index 0 is dead only under the shorter period of the two banks.
  Both streams start in the same cycle. The first decision is then a tie that the reset
  order settles, and later ties come in both orders. On the RTL (``make gate-rtl
  GATE_RTL_UNITS=bs_sched_e3``) the run has 224 dispatches and 16 drops in 3,981 cycles,
  with 92 decisions contested by both streams and 19 ties among them. The same run
  with the testbench changed to another reading (flags after 7 or 9 cycles, the pointer
  one engine ahead, or the engine open in the second stage only) fails within 45 cycles
  of reset each time.

  The watermarks stay fixed, so no head's time left changes while it waits, no frame end
  is in reach and every window is ready. The ring never fills, both banks stay enabled,
  and no engine aborts a point or reports a lost row. Heads of frame 2 are held back
  until ``out_epoch`` has moved, so no decision sees the epoch flag hold a head back or
  the cycle in which the new weight applies. ``frame_done`` is counted and ``idle``
  checked only after reset and at the end.

  With each of the six scheduler rows of the mutation table applied to a copy of the
  RTL of ``02a3c75``, ``make gate-rtl GATE_RTL_UNITS=bs_sched_e3`` fails every row and
  passes on the unchanged RTL. Rows 37 (the bank choice of the evaluator) and 38 (the
  service order) fail by a mismatch. Under row 37 a head of stream 0 with one row left
  at scale index 0 is not dropped 474 cycles after reset, and under row 38 stream 0 is
  dispatched on a tie that stream 1 must win, 46 cycles after reset. Rows 7, 54 and 55
  stop at an assertion of the bound checker, and row 31 fails the check of ``idle``,
  ``out_epoch`` and the claims after reset.

Formal proofs
-------------

``make formal`` runs the SymbiYosys files listed in ``dv/formal/proofs.txt`` through
``dv/scripts/formal.py``, which reports every task with its mode, depth and processor
time. A task that ends undecided fails. The harnesses in ``dv/formal`` drive a unit at
reduced size from free inputs, constrained only by the guarantees of its neighbours, and
state each property as an immediate assertion with explicit history registers. The
invariants that k-induction needs are assertions in the same harness, so they are proved
too.

Each task names its engine in its ``.sby`` file. On the slowest tasks the engines were
compared by processor time at the same mode and depth, and the fastest was kept. The
k-induction of ``bs_sched``, ``bs_wr`` and ``bs_desc`` runs smtbmc with Bitwuzla, which
decides the writer's induction step about six times faster than Yices and the
descriptor's in 3 s against 7 s. The cover searches of ``sched_adm`` and ``wr`` run on
btormc, the bounded proof of ``sched_adm`` stays on ABC ``bmc3``, and the rest on smtbmc
with Yices. Bitwuzla was slower than Yices on the scheduler's cover, and btormc slower
than ABC on the bounded proof. The descriptor's cover runs Yices without the check of
the assumptions at every step (``--nopresat``) and writes its traces by simulation
(``vcd_sim``). Run alone on one core it took 42 s, where Bitwuzla took 79 s, Yices with
the default options 94 s, and btormc had reached step 251 of 620 after about 100 s and
was stopped.

The orientation tasks take the same engines. Run alone, the induction took 8 s of
processor time with Bitwuzla and with Yices. The induction with free reset runs
Bitwuzla too, and the short covers of the reset and of the upright point register run
Yices with the default options. The cover runs Yices with ``--nopresat``
and ``vcd_sim``. Before the pipeline flags were mapped to registers, Yices spent ten
minutes on step 310 of the cover without deciding it, and btormc, on a copy with more
cover statements, reached step 243 in 3.5 minutes. Both were stopped, and btormc has not
been timed on the mapped model.

.. list-table::
   :header-rows: 1
   :widths: 18 42 28 12

   * - Task
     - Property
     - Method and size
     - Processor time
   * - ``msr_ring sii``, ``msr_ring haar``
     - No sample from a retired row. A bank is read only for the slot of one of the two
       requested rows, only while that row is among the last ``ROWS`` started, live and
       of the requested frame tag, and a row reported ok that the border rule sends to
       the store is such a row.
     - k-induction, depth 3, Yices. ``bs_msr_ring`` with ``bs_msr_rd`` and its four
       bank RAMs, 6 slots, 4 columns, frame table and requests free.
     - 2 s and 2 s
   * - ``adm_queue prove``
     - Every point written into the admission queues becomes its queue's head in
       admission order, carrying its frame, epoch and frame number, and is popped once.
       One point, picked freely, is followed, and the counts agree with the queue's
       occupancy.
     - k-induction, depth 6, Yices. ``bs_adm_queue``, 4 scales of 4 entries.
     - 1 s
   * - ``sched induction``
     - Claim exclusivity, pop accounting (every pop is one dispatch or one drop with a
       reason) and the bounded wait at the design's bank of 8 points.
     - k-induction, depth 6, Bitwuzla. ``bs_sched``, 2 streams of weights 3 and 1, 2
       engines.
     - 22 s
   * - ``sched_adm bmc``
     - The properties above on ``bs_adm`` and ``bs_sched`` together, and each admission
       event of the ledger as the queue write of the cycle before, never into a full
       queue. The bank is one point here, so that the wait bound (2 and 5) falls within
       the depth.
     - Bounded, 40 cycles from reset, ABC ``bmc3``. 2 streams, 2 engines, 4-deep
       queues.
     - 55 s
   * - ``wr prove``, ``wr prove2``
     - Every record that ``bs_wr`` accepts has its slot released once, only while the
       slot holds it, and is resolved once, for its own stream, as ``EMITTED``,
       ``WINDOW``, ``BUS_ERROR`` or ``RING_FULL``. An idle writer holds no record. One
       record, picked freely and told apart by its frame tag, is followed to its
       resolve, and every slot's record to its release. At two engines the records of
       both engines can end in the same cycle.
     - k-induction, depth 1, Bitwuzla. ``bs_wr``, 2 streams, 1 engine (``prove``) and
       2 engines (``prove2``). Record data and epochs, configuration, ring room, halt,
       ring address and window check free.
     - 18 s and 25 s
   * - ``wr reset``, ``wr reset2``
     - The properties of ``wr prove`` with reset free in any cycle, at 1 and 2 engines.
       ``awvalid``, ``wvalid`` and ``bready`` are low in every reset cycle, and no slot
       is released and no record resolved from the second reset cycle on.
     - k-induction, depth 1, Bitwuzla. As ``wr prove``, and the engines, the
       scheduler's credits and the interconnect share the reset. No record is resumed
       after a reset, every slot is free after it, and no burst issued before it is
       answered. Beats and responses in a reset cycle are free, but no beat in a reset
       cycle carries the watched record's frame tag.
     - 22 s and 28 s
   * - ``wr reset_cover``
     - A reset with a record accepted, a reset with a burst issued and not yet
       answered, and a record beat in the first cycle after a reset with a record
       accepted.
     - Cover, 24 cycles, Yices, with the stimulus and reset of ``wr reset`` at 1
       engine. Reached at steps 10, 17 and 11.
     - 13 s
   * - ``norm prove``
     - Every vector of 16 sums that ``bs_norm`` takes gives exactly one record of 9
       beats in order, with the slot, stream and frame tag of the vector's first beat,
       and no record leaves without a vector. A unit that is not busy owes no record.
     - k-induction, depth 2, Yices. ``bs_norm``, with the sums and the rest of the
       point free.
     - under 1 s
   * - ``norm reset``
     - The properties of ``norm prove`` with reset free in any cycle, so that a vector
       coming in, the exponent, square, root and scale passes and a record going out can
       be cut at any time. No record beat leaves from the second reset cycle on.
     - k-induction, depth 2, Yices. As ``norm prove``, and ``bs_desc`` shares the reset,
       so a vector cut by a reset is not resumed and the next one starts at beat 0.
       Beats in a reset cycle are free.
     - under 1 s
   * - ``norm reset_cover``
     - A reset while a record is due, and a vector started in the first cycle after it.
       The record of that vector is 180 cycles later and is not searched for.
     - Cover, 24 cycles, Yices, with the stimulus of ``norm cover`` and a free reset.
       Reached at steps 17 and 18.
     - 1 s
   * - ``desc prove``
     - Every point that ``bs_desc`` accepts gives one ``haar_done`` pulse with its stream
       and scale, in acceptance order. A lost point, and a point with any response not
       ok, is aborted with reason ``ROW_LOST`` and its own slot, stream, frame tag and
       epoch, and sends nothing to ``bs_norm``. Every other point leaves as the 16 beats
       of its vector, in order on consecutive cycles, with its point, slot, upright flag
       and angle. No pulse, abort or beat comes without a point, and a unit that is not
       busy owes none. A reading point makes 576 reads, back to back from the fifth cycle
       after acceptance, with its stream, scale and frame tag and the last one marked,
       and ``ready`` follows the rule of the specification. The pulses and beats are
       checked at the cycles that the specification gives.
     - k-induction, depth 1, Bitwuzla. ``bs_desc`` whole, at its only size. The lane
       answers in order at free times, at the latest when 40 reads are outstanding.
       Sums, read positions and response data drive nothing that is checked, and Yosys
       removes them.
     - 2 s
   * - ``desc cover``
     - A vector's last beat, an abort after 576 reads, a lost point's abort while the
       vector of the point before it leaves, and a reading point accepted while the
       responses of the point before it are still in flight.
     - Cover, 620 cycles, Yices, checked from step 580 on. The lane answers every read
       after the 11 cycles of ``bs_sri``, and the stimulus is fixed except for two
       choices in the reset cycle (every response ok or none, and whether the second
       point is lost). Reached at steps 617, 593, 607 and 582.
     - 41 s
   * - ``desc reset``
     - The properties of ``desc prove`` with reset free in any cycle, so that a point
       setting up, reading, draining its responses or sending its vector can be reset at
       any time. ``ready`` is low in every reset cycle, and no ``haar_done``, abort or
       vector beat comes from the second reset cycle on.
     - k-induction, depth 1, Bitwuzla. As ``desc prove``, and the lane answers no read
       made before a reset. Its answers in a reset cycle are free.
     - 2 s
   * - ``desc reset_cover``
     - A reset while a point has reads in flight, a reading point accepted in the first
       cycle after that reset, and the first read of that point.
     - Cover, 20 cycles, Yices, with the stimulus and reset of ``desc reset``. Reached
       at steps 7, 8 and 13.
     - 2 s
   * - ``ori prove``
     - Every point that ``bs_ori`` accepts is offered on ``ori_o`` once and held there
       until ``bs_desc`` takes it, with its own point, slot and upright flag. ``lost`` is
       set exactly when one of the point's responses was not ok. An upright point is
       offered in the cycle after acceptance with angle 0, cosine 16384 and sine 0, and
       reads nothing. An oriented point makes 225 reads, back to back from the fourth
       cycle after acceptance, with its stream, scale and frame tag and the last one
       marked, pulses ``sii_done`` once with its stream and scale in the cycle after its
       last response, and is offered 80 cycles after that response. ``start_ready`` is
       high exactly when no point is held and reset is released, ``busy`` exactly when
       one is. Nothing is offered, read or pulsed without a point.
     - k-induction, depth 1, Bitwuzla. ``bs_ori`` whole, at its only size. The lane
       answers in order at free times, at the latest when 40 reads are outstanding.
       The final CORDIC's angle, cosine, sine and zero flag are cut to free values, so
       the angle of an oriented point is not checked and Yosys removes the lattice,
       Haar, weight, bin and sector arithmetic.
     - 6 s
   * - ``ori cover``
     - An oriented result waiting for ``ready``, taken with ``lost`` low and with
       ``lost`` high, a point accepted in the cycle after a handshake, and an upright
       result taken.
     - Cover, 330 cycles, Yices, checked from step 319 on. The lane answers every read
       after the 11 cycles of ``bs_sri``, a point is offered in every cycle (oriented
       first, upright after it), every result waits one cycle for ``ready``, and the
       only choice, in the reset cycle, is whether every response of the first point is
       ok or none is. Reached at steps 320, 321, 321, 322 and 324, which puts the first
       result at ``ORI_LAT`` = 319 cycles after its acceptance in step 1.
     - 25 s
   * - ``ori reset``
     - The properties of ``ori prove`` with reset free in any cycle. A point held, its
       reads in flight and the whole pipeline can be reset at any time, and the points
       accepted after the reset are checked like any other.
     - k-induction, depth 1, Bitwuzla. As ``ori prove``, and the lane answers no read
       made before a reset. Its answers in a reset cycle are free.
     - 7 s
   * - ``ori reset_cover``
     - A reset while a point is held with reads in flight, a point accepted in the
       first cycle after that reset, and the first read of that point.
     - Cover, 16 cycles, Yices, with the stimulus and reset of ``ori reset``. Reached at
       steps 6, 7 and 11.
     - 8 s
   * - ``engine_upright prove``
     - In ``bs_engine`` with ``ORIENT_EN`` 0, every dispatched point is offered to
       ``bs_desc`` from the cycle after its dispatch until it is taken, with its own
       point and slot, ``upright`` high, ``lost`` low, angle 0, cosine 16384 and sine 0.
       The points taken since the last reset plus the point held equal the points
       dispatched, and a point leaves before the next is dispatched. ``ready`` is high
       exactly when no point is held and reset is released, ``busy`` is high while one
       is held, and ``sii_done`` and the orientation lane stay low.
     - k-induction, depth 1, Yices. Reset free in any cycle. The ready of ``bs_desc``
       and the busy flags of ``bs_desc`` and ``bs_norm`` are cut to free values, so
       Yosys removes both units. The one assumption is that ``bs_desc`` is not ready in
       reset, which ``desc prove`` asserts.
     - 1 s
   * - ``engine_upright cover``
     - A point taken in the cycle after its dispatch, a point waiting for ``ready``, a
       dispatch in the cycle after a handshake, three points taken, and a reset with a
       point held.
     - Cover, 12 cycles, Yices, free stimulus. Reached at steps 2, 3, 3, 7 and 2.
     - 2 s
   * - ``msr_ring cover``, ``adm_queue cover``, ``sched cover``, ``sched_adm cover``
     - Reachability of the cases the proofs are about: a read of two live rows, a lost
       row, a read of the oldest live row, the watched point popped from a full queue and
       a pop after it, a dispatch, a drop, a lost contest, a wait of 5 losses in a row.
     - Cover, 30, 30, 32 and 40 cycles. ``sched_adm cover`` on btormc, the others on
       Yices.
     - 1 s, under 1 s, 23 s, 42 s
   * - ``wr cover``
     - The watched record resolved as ``EMITTED``, dropped as ``WINDOW``,
       ``RING_FULL`` and ``BUS_ERROR``, and its last burst waiting for its response, a
       record split at a 4 KB boundary, and an idle writer after the watched record's
       resolve. The stimulus is narrowed to one record on stream 0, sent from the first
       cycle, with a fixed configuration, a ring address of 0 or ``0xfc0`` (split after
       four beats), every burst answered as soon as its last W beat is out, the memory
       ready and halt low.
     - Cover, 40 cycles, btormc. The others are reached by cycle 20, the ``EMITTED``
       resolve at cycle 32.
     - 16 s
   * - ``norm cover``
     - A record's last beat, and the first beat of the next vector in the same cycle.
       A vector starts whenever the unit is idle.
     - Cover, 190 cycles, Yices. Both are reached at cycle 179.
     - 7 s

The bound of the wait is the one of Scheduler, Bounded wait: at weights 3 and 1 and a bank
of 8 points the stream of weight 3 loses at most 9 contested decisions in a row and the
stream of weight 1 at most 12. The harness keeps, while a stream waits, the system time at
which its wait began, and asserts the argument of that section as invariants: every
virtual time stays within a few increments of the system time, the other stream's virtual
time grows by its increment with each win, and once the system time has moved past the
waiting stream's own increment the other stream can no longer win a contest. The engines
of the harness finish at free times, so the bound holds for every engine timing.

The descriptor harness keeps a model of the points in ``bs_desc``: the point that sets up
and reads, the point whose reads are all made and whose responses are still coming, a
lost point due to be aborted, and the cycles since the last response of a point.
Responses go to the draining point while there is one, else to the reading point. A
point reads for 576 cycles and at most 40 reads are outstanding, so the unit holds at
most one draining and one reading point and two vectors never overlap, and the harness
asserts both. The invariants tie the address generator's row and column to the reads
made, ``outstanding`` and the response row and column to the reads in flight and the
responses received, the three context registers (``req_ctx``, ``rsp_ctx`` and
``end_ctx``) to the model's points, and the last flags of the accumulator's eight
stages, ``done_pending`` and the vector sequencer to the cycles since the last response.
With them one step of induction is enough.

The bound on outstanding reads stands for the lane latency, because at one read per
clock the reads outstanding are those of the last latency cycles. The specification
allows a latency up to 40, and ``bs_sri`` has 11. The unit needs such a bound, because
it takes a point's context for the accumulator at the point's first response
(``rsp_ctx``) from the register that the next acceptance overwrites (``req_ctx``). Any
bound below about 550 keeps that first response ahead of the next acceptance.

The orientation harness keeps the point held and, for an oriented point, its age up
to the first read, the reads made, the reads in flight, the responses received, whether
one failed, and the cycles since the last response. Only the last response of a point
matters to the control of ``bs_ori``, because it starts the sector walk and the rest of
the pipeline follows at fixed distances. The invariants therefore tie the valid and last
flags of every stage after the lane (the Haar rows, the 17 stages of the bin CORDIC, the
sector walk and its position, the squarer, the compare, the sector done and the 17
stages of the final CORDIC) to the cycles since that response, and the setup stages, the
read counter and ``lost_q`` to the model. With them one step of induction is enough.
The flags are unpacked arrays, which Yosys keeps as memories, so ``ori.sby`` maps them
to registers. Without that the cover search stalled (see the engines above), and the
payload memory of the bin CORDIC kept the Haar sample geometry in the model.

With ``FV_RESET`` defined (``ori reset`` and ``ori reset_cover``) the harness takes reset
from a free input in every cycle after the first, and its model of the point, the reads
and the responses is reset with the unit. The same invariants then close the induction.
The lane assumption gains the rule that no read made before a reset is answered, which
the model states by clearing its count of reads in flight. An answer in a reset cycle
is left free, because the unit's reset overrides it. Note that the induction of
``ori prove`` already starts from any state in its reset cycle, so the faults in reset
logic listed below fail both tasks. What ``ori reset`` adds is the proof under reset in
mid-traffic, with its assumption written down, and a cover that reaches such a reset.

The descriptor, normalization and writer harnesses take ``FV_RESET`` in the same way
(``desc reset``, ``norm reset``, ``wr reset`` and ``wr reset2``). Each model is reset
with the unit, and the invariants of the first-cycle proofs close the induction without
a change. Every neighbour is assumed to share the unit's reset, and the model states it
by clearing its own count: reads in flight for the lane of ``bs_desc``, the beat number
of the incoming vector for ``bs_norm``, and the record beats, accepted slots and
answerable bursts for ``bs_wr``. The watched record of the writer harness is picked
only out of reset, because a beat in a reset cycle is free and must not carry its frame
tag. The harnesses also assert the reset sections of the specifications: ``ready`` of
``bs_desc`` and the AXI ``awvalid``, ``wvalid`` and ``bready`` of ``bs_wr`` are low in
every reset cycle. Pulses, vector beats, record beats, releases and resolves come from
flops with a synchronous reset, so they are asserted low only from the second reset
cycle on, as the specifications of ``bs_desc``, ``bs_norm`` and ``bs_wr`` now say.

The upright harness drives ``bs_engine`` with ``ORIENT_EN`` 0 from free dispatch inputs
and a free reset, and keeps the point held with the counts of points dispatched and
taken since the last reset. Dispatch is free even while ``ready`` is low, which is more
than the scheduler does. The only invariant it needs is that the register's ``held``
flag, point and slot match the model.

One point takes 617 cycles from reset to its last vector beat. With free stimulus the
cover search with Yices took over a minute to reach step 100, so the cover task fixes
the stimulus except for two choices and looks for the cover statements from step 580 on
(``skip``).

The accounting of a point from admission to the writer is proved unit by unit where the
units are small enough, and asserted in simulation where they are not. Each unit's
assumptions are the guarantees of its neighbour:

- ``bs_adm`` writes a point into its queue exactly when it reports the admission, never
  into a full queue (``sched_adm bmc``, and ``bs_adm_queue_sva`` in every simulation).
- ``bs_adm_queue`` pops every written point once, in order (``adm_queue prove``), given
  that no invalid head is popped.
- ``bs_sched`` pops only valid heads, and every pop is exactly one dispatch or one drop
  with reason ``DEADLINE``, ``RING_FULL`` or ``STALE`` (``sched induction``).
- ``bs_engine`` lets every dispatched point leave once, as its record's last beat or as
  an abort with reason ``ROW_LOST`` (``bs_engine_sva``, simulation only). Records leave in
  dispatch order. A lost point right after a point that makes a record can be aborted
  before that record leaves, so an abort takes the oldest or the second oldest point held
  (``engine_ori_lost`` and ``desc cover``). When the abort falls in the cycle of the
  record's last beat, both points leave and the abort must take the second
  (``a_leave_once``). ``engine_ori_abort_beat`` sweeps the dispatch of 17 lost points so
  that their aborts fall from 8 cycles before to 8 cycles after the last beat of the
  record before each, and it fails unless exactly one abort meets a last beat. Of its
  units, ``bs_desc`` gives every point it accepts one ``haar_done`` pulse and either one abort with reason ``ROW_LOST`` or the 16 beats of
  one vector, in acceptance order (``desc prove``), given that the lane answers the
  reads in order, at the latest when 40 are outstanding (``bs_sri_sva`` asserts an
  in-order answer after exactly 11 cycles). ``bs_norm`` turns every vector of sums into
  one record with the vector's slot (``norm prove``), given that the descriptor unit
  sends the 16 beats of a vector in order on consecutive cycles, the first only while
  ``bs_norm`` is idle (``a_vec_first``, ``a_vec_next`` and ``a_vec_end`` in
  ``bs_desc_sva``, ``a_vec_when_idle`` in ``bs_norm_sva``). The beat order of that
  assumption is part of ``desc prove``, the idle condition is not. Ahead of
  ``bs_desc``, ``bs_ori`` offers every point it accepts once, in acceptance order, with
  its own slot and fields and ``lost`` set exactly when a response failed, and takes
  no point while it holds one (``ori prove``), given the same in-order lane with at
  most 40 reads outstanding. ``bs_desc`` takes such a point whatever its timing, so
  its proof needs nothing more of ``bs_ori``. In the upright build a one-point register
  in ``bs_engine`` stands in for ``bs_ori``. It offers every dispatched point once, in
  dispatch order, with its own slot and fields and the upright angle, cosine and sine,
  and takes no point while it holds one (``engine_upright prove``), given only that
  ``bs_desc`` is not ready in reset.
- ``bs_wr`` releases the slot of every accepted record once and resolves it once, as
  ``EMITTED``, ``WINDOW``, ``BUS_ERROR`` or ``RING_FULL``, and holds none of them when it
  reports idle (``wr prove`` and ``wr prove2`` at one and two engines, and ``bs_wr_sva``
  in every simulation). The proof assumes that each engine sends a record's beats in
  order into one slot of a stream that exists, starting only in a slot released since
  its last record there (``a_rec_order``, ``a_rec_slot``, ``a_rec_stream``,
  ``a_accept_released``), and that the memory answers a burst only after its last W beat
  (``a_b_after_w``).

When an engine's record and its abort of the next point leave in the same cycle, the
record's last beat goes to ``bs_wr`` and the abort to ``bs_sched``, so we run the case at
each unit. ``sched_leave`` (``tb_sched_leave``) drives ``bs_sched`` with queue heads,
engines and a writer that the test steps cycle by cycle, and runs the cases below in one
simulation, with a reset between cases. A reference built from the unit's ports checks
every dispatch. It must carry the lowest slot free in its decision cycle, where a slot
returned by a release or an abort counts from the cycle after. It must find ring space,
counting the points not yet resolved, and no claim of another engine. In every cycle the
claim table must equal the reference claims, no point may be dropped, and ``idle`` must be
low while a point is unresolved. ``frame_done`` must pulse once per frame end, no later
than 16 cycles after the frame's last resolve. The specification gives no latency there,
so the bound is the testbench's own, and the longest wait seen was 2 cycles. ``out_epoch``
must move in the cycle after the old epoch's counts reach 0, which is exactly two cycles
after its last resolve, and never earlier. At the end of a case every frame that ended
must be done, every point resolved and the unit idle.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Case
     - Stimulus
   * - same stream
     - Record and lost point of one stream and frame on one engine. In the leave cycle the
       writer also releases and resolves an earlier record of the frame. The frame ends
       with the record as its last point, and the next point must take the slot the
       writer freed.
   * - other stream
     - The lost point is of another stream, the only point of its frame, on a ring of one
       record. That stream's next point waits on another engine and must be dispatched
       after the abort (5 cycles after it) and not before.
   * - last open
     - The last two points of an epoch, one record resolved by the writer and the lost
       point, end in the leave cycle while the stream has moved to the next epoch. The
       frame is done once, and a waiting head of the new epoch goes out after the switch.
   * - write stall
     - Two records of one engine wait on the write channel, so all four slots are held
       when the lost point leaves. A waiting point must take the lost point's slot. Its own
       abort later meets the release of one record and the resolve of the other.
   * - back to back
     - Aborts on three engines in consecutive cycles, then two aborts, a writer resolve
       and the frame's end all in one cycle.
   * - dispatch sweep
     - A third point is offered while the lost point is on the engine, and the abort is
       moved over 17 cycles, so that it falls once in the cycle of that point's dispatch
       into another slot and once in the cycle of its decision. The test fails unless both
       happen. An abort in the decision cycle leaves the lost point's slot to the next
       decision, and one a cycle earlier gives it to this point.
   * - random
     - 600 points on four streams with rings of 64, 16, 8 and 64 records, frames of 2 to
       12 points, a new epoch at a quarter of the frame starts, and a consumer that
       lowers ``ring_fill``. A third of the points are lost (``+lost``, 35% by
       default). Each point is planned at its dispatch under the engine's rules, and half
       the aborts are put on a cycle that already holds a release of the same engine or a
       writer resolve, and half the frame ends fall on the cycle of an abort of one of
       their points. The test fails unless an abort meets each of a release on its engine, a
       dispatch to its engine, a writer resolve of its stream, its frame's end and another
       abort, and unless the output epoch changes.

``sched_leave_small`` runs the random case alone on two streams and one engine, as in
the layout build (``sched_leave_small.f``), where an abort cannot meet another. At
``+seed=17`` the random case of ``sched_leave`` had 200 lost points, and its aborts met 45
releases on their engine, 9 dispatches to it, 14 writer resolves of their stream, 9 frame
ends and 10 other aborts, with 23 epoch changes. Seeds 1 to 60 at the default settings and
seeds 1 to 20 with 3,000 points and 80% lost were also run by hand on both builds (seeds 1
to 30 and 1 to 10 on the small one), and all passed. In a trial copy of the testbench,
taking the abort's slot release out of the reference made the write stall case fail, and
taking ``eng_resolve`` out of the reference ledger made the frame done and ``idle`` checks
fail in the first case.

``wr_abort_beat`` (``tb_wr``, ``+test=abort``) runs the writer's side. The engine model
aborts a point instead of writing its record, in the cycle of a chosen beat of the record
ahead (beat 8 in 33 of 73 aborts, beats 0 and 7 in others, or the idle cycle after the last
beat), and refills the freed slot at once with a new record whose beat 0 follows the last
beat. Same and different streams are mixed, half the rounds hold ``wready`` low 90% of the
time, and odd rounds abort a second point in the next cycle. A last step fills a ring of
13 records to the last place, with the lost point counted in flight until its abort. The
reference checks every release against the slots held, the resolve counts per stream, the
producer index, the fill level against the points in flight, and every ring record
byte for byte, and the writer must release exactly one slot per record. ``wr_random_abort``
runs the random test of the writer with 30% of the points aborted at a random beat of the
record ahead (or in the first idle cycle of their engine), half of them refilled at once,
and ``wready`` low half the time. At ``+seed=10`` it aborted 835 points, 5 of them on a
last beat, and refilled 426 slots at once among 2,390 records, with the bus error and the
window violations of the random test.

``wr_ring_epoch`` (``+test=ring_epoch``) arms stream 1 five times. The first arm places
a record ring and a match ring, which take 12 records and 5 entries, the next three keep
both, and the fifth moves both while the output epoch is back at the first arm's. Both
new rings must get ring epochs that differ from the old ones, and a ``RING_CONS`` and a
``MATCH_CONS`` write with the old epochs after the move must leave the new consumer
indices at 0. The writer's reference advances the ring epochs by one at every move in
all ``wr_*`` tests.

``tb_wr`` models the matcher's 16 pending places per stream: an issue pulse reserves a
place, which ``tap.room`` counts from the third cycle after it, the record's first beat
takes it, and a pop a random time after the record's commit or discard frees it. The
testbench fails on a record issued with every place in use, a first beat without an issue
pulse, or a pulse whose beats never come. ``wr_match_room`` adds spans of 1,000 to 5,000
cycles without pops, and ``wr_match_room_halt`` fills stream 0's places for good, so that
its six later records must wait 2,000 cycles while stream 1 writes, then be dropped as
``RING_FULL`` under ``HALT`` with the writer idle within 300 cycles. The formal harness of
the writer drives ``tap.room`` freely and proves that a record is picked without a place
only under a halt and that a stream's next pick comes at least three cycles after its
issue pulse.

The bus halt step of ``tb_regs`` (in every ``regs_*`` test) drops an entry for a bus
error on stream 1 and expects ``RING_STATUS`` bit 25 at once, still 20 cycles later, and
clear after the next output epoch change. A record ending as ``BUS_ERROR`` must set it in
the same way, and window drops of an entry and of a record must not.

The statistics and interrupts are not part of either unit. ``bs_regs`` counts every
resolve of ``sched_resolve``, ``eng_resolve`` and ``wr_resolve`` by its stream field, and
``tb_regs`` makes each of these inputs valid in 30% of cycles at random. With the random
events stopped, its leave step (in ``regs_apb_s1`` and ``regs_apb_s2``) gives stream 2
one ``EMITTED`` from the writer, two ``ROW_LOST`` from engines and a frame done in one
cycle, and an ``EMITTED`` and a ``ROW_LOST`` in the next. Every counter of the stream must
then equal the count of its events, ``IRQ_STATUS`` must read ``FRAME_DONE`` alone with
``irq`` high, and ``ERR_STATUS`` must stay 0. No top-level test makes an engine abort a
point in the cycle of a record's last beat.

Faults applied to copies of the tree make the new proofs fail. ``wr prove`` fails when a
response to the first burst of a split record resolves the record, and when a drop
leaves its slot held. ``norm prove`` fails on a record of ten beats, and when the unit
starts its sequence at the fifteenth beat of a vector instead of the last.
Both writer faults were applied again after the move to Bitwuzla. ``wr prove`` fails on
each, and ``wr prove2``, run with the held slot only, fails on it. In every one of these
runs the induction step fails and the task ends undecided, which counts as a failure.

``desc prove`` was run on three faults, each in a copy of the tree, and fails on each,
in the induction step. With ``done_pending`` set after the last response whatever the
responses were, a point with a failed response is aborted and also sends its vector,
and the proof fails on the invariant of ``done_pending``. The same fault was run as a
bounded check from reset with the stimulus of the cover task, which fails at step 593,
the cycle after the abort. With the check of outstanding reads taken out of ``ready``,
a lost point can be accepted in the cycle of the last response of the point before it,
and both points would need the one ``haar_done`` pulse of the next cycle. The proof
fails on the ready rule, and with that assertion also taken out, on the collision of
the two pulses. With ``rsp_lost`` not kept from one response to the next, a failed
response before the last is forgotten, and the proof fails on the invariant of
``rsp_lost``.

``engine_upright prove`` was run on four faults, each in a copy of the tree, and fails
on each in the induction step: ``ready`` high while a point is held, ``held`` kept
through reset, a cosine of 0, and ``held`` cleared without a handshake. ``ori reset``
was run on three faults that each take the reset out of one flag (``issuing``, the
sector walk's ``sliding`` and ``out_valid``). It fails on each in the induction step,
and so does ``ori prove``. With the harness's count of reads in flight kept through a
reset, so that reads from before a reset can be answered after it, ``ori reset`` fails
in the induction step on the invariant that a unit holding no point has no reads in
flight. No trace from reset was searched for that case. ``engine_upright`` fails on a
copy whose upright angle is 1, at ``a_upright_fields``.

``desc reset`` was run on a copy whose count of outstanding reads keeps its value
through reset, and fails in the induction step on the invariant that ties that count to
the model. ``wr reset`` was run on a copy whose ``complete`` flags keep their value
through reset, and fails in the induction step on the invariant that a slot holds no
record in any place unless it holds an accepted one. ``desc prove`` and ``wr prove``
fail on the same copies, because their induction also starts from any state in the
reset cycle. What the reset tasks add is the proof under reset in mid-traffic, with
the neighbours' assumptions written down. A bounded check to 24 cycles on a
copy of ``fv_desc`` whose lane answers reads from before a reset fails at step 15 (see
Known issues, Formal depth). A cover on a copy of ``fv_norm`` with reset forced in the
cycle of the first record beat reaches that beat in a reset cycle at step 171.

The store proof takes the write side's behaviour as assumptions, which ``bs_msr_sva``
asserts in every simulation of the store: a row completes only after its start, a live
row at least two cycles after it (``a_live_after_start``), and the write side stays at
most 3 rows ahead of the completions (``a_newest_behind_top``). A frame has at most the
ring's columns.

Every proved property is also a concurrent assertion in a bound checker, run by the unit
tests that compile it:

.. list-table::
   :header-rows: 1
   :widths: 35 35 30

   * - Property
     - Assertions
     - Tests
   * - No sample from a retired row
     - ``a_read_tag``, ``a_read_recent``, ``a_ok_live`` in ``bs_msr_sva``
     - ``msr_*``, top-level tests
   * - Admission queues pop once, in order
     - ``a_pop_in_order``, ``a_count`` in ``bs_adm_queue_sva``
     - ``adm_*``, top-level tests
   * - Pop accounting, claims, bounded wait
     - ``bs_sched_sva``
     - ``sched_*``, top-level tests
   * - Engine leaves once
     - ``a_record_of_point``, ``a_abort_of_point``, ``a_leave_once`` in ``bs_engine_sva``
     - ``engine_*``, top-level tests
   * - Descriptor unit leaves once
     - ``a_done_once``, ``a_two_points``, ``a_abort_with_done``, ``a_resolve_with_abort``,
       ``a_read_last``, ``a_first_read_time``, ``a_vec_first``, ``a_vec_next`` and
       ``a_vec_end`` in ``bs_desc_sva``, ``a_abort_of_point`` and ``a_record_of_point`` in
       ``bs_engine_sva``. Which points abort, and the fields of the abort, are checked by
       the testbench of ``tb_desc`` and not by an assertion.
     - ``desc_*``, ``engine_*``, top-level tests
   * - Orientation unit offers once
     - ``a_reset_not_ready``, ``a_ready_empty``, ``a_hold``, ``a_result_time``,
       ``a_req_busy``, ``a_rsp_busy``, ``a_reads``, ``a_upright_reads``, ``a_sii_done`` and
       ``a_upright_sii_done`` in ``bs_ori_sva``, ``a_record_of_point`` and
       ``a_abort_of_point`` in ``bs_engine_sva``. The ``lost`` flag, the fields of the
       offered point, the fields of the reads and the upright angle, cosine and sine
       have no concurrent assertion in ``bs_ori_sva``.
     - ``ori_*`` on ``tb_ori``, ``engine_*``, top-level tests
   * - Upright point register offers once
     - ``a_upright_offer``, ``a_upright_hold``, ``a_upright_once``, ``a_upright_fields``,
       ``a_no_sii_done``, ``a_no_ori_reads``, ``a_dispatch_when_ready`` and
       ``a_ready_in_reset`` in ``bs_engine_sva``
     - ``engine_upright``, ``engine_lost``, ``engine_interval``, ``engine_reset``,
       ``top_streams_upright``, ``top_random_3``
   * - A record for every vector
     - ``a_rec_first``, ``a_rec_next``, ``a_rec_end`` in ``bs_norm_sva``,
       ``a_record_of_point`` and ``a_idle_empty`` in ``bs_engine_sva``
     - ``desc_*``, ``engine_*``, top-level tests
   * - Writer releases once
     - ``a_release_once``, ``a_resolve_once``, ``a_idle_settled`` in ``bs_wr_sva``
     - ``wr_*``, top-level tests

The processor times are those printed by ``taskset -c 0,1 make formal JOBS=1`` at
``0053ca6``, where all twenty-two tasks passed in 306 s of processor time and 303 s of
wall clock. The seven reset tasks of ``desc``, ``norm`` and ``wr`` are timed in the
same command at ``7fc082f``, where all twenty-nine tasks passed in 400 s of processor
time and 417 s of wall clock. The older tasks took from 2 s less to 9 s more there
than in the table. At ``7ad214c`` the eighteen tasks of that time passed under
``taskset -c 2,3 make formal JOBS=2`` in 309 s of processor time and 172 s of wall
clock. At ``fada363`` the sixteen tasks without the orientation unit passed in 287 s of
processor time and 167 s of wall clock. At ``818da74`` the fourteen tasks
without the descriptor passed in 234 s of processor time and 126 s of wall clock, and an
earlier run of them at ``7a328b9``, on shared cores, took 255 s of processor time and
644 s of wall clock. ``formal.py`` runs every task in
its own sby process, because sby charges a task with all the processor time that its
process spends while the task runs, and the tasks of one file in one process were each
charged for the others.

At ``bb0e158`` the thirteen tasks of that time ran as one sby process per file, and
``python3 dv/scripts/formal.py --jobs 2`` on the same cores took 641 s of processor
time. Per file these were 247 s for ``norm``, 154 s for ``sched_adm``, 150 s for ``wr``
(cover at depth 24, without the ``EMITTED`` resolve), 78 s for ``sched``, 8 s for
``msr_ring`` and 4 s for ``adm_queue``. Run alone, the writer's induction took about
110 s on Yices and 18 s on Bitwuzla, and at two engines 601 s on Yices and 37 s on
Bitwuzla.

Mutation table
--------------

``dv/mutants/table.tsv`` holds 81 one-line faults in the RTL, 45 of them in control logic. These are deliberate test
bugs: each is applied to a copy of the tree and run against the test named in its row,
and the shipped RTL never contains them. A fault is caught when that test fails on a
check, an assertion or its cycle watchdog. A build error or a wall-clock time-out is no
catch. A row follows its line when the file is edited, and leaves the table only when
its line is gone or the fault does not build.

Every row but 53 to 55 is drawn by ``dv/scripts/mutants.py draw`` with ``shuf``
from a fixed seed. The script takes each line's fault from a fixed list of operators
and keeps about half the rows in control logic. The first 30 rows were drawn across the
units at once. Rows 5 and 6 left the table because their lines were removed (the write
response logic moved into ``bs_wr_resp`` and the line buffer's pair register went with
the new line buffer), and rows 31 and 32 were drawn in their place. Rows 33 to 58 come
from ``draw --per-unit 4``, which gives every unit at least four drawn rows, half of
them in control logic where the unit has them. Files that were being rewritten at the
time were left out with ``--exclude`` (``bs_ori.sv``, ``bs_desc.sv`` and the
``bs_desc_acc`` files), and the two admission rows were drawn last, on the RTL of the
new holding queue. Declarations of a named type are not drawn, because a wider array
there is no fault of the logic. Row 48 left the table because its fault reversed a part
select, which slang rejects and Verilator only warns about, and row 58 was drawn in its
place. A mutant run now counts such a fault as one that does not build. Rows 14 and 18
left the table when the suppression row buffer (``bs_nms_rows``) was rewritten, and
rows 59 and 60 were drawn in their place with ``draw --count 2``, from the suppression
files that were not under change.

Rows 61 to 74 came with previous-frame matching. Eight were drawn from the matcher with
``draw --per-unit 8 match``, and three each from the lines of ``bs_wr`` and ``bs_regs``
added or changed since release 1.0, with ``draw --count 3 --since ac3708f``. The script
keeps the whole table half in control logic, so the writer and the registers got one
control row each. Checker bindings (``*_bind.sv``) are no longer drawn, because a fault
there changes a checker and not the logic.

Rows 53 to 55 are picked by hand, one for each property that carries correctness. Their
note starts with ``property``.

.. list-table::
   :header-rows: 1
   :widths: 8 30 37 25

   * - Row
     - Property
     - Fault
     - Caught by
   * - 53
     - No sample is read from a retired row
     - The store read port (``bs_msr_rd``) drops the row distance check, so a slot
       whose row has moved on is still read while its frame tag matches
     - ``msr_tag``
   * - 54
     - Every admitted point is emitted once or dropped with a reason
     - A drop in ``bs_sched`` pops its queue head without resolving it, so the ledger
       and the drop counts never see the point
     - ``sched_deadline``
   * - 55
     - Each claim on a stream and scale is exclusive
     - ``bs_sched`` grants a store held by one engine to another engine
     - ``sched_deadline``

Each row names the cheapest test of its unit's own list that catches it, found with
``mutants.py run --discover``, which tries the unit's tests from the cheapest and keeps
the first that fails. ``bs_sri`` has no list of its own. Its rows are caught by the
orientation tests, which run ``bs_sri`` against behavioural stores, or by
``sri_gate_rtl``, the testbench of ``make gate-rtl`` listed in ``dv/mutants/tests.txt``,
which checks that no store read leaves in reset. Row 37 survived every scheduler test,
because every testbench gave both configuration banks the same line period. The
directed test ``sched_frame_end_armed`` was added for it. It gives the armed bank a
longer line period than the active one and checks that the deadline still follows the
shorter period. The random scheduler scenarios now give each bank of a stream its own
height and line period, drawn from 3/4 to 5/4 of the scenario's height (at least 32
lines) and from 1 to 1.5 times its line period, so that either bank is a legal setting
for the stream's frames. The flood and share scenarios keep one geometry, because their
offered load is worked out from it. With the fault of row 37, ``sched_deadline`` and
``sched_frame_top_4`` fail on a point dispatched with too little time left, while
``sched_basic`` and ``sched_epoch`` pass, because their points are never close to their
deadline (``mutants.py run --filter '^37 '`` with each test in the row). A row names one
test, so row 37 keeps ``sched_frame_end_armed``. Rows 28 and 57 are waived as
equivalent, with the reason in their note. Both assign a slice wider than the target, which keeps the same low bits. Row 23 survived
once the suppression queue began to wait for the next frame's threshold after an end
token, because that wait always outlasted the queue's fixed gap of 12 cycles after the
token, which the row shortened. The gap counter was then removed as redundant, and the
row left the table with its line. No row was drawn in its place, because the
suppression unit keeps seven.

Row 63 survived every matcher unit test. It turns the round-robin pointer of the query
order (``bs_match_order``) only on cycles without a take, which changes which stream is
served next but loses no query. We added ``match_table_round_robin``, which binds a
checker into the order module and requires every take after the first to go to the
first candidate past the stream taken last. It runs the four-stream table test, in which
328 of 394 takes have more than one candidate, and fails under row 63 when stream 3 is
taken after stream 0 with stream 1 waiting. Row 70 sets a signal that only gathers
unused inputs for lint and that nothing reads. It is proved equivalent rather than
waived. Its test, ``wr_unbuilt_cons_eqy`` in ``dv/mutants/tests.txt``, runs eqy on
``bs_wr`` at the default sizes, the RTL of the tree against the mutated copy, with the
unchanged submodules as black boxes. A row whose note starts with ``equivalent`` passes
when its proof holds and fails when it does not.

Rows 84 to 88 are picked by hand for the rules that let the first record of frame n
commit after a record of frame n + 1. Their note starts with ``property``.

.. list-table::
   :header-rows: 1
   :widths: 8 30 37 25

   * - Row
     - Property
     - Fault
     - Caught by
   * - 84
     - A frame takes a region only once the done marker of the frame two before it is
       in the query order
     - The insert stage takes any free region at once
     - ``match_swap`` (``a_take_after_marker``)
   * - 85
     - The early frame done follows the newest frame committed
     - ``bs_match_frames`` keeps the latest frame committed, so a record of frame n
       after one of frame n + 1 withdraws the early done of frame n - 1
     - ``match_swap_late_done`` (cycle watchdog)
   * - 86
     - A frame takes only a free region
     - The insert stage also takes a region that is being cleared
     - ``match_swap`` (``a_take_free``)
   * - 87
     - A record is not stored only when its frame's region is full
     - A record whose frame cannot take a region yet is not stored
     - ``match_swap`` (``a_not_stored_full``)
   * - 88
     - A frame waits for the done marker of the frame two before it
     - A frame waits for the marker of the frame before it, which comes only after the
       records of that frame that sit behind it in the pending queue
     - ``match_swap`` (cycle watchdog)

``make mutants`` builds each row's file list exactly as ``make test`` builds it, with
coverage and ``-O1``, so that the objects of the test build can be reused. The test runner
gives every file list that a row builds its C++ in small files that are not grouped
(``--output-groups 0``, ``--output-split 3000``), and the mutant run takes the objects of
those test builds by the content they were compiled from. A row then compiles only the
files that its fault changes, typically two, and a fault that changes a header (a
register that disappears, for example) compiles most of the build again. The list of
``sri_gate_rtl``, which no test of ``make test`` builds, is compiled whole by its first
row. The test tree and the mutant copy keep their build folders at the same depth,
because Verilator's makefile names the source folders relative to the build folder. Run
alone, without the objects of a test run, ``make mutants`` compiles each file list once
and shares it between its rows in the same way.
At ``8f5a284``, on two jobs and with the objects of a test run of the rows' tests, the 54
earlier rows took 668 processor seconds and all 68 rows took 771, of which the eqy proof
of row 70 took about 20. The wall-clock times (931 s and 548 s) depended more on other
runs on the machine than on the rows.

Continuous integration
----------------------

``bash .ci/run`` is the CI entry. It fails at once if a tool is missing, installs the
Python packages of ``dv/requirements.txt`` and runs ``dv/scripts/ci.py`` with as many
jobs as ``nproc`` reports. The script runs six make targets, keeps each target's output
in ``build/ci`` and ends with one line ``N passed, N failed`` that adds up the targets'
own counts. A failure of a test or target listed in the first table of Known issues is
reported and not counted. A target that cannot finish fails, whether from a missing tool,
a crash, an undecided proof or the end of the run's budget of 110 minutes
(``ci.py --budget``). Such a target counts as one failure on top of the count it printed.

.. list-table::
   :header-rows: 1
   :widths: 16 62 22

   * - Target
     - What it runs
     - Counts
   * - ``make lint``
     - Verilator ``-Wall`` and slang on the four builds, with the waivers of
       ``rtl/lint``
     - One per build
   * - ``make elab``
     - Yosys reads every build and checks for latches, combinational loops, undriven and
       multiply driven nets (``syn/elab.tcl``)
     - One per build
   * - ``make test``
     - The tests of ``dv/tests.txt``, each Verilator build compiled once, the unit and
       model builds and the default top-level build with line and user coverage
     - One per test
   * - ``make coverage``
     - Merges the coverage files of the tests that passed: 90 % of lines and 90 % of
       branches in every unit, and every cover point of this plan (Code coverage)
     - One per unit figure and cover point
   * - ``make formal``
     - The SymbiYosys tasks of ``dv/formal/proofs.txt``, each in its own sby process,
       with its mode, depth and processor time
     - One per task
   * - ``make mutants``
     - The rows of ``dv/mutants/table.tsv``, each applied to a copy, built as in
       ``make test`` and run against its catching test (Mutation table)
     - One per row

lint, elab and formal run one after another alongside ``make test``, lint and elab on one
job and formal on half of the jobs, and the tests take every job. Once the tests are
done, ``make coverage`` runs on one job and ``make mutants`` on all of them. A new test
goes into the list of its testbench (``dv/unit/<unit>/tests.txt``, ``dv/tlm/tests.txt`` or
``dv/top/tests.txt``) as a name, a file list, a top module and its plusargs, and a new
proof into ``dv/formal/proofs.txt``. ``python3 dv/scripts/run_tests.py --jobs 2
--filter <regex>`` runs the matching tests alone.

Builds and their cost
~~~~~~~~~~~~~~~~~~~~~

Each file list is compiled once and every test of it runs on that build. A compile takes
one job, so two builds share two cores. Verilator's C++ of the model is compiled with
``-O1`` and its runtime with ``-O2``, and the run-once construction code without
optimization, because its tests do not earn back what ``-O2`` costs in compile time. The other four top-level builds (``PLAIN_BUILDS`` in ``dv/scripts/run_tests.py``)
are compiled without coverage, because they run the same RTL under other parameters and
add nothing to the merged figure (Builds). The tests of the top-level testbench are
static methods of one class, so that Verilator compiles each as a function of its own.
Inlined into the test's initial block, they took gcc about 170 processor seconds to
compile in every top-level build.

gcc's time over one function grows faster than the function's length, so every build
cuts Verilator's functions at 1,000 statements (``--output-split-cfuncs 1000``). That took
the evaluation code of the default top-level build from 291 to 213 processor seconds,
and its tests ran as fast. A unit testbench that calls its tasks from one initial block
gets every call inlined into one function, which in the matcher's testbench
(``dv/unit/match/match.f``) is 347,000 lines of C++ and took gcc 1,030 processor seconds
at ``-O1`` and 70 without optimization. The test runner therefore compiles every C++ file
of at least 10,000 lines that is at least 90 % initial processes like the construction
code, and ``make mutants`` does the same. This applies to the testbenches of
``bs_match``, ``bs_match_engine``, ``bs_wr``, ``bs_ori``, ``bs_msr``, ``bs_adm`` and three
of ``bs_sched``, and their tests ran as fast as before. Neither change alters what a test
does. At ``46ad2c5`` every test log (apart from Verilator's closing statistics) and every
coverage file of a full run was the same as at ``00fea0f``.

Every file list that a row of the mutation table builds keeps its C++ in small files
that are not grouped (``--output-groups 0``, ``--output-split 3000``). ``make mutants``
builds each row as ``make test`` built its list and takes the objects of that build by
the content they were compiled from, so a row compiles only the files that its fault
changes. Run without the objects of a test run, it compiles each file list once and
shares it among its rows.

Time of a full run
~~~~~~~~~~~~~~~~~~

``python3 dv/scripts/ci.py --jobs 3`` (``make ci JOBS=3``) in a clean clone at
``46ad2c5`` with an empty ``HOME`` took 70.4 minutes and ended with 491 passed and 0
failed (``top_match_stall_backlog_streams`` and ``top_share_small_high_octave1``
listed). The same command at ``00fea0f`` ran out of its budget of 110 minutes in the
mutant stage, which was then timed alone on that run's builds. Simulations and layout
runs of other work shared the eight cores during both runs, at a mean load of 9.7, so
the figures below are likely higher than on idle cores. The whole run at ``46ad2c5``,
the scripts included, took 12,465 processor seconds, which comes to about 104 minutes on
two cores.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Stage
     - ``00fea0f``, processor seconds
     - ``46ad2c5``, processor seconds
   * - Lint and elab
     - 227
     - 227
   * - Test, compiles
     - 7,213
     - 3,067
   * - Test, runs
     - 8,616
     - 7,375
   * - Coverage
     - 8
     - 8
   * - Formal
     - 448
     - 312
   * - Mutants
     - 2,965
     - 1,374
   * - Total
     - 19,477
     - 12,363

Lint, elab and coverage were timed alone at ``00fea0f`` and run the same code at both
commits. The tests and proofs do the same work at both commits, and most of the
difference in their times is that of the load. The 100 tests of ``dv/top/tb_default.f``
take 6,122 of the 7,375 seconds of test runs, and those tests are most of what is left.
The builds took these processor seconds to compile:

.. list-table::
   :header-rows: 1
   :widths: 40 15 20 25

   * - Build
     - Coverage
     - ``00fea0f``
     - ``46ad2c5``
   * - ``dv/top/tb_default.f``
     - yes
     - 448
     - 301
   * - ``dv/top/tb_one_engine.f``
     - no
     - 316
     - 215
   * - ``dv/top/tb_upright.f``
     - no
     - 354
     - 220
   * - ``dv/top/tb_octave1.f``
     - no
     - 300
     - 257
   * - ``dv/top/tb_layout.f``
     - no
     - 257
     - 207
   * - ``dv/unit/match/match.f``
     - yes
     - 1,181
     - 129
   * - ``dv/unit/match/match_small.f``
     - yes
     - 1,152
     - 91
   * - ``dv/unit/match/tb_match_engine.f``
     - yes
     - 281
     - 58
   * - ``dv/unit/wr/tb_wr.f``
     - yes
     - 360
     - 66
   * - 30 other unit and model builds
     - yes
     - 2,563
     - 1,524

A mutant row whose fault leaves Verilator's headers alone compiles one to four files, in
6 seconds for half of the rows at ``46ad2c5``. The rows that change a header, or build
``dv/mutants/sri_gate.f`` for the first time, compile most of their build in 31 to 216
seconds. At ``00fea0f``, before the initial processes were compiled without
optimization, four rows of the writer took 456 to 920 seconds each.

Compiling the model of ``dv/top/tb_default.f`` at ``-O2`` instead of ``-O1`` took its
evaluation code from 213 to 300 processor seconds and made ``top_random_1`` and
``top_perf_pool`` 2 to 6 % faster. That would save about 150 of the 12,363 seconds, less
than the load changes from run to run, so the build stays at ``-O1``.

Earlier runs, all in a clean clone with an empty ``HOME``: ``taskset -c 0,1 bash
.ci/run`` (``nproc`` gives 2) at ``525495e`` took 71.8 minutes and ended with 410 passed
and 0 failed (``match_reset`` and ``match_wrap`` listed then). The test stage took 63.8
minutes for 278 tests, with 3,042 processor seconds of compiles and 4,055 of test runs,
formal 8.0 and mutants 8.0. Three layout runs and four simulation jobs, not pinned,
shared the eight cores with it and kept the load between 15 and 19. At ``d713628``, under
``taskset -c 0-5`` (``nproc`` gives 6), a run took 34.3 minutes and ended with 449 passed
and 0 failed (``top_match_random_3029`` listed), with 3,478 processor seconds of compiles
and 4,823 of test runs for 290 tests, beside a gate-level run on the other two cores.
Release 1.0 took 50.8 minutes on two cores (``taskset -c 6,7 bash .ci/run`` at
``915ae9f``) and ended with 295 passed and 0 failed (``tlm_float_texture`` listed). Its
test stage took 44.4 minutes, formal 4.9 and mutants 6.4, beside three or four layout
runs. Coverage was 98.9 % of lines and 99.1 % of branches over 180 tests then.
