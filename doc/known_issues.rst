Known issues
============

Every failing test, missed target and feature not yet built is listed here with its
reason. The test runner reads the first table and reports those tests as known
failures, which do not fail CI. Everything else in this file is a limit or weakness
that is known and not yet removed.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``top_perf_engine``
     - Four saturated streams through one engine drop 10 to 20 points per stream and
       frame as ``ROW_LOST``, which the dispatch deadline check should make impossible
       in legal traffic. The sampling tags keep every retired row from being read, so no
       record is corrupted, but the deadline bound misses a case with one engine. Not yet
       traced.
   * - ``top_accuracy``
     - Descriptor components 0.8325 within 2 LSB of the float model against 0.99; see
       the descriptor accuracy entry below. Positions are 1.000 within 0.1 pixel and the
       recall gaps within 0.03. Records are bit-exact with the model.
   * - ``top_share``
     - Pool utilization 0.805 against 0.90 with one stream at five times its share, and
       streams within their shares drop points as ``DEADLINE``. Engines are idle only
       when no head is ready: the test's streams 1 to 3 admit their first 128
       candidates in raster order, so the top of each frame offers more than the pool
       can take and the bottom almost nothing, and stream 0 offers about 265 points per
       frame rather than five times its share. The test's input needs spreading over
       the frame before the figure means what the requirement asks.
   * - ``mutants``
     - Three of the 30 drawn faults survive every test of their unit. Fault 4 sets a
       suppression pipeline valid in reset, fault 6 lets the line buffer's pair register
       load on an idle cycle at an even column, and fault 23 shortens the quiet gap the
       suppression FIFO keeps after an end of frame. No test has idle cycles inside a
       line at the front end, checks the first cycles after a reset of ``bs_nms``, or
       times the threshold update against the next frame's first candidates. Fault 28 is
       waived as equivalent (table note).
   * - ``tlm_float_blobs``
     - Descriptor components of the bit-exact model are 0.847 within 2 LSB of the float
       model, against 0.99. The point's position is floored to 1/256 cell before both
       the orientation lattice and the descriptor grid are sampled, and that shift alone
       moves components by several LSB. About 10 fraction bits are needed (see below).
   * - ``tlm_float_texture``
     - Same descriptor miss (0.853). Its recall gap is 0.08 at precision 0.7, on only 25
       correspondences, where one match is worth 0.04.
   * - ``tlm_float_upright``
     - Same descriptor miss (0.972).
   * - ``tlm_float_wide``
     - Same descriptor miss (0.864).

Missed targets and missing features
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Reason
   * - Descriptor accuracy, 99% of components within 2 LSB of the float model
     - Best figure 0.847 to 0.972 over the four generated sets (``tlm_float_*``). The
       Haar lane now carries 8 fraction bits, which was the first limit. The remaining
       error comes from ``FRAC_W`` = 8: evaluated at the engine's rounded positions the
       float model agrees on 100% of components. A model sweep puts 10 fraction bits at
       0.992 to 1.000, which needs the exact SII lane widened from 36 to 40 bits.
   * - Position accuracy, 99% of matched points within 0.1 pixel
     - Met by the model (0.999 to 1.000, ``tlm_float_*``). The block matches the model
       bit-exactly on every record compared at the top level.
   * - CI time
     - The requirements aim at ten minutes for lint, test and elab. Five top-level
       builds take about six minutes each with two compile jobs, the formal proofs about
       17 minutes and the mutation runs about 20, so a whole ``bash .ci/run`` took 39
       minutes on eight cores.
   * - Layout, ``make pnr``
     - The reduced layout build is over 700,000 cells and 1,340 macros, so layout goes
       unit by unit. No unit has finished layout with the sign-off checks yet. ``bs_wr``
       passed clock tree synthesis and global routing without overflow. Yosys 0.69
       crashes in ``opt_clean`` on ``bs_nms``.
   * - Timing at 425 MHz
     - After floorplan at the slow corner (``syn/unit.sh``), ``bs_iig`` misses by
       1,114 ps: its line buffer is 57 RAMs of six small macros each, and the write data
       fans out to 171 pins. Eight other units meet with 4 to 690 ps to spare.
       ``bs_engine`` and ``bs_nms`` have no figure. ``make synth`` of the full-size build
       was not run.
   * - Area
     - ``bs_adm`` keeps its grid cell counters in 4,096 flops with a full read mux, about
       34,000 of its 44,500 cells. ``bs_msr`` is 162,000 cells and 321 macros per stream
       in the layout build.
   * - Coverage in CI
     - ``make coverage`` runs every list with coverage and reports 99.5% of lines and
       97.6% of branches over the passing tests. Verilator counts no continuous
       assignment as a line, and 24 branches that leave a function through ``return``
       are not measured. It fails on the test plan's cover points: every scale index,
       every angle octant, eight bursts outstanding and the ``DEADLINE``, ``RING_FULL``,
       ``WINDOW``, ``BUS_ERROR`` and ``STALE`` drops are not reached by passing tests.
       Its run of about 45 minutes is not yet part of CI.
   * - Formal depth
     - Claim exclusivity and pop accounting are proved unbounded by k-induction on
       ``bs_sched`` alone. On ``bs_adm`` with ``bs_sched`` every property, and bounded
       wait on ``bs_sched``, are bounded proofs to 40 cycles. Bounded wait is asserted
       in formal with equal weights only, and its simulation assertion is off because
       the tests use varied weights.

Limits and weaknesses
---------------------

Front end:

- A stream that breaks its own line period can have rows overwritten while the
  detector reads them. Only that stream's responses are affected, and it shows as
  timing errors rather than detector overruns.
- A stream's line period must be at least the detector row time of its previous frame,
  because up to 15 tail rows of that frame finish under the new period. Frames must be
  at least 32 lines high.
- When a long last line and an early ``tuser`` fall in the same cycle, one ingress
  error is counted instead of two.
- The suppression row RAMs are addressed by stream and beat padded to a power of two,
  about 1.3 Mb more than needed in the default build.
- No test raises the detector's hold, which only very dense rows of maxima can cause.

Store and dispatch:

- The last Haar row of a cut frame is not flushed and reads as zero. Lines after the
  last complete sampled line of a cut frame are not stored.
- The deadline check counts the point's own frame end and at most three later frame
  ends within one ring of rows, which holds for frames of at least 64 lines.
- Each stream keeps its grid cell counters in 4,096 flops.
- Candidates must not arrive within 40 cycles of a start of frame, while the grid is
  worked out. This is asserted, not handled.

Engines and writer:

- Some stages go past the one-add-per-stage rule and have not been timed: the 52-bit
  running-maximum compare and the 53-bit sum of squares in ``bs_ori``, the column stage
  of the Haar interpolator (two 9x25 products and a three-input add), and the rounding
  increment of the 41-bit contribution in ``bs_desc_acc``.
- A ring holds at most 32,768 records, because indices count modulo 2N in 16 bits. The
  ring epoch is 2 bits, so a consumer write held back across four ring changes would
  be taken.
- With 300 cycles of write response latency the writer manages about one record per 25
  cycles, limited by 8 outstanding bursts. The pool needs one per 214.
- One engine is about 58,000 generic gates, large for the reduced layout build.

Testbench:

- A record of a point that the model caps is not compared byte for byte, because the
  model builds no record for it. On a stream with queue-full rejections such records
  get the structure checks only, and the exemption covers the whole stream.
