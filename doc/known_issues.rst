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

Missed targets and missing features
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Item
     - Reason
   * - Layout, ``make pnr``
     - Six runs pass every sign-off check, all from earlier commits whose RTL of those
       units is current: ``bs_regs``, ``bs_wr``, ``bs_det_sched``, ``bs_ori_weight``,
       ``bs_desc_addr`` and ``bs_adm`` (on its RTL before the holding queue). Their
       results were not kept, so they must be run again for their netlists.
       ``bs_iig`` has no finished layout after five attempts: with its macros in
       columns it passes clock tree synthesis and global routing, and the memory of
       its detailed routing grows by about 0.6 GB a minute, so the last run was
       stopped at 7.6 GB, 10 % through the first pass. ``bs_nms_fifo`` stopped at
       clock tree synthesis on the resizer's buffer limit at the former 30 ps hold
       margin. The remaining units and sub-units, and the glue runs of ``bs_msr``,
       ``bs_nms``, ``bs_det`` and ``bs_engine``, have not been laid out at the current
       RTL. The figures are in Implementation, Layout.
   * - Full-size synthesis, ``make synth``
     - Every unit meets timing after floorplan, but the units were synthesized at five
       different commits, so the full-size total of about 2.0 million cells is not from
       one commit.
   * - Gate level, ``make gate``
     - The layout-build netlists of ``bs_wr``, ``bs_regs``, ``bs_nms``, ``bs_adm``,
       ``bs_iig``, ``bs_sched`` and ``bs_sri`` have been simulated, from synthesis, and
       of the finished layouts those of ``bs_adm``, ``bs_wr`` and ``bs_regs``. The
       netlists are of ``9a88fe9``, before the four-cycle store read and the ``int_o``
       token fix, and have not been synthesized again since. ``bs_det``, ``bs_msr`` and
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
- ``fe_reset_open`` catches a stale suppression entry after reset only when that entry
  passes the sub-pixel check, so it resets right after an octave 1 candidate leaves.
- The epoch-only start token of a disabled frame is checked at the top level only
  (``top_rearm_disabled``, ``top_rearm_discarded``, ``top_rearm_wrap``).

Store and dispatch:

- A point dispatched less than ``FAST_ROWS`` (3) row periods ahead of its deadline can
  lose a row to a cut that comes after its dispatch, and is dropped as ``ROW_LOST``,
  because the scheduler cannot know the cut frame's last row in advance (review case
  S10). In two cut frames of ``msr_cut_deadline``, 11 of 11,241 stored rows read at the
  end of the time left by that rule were lost.
- A narrow frame that follows a cut frame has its Haar rows held back while the cut
  frame's last row is replayed, and they start in a burst once the Haar side queue
  drains: five rows within about 220 cycles at s0 = 2 and ``MAX_WIDTH`` = 1280 after a
  64-pixel frame at a 64-cycle line period. They retire the cut frame's rows faster than
  the deadline contract allows, by two rows more than ``FAST_ROWS`` covers, so a point
  of the cut frame dispatched less than five row periods ahead of its deadline can be
  dropped as ``ROW_LOST``. The interface document still gives three row periods for a
  frame that ends early. No test measures the burst's losses (``msr_cut_next`` reads
  the cut frame's rows only at its closure).
- The Haar side queue skips replays when it comes within 48 entries of full, and a frame
  end that finds both places of the end queue taken is dropped, so its frame is never
  closed. The first is not reached by a next frame of any width at a line period equal
  to its width (the store specification gives the counts), and the second needs frame
  ends less than 14 cycles apart, which only frames without stored rows can have. No
  test provokes either case, and the checker asserts only that the queue never
  overflows.
- Lines received after a cut frame's last complete sampled line (a partial block or the
  line that was cut) are not used, and the flushed row takes them as zero.
- Store slots keep a live flag and a frame tag but no row number. The full tags are
  kept and checked by the ring checker in simulation only.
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
- The elaboration checks of ``ENG_DESC_CYCLES_MAX`` and ``ENG_ORI_CYCLES_MAX`` sit in
  the bound checkers, so lint and every simulation build stop on them, but synthesis and
  ``make elab`` do not.
- The orientation of one or two points per generated set is up to 8 degrees off the
  float model, where a Haar sample near a bin edge falls in the other bin.

Testbench:

- On a stream with both queue-full rejections and drops, up to that many records of
  points that the model caps are accepted, and their bytes are compared, because a
  dropped point and a point rejected by a full queue both leave no record. Only
  ``top_caps_queue``, which drops nothing, replays admission exactly.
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
- In Verilator 5.052, when a task makes two nonblocking assignments to one variable in
  one time step (an increment after an ``@(posedge clk)`` and then a reset), the first
  one wins, against the standard's order. A 20-line module shows it. Because of this
  ``sched_frame_end`` never restarted its row age. The directed scheduler tests now
  assign the age once per cycle. Other testbenches have not been searched for the
  pattern.
- The ring reader learns each ring's epoch from ``EPOCH`` read before and after each
  arm. ``top_random_ring_2`` reproduced its original drain time-out only on a build with
  another engine latency, so that path was not seen again after the fix.
