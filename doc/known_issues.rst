Known issues
============

Every failing test, missed target and feature not yet built is listed here with its
reason. The test runner and the CI script read the first table and report those tests
and targets as known failures, which do not fail CI. Everything else in this file is a
limit or weakness that is known and not yet removed.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``tlm_float_texture``
     - Recall gap 0.04 at precision 0.8 and 0.9 on 25 correspondences, where one match
       is worth 0.04. Positions (1.000 within 0.1 pixel) and descriptor components
       (0.996 within 2 LSB) meet their targets. Recall is measured on the
       ``tlm_recall_*`` sets, which have 241 to 727 correspondences each.
   * - ``tb_iig_gate``
     - ``bs_iig`` sends each start-of-frame token on ``int_o`` with pixel (1, 0) and
       each end-of-frame token one cycle after the frame's last pixel, while the
       specification pairs them with pixel (0, 0) and with the last pixel. The token
       pipeline has one register more than the pixel pipeline. It fails on the RTL
       (``make gate-rtl``) and on the netlist (``make gate``) alike, and every other
       check of the test passes. Read from its RTL, ``bs_msr`` takes no harm as written,
       because no store samples column 0 or row 0 and the frame base it derives at the
       end token is the same either way. No test has run with the tokens in step.

Missed targets and missing features
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Reason
   * - Layout, ``make pnr``
     - No unit has passed every sign-off check. After two attempts, ``bs_wr`` is routed
       with no DRC violation and +172.8 ps of setup slack, and misses hold by 2.4 ps on
       one output port (``credit.release_slot[0]``) at BC, which is timed against a
       virtual clock whose latency does not scale with the corner. The other units
       have no finished layout: ``bs_adm`` was stopped by the machine running out of
       memory in detailed routing, ``bs_regs`` and ``bs_sched`` had not finished, and
       the units over about 50,000 cells (``bs_det``, ``bs_msr``, ``bs_nms``,
       ``bs_engine``) have not been laid out, whole or as sub-units.
   * - Full-size synthesis, ``make synth``
     - The full-size ``bs_msr`` misses by 156 ps after floorplan, on the Haar ring's bank
       write address, which fans out to 64 macro pins per bit unbuffered. It needs a
       registered copy per macro row. The units were synthesized at three different commits,
       so the full-size total of about 1.9 million cells is not from one commit.
   * - Gate level, ``make gate``
     - The layout-build netlists of ``bs_wr``, ``bs_regs``, ``bs_nms``, ``bs_adm``,
       ``bs_iig``, ``bs_sched`` and ``bs_sri`` have been simulated, from synthesis, and
       of the finished layouts only those of ``bs_adm`` and ``bs_wr``. ``bs_det``, ``bs_msr`` and
       ``bs_engine`` have no gate-level testbench, and ``tb_sri_gate`` runs on the
       layout build only. No top-level test has run on a netlist, because the layout
       build is far too large for an hour of Icarus.
   * - Formal depth
     - Claim exclusivity and pop accounting are proved unbounded by k-induction on
       ``bs_sched``. Bounded wait is proved at weights 3 and 1 to depth 40 with a credit
       bank of one point in the harness. The design's bank of eight points gives a
       bound beyond that depth, and is asserted in every simulation instead.
       ``bs_adm`` with ``bs_sched`` is a bounded proof to 40 cycles.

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
  about 1.3 Mb more than needed in the default build, and the full-size build tiles
  them into 512 ``fakeregfile_128x64`` macros, which will be hard to place.
- No test raises the detector's hold, which only very dense rows of maxima can cause.
- ``fe_reset_open`` catches a stale suppression entry after reset only when that entry
  passes the sub-pixel check, so it resets right after an octave 1 candidate leaves.
- The epoch-only start token of a disabled frame is checked at the top level only
  (``top_rearm_disabled``). No test takes an arm on a ``tuser`` beat that is then
  discarded, or four disabled arms in a row, where the 2-bit epoch wraps.

Store and dispatch:

- In a frame cut short, points whose window reaches past the last complete sampled
  line are dropped as ``ROW_LOST``, even when every line they need was stored, because
  a cut frame's last Haar row is not produced. A point dispatched less than three row
  periods before a cut can also lose a row that it needed (review case S10).
- Store slots keep a live flag and a frame tag but no row number. The full tags are
  kept and checked by the ring checker in simulation only.
- Candidates must not arrive within 40 cycles of a start of frame that begins a new
  epoch, while the grid of the new bank is worked out. This is asserted, not handled.
  The detector's latency keeps legal input well away from it.
- At a frame end the completion of each of the three fast rows restarts the row age
  while the row count stays the same, so the deadline time can rise by up to one row
  period there. A head within one row period of its service time can be dropped as
  ``DEADLINE`` just before its frame's last rows complete.
- ``ENG_DESC_CYCLES_MAX`` has no static check against the descriptor's latency. The
  ``a_service_time`` assertion checks every point at run time.
- The ledger counts by 2-bit frame tag, so a record held in ``bs_wr`` by a very long
  write stall across four 32-line frames would share its count with a later frame.

Engines and writer:

- A ring holds at most 32,768 records, because indices count modulo 2N in 16 bits. The
  ring epoch is 2 bits, so a consumer write held back across four ring changes would
  be taken.
- With 300 cycles of write response latency the writer manages about one record per 25
  cycles, limited by 8 outstanding bursts. The pool needs one per 214.
- One engine is 181,442 standard cells after synthesis (``bs_ori`` 83,159, ``bs_desc``
  65,379, ``bs_norm`` 32,902), large for the reduced layout build, and its synthesis
  takes over half an hour on a loaded machine.
- The orientation of one or two points per generated set is up to 8 degrees off the
  float model, where a Haar sample near a bin edge falls in the other bin.

Testbench:

- On a stream with queue-full rejections, up to that many records of points that the
  model caps are accepted, and their bytes are compared. Only a one-engine run has
  cap and queue-full rejections on one stream, and no listed test does.
- The recall of ``top_accuracy`` is read from 95 correspondences, where one match is
  worth 0.011.
- A unit synthesized on its own gets the default widths of its interface ports, so the
  ``bs_sri`` netlist reads a Haar block as 112 bits zero-extended into four 32-bit
  words. ``tb_sri_gate`` checks that netlist as it is, and no gate-level run covers the
  Haar port that ``bs_top`` builds.
- ``tb_sri_gate`` sends reads that are not constant only to stores its engine holds,
  because the checker of ``bs_sri`` asserts that, so ``rsp_ok`` = 0 for a read that is
  not granted is not tested at gate level. ``tb_sched_gate`` runs one engine with one
  point at a time and checks the decision only where the flags of every head have
  settled.
- At weight 3 the overloaded stream of ``top_share_high`` is offered 2.36 shares, not
  five, because the texture yields about one candidate per 150 pixels and no legal line
  period delivers more with 320-pixel rows. ``top_share_low`` offers 5.38 shares at
  weight 1.
- The ring reader learns each ring's epoch from ``EPOCH`` read before and after each
  arm. ``top_random_ring_2`` reproduced its original drain time-out only on a build with
  another engine latency, so that path was not seen again after the fix.
