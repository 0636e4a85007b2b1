Implementation
==============

The design is laid out with the stock OpenROAD flow scripts (ORFS 26Q2) on the ASAP7
PDK, with Yosys 0.69 and its slang frontend for synthesis. One configuration
(``syn/config.mk``) and one set of constraints (``syn/bs.sdc``) serve every run, whether
the top is a unit, a module inside a unit or a glue run. Arrays over 4,096 bits are built
from the PDK's fakeram and fakeregfile macros by the RAM wrappers when
``BS_ASAP7_MACROS`` is defined, which the configuration does. Every figure below is at
the slow corner (WC) unless a table says otherwise.

Flow settings
-------------

Constraints
~~~~~~~~~~~

There is one clock, ``clk``, at 2,353 ps (425 MHz) with 50 ps of setup uncertainty and
20 ps of hold uncertainty. A hold check launches and captures on the same edge, so cycle
jitter drops out of it. Every data port has a maximum delay of 30 % of the period
(706 ps) and a minimum delay of 20 ps.

Until clock tree synthesis the ports are timed against a virtual clock, ``clk_io``, whose
source latency of 200 ps stands for the insertion delay of the SoC tree that clocks the
flops on the far side of each port. The same 200 ps is the ideal latency of ``clk``, so
the port budgets are the same on both sides. Without it an input that goes straight into
a flop or a macro would need a hold fix as long as our own tree.

The reset input has an input delay of 10 % of the period (235 ps) and a
``set_max_delay`` of one period, because it reaches the flops unbuffered until placement
repairs it. This is the only timing exception.

Every input but ``clk`` is driven by a ``BUFx2_ASAP7_75t_R`` and every output drives 10 fF.
The flow puts a ``BUFx2`` on each port of each run, so a pin cut between two runs is
driven in the assembled block by the ``BUFx2`` of one run and loads the ``BUFx2`` of the
other (0.51 fF) through the wire between them. The 10 fF allow about 55 um of that wire
at 0.173 fF/um. ``syn/post_cts.tcl`` sets both again with the port delays, and
``syn/pnr_check.py`` fails a run whose final constraints lack them. The integrator's
budgets are given in Interface, Port timing.

The budgets of a cut pin are those of a block port, 30 % of the period outside each side.
A path that crosses from one run into another is therefore timed only in halves, and the
two halves together may take up to 140 % of the period. No run times the whole path, so
the assembled block is not shown to meet 425 MHz on such paths (Known issues).

The cut pins between the ``bs_match`` glue and its four RAM runs are the exception. The
walker reads a bucket head from the head RAM and sends the entry address to the entry
RAM in the same cycle, so that path runs through the glue from one RAM run to another.
Each of these pins has a part of the period for the RAM run and the rest for the glue,
the two adding up to exactly one period, from ``syn/cut_budgets.tcl``, which
``syn/bs.sdc`` and ``syn/post_cts.tcl`` both read. ``syn/pnr_check.py`` fails a matcher
run whose final constraints lack the budget of any of its cut pins. The RAM run's part is
what its global route needed with about 100 ps of margin:

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - RAM run
     - Read data
     - Addresses
     - Write data and enables
   * - ``bs_match_entry_ram``
     - 40 % (941 ps)
     - 17 % (400 ps)
     - 30 % (706 ps)
   * - ``bs_match_head_ram``
     - 34 % (800 ps)
     - 18 % (424 ps)
     - 30 % (706 ps)
   * - ``bs_match_order_ram``, ``bs_match_pend_ram``
     - 35 % (824 ps)
     - 18 % (424 ps)
     - 30 % (706 ps)

The glue's path from the head RAM's read data to the entry RAM's read address thus has
1,153 ps, where two port budgets of 706 ps left it 941 ps. The RAM runs are repaired to
20 ps of setup slack (``SETUP_SLACK_MARGIN``), because a RAM run is only repaired as far as
its own part. Hold across these pins is still checked with the 20 ps minimum delay of a
port on each side.

Configuration
~~~~~~~~~~~~~

.. csv-table::
   :header: "Setting", "Value", "Reason"
   :widths: 24 18 58
   :delim: |

   ``SYNTH_HDL_FRONTEND``, ``SYNTH_SLANG_ARGS`` | ``slang``, ``--allow-toplevel-iface-ports`` | Units have interface ports, which slang elaborates with the interface's default parameters
   ``SYNTH_ARGS``, ``SYNTH_HIERARCHICAL`` | ``-noabc``, 1 | Hierarchy is kept, so that the report gives cells per instance
   ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS`` | nine fakeram and fakeregfile macros | The macros that the RAM wrappers instantiate
   ``CORNERS`` | ``WC BC`` | Setup and hold are signed off at both corners, each with the macros' Liberty
   ``CORE_UTILIZATION`` | 35 | Default for units without many macros
   ``CORE_UTILIZATION``, ``MACRO_PLACE_HALO`` for ``bs_msr_scale``, ``bs_nms_rows`` and ``bs_ram_1r1w_macro`` | 25, 4 um | The macro clock tree of a store scale reaches its macros later than the registers, so clock tree synthesis adds 3,000 to 4,000 hold buffers in front of the macro pins. They need room to be placed, and the read data pins need room to leave. The RAM runs of ``bs_match`` are macro arrays whose few cells are the read multiplexer at those pins
   ``DIE_AREA``, ``CORE_AREA``, ``MACRO_PLACEMENT_TCL`` for ``bs_iig`` | 239.76 x 241.38 um, ``syn/macro_columns.tcl`` | The 79 register file macros of ``bs_iig`` are placed in columns (Macro columns)
   ``MACRO_PLACE_HALO`` | 2 um | Default halo
   ``PLACE_DENSITY`` | 0.55 |
   ``PDN_TCL`` | ``syn/pdn.tcl`` | Sparse rail vias (Power grid)
   ``TAPCELL_TCL`` | ``syn/tapcell.tcl`` | The platform's tap and end cells, with row segments under 6 um removed, so that every row meets an M5 strap of each net (Power grid)
   ``POST_PDN_TCL`` | ``syn/pdn_check.tcl`` | The floorplan stops if a placed cell has no path to ``VDD`` or ``VSS`` (Power grid)
   ``CTS_BUF_DISTANCE`` | 60 um | The macro tree's long leaf wires gave up to 400 ps of skew against the register tree on ``bs_iig``. Buffering every 60 um took the worst hold miss at the macro pins from 130 to 73 ps before repair
   ``SKIP_CTS_REPAIR_TIMING``, ``POST_CTS_TCL`` | 1, ``syn/post_cts.tcl`` | The ports are timed against our own tree before the repair (Port timing after clock tree synthesis)
   ``HOLD_SLACK_MARGIN`` | 15 ps | Over the 20 ps hold uncertainty. Detailed routing lowers the hold slack by up to 8.3 ps after the last repair. At 30 ps every flop fed directly by another flop (16 to 18 ps of slack at BC) needed a hold buffer, and the delay lines of ``bs_det_filter`` ran into the resizer's buffer limit of 20 % of the cells
   ``POST_FINAL_REPORT_TCL`` | ``syn/corner_slack.tcl`` | Worst slack per corner, which the flow's metrics give only over both corners
   ``SYNTH_MEMORY_MAX_BITS`` | 8,192 | Yosys counts constant tables as read-only memories, and the largest (``bs_norm``, 512 x 16) has 8,192 bits. ``bs_sched`` has one of 256 x 17. The 4,096-bit rule for arrays with a write port is checked by ``syn/synth_report.sh`` and ``syn/pnr_check.py``
   ``TNS_END_PERCENT`` | 100 | Repair works on every failing endpoint
   ``GDS_ALLOW_EMPTY``, ``ADDER_MAP_FILE`` | ``fake.*``, empty | The macros have no GDS, and adders are mapped by Yosys
   ``SYNTH_CANONICALIZE_TCL``, ``SYNTH_INSBUF`` when ``BS_GLUE`` is set | ``syn/glue.tcl``, 0 | Glue runs (Glue runs)
   ``HOLD_BUFFER_PERCENT`` for ``bs_ram_1r1w_macro`` | 100 | The hold repair after clock tree synthesis otherwise stops at 20 % of the cells, and a RAM run has few cells and many port paths into macro pins

Power grid
~~~~~~~~~~

``syn/pdn.tcl`` is the platform's grid (M1 and M2 rails, M5 and M6 straps) with one
change: the M1 to M2 rail vias are cut every 1.08 um instead of every 36 nm. The detailed
router's memory grows with the fixed shapes of every region it has routed, and those
vias were 2.3 million cuts on ``bs_iig``. On a copy of its global route without them the
route reached 10 % of the first pass at 3.4 GB instead of 5.8 GB.

The rails of a row reach the grid only through an M5 strap that crosses the row. The
straps of each net are 5.4 um apart, so a row segment narrower than that can lie between
two of them. Between macros the rows are cut 2 um from each macro
(``MACRO_ROWS_HALO_X``), and on the store scales the macro placer leaves 8 um between
macro columns (two halos of 4 um), which leaves channels of rows 3.9 um wide. On
``bs_msr_scale2`` the channel at x = 256.8 to 260.8 um has a ``VSS`` strap inside, but
its nearest ``VDD`` strap (x = 260.658 to 260.778 um) runs past the end of the rails.
The grid generator adds a strap in such a channel, but only along the macros beside
it. The rows at each end of every macro, in the macro's 2 um halo, stay without a
``VDD`` via: 30 pieces of ``VDD`` rail on M1 and M2 and the 120 tap and end cells on
them, the same 120 edge cells that ``PSM-0069`` named in the final report.

``syn/tapcell.tcl`` therefore runs the platform's ``tapcell`` with ``-row_min_width 6.0``.
Any segment of 6 um or more contains a whole strap of each net (5.4 um pitch plus the
0.12 um strap), and the straps of the core grid pass over the macros, all nine of which
block only M1 to M4. A unit without macros has rows the width of its core, so its
floorplan does not change. ``syn/pdn_check.tcl`` then runs ``check_power_grid
-floorplanning`` on both nets after the grid is built, so a floating row stops the run at
floorplan with a report in ``2_4_pdn_VDD.rpt`` or ``2_4_pdn_VSS.rpt``, instead of in the
final report hours later.

We checked the change by taking runs through floorplan only (synthesis, macro
placement, tap cells and grid, with ``syn/unit.sh <module> floorplan``) with the settings
before and after ``c22c977``, and running ``check_power_grid -floorplanning`` on both
nets of each ``2_floorplan.odb``. Every run got the same macro placement both times.
The removed rows are counted inside and outside the macro halo of the run
(``MACRO_PLACE_HALO``, 4 um on the store scales and ``bs_nms_rows``, 2 um elsewhere).

.. csv-table::
   :header: "Run", "Rows before (um\ :sup:`2`)", "Removed (um\ :sup:`2`)", "Removed outside the halos (um\ :sup:`2`)", "Grid check before", "Grid check after"
   :widths: 18 12 12 14 26 18
   :delim: |

   ``bs_msr_scale2`` | 54,728 | 8,390 | 0 | ``VDD`` fails, 120 tap and end cells at x = 256.8 to 260.8 um | Both nets pass
   ``bs_msr_scale3`` | 42,925 | 6,162 | 0 | Both nets pass | Both nets pass
   ``bs_msr_scale4`` | 37,067 | 4,865 | 0 | Both nets pass | Both nets pass
   ``bs_msr_scale5`` | 31,653 | 4,212 | 42.9 | Both nets pass | Both nets pass
   ``bs_nms_rows`` | 51,615 | 6,348 | 0 | ``VSS`` fails, 32 tap and end cells at x = 271.4 to 273.3 um | Both nets pass
   ``bs_iig`` | 21,641 | 33 | 33 | Both nets pass | Both nets pass
   ``bs_adm`` | 13,500 | 0 | 0 | Both nets pass | Both nets pass, the same ``2_floorplan.odb`` byte for byte
   ``bs_wr`` | 6,731 | 0 | 0 | Both nets pass | Both nets pass, the same ``2_floorplan.odb`` byte for byte
   ``bs_nms_fifo`` | 11,474 | 0 | 0 | Both nets pass | Both nets pass, the same ``2_floorplan.odb`` byte for byte
   ``bs_desc_addr`` (no macros) | 2,607 | 0 | 0 | Both nets pass | Both nets pass, the same ``2_floorplan.odb`` byte for byte

Each macro has a soft placement blockage as wide as its halo, in which global placement
puts no cell and only legalization may. Nearly all the removed rows lie inside these
blockages, so the room for cells is nearly unchanged, and the 33 um\ :sup:`2` of
``bs_iig`` are slivers of under 1 um. In the failed run of ``bs_msr_scale2`` the
floating channel held only fill, tap and end cells and two buffers. The floorplans of
``bs_msr_scale3`` and ``bs_msr_scale4`` change in the same way, so a new run of either
would not repeat the figures of its passing run exactly.

Port timing after clock tree synthesis
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A unit's own tree is much longer than the 200 ps of ``clk_io`` and differs per corner
(``bs_iig``: about 650 ps at WC and 440 ps at BC, of which 300 ps is the wire from the
clock port to the middle of the block). A fixed figure would leave every input with a
hold miss at WC and every output with one at BC. The far side of each port sits on the
same balanced tree as our flops, so ``syn/post_cts.tcl`` times the ports against the
clock at the register whose latency is closest to the mean at WC, with the budgets of
``syn/bs.sdc``, and then runs the repair. It prints the hold endpoints under the margin by
kind of startpoint (port or register) first. On ``bs_regs`` this took the hold fixes at
that step from 4,033 to 152.

Macro columns
~~~~~~~~~~~~~

``bs_iig`` has 79 ``fakeregfile_128x64`` macros (two per line buffer bank and three for
the column sums), each 8.36 um x 33.6 um with its 210 signal pins on M4 along one long
edge. ``syn/macro_columns.tcl`` places them in name order in 14 columns of six
(``MACRO_COLUMN_HEIGHT``). Each pair of columns faces one channel of standard cells
13.8 um wide (``MACRO_CHANNEL``), the left column mirrored so that its pins point into
the channel and kept on M5 tracks, and neighbouring pairs stand back to back 2.2 um
apart. The I/O pins are on the top and bottom edges, where the channels end. The core is
55,800 um\ :sup:`2`, against 97,400 um\ :sup:`2` at 25 % utilization.

Sign-off checks
~~~~~~~~~~~~~~~

``syn/pnr_check.py`` runs at the end of ``make pnr``. It reads the metrics that ORFS
writes in ``logs/asap7/<name>/base/*.json`` and the step logs, and fails unless all of
these hold:

.. csv-table::
   :header: "Check", "Source"
   :widths: 40 60
   :delim: |

   Setup and hold worst slack >= 0 over both corners | ``finish__timing__setup__ws``, ``finish__timing__hold__ws``
   Setup and hold worst slack >= 0 at WC and at BC | ``Corner slack`` lines of ``syn/corner_slack.tcl`` in ``6_report.log`` or ``6_corner_slack.log``
   Both WC and BC loaded in the final timing | ``read_liberty -corner`` lines of ``6_report.log``
   No router DRC violation | ``detailedroute__route__drc_errors``
   Every net routed | ``5_2_route.log``, where ORFS stops on an unrouted net
   No RAM array over 4,096 bits in flops | ``results/.../mem.json``
   Port drive and load still set | ``set_driving_cell`` and ``set_load`` in ``results/.../6_final.sdc``
   A minimum and a maximum delay on every port bit but the clock | Ports of the top module of ``results/.../6_final.v`` against the delays of ``6_final.sdc``
   Every cut pin of a matcher RAM or glue run at its budget | ``6_final.sdc`` against ``syn/cut_budgets.tcl``

It also prints the standard cells, macros, utilization, core area, the run time (the sum
of the steps) and the peak memory of the largest step, read from the ``Elapsed time``
line that ends each step's log. A missing metric, log or corner fails the check.

Running the flow
----------------

.. csv-table::
   :header: "Command", "What it does"
   :widths: 32 68
   :delim: |

   ``make pnr`` | Every run of ``syn/pnr_runs.txt`` (``PNR_RUNS`` names some of them), several at once, each followed by ``syn/pnr_check.py``, then a table of the checks with one line ``N passed, N failed``. It fails if any run misses a check. Results in ``build/pnr/<run>``, the flow's output in ``build/pnr/<run>.log``
   ``make pnr-check`` | The same table from finished runs, without running the flow
   ``make pnr-run`` | Full flow on one module, ``PNR_TOP`` with ``PNR_PARAMS``, named ``PNR_NAME``, with ``PNR_GLUE``, on ``PNR_JOBS`` cores, then ``syn/pnr_check.py``
   ``make pnr-corners`` | Slack per corner of a finished run that predates ``syn/corner_slack.tcl``, then ``syn/pnr_check.py``
   ``make synth`` | ``syn/synth_units.sh``: every distinct unit of the full-size build synthesized on its own and taken to floorplan, results in ``build/synth/<module>``, totals by instance count (``SYNTH_UNITS`` picks units, ``SYNTH_MEM_KB`` caps each run's memory, 10 GB by default). It fails if a unit has no result or negative setup slack
   ``syn/unit.sh <module> [target]`` | ORFS up to ``target`` (default ``floorplan``) on one unit with the layout-build parameters it declares (full-size ones with ``BS_SIZE=full``). ``BS_NAME`` and ``BS_PARAMS`` name and parameterize a sub-unit, and ``BS_WORK`` moves the results
   ``syn/synth_report.sh <work> <name> [top]`` | Standard cells and macros per instance, their area after synthesis and after floorplan, worst setup slack and its path, and any RAM array over 4,096 bits in flops
   ``syn/pnr_check.py <work> <name>`` | Sign-off checks on a finished run

``syn/pnr_runs.txt`` has one line per run: its name, module, parameters, the sub-unit
modules cut out of a glue run, the die side of a run whose die is set by its pins, and
the peak memory and run time of its last passing run. ``make pnr`` starts the longest
runs first and starts another run only while the free memory, less 1 GB and the
growth to their peaks that the running ones still hold back (``PNR_OVERBOOK``, 0.5
unless set, of it before they route), covers ``PNR_OVERBOOK`` of its peak, up to
``PNR_PARALLEL`` runs (half the cores plus one unless set), each with ``PNR_JOBS``
threads (2). The machine has no swap and the detailed router grows until its route is
done, so when less than 1 GB is free the newest run is paused until the free memory
covers its growth.

Each unit gets the layout-build values of the parameters it declares:

.. csv-table::
   :header: "``PNR_TOP``", "``PNR_PARAMS``"
   :widths: 30 70
   :delim: |

   ``bs_regs`` | ``NUM_STREAMS 2 NUM_ENGINES 1 MAX_WIDTH 320 DET_LANES 1 QUEUE_DEPTH 64 MATCH_PTS 256``
   ``bs_det``, ``bs_nms`` | ``NUM_STREAMS 2 MAX_WIDTH 320 DET_LANES 1``
   ``bs_iig``, ``bs_msr`` | ``MAX_WIDTH 320``
   ``bs_adm`` | ``MAX_WIDTH 320 QUEUE_DEPTH 64``
   ``bs_sched``, ``bs_sri``, ``bs_wr`` | ``NUM_STREAMS 2 NUM_ENGINES 1``
   ``bs_engine`` | none
   ``bs_match`` | ``NUM_STREAMS 2 MAX_WIDTH 320 MATCH_PTS 256``

Every set of runs starts from a clean worktree of a named commit, so that its figures
belong to that commit, for example::

   git worktree add --detach ../pnr-a7c25d0 a7c25d0
   cd ../pnr-a7c25d0
   make pnr PNR_RUNS="bs_wr bs_adm"

A module laid out by hand with ``make pnr-run`` and without parameters must be given an
empty ``PNR_PARAMS=``, because the default is the parameter list of ``bs_top`` in the
layout build.

A unit's interface ports are elaborated with the interface's default parameters, because
a top-level interface port cannot be given parameters. A few widths therefore differ from
those ``bs_top`` uses: the Haar store read port has 28-bit words instead of 32
(``bs_msr``, ``bs_msr_scale``, ``bs_sri``), the descriptor lane is 36 bits instead of 32
(``bs_sri``, ``bs_engine``), and the detector response interface has 2 lanes instead of 1
(``bs_det``, ``bs_nms``, ``bs_nms_rows``). The cell counts of those runs are off by the
logic behind those few bits. The watermark port of ``bs_sched_eval`` has no parameters,
and the other sub-units have flat ports, so their widths are those of ``bs_top``.

Sub-units for layout
--------------------

A layout run of about 25,000 cells routes in an hour here, and one of 60,000 cells takes
18 GB of the machine's 24 GB. The units over about 50,000 cells (``bs_msr``, ``bs_det``,
``bs_nms``, ``bs_engine`` and ``bs_match``) are therefore laid out as sub-units, and so is
``bs_sched``, which has 40,693 cells after synthesis (``syn/unit.sh bs_sched synth`` at
``02b41bd``) but reached 50,741 cells after global routing and held 14.2 GB in detailed
routing. A sub-unit is a module of the RTL as it stands, with the parameter values it has
in the layout build. We took the largest modules inside each unit that stay under 50,000
cells and went one level further down where a module was over, as in ``bs_ori`` and
``bs_desc``. Two modules had nothing inside to split along, so each was split in the RTL
into two modules along its pipeline and is now a wrapper that only connects them:

- The sub-pixel solve (``bs_nms_solve``, 76,393 cells as one module) is split after the
  products of its determinant and numerators (stage 9), so that the quotient half starts
  with sums. The first cut, after the cofactors (stage 8), put the twelve products of
  stage 9 behind the 706 ps input budget of the quotient half, whose global route then
  ended at -2.9 ps with the port drive and load. The derivative terms stop at stage 1,
  and each half carries only the entry's position and the 73 bits that ``bs_nms`` reads
  through its own stages.
- The descriptor's response datapath (``bs_desc_acc``, 56,160 cells as one module) is
  split between its products and its sums. The twelve multipliers are in
  ``bs_desc_acc_prod`` (31,672 of its 36,095 cells).

Eight sub-units are under 10,000 cells. None of them can share a run with a neighbour,
because no module of the RTL holds the two together below the size limit. The two
evaluators of ``bs_sched`` for one scale are one module with the same parameters, so one
run per scale stands for both streams (``k`` below). An evaluator has 1,786 port bits,
more than the edge of a die at 35 % holds, so its runs get a die of 51.84 um square
(core from 2.16 to 49.68 um), set in their lines of ``syn/pnr_runs.txt``.

``bs_match`` has 75,624 cells and 143 ``fakeregfile_128x64`` macros after synthesis
(``syn/unit.sh bs_match synth`` at ``474dfab``). Its distance pipeline
(``bs_match_dist``, 33,444 cells) is one sub-unit. Runs with many macros need far more
memory per cell (Run time and memory), so the macro array of each of its six RAMs
(``bs_ram_1r1w_macro``, the macros and their read multiplexer) is a sub-unit as well.
The entry RAM (768 x 573 bits, 54 macros) and the head RAM (1,536 x 37 bits, 12 macros)
of the two streams have the same parameters, so one run of each stands for both
streams. The output register of each RAM stays in the glue. The four RAM runs are small,
but none of them can share a run with another without the logic between them.

Each sub-unit was synthesized and taken through the first floorplan step by the
commands below, with the run, module and parameters of its row::

   BS_NAME=<run> BS_PARAMS="<params>" syn/unit.sh <module> \
       $PWD/build/pnr/<run>/results/asap7/<run>/base/2_1_floorplan.odb
   syn/synth_report.sh build/pnr/<run> <run> <module>

and is laid out by ``make pnr`` as the run of that name in ``syn/pnr_runs.txt``, for
example ``make pnr PNR_RUNS=bs_msr_scale5``.

Standard cells are counted after synthesis and the slack is the worst setup slack at WC
after floorplan, before nets are buffered. No sub-unit has a RAM array over 4,096 bits
in flops.

.. csv-table::
   :header: "Unit", "Run", "Module", "Parameters", "Instance in the unit", "Std cells", "Macros", "WNS (ps)", "Commit"
   :widths: 8 14 13 19 18 7 5 7 9
   :delim: |

   ``bs_msr`` | ``bs_msr_scale2`` | ``bs_msr_scale`` | ``S0 2 MAX_WIDTH 320`` | ``g_scale[0].g_on.u_scale`` | 21,384 | 65 | +674.8 | ``9a88fe9``
   ``bs_msr`` | ``bs_msr_scale3`` | ``bs_msr_scale`` | ``S0 3 MAX_WIDTH 320`` | ``g_scale[1].g_on.u_scale`` | 20,472 | 45 | +506.5 | ``9a88fe9``
   ``bs_msr`` | ``bs_msr_scale4`` | ``bs_msr_scale`` | ``S0 4 MAX_WIDTH 320`` | ``g_scale[2].g_on.u_scale`` | 18,732 | 37 | +607.3 | ``9a88fe9``
   ``bs_msr`` | ``bs_msr_scale5`` | ``bs_msr_scale`` | ``S0 5 MAX_WIDTH 320`` | ``g_scale[3].g_on.u_scale`` | 18,361 | 30 | +575.6 | ``9a88fe9``
   ``bs_nms`` | ``bs_nms_rows`` | ``bs_nms_rows`` | ``NUM_STREAMS 2 MAX_WIDTH 320 OCTAVE2_EN 1 DET_LANES 1`` | ``u_rows`` | 37,917 | 72 | +869.8 | ``9a88fe9``
   ``bs_nms`` | ``bs_nms_fifo`` | ``bs_nms_fifo`` | ``DEPTH 512 HOLD_FREE 64`` | ``u_fifo`` | 5,686 | 28 | +1,193.8 | ``9a88fe9``
   ``bs_nms`` | ``bs_nms_solve_cof`` | ``bs_nms_solve_cof`` | none | ``u_solve.u_cof`` | 51,943 | 0 | +288.6 | ``e80a19f``
   ``bs_nms`` | ``bs_nms_solve_quot`` | ``bs_nms_solve_quot`` | none | ``u_solve.u_quot`` | 18,288 | 0 | +435.9 | ``f7434d8``
   ``bs_engine`` | ``bs_norm`` | ``bs_norm`` | ``ENGINE_ID 0`` | ``u_norm`` | 33,076 | 0 | +643.6 | ``9a88fe9``
   ``bs_engine`` | ``bs_desc_addr`` | ``bs_desc_addr`` | none | ``u_desc.u_addr`` | 7,165 | 0 | +637.9 | ``9a88fe9``
   ``bs_engine`` | ``bs_desc_acc_prod`` | ``bs_desc_acc_prod`` | none | ``u_desc.u_acc.u_prod`` | 36,095 | 0 | +531.7 | ``d7e8fc7``
   ``bs_engine`` | ``bs_desc_acc_sum`` | ``bs_desc_acc_sum`` | none | ``u_desc.u_acc.u_sum`` | 23,249 | 0 | +540.7 | ``d7e8fc7``
   ``bs_engine`` | ``bs_ori_haar`` | ``bs_ori_haar`` | none | ``g_ori.u_ori.u_haar`` | 14,908 | 0 | +761.2 | ``9a88fe9``
   ``bs_engine`` | ``bs_ori_weight`` | ``bs_ori_weight`` | none | ``g_ori.u_ori.u_weight`` | 6,891 | 0 | +449.9 | ``9a88fe9``
   ``bs_engine`` | ``bs_ori_bin_cordic`` | ``bs_ori_cordic`` | ``IN_W 25 CW 27 COMPANION 0 PAYLOAD_W 2`` | ``g_ori.u_ori.u_bin_cordic`` | 10,639 | 0 | +836.6 | ``9a88fe9``
   ``bs_engine`` | ``bs_ori_sector`` | ``bs_ori_sector`` | none | ``g_ori.u_ori.u_sector`` | 27,746 | 0 | +355.0 | ``9a88fe9``
   ``bs_engine`` | ``bs_ori_final_cordic`` | ``bs_ori_cordic`` | ``IN_W 27 CW 29 COMPANION 1 PAYLOAD_W 1`` | ``g_ori.u_ori.u_final_cordic`` | 16,484 | 0 | +796.1 | ``9a88fe9``
   ``bs_det`` | ``bs_det_sched`` | ``bs_det_sched`` | ``NUM_STREAMS 2 DET_LANES 1`` | ``u_sched`` | 8,120 | 0 | +667.5 | ``9a88fe9``
   ``bs_det`` | ``bs_det_read`` | ``bs_det_read`` | ``NUM_STREAMS 2 DET_LANES 1`` | ``u_read`` | 27,067 | 0 | +1,157.1 | ``9a88fe9``
   ``bs_det`` | ``bs_det_filter9`` | ``bs_det_filter`` | ``L 9 LANES 1 EVEN_ONLY 0`` | ``g_filter[0].u_filter`` | 10,310 | 0 | +939.7 | ``9a88fe9``
   ``bs_det`` | ``bs_det_filter15`` | ``bs_det_filter`` | ``L 15 LANES 1 EVEN_ONLY 0`` | ``g_filter[1].u_filter`` | 10,843 | 0 | +845.5 | ``9a88fe9``
   ``bs_det`` | ``bs_det_filter21`` | ``bs_det_filter`` | ``L 21 LANES 1 EVEN_ONLY 0`` | ``g_filter[2].u_filter`` | 11,797 | 0 | +798.4 | ``9a88fe9``
   ``bs_det`` | ``bs_det_filter27`` | ``bs_det_filter`` | ``L 27 LANES 1 EVEN_ONLY 0`` | ``g_filter[3].u_filter`` | 13,334 | 0 | +798.4 | ``9a88fe9``
   ``bs_det`` | ``bs_det_filter39`` | ``bs_det_filter`` | ``L 39 LANES 1 EVEN_ONLY 1`` | ``g_filter[4].u_filter`` | 13,678 | 0 | +751.3 | ``9a88fe9``
   ``bs_det`` | ``bs_det_filter51`` | ``bs_det_filter`` | ``L 51 LANES 1 EVEN_ONLY 1`` | ``g_filter[5].u_filter`` | 14,264 | 0 | +678.2 | ``9a88fe9``
   ``bs_sched`` | ``bs_sched_eval0`` | ``bs_sched_eval`` | ``SCALE 0 ORIENT_EN 1`` | ``g_stream[k].g_scale[0].u_eval`` | 3,578 | 0 | +798.8 | ``02b41bd``
   ``bs_sched`` | ``bs_sched_eval1`` | ``bs_sched_eval`` | ``SCALE 1 ORIENT_EN 1`` | ``g_stream[k].g_scale[1].u_eval`` | 4,815 | 0 | +574.4 | ``02b41bd``
   ``bs_sched`` | ``bs_sched_eval2`` | ``bs_sched_eval`` | ``SCALE 2 ORIENT_EN 1`` | ``g_stream[k].g_scale[2].u_eval`` | 3,475 | 0 | +764.5 | ``02b41bd``
   ``bs_sched`` | ``bs_sched_eval3`` | ``bs_sched_eval`` | ``SCALE 3 ORIENT_EN 1`` | ``g_stream[k].g_scale[3].u_eval`` | 5,033 | 0 | +587.7 | ``02b41bd``
   ``bs_match`` | ``bs_match_dist`` | ``bs_match_dist`` | none | ``u_engine.u_dist`` | 33,339 | 0 | +827.2 | ``474dfab``
   ``bs_match`` | ``bs_match_entry_ram`` | ``bs_ram_1r1w_macro`` | ``DEPTH 768 WIDTH 573 ADDR_REG 1`` | ``g_table[k].u_entry_ram.u_ram.g_macro.u_macro`` | 4,673 | 54 | not run | ``474dfab``
   ``bs_match`` | ``bs_match_head_ram`` | ``bs_ram_1r1w_macro`` | ``DEPTH 1536 WIDTH 37 ADDR_REG 1`` | ``g_table[k].u_head_ram.u_ram.g_macro.u_macro`` | 956 | 12 | +1,266.9 | ``4e5259c``
   ``bs_match`` | ``bs_match_pend_ram`` | ``bs_ram_1r1w_macro`` | ``DEPTH 288 WIDTH 64`` | ``u_capture.u_pend_ram.g_macro.u_macro`` | 240 | 3 | +1,284.7 | ``4e5259c``
   ``bs_match`` | ``bs_match_order_ram`` | ``bs_ram_1r1w_macro`` | ``DEPTH 1036 WIDTH 17 ADDR_REG 1`` | ``u_order.u_order_ram.u_ram.g_macro.u_macro`` | 250 | 8 | +1,292.2 | ``4e5259c``

The figures of the entry, head and order RAM rows were taken before ``bs_ram_1r1w_late``
gave those arrays ``ADDR_REG`` and put them one level deeper (``u_ram``), and the table's
parameters and instances are those of the current design. Their layout runs below use the
current ones.

The worst paths of the two solve halves start at their input ports, whose 706 ps input
delay stands for the register that feeds them inside ``bs_nms``: in ``bs_nms_solve_cof``
from the entry to stage 1 (``mag1[12]``), in ``bs_nms_solve_quot`` from a product to a
sum of stage 10 (``num_part[0][64]``). The worst path of ``bs_msr_scale3`` and
``bs_msr_scale5`` runs from the Haar producer to a Haar bank macro through the
unbuffered bank address (fanout 32). The worst path of ``bs_desc_acc_sum`` runs from
``read_region`` through the readout multiplexer to ``read_sums``, and that of
``bs_sched_eval1`` and ``bs_sched_eval3`` from the configuration port through the row
count product of stage 1 (``a1_nrows``).

Glue runs
~~~~~~~~~

Every cell of a unit that is laid out as sub-units must be in some run. The logic
outside the sub-units (the glue) is laid out by a run of the whole unit with
``PNR_GLUE`` set to the sub-unit modules. ``syn/glue.tcl`` then flattens the rest of the
unit, removes each sub-unit instance and turns its pins into ports of the run, which
``syn/bs.sdc`` times like any other port. The sub-unit clock pins are dropped, and so is
the port of every sub-unit input wired straight to an input of the unit, because it
would only repeat that input and holds no cell. A glue run has few cells and thousands
of ports, so its die side is given in ``syn/pnr_runs.txt``, large enough for the pins.
The same run by hand is::

   make pnr-run PNR_TOP=bs_msr PNR_PARAMS="MAX_WIDTH 320" PNR_NAME=bs_msr_glue PNR_GLUE=bs_msr_scale \
       DIE_AREA="0 0 140.4 140.4" CORE_AREA="2.16 2.16 138.24 138.24"

``bs_det_read`` is a sub-unit with the same problem. Its 5,514 pins need a die
perimeter of 529 um, and at 35 % utilization its die has 386 um, so pin placement
stops (``PPL-0024``). It is given the same die as the ``bs_msr`` glue run.

``bs_engine`` has one glue run for itself, ``bs_ori`` and ``bs_desc`` together, with every
leaf sub-unit of the three in ``PNR_GLUE``. Its 1,731 port bits fit a die of 70.2 um square::

   make pnr-run PNR_TOP=bs_engine PNR_PARAMS= PNR_NAME=bs_engine_glue PNR_GLUE="bs_norm \
       bs_desc_addr bs_desc_acc_prod bs_desc_acc_sum bs_ori_haar bs_ori_weight bs_ori_cordic \
       bs_ori_sector" DIE_AREA="0 0 70.2 70.2" CORE_AREA="2.16 2.16 68.04 68.04"

The glue run of ``bs_sched`` has
``PNR_GLUE=bs_sched_eval`` and keeps the ledger, the decision stages, claims, record
slots and virtual times (7,725 cells after synthesis, 5,236 of its 19,196 port bits left
after the repeated inputs are dropped). Taken through floorplan with the die of the
``bs_msr`` glue run it has +219.2 ps, on a path from one evaluator's ``stale`` to
another's ``pop``, where both port budgets of 706 ps apply.

The glue run of ``bs_match`` has ``PNR_GLUE="bs_match_dist bs_ram_1r1w_macro"`` and keeps
the capture and pending queue, the frame regions, the insert stage, the query order, the
walker, the best stage and the output registers of the RAMs (28,740 cells after
synthesis, 6,020 port bits, no macro)::

   make pnr-run PNR_TOP=bs_match PNR_PARAMS="NUM_STREAMS 2 MAX_WIDTH 320 MATCH_PTS 256" \
       PNR_NAME=bs_match_glue PNR_GLUE="bs_match_dist bs_ram_1r1w_macro" \
       DIE_AREA="0 0 167.4 167.4" CORE_AREA="2.16 2.16 165.24 165.24"

Taken through floorplan it has +172.9 ps, on a path from the configuration port
(``cfg[1374]``) to the write address of the pending RAM, where both port budgets of
706 ps apply.

The whole units were synthesized again by the same commands, and the glue of each is
sized as the whole less its sub-units, both counted in the same run. ``bs_ori`` and
``bs_desc`` stand for ``bs_engine``, which adds only the OR of the three busy outputs. The
whole ``bs_match`` was synthesized only (``syn/unit.sh bs_match synth``), not taken to
floorplan, so it has no slack here. Its glue run has 28,740 cells after its own
synthesis, because the flattened glue is optimized across the former module bounds.

.. csv-table::
   :header: "Module", "Std cells", "Macros", "WNS (ps)", "Glue", "Glue cells", "Commit"
   :widths: 10 9 7 8 48 8 10
   :delim: |

   ``bs_msr`` | 78,856 | 177 | +513.4 | Input register of the integral stream and the frame size, shared by the four scales | 199 | ``9a88fe9``
   ``bs_nms`` | 119,649 | 100 | +587.3 | Frame state, threshold and candidate registers of each stream (``g_out``) | 1,156 | ``9a88fe9``
   ``bs_det`` | 112,419 | 0 | +695.2 | Beat descriptors beside the filters, border marks and the response register | 3,261 | ``9a88fe9``
   ``bs_ori`` | 82,784 | 0 | +765.7 | Held point, sample position products, lattice requests, answer tracking, the weight delay line and the rounded output | 6,265 | ``9a88fe9``
   ``bs_desc`` | 66,040 | 0 | +507.0 | Point contexts, response counters, abort and the transfer of the sums to ``bs_norm`` | 2,434 | ``9a88fe9``
   ``bs_match`` | 75,624 | 143 | not timed | Capture and pending queue, frame regions, insert stage, query order, walker, best stage and the output registers of the RAMs | 30,397 | ``474dfab``

Layout runs
-----------

The table has one row per run of ``syn/pnr_runs.txt``: its last run that passed every
sign-off check, with the figures that ``syn/pnr_check.py`` prints at the end of
``make pnr`` and the commit it ran at. Standard cells are counted after layout, with
buffers, tie and tap cells and without fill cells. Slack is in ps. The run time is the
sum of the flow's steps and the peak memory that of the largest step. Every run shared
the machine with other layout runs and simulation jobs, so the run times are long, and
those of ``f4cc0de`` and ``f7434d8`` include the time a run was paused for memory.

The runs whose result reads "with the port drive and load" were timed with a ``BUFx2``
on every input and 10 fF on every output (Constraints). The others passed with an ideal
input edge and no load and have not been laid out again since (Known issues). The RTL
and configuration of every run are those of the current design, except for
``bs_nms_solve_cof`` and the ``bs_nms`` glue, whose last passing runs had the solve cut
after stage 8 (below).

.. csv-table::
   :header: "Run", "Module", "Commit", "Std cells", "Macros", "Core (um\ :sup:`2`)", "Setup WC", "Setup BC", "Hold WC", "Hold BC", "DRC", "Time", "Peak", "Result"
   :widths: 11 9 6 6 4 6 6 6 5 5 3 5 5 13
   :delim: |

   ``bs_adm`` | ``bs_adm`` | ``f4cc0de`` | 31,131 | 8 | 17,254 | +161.3 | +962.5 | +46.7 | +12.5 | 0 | 2:03 h | 6.6 GB | Passes with the port drive and load
   ``bs_wr`` | ``bs_wr`` | ``fc6dff8`` | 28,356 | 2 | 10,980 | +198.6 | +925.8 | +48.1 | +15.0 | 0 | 1:04 h | 5.7 GB | Passes with the port drive and load
   ``bs_det_sched`` | ``bs_det_sched`` | ``f4cc0de`` | 8,734 | 0 | 3,040 | +588.0 | +1,138.9 | +47.1 | +16.7 | 0 | 0:42 h | 2.3 GB | Passes with the port drive and load
   ``bs_det_filter9`` | ``bs_det_filter`` | ``915ae9f`` | 11,375 | 0 | 4,677 | +822.0 | +1,234.4 | +45.4 | +11.6 | 0 | 0:17 h | 2.7 GB | Passes
   ``bs_det_filter15`` | ``bs_det_filter`` | ``f7434d8`` | 12,226 | 0 | 5,170 | +676.9 | +1,163.6 | +39.7 | +8.7 | 0 | 0:39 h | 2.9 GB | Passes with the port drive and load
   ``bs_det_filter21`` | ``bs_det_filter`` | ``f7434d8`` | 13,424 | 0 | 5,760 | +691.4 | +1,182.2 | +44.4 | +11.1 | 0 | 0:46 h | 3.6 GB | Passes with the port drive and load
   ``bs_det_filter27`` | ``bs_det_filter`` | ``f7434d8`` | 15,105 | 0 | 6,452 | +624.3 | +1,131.7 | +44.2 | +11.7 | 0 | 1:12 h | 3.4 GB | Passes with the port drive and load
   ``bs_det_filter39`` | ``bs_det_filter`` | ``02a3c75`` | 16,014 | 0 | 7,238 | +611.4 | +1,133.3 | +44.4 | +11.4 | 0 | 0:30 h | 3.6 GB | Passes
   ``bs_det_filter51`` | ``bs_det_filter`` | ``02a3c75`` | 17,054 | 0 | 8,142 | +547.8 | +1,109.6 | +43.9 | +9.5 | 0 | 0:22 h | 4.2 GB | Passes
   ``bs_det_read`` | ``bs_det_read`` | ``02a3c75`` | 31,874 | 0 | 18,518 | +751.4 | +1,371.4 | +60.3 | +17.9 | 0 | 1:28 h | 7.9 GB | Passes, in a die of 140.4 um square for its 5,514 pins
   ``bs_det_glue`` | ``bs_det`` | ``02a3c75`` | 9,667 | 0 | 45,959 | +1,267.9 | +1,425.9 | +21.2 | +10.5 | 0 | 0:33 h | 3.9 GB | Passes, in a die of 218.7 um square for its 7,831 port bits
   ``bs_nms_fifo`` | ``bs_nms_fifo`` | ``f4cc0de`` | 13,726 | 28 | 24,540 | +456.4 | +976.8 | +53.3 | +4.6 | 0 | 2:20 h | 6.0 GB | Passes with the port drive and load
   ``bs_nms_solve_cof`` | ``bs_nms_solve_cof`` | ``73cf453`` | 34,382 | 0 | 12,404 | +39.5 | +887.4 | +29.8 | +7.8 | 0 | 0:52 h | 6.4 GB | Passes with the port drive and load, with the cut after stage 8. Not laid out at the current RTL
   ``bs_nms_solve_quot`` | ``bs_nms_solve_quot`` | ``f7434d8`` | 20,905 | 0 | 8,040 | +338.3 | +1,016.4 | +42.4 | +12.9 | 0 | 0:45 h | 4.2 GB | Passes with the port drive and load
   ``bs_nms_rows`` | ``bs_nms_rows`` | ``3a5702f`` | 50,088 | 48 | 74,115 | +394.8 | +865.6 | +20.7 | +7.5 | 0 | 0:57 h | 14.9 GB | Passes, with 15 ps more hold margin on input port paths (below)
   ``bs_nms_glue`` | ``bs_nms`` | ``02a3c75`` | 3,189 | 0 | 10,750 | +974.9 | +1,303.9 | +3.8 | +6.2 | 0 | 0:12 h | 2.6 GB | Passes, in a die of 108.0 um square for its 3,836 port bits
   ``bs_msr_scale2`` | ``bs_msr_scale`` | ``f14b57a`` | 39,352 | 63 | 84,308 | +353.0 | +982.3 | +39.5 | +14.1 | 0 | 0:48 h | 13.6 GB | Passes, on its fourth attempt
   ``bs_msr_scale3`` | ``bs_msr_scale`` | ``f4cc0de`` | 35,674 | 47 | 64,442 | +323.8 | +997.0 | +28.2 | +11.8 | 0 | 3:35 h | 11.0 GB | Passes with the port drive and load
   ``bs_msr_scale4`` | ``bs_msr_scale`` | ``1212c39`` | 42,501 | 39 | 54,849 | +330.6 | +1,043.2 | +30.9 | +11.7 | 0 | 0:56 h | 10.1 GB | Passes
   ``bs_msr_scale5`` | ``bs_msr_scale`` | ``915ae9f`` | 31,396 | 31 | 45,670 | +329.6 | +999.7 | +36.5 | +14.1 | 0 | 1:11 h | 8.5 GB | Passes
   ``bs_msr_glue`` | ``bs_msr`` | ``f7434d8`` | 2,963 | 0 | 18,518 | +1,264.4 | +1,452.8 | +23.1 | +9.5 | 0 | 0:32 h | 2.3 GB | Passes with the port drive and load
   ``bs_sched_eval0`` | ``bs_sched_eval`` | ``f7434d8`` | 4,353 | 0 | 2,258 | +649.0 | +776.8 | +33.1 | +14.4 | 0 | 0:16 h | 1.7 GB | Passes with the port drive and load
   ``bs_sched_eval1`` | ``bs_sched_eval`` | ``f7434d8`` | 5,439 | 0 | 2,258 | +125.5 | +777.2 | +34.8 | +13.7 | 0 | 0:40 h | 2.0 GB | Passes with the port drive and load
   ``bs_sched_eval2`` | ``bs_sched_eval`` | ``f7434d8`` | 4,242 | 0 | 2,258 | +625.5 | +764.9 | +30.0 | +10.1 | 0 | 0:11 h | 1.7 GB | Passes with the port drive and load
   ``bs_sched_eval3`` | ``bs_sched_eval`` | ``f4cc0de`` | 5,746 | 0 | 2,258 | +212.6 | +777.5 | +33.7 | +13.1 | 0 | 0:54 h | 1.8 GB | Passes with the port drive and load
   ``bs_sched_glue`` | ``bs_sched`` | ``53fc8fd`` | 12,933 | 0 | 20,017 | +55.1 | +478.4 | +75.1 | +24.8 | 0 | 0:45 h | 4.1 GB | Passes with the port drive and load, in a die of 145.8 um square for its 5,582 pins
   ``bs_ori_weight`` | ``bs_ori_weight`` | ``f7434d8`` | 7,257 | 0 | 2,394 | +181.8 | +908.2 | +76.9 | +21.8 | 0 | 0:38 h | 1.9 GB | Passes with the port drive and load
   ``bs_ori_bin_cordic`` | ``bs_ori_cordic`` | ``f7434d8`` | 10,924 | 0 | 4,077 | +725.5 | +1,203.8 | +36.2 | +14.1 | 0 | 0:23 h | 2.6 GB | Passes with the port drive and load
   ``bs_ori_final_cordic`` | ``bs_ori_cordic`` | ``f7434d8`` | 16,988 | 0 | 6,482 | +679.0 | +1,182.6 | +36.7 | +16.4 | 0 | 1:08 h | 3.4 GB | Passes with the port drive and load
   ``bs_ori_haar`` | ``bs_ori_haar`` | ``02a3c75`` | 15,488 | 0 | 6,934 | +641.3 | +1,150.7 | +43.0 | +15.4 | 0 | 0:27 h | 4.6 GB | Passes
   ``bs_ori_sector`` | ``bs_ori_sector`` | ``73cf453`` | 28,148 | 0 | 11,496 | +13.3 | +775.0 | +48.0 | +12.2 | 0 | 1:08 h | 6.3 GB | Passes with the port drive and load
   ``bs_desc_addr`` | ``bs_desc_addr`` | ``f7434d8`` | 7,553 | 0 | 2,607 | +484.3 | +1,087.6 | +39.5 | +14.7 | 0 | 0:54 h | 2.4 GB | Passes with the port drive and load
   ``bs_desc_acc_prod`` | ``bs_desc_acc_prod`` | ``8dbe521`` | 36,604 | 0 | 12,817 | +298.5 | +990.1 | +36.8 | +10.1 | 0 | 0:49 h | 6.6 GB | Passes
   ``bs_desc_acc_sum`` | ``bs_desc_acc_sum`` | ``f7434d8`` | 23,582 | 0 | 7,905 | +117.2 | +455.8 | +82.0 | +30.9 | 0 | 1:53 h | 4.8 GB | Passes with the port drive and load
   ``bs_norm`` | ``bs_norm`` | ``f7434d8`` | 33,520 | 0 | 12,380 | +479.3 | +732.7 | +47.1 | +15.2 | 0 | 1:15 h | 6.2 GB | Passes with the port drive and load
   ``bs_engine_glue`` | ``bs_engine`` | ``f4cc0de`` | 10,830 | 0 | 4,340 | +394.4 | +667.7 | +29.5 | +11.7 | 0 | 0:50 h | 2.8 GB | Passes with the port drive and load
   ``bs_iig`` | ``bs_iig`` | ``2ba9c5a`` | 34,879 | 79 | 55,813 | +249.7 | +645.1 | +39.7 | +4.1 | 0 | 1:20 h | 10.0 GB | Passes with the port drive and load
   ``bs_regs`` | ``bs_regs`` | ``53fc8fd`` | 33,679 | 0 | 13,007 | +338.2 | +740.4 | +37.7 | +16.5 | 0 | 1:51 h | 7.2 GB | Passes with the port drive and load
   ``bs_sri`` | ``bs_sri`` | ``88734f7`` | 46,376 | 0 | 15,252 | +227.2 | +1,319.5 | +29.6 | +10.7 | 0 | 1:10 h | 8.5 GB | Passes
   ``bs_match_dist`` | ``bs_match_dist`` | ``fe57cf5`` | 35,239 | 0 | 12,890 | +755.5 | +1,204.8 | +33.7 | +12.6 | 0 | 0:53 h | 6.5 GB | Passes with the port drive and load
   ``bs_match_head_ram`` | ``bs_ram_1r1w_macro`` | ``fc6dff8`` | 3,810 | 12 | 13,820 | +75.5 | +295.9 | +49.4 | +6.0 | 0 | 0:26 h | 3.5 GB | Passes with the port drive and load and the cut budgets, on its second attempt (below)
   ``bs_match_entry_ram`` | ``bs_ram_1r1w_macro`` | ``23944ec`` | 24,728 | 54 | 37,892 | +30.9 | +273.0 | +51.5 | +13.8 | 0 | 0:54 h | 6.8 GB | Passes with the port drive and load and the cut budgets, in macro columns
   ``bs_match_pend_ram`` | ``bs_ram_1r1w_macro`` | ``23944ec`` | 1,352 | 3 | 3,468 | +123.9 | +231.8 | +62.4 | +4.1 | 0 | 0:04 h | 1.3 GB | Passes with the port drive and load and the cut budgets
   ``bs_match_order_ram`` | ``bs_ram_1r1w_macro`` | ``ffebacd`` | 2,682 | 9 | 10,257 | +221.0 | +321.2 | +27.2 | +14.4 | 0 | 0:38 h | 2.1 GB | Passes with the port drive and load and the cut budgets
   ``bs_match_glue`` | ``bs_match`` | ``ffebacd`` | 37,761 | 0 | 26,595 | +129.5 | +428.6 | +28.4 | +9.2 | 0 | 2:11 h | 9.3 GB | Passes with the port drive and load and the cut budgets

The store RTL of ``1212c39``, the commit of ``bs_msr_scale4``, differs from the
current one only in a comment and in its bound checker, which synthesis does not read.
The ``bs_det_filter9`` run of ``915ae9f`` gives the same cells, area and slacks as a run
at ``54eaa5e`` whose results were not kept.
``bs_regs`` is laid out with the ``QUEUE_DEPTH`` of 64 that ``bs_top`` gives it, which
only sets a constant of ``PARAM0``. The entry and pending RAM runs of ``bs_match`` at
``23944ec``, its head RAM at ``fc6dff8`` and its distance pipeline at ``fe57cf5`` have the
RTL, constraints and configuration of the current design, because the later changes
touch only the matcher's glue, the depth of the order RAM, the writer and the head RAM's
hold margin.

Every run of ``bs_match`` passes with the port drive and load, and the glue and the four
RAM runs with the cut budgets (Constraints). They ran on eight cores beside simulation
jobs, the glue with three threads and the others with one or two:

- The glue passes at ``ffebacd``, the commit with the region gate and the deeper query
  order, on its first attempt, with four threads beside the order RAM run, two
  syntheses and simulation jobs. Its worst setup path at WC (+129.5 ps) runs from the
  head RAM's read data (``g_table[1]...rd_data[36]``) through the walker to a context
  register of the best stage (``ctx_mem[0][13]``), and its thinnest hold slack (9.2 ps at
  BC) from the insert stage's header register ``hdr_y[15]`` to the entry RAM's write data
  register.
- The entry RAM passes at ``23944ec`` with its 54 macros in columns of six, one 64-bit
  word slice to a column (``syn/macro_columns.tcl`` with ``MACRO_COLUMN_KEY`` of
  ``g_col``), in a die of 164.16 x 241.38 um. Its worst setup path at WC (+30.9 ps) runs
  from the read row register through the read multiplexer to ``rd_data``, and its
  thinnest hold slack (13.8 ps at BC) from the input port ``wr_addr[2]`` to an address
  register.
- The head RAM passes at ``fc6dff8`` on its second attempt. The first, at ``23944ec``,
  ended at -1.1 ps of hold at BC on a path from the input port ``wr_data[15]`` to a
  macro, and the second had 15 ps more hold margin on its input ports
  (``HOLD_PORT_MARGIN``). Its thinnest hold slack is then 6.0 ps at BC, from an address
  register to a macro.
- The pending RAM passes at ``23944ec`` on its first attempt, and ``bs_match_dist`` at
  ``fe57cf5``. The order RAM passes at ``ffebacd`` on its first attempt, with 1,036 rows
  in nine macros of 128 rows, for the query order of ``2 * MATCH_PTS + 6`` places per
  stream.

``bs_wr`` passes at ``fc6dff8``, with the pick that waits for the matcher's pending
places. Its worst setup path at WC (+198.6 ps) runs from the input port ``out_epoch[0]``
to a register of the first slot stage (``s1_tag``), and its thinnest hold slack (15.0 ps
at BC) from the input port ``cons_wr_idx[16]`` to a consumer index register.
``bs_regs`` passes at ``53fc8fd``, with the strobes of ``IRQ_ENABLE`` and the halt bit set
by an entry's bus error. Its worst setup path at WC (+338.2 ps) runs from ``paddr[5]``
to the read data register, and its thinnest hold slack (16.5 ps at BC) from the input
port ``adm_evt[1]`` to a pending statistics register. Its detailed route was paused twice,
for about 20 minutes in all, to keep the machine's memory free for ``bs_iig``, and its
run time includes those pauses.

The ``bs_sched`` glue passes at ``53fc8fd``, with the idle term that counts a dispatch
decided in its own cycle and the wider count of waiting frame ends. Its worst setup path
at WC (+55.1 ps) runs from one evaluator's ``stale`` to another's ``pop``, as after
floorplan, where both port budgets of 706 ps apply, and through the port drive and load.
After clock tree synthesis 26 port endpoints were under the hold margin (worst
-20.4 ps).

``bs_adm`` has the holding queue and the grid by reciprocals. Its eight macros are six
for the candidate queues and two for the cell counts. Its worst setup path at WC runs in
the grid, from ``u_grid/step[0]`` to ``u_grid/prod[36]``, as in its full-size synthesis,
and its worst hold path at BC runs from a queue entry register into a queue macro.

``bs_nms_fifo`` ends with 4.6 ps of hold slack at BC, on a path from an input port
(``ent2[10]``) to the write data of a bank macro, and its worst setup path at WC runs
from ``ent1_valid`` to a bank macro.

The sub-pixel solve is cut after stage 9 (Sub-units for layout). ``bs_nms_solve_quot``
passes at ``f7434d8``, and its worst setup path at WC (+338.3 ps) runs from the input port
``in_num_prod[32]`` to a sum of stage 10 (``num_part[0][33]``), where the 706 ps input
delay stands for the product register in ``bs_nms_solve_cof``. ``bs_nms_solve_cof`` now holds
stages 1 to 9 and has not been laid out at the current RTL (Known issues). Its row in
the table is its run of ``73cf453``, with the cut after stage 8.

``bs_msr_scale5`` passes every check at ``915ae9f``, the store with refused frames and
the rows of at least 6 um (Power grid). Global routing left +311.2 ps of setup and
+15.5 ps of hold slack, and detailed routing reached 0 DRC in its fourth pass with a
peak of 8.5 GB, beside ``bs_nms_rows`` and ``bs_ori_sector``. Its cells are about
twice its synthesis, chiefly buffers on the long nets between the macros and hold
buffers in front of the macro pins.
``bs_msr_glue`` holds the 199 cells that ``bs_msr`` keeps outside its scales, buffered
to 3,022 cells for its 5,150 port bits.

``bs_sri`` passes every check at ``88734f7``, on its second attempt. Its first, at
``02a3c75``, was stopped by the kernel for lack of memory at 80 % of its first detailed
routing pass (7.8 GB) beside two store scales. Beside two smaller runs it peaked at
8.5 GB and reached 0 DRC in its third pass. Its worst setup path at WC runs from an
input port (``desc_lane[0].req_v``) into the descriptor lane.

``bs_ori_sector`` ends with +29.4 ps of setup slack at WC, on a path from its input
port ``in_bin`` to a bin register, where the 706 ps input delay stands for the register
that feeds it inside ``bs_ori``.

Runs with many macros
~~~~~~~~~~~~~~~~~~~~~

The three runs with the most macros per cell passed last, each alone on the machine
with six router threads. ``bs_msr_scale2`` passes at ``f14b57a`` on its fourth attempt,
the first with the rows of at least 6 um (Power grid). Its macro clock tree reaches the
macros later than the registers, so clock tree synthesis added 4,350 hold buffers, and
detailed routing reached 0 DRC in its fourth pass (7,080 violations after the first) in
29 minutes with a peak of 13.6 GB. Its first two attempts, at 35 % and 30 %
utilization, failed in placement (``DPL-0036``) and global routing (24 overflowing
edges next to the macros' read data pins), which gave the 25 % utilization and 4 um
halo of ``syn/config.mk``. The third routed to 0 DRC and then failed the power grid
check (``PSM-0069``) in a row channel 3.94 um wide that no M5 stripe reached.

``bs_nms_rows`` passes at ``3a5702f`` on its fourth start. Its third start, at
``f14b57a``, routed to 0 DRC but ended with -5.3 ps of hold slack at BC on one path,
from the input port ``resp.resp[116]`` to ``o2_wdata[54]``, which had met the 15 ps
repair margin after global routing. ``HOLD_PORT_MARGIN`` (15 ps for this run, in
``syn/config.mk``) shortens the input ports' minimum delay for the repair after clock
tree synthesis only, which put 18 more port endpoints under the margin. The same path
ends at +7.5 ps. The detailed route took 35 minutes in four passes (8,064 violations
after the first), with a peak of 14.9 GB, the most of any run. Its first two starts
were stopped for memory and time beside other runs.

``bs_iig`` passes at ``2ba9c5a``, with the end token of a frame that ends on its
``tuser`` beat sent one cycle late, on its first attempt with its macros in columns and
the sparse rail vias. Its detailed route peaked at 10.0 GB beside three other runs. Its
worst setup path at WC (+249.7 ps) runs from ``s_axis_tvalid`` to the line period count
(``since_start``), and its thinnest hold slack (4.1 ps at BC) from a line buffer write
data register to a bank macro. After clock tree synthesis 4,132 register endpoints were
under the hold margin (worst -156.6 ps), nearly all at macro pins.

Run time and memory
~~~~~~~~~~~~~~~~~~~

A run takes about an hour per 25,000 cells after global routing on two cores of its own
(``bs_nms_solve_quot``, 41,761 cells, 1:36 h), and its detailed routing needs 0.2 to
0.4 GB per 1,000 cells (``bs_nms_solve_quot`` 7.6 GB). Runs with many macros need more:
``bs_msr_scale5`` held 8.5 GB at its peak and ``bs_nms_fifo`` 5.7 GB for
14,864 cells with 28 macros, and their global routing takes far longer. The detailed
router's memory grows with its progress on every run. The whole ``bs_sched`` (50,741
cells after global routing, 16,483 um\ :sup:`2`) held 14.2 GB at 80 % of its first pass,
so two runs of that size do not fit on the machine together.

Full-size synthesis
-------------------

The full-size build (4 streams, 3 engines, 1280 x 800, two detector lanes, queues of 64)
is synthesized unit by unit by ``make synth``, because one flat run would be several
million cells. Each distinct unit is synthesized with the parameters ``bs_top`` gives it,
taken through ``2_1_floorplan`` (which resizes cells and writes the timing report) and
timed at WC. ``ENGINE_ID`` and ``STREAM_ID`` only change constants, so one instance
stands for all. The glue in ``bs_top`` is wiring and is not counted, and interface ports
have their default widths, as in the layout runs. ``bs_engine`` has no size parameters,
so its full-size and layout-build netlists are the same. A unit is run again with
``make synth SYNTH_UNITS=<unit>``.

The units that release 1.1 added or changed (``bs_match``, ``bs_wr``, ``bs_regs`` and
``bs_sched``) were synthesized at ``525495e`` in one run, ``make synth SYNTH_UNITS="bs_match
bs_wr bs_regs bs_sched" PNR_JOBS=1 SYNTH_MEM_KB=5000000``, on one core beside three layout
runs and other simulation jobs. It took 1:36 h, of which ``bs_match`` took 31 minutes of
synthesis and 43 minutes of floorplan, and no step took more than 2.95 GB (the floorplan
of ``bs_match``). The other units were synthesized at ``f14b57a``, in two ``make synth``
runs of five units each side by side with a memory cap of 6 GB per run, which took 22 and
30 minutes beside a layout run with no step over 1.3 GB. Their RTL has not changed since,
except for the package, whose configuration record gained the match settings. Those units
do not read the new fields, so their netlists were not made again. ``bs_match`` was
synthesized again at ``bb5cb39``, after its RAM change below, by ``make synth
SYNTH_UNITS=bs_match PNR_JOBS=2 SYNTH_MEM_KB=4000000`` on four cores beside one simulation
job. It took 21 minutes (10:40 of synthesis and 9:22 of floorplan), and the floorplan
peaked at 3.08 GB. ``bs_nms`` was synthesized again at ``e80a19f``, with the solve cut
after stage 9 and the negation of its stage 1 as a prefix OR, by ``make synth
SYNTH_UNITS=bs_nms PNR_JOBS=1 SYNTH_MEM_KB=6000000`` in 29 minutes beside layout runs and
CI. At ``f7434d8``, before the negation changed, it had +588.7 ps on a path to
``u_solve.u_cof/mag1[24]``.

.. csv-table::
   :header: "Unit", "Count", "Std cells", "Macros", "WNS (ps)", "Worst path", "Commit"
   :widths: 10 5 8 6 8 53 10
   :delim: |

   ``bs_regs`` | 1 | 62,407 | 0 | +672.8 | ``out_epoch[0]`` to ``arm_pending[0]``, 6 cells | ``525495e``
   ``bs_iig`` | 4 | 24,084 | 200 | +698.3 | ``s_axis_tuser`` (port) to a column sum macro, 13 cells | ``f14b57a``
   ``bs_det`` | 1 | 179,853 | 0 | +630.8 | ``lb[3].line_seq[1]`` (port) to ``u_sched/s1_n[18]``, 24 cells | ``f14b57a``
   ``bs_nms`` | 1 | 158,564 | 376 | +619.8 | ``u_fifo/ptr_pipe[11]`` to ``u_solve.u_cof/mag1[16]``, 29 cells | ``e80a19f``
   ``bs_msr`` | 4 | 152,120 | 628 | +157.0 | ``u_haar_ring/u_rd/s2_slot[0]`` of scale 2 to a Haar bank's read address, 21 cells, fanout 33 | ``f14b57a``
   ``bs_adm`` | 4 | 27,492 | 8 | +458.4 | ``u_grid/step[1]`` to ``u_grid/prod[36]``, 37 cells | ``f14b57a``
   ``bs_sched`` | 1 | 85,243 | 0 | +466.2 | ``cfg[381]`` (port) to ``vtime[21]``, 26 cells | ``525495e``
   ``bs_sri`` | 1 | 144,136 | 0 | +582.1 | ``u_desc_lane/data_fu[1]`` to ``g_comp[0].prod_top_left[26]``, 35 cells | ``f14b57a``
   ``bs_engine`` | 3 | 185,237 | 0 | +765.7 | ``ori_lane.rsp_data[3]`` (port) to ``u_haar/row_x[40]``, 20 cells | ``f14b57a``
   ``bs_wr`` | 1 | 35,740 | 6 | +263.1 | ``out_epoch[2]`` to ``s1_tag[4]``, 34 cells | ``525495e``
   ``bs_match`` | 1 | 378,806 | 2,517 | +223.5 | ``g_table[3].u_entry_ram.wr_data_q[0]`` to a write data pin of the stream 0 entry RAM, 1 cell, fanout 240 | ``bb5cb39``

No RAM array over 4,096 bits is left in flops. Weighted by their counts, the units add up
to 2,415,244 standard cells and 6,243 macros. ``bs_engine`` holds ``bs_ori`` (83,159
cells), ``bs_desc`` (69,174) and ``bs_norm`` (32,902), and the four scales of ``bs_msr``
have 46,073, 40,005, 34,567 and 31,276 cells with 243, 161, 124 and 100 macros.

``syn/synth_report.sh`` also prints the area, which the runs at ``f14b57a`` did not
record. After floorplan the units of the release 1.1 runs have these areas. The standard cells
include the tie cells that the floorplan adds, one for every constant macro pin.

.. csv-table::
   :header: "Unit", "Std cells (um\ :sup:`2`)", "Macros (um\ :sup:`2`)", "Core (um\ :sup:`2`)"
   :widths: 25 25 25 25
   :delim: |

   ``bs_regs`` | 9,147 | 0 | 26,087
   ``bs_sched`` | 11,890 | 0 | 33,927
   ``bs_wr`` | 4,801 | 1,404 | 17,654
   ``bs_match`` | 46,575 | 707,015 | 2,130,810

Every unit meets timing after floorplan. ``bs_match`` at full size has four entry RAMs
of 7,680 x 573 bits (540 macros each), four head RAMs of 6,144 x 37 bits (48 macros each),
the query order RAM (160) and the pending queue RAM (5).

At ``525495e`` the entry, head and order RAMs were built without ``ADDR_REG``, so each
address net loaded every macro of its array, and the walker's read address was one net
for the entry RAMs of all four streams. The floorplan's repair (which sizes cells and does
not buffer) left 165,083 endpoints failing and a worst slack of -32,927.1 ps. The worst
paths of each kind were these:

.. csv-table::
   :header: "Path", "Start and end", "Cells", "Largest fanout", "Slack (ps)"
   :widths: 22 42 8 12 16
   :delim: |

   Entry RAM read | ``hr_stream_pipe[2]`` through the walker to the read address of the stream 0 entry RAM (``er_addr[1]``) | 16 | 2,160 | -32,927.1
   Entry RAM write | ``u_insert/push_slot[0]`` to the write pins of the stream 0 entry RAM | 2 | 2,160 | -32,441.3
   Order RAM write | ``u_insert/arr_word[2]`` to the write pins of the order RAM | 12 | 169, then 160 | -6,952.2
   Register to register | ``u_insert/hdr_x[9]`` to ``u_insert/hr_addr[5]`` | 7 | 243 | -488.0
   Entry RAM read enable | ``hr_stream_pipe[2]`` to a read enable of the stream 0 entry RAM | 22 | 12 | +985.4
   RAM read data | An order RAM macro to ``u_order/u_order_ram.rd_data[1]`` | 8 | 1 | +1,781.2

The three RAMs now sit behind ``bs_ram_1r1w_late``. It registers the enables and the
write data, hands the addresses to ``bs_ram_1r1w`` with ``ADDR_REG`` set, and reads with a
latency of one. Every access therefore lands one cycle late, and the matcher sees exactly
the timing it had before, so the walker, the insert stage and the query order did not
change. Each row of nine entry RAM macros has its own registers of the macro address,
and a bit of the walker's read address loads 240 of them (60 per stream) instead of 2,160
macro pins. The link that closes the walker's two-cycle loop now comes straight from a
macro through the row and stream multiplexers and the adder into those registers. The
insert stage's ``hdr_x`` no longer drives write data pins, because the write data is
registered.

At ``bb5cb39`` no endpoint fails after floorplan, the worst slack is +223.5 ps at WC and
the minimum period 2,129.5 ps. Yosys merges the four streams' registers of the entry
write data into one, so the worst path is one of those registers driving the 240 write
data pins of its bit. Its slew is 4.28 ns before buffering, which placement has to
repair. ``syn/match_paths.tcl`` gives the worst path into each group of address
registers and into the insert stage's head address. It was run on the same floorplan
through the flow's ``run`` target::

   make -C $FLOW_HOME DESIGN_CONFIG=$PWD/syn/config.mk BS_ROOT=$PWD \
       WORK_HOME=$PWD/build/synth/bs_match BS_TOP=bs_match BS_NICKNAME=bs_match \
       BS_PARAMS= run RUN_SCRIPT=$PWD/syn/match_paths.tcl RUN_LOG_NAME_STEM=match_paths

.. csv-table::
   :header: "Endpoints", "Count", "Worst start", "Slack (ps)"
   :widths: 30 10 40 20
   :delim: |

   Entry RAM read address | 1,680 | ``rd_row_q[0]`` of the stream 3 head RAM, through the walker (net of fanout 240 at the adder) | +428.2
   Entry RAM write address | 1,680 | ``u_insert/push_slot[0]`` | +1,664.7
   Head RAM read address | 84 | ``u_engine.u_walk/state[1]`` | +1,741.0
   Head RAM write address | 84 | ``u_insert/fin_stream[1]`` | +1,646.6
   Order RAM read address | 70 | ``u_order/ram_count[33]`` | +1,677.3
   Order RAM write address | 70 | ``u_insert/arr_word[2]`` | +1,658.5
   ``u_insert/hr_addr`` | 13 | ``cfg[2661]`` (port) | +1,204.0

Three choices in the RTL come from these runs. The RAM wrappers register the write port
once per group of macro rows (at most 16 macros per net), forward a write to a read of
the same entry in the cycle it lands, and the store's read port forms the slot in a
stage of its own. The ``bs_nms`` row RAMs are addressed densely (stream times beats per
row plus beat), 320 ``fakeregfile_128x64`` tiles at full size, and their wrapper takes
the address a cycle early and keeps a copy per group of macro rows, so no net drives more
than 15 macro address pins. The reciprocal seeds of the sub-pixel solve are a constant
table of 128 entries, because Yosys built the function call with a signal index as a
64-bit divider.

Stage 13 of the solve (in ``bs_nms_solve_quot``) registers its two shift amounts and
their select, not the bit length of the determinant. Yosys 0.69 takes a register loaded
from a chain of constants for a state machine, and the hierarchical flow's second coarse
synthesis re-encoded it and left the cells that read it with inputs of zero width, on
which ``opt_clean`` recursed until the stack or 19 GB of memory ran out.

Gate-level simulation
---------------------

``make gate`` simulates the netlists of units and sub-units in Icarus Verilog 13 with
the ASAP7 standard cell models (``*RVT*.v`` and ``empty.v`` of the platform) and the
macro models in ``syn/models``. Every flop of a netlist starts at X. Each line of
``dv/gate/runs.txt`` names a run (the ``PNR_NAME`` or ``BS_NAME`` of a layout or
synthesis), its testbench and the defines that select the testbench's parameters.
``GATE_UNITS`` picks runs and defaults to every line. For each run the target takes the
first of these netlists that exists, prints which one it used, and fails if there is
none:

.. csv-table::
   :header: "Netlist", "Build"
   :widths: 60 40
   :delim: |

   ``$(GATE_PNR_DIR)/<run>/results/asap7/<run>/base/6_final.v`` | Layout build, finished layout
   ``1_2_yosys.v`` in the same folder | Layout build, synthesis of that run (``make pnr`` or ``syn/unit.sh <module> synth``)
   ``$(GATE_SYNTH_DIR)/<run>/results/asap7/<run>/base/1_2_yosys.v`` | Full size (``make synth``)

``GATE_PNR_DIR`` defaults to ``build/pnr`` and ``GATE_SYNTH_DIR`` to ``build/synth``. A
layout made in another checkout is simulated with, for example,
``make gate GATE_PNR_DIR=/path/to/checkout/build/pnr GATE_UNITS="bs_sched bs_iig"``.
``make gate-rtl`` runs the same testbenches on the RTL in Verilator with the bound
checkers, at the layout-build sizes. Units with interface ports are wrapped by the
modules in ``dv/gate/flat``, which flatten them under the netlist's names (``\q.head``,
``\disp[0].valid``, an unpacked array with element 0 in the top bits) with the
interfaces' default parameters.

Every testbench holds reset, checks that no valid, request or event leaves the unit in
reset, and checks that every control output is known in the cycles after reset and, all
but ``tb_regs_gate``, while the traffic runs. It prints ``PASS tb_<name>_gate`` only when
every check holds. Icarus can switch between processes waiting on one edge, so no
testbench changes an input or its reference on a falling edge on which another process
samples (it waits 0.3 ns), and none reads an output at the rising edge that moves it (it
reads on the falling edge, or 0.1 ns after the edge before).

The whole units have directed testbenches that work out their expected values from the
unit's specification:

.. csv-table::
   :header: "Testbench", "Traffic and checks"
   :widths: 20 80
   :delim: |

   ``tb_wr_gate`` | A ring at ``0x8_4000_0F80`` taken by an epoch change, two records from the first and last engine, one split at the 4 KB boundary into bursts of 8 and 1 beats. Every W beat, the indices, resolves, slot releases and ``idle`` are compared
   ``tb_regs_gate`` | ``ID``, ``VERSION``, ``PARAM0`` and reset values, write and read back of window and ring registers, ``STAT_CLEAR``, ``pslverr`` on an unmapped read and a write to ``ID``, and an arm taken at an epoch switch
   ``tb_nms_gate`` | One frame of five rows with a single peak, which must leave as exactly one candidate at x = 6.0, y = 2.0 with its response and tag, between the tokens, with the other streams silent
   ``tb_adm_gate`` | Queues of 64 and five frames with caps, cell bounds, frame borders and a new epoch, one queue filled to 64 and popped, every outcome, head, ledger pulse and threshold compared: 156 candidates, 115 admitted, 21 over the cell cap, 8 over the frame cap, 12 to a full queue
   ``tb_iig_gate`` | Frames with timing and ingress errors, stray beats, wrapped line buffer slots and a disabled frame with an arm, then the detector's pops held so that frames are refused at each count of held tokens. Every integral, token, progress output and line buffer word is compared
   ``tb_sched_gate`` | 24 points on two streams and one engine in the order of a reference of the fair-share rule, drops as ``DEADLINE`` and ``RING_FULL``, a stale head and new epochs, then after a second reset pool traffic of 160 points with every cycle's dispatch, pop and drop predicted from the dispatch specification
   ``tb_sched_pool_gate`` | ``bs_sched`` on three engines (run ``bs_sched_e3``, ``NUM_STREAMS 2 NUM_ENGINES 3``), 60 points a stream and frame in bursts, both streams started in the same cycle, frame 2 of each stream on the other configuration bank with other weights and line periods, every cycle's dispatch, pops, drops and ``out_epoch`` predicted from the one reading of the dispatch specification, the claim table compared in every cycle
   ``tb_sri_gate`` | Engine 0 holding six of eight stores, two lanes requesting in 4 cycles of 5 for 600 cycles. Every store request is compared when due and every response ``SRI_LAT`` (11) cycles after its request

The sub-units, the evaluators and ``bs_match`` are compared with the RTL instead. On the RTL
(``make gate-rtl``) the testbench drives repeatable random traffic with the directed
phases of its unit and writes one line per cycle to ``build/gate-rtl/<run>.vec``: every
output, a mask of the bits that must match and the inputs it applies next. On the netlist
it applies the same inputs and compares the outputs under the mask, printing each
mismatch with its cycle. Control outputs are compared in every cycle and data outputs
with their valid. Units without reset or valid (``bs_ori_weight``, ``bs_det_filter``)
and the solve halves are compared in full once their pipeline has filled. Every
testbench asserts reset once more in mid-traffic. ``make gate`` writes the vectors again
when the file is older than the testbench or an RTL file of its list. These testbenches
find a netlist that differs from the RTL, and not an error that both share.

Results
~~~~~~~

One row per run gives its latest result, on the current RTL of its module unless the row says otherwise. The time is the
wall-clock time of ``make gate`` on the shared machine, including the RTL run that
writes the vectors where they were out of date.

.. csv-table::
   :header: "Run", "Netlist", "Commit", "Cycles", "Time", "Result"
   :widths: 16 22 9 7 7 39
   :delim: |

   ``bs_wr`` | Finished layout | ``fc6dff8`` | not printed | 5 s | Pass, with ``tap.room`` held high
   ``bs_adm`` | Finished layout | ``bb0e158`` | 1,149 | 140 s | Pass with the testbench of ``d792355``: 156 candidates, 115 admitted, 12 to a full queue
   ``bs_iig`` | Finished layout | ``f14b57a`` | 13,708 | 38 s | Pass
   ``bs_sched`` | Synthesis of the layout run, 40,693 cells | ``a7c25d0`` | 7,858 | 88 s | Pass with the testbench of ``d792355``: 12 drops in the pool traffic, every output predicted in 6,263 cycles
   ``bs_sched_e3`` | Synthesis, three engines | ``02a3c75`` | 3,981 | 18 s | Pass: 224 dispatches and 16 drops, 19 ties of virtual time, every cycle predicted by the one reading of the dispatch specification, the same on the RTL
   ``bs_det_sched`` | Finished layout | ``02b41bd`` | 8,000 | 108 s | Pass
   ``bs_det_read`` | Finished layout | ``02a3c75`` | 4,000 | 44 s | Pass, with a reset in mid-traffic at cycle 2,000
   ``bs_det_filter9`` | Finished layout | ``915ae9f`` | 3,000 | 23 s | Pass
   ``bs_det_filter15`` | Finished layout | ``a7c25d0`` | 3,000 | 471 s | Pass
   ``bs_det_filter21`` | Finished layout | ``a7c25d0`` | 3,000 | 82 s | Pass
   ``bs_det_filter27`` | Finished layout | ``a7c25d0`` | 3,000 | 527 s | Pass
   ``bs_det_filter51`` | Finished layout | ``02a3c75`` | 3,000 | 58 s | Pass
   ``bs_det_filter39`` | Finished layout | ``02a3c75`` | 3,000 | 51 s | Pass
   ``bs_msr_scale3`` | Finished layout | ``1212c39`` | 9,000 | 46 s | Pass
   ``bs_msr_scale4`` | Finished layout | ``1212c39`` | 9,000 | 48 s | Pass
   ``bs_msr_scale5`` | Finished layout | ``915ae9f`` | 9,000 | 35 s | Pass
   ``bs_msr_scale2`` | Finished layout | ``f14b57a`` | 9,000 | 72 s | Pass
   ``bs_nms_fifo`` | Finished layout | ``bb0e158`` | 6,000 | 155 s | Pass
   ``bs_nms_rows`` | Finished layout | ``3a5702f`` | 9,000 | 60 s | Pass
   ``bs_nms_solve_cof`` | Finished layout | ``bb0e158`` | 3,000 | 291 s | Pass, with the cut after stage 8, and not run on the current RTL (Known issues)
   ``bs_nms_solve_quot`` | Finished layout | ``f7434d8`` | 3,000 | 82 s | Pass, with the cut after stage 9
   ``bs_sched_eval0``, ``bs_sched_eval2``, ``bs_sched_eval3`` | Finished layout | ``415b7e2`` | 5,000 | 5 s | Pass
   ``bs_sched_eval1`` | Finished layout | ``bb0e158`` | 5,000 | 29 s | Pass
   ``bs_ori_weight`` | Finished layout | ``bb0e158`` | 2,000 | 25 s | Pass
   ``bs_ori_bin_cordic`` | Finished layout | ``a7c25d0`` | 3,000 | 43 s | Pass
   ``bs_ori_final_cordic`` | Finished layout | ``a7c25d0`` | 3,000 | 75 s | Pass
   ``bs_ori_haar`` | Finished layout | ``02a3c75`` | 3,000 | 44 s | Pass
   ``bs_ori_sector`` | Finished layout | ``8dbe521`` | 3,000 | 35 s | Pass
   ``bs_desc_addr`` | Finished layout | ``bb0e158`` | 4,200 | 4 s | Pass
   ``bs_desc_acc_sum`` | Finished layout | ``8dbe521`` | 4,000 | 40 s | Pass
   ``bs_desc_acc_prod`` | Finished layout | ``8dbe521`` | 4,000 | 90 s | Pass
   ``bs_norm`` | Finished layout | ``8dbe521`` | 3,000 | 59 s | Pass
   ``bs_regs`` | Finished layout | ``02a3c75`` | not printed | 3 s | Pass, with every control output known after reset from X
   ``bs_sri`` | Finished layout | ``88734f7`` | 636 | 30 s | Pass: 501 and 475 responses on the two lanes, 58 of them for a row not live. The synthesis netlist of ``915ae9f`` (43,336 cells) passes too
   ``bs_nms`` | Synthesis of the whole unit, 112,801 cells of which 76 are macros | ``915ae9f`` | not printed | 19 s | Pass: one candidate at x = 6.0, y = 2.0 between the two tokens
   ``bs_match`` | Synthesis of the whole unit, 78,067 cells of which 144 are macros | ``ffebacd`` | 5,800 | 1,055 s | Pass, run by ``BS_WORK=$PWD/build/pnr syn/unit.sh bs_match synth`` and ``make gate GATE_UNITS=bs_match``. The testbench's writer model picks a record only with ``tap.room`` high, and it sends 272 records, of which 15 discarded, for 235 entries, no record not stored and 18 ``match_done`` pulses, with 84 picks held for room
   ``bs_match_dist`` | Finished layout | ``fe57cf5`` | 4,000 | 189 s | Pass with the testbench of ``6d1f4b1``: 3,368 visits, 1,290 candidates, with a reset in mid-traffic at cycle 2,000

A synthesis named in the table was made by ``syn/unit.sh <module> synth`` with the
parameters of its row in Sub-units for layout, or by ``make pnr`` of that run, into a
folder outside the checkout (``BS_WORK``, then ``GATE_PNR_DIR``). A whole unit was
synthesized in the checkout with the layout-build parameters that ``syn/unit.sh`` gives
it (Running the flow). ``syn/unit.sh bs_sri synth`` took 2:33 min and 0.4 GB, and
``syn/unit.sh bs_nms synth`` 7:41 min and 0.6 GB. In Icarus the ``bs_nms`` netlist
needed 1.3 GB. ``syn/unit.sh bs_match synth`` took 3:52 min and 0.5 GB, and its netlist needed
0.9 GB in Icarus. Every netlist that
passed left reset with every control output known. ``make gate-rtl`` has passed for
every line of ``dv/gate/runs.txt``, each last run at ``791221d`` or later on the current
RTL of its module. ``bs_desc_acc`` and the glue run of ``bs_msr``
have no gate-level run, the first because its two halves stand in its place. The
netlist of the whole layout build and its top-level runs are described below.

Top-level netlist
~~~~~~~~~~~~~~~~~

The whole layout build is synthesized in one run, with the configuration and file lists
of ``make pnr``::

   BS_NAME=bs_top_gate BS_PARAMS="NUM_STREAMS 2 NUM_ENGINES 1 MAX_WIDTH 320 DET_LANES 1 MATCH_PTS 256" \
     NUM_CORES=2 syn/unit.sh bs_top synth

``make gate-top`` (``dv/gate/gate_top.sh``) takes its netlist from
``$(GATE_PNR_DIR)/bs_top_gate/results/asap7/bs_top_gate/base/1_2_yosys.v`` and runs two
steps, each under a memory cap of ``GATE_TOP_MEM_KB`` (8 GB unless set). A step that
cannot finish under the cap fails.

The first step builds the top-level testbench in Verilator with
``dv/top/tb_netlist.f`` and runs two tests, each with ``+tlm`` (``GATE_TOP_TESTS`` gives
their plusargs, one test a line). ``top_streams`` with seed 8 is the test that
``top_streams_layout`` runs on the RTL. Both streams carry two generated frames (128 and
64 pixels wide, 64 rows, weights 1 and 2) through detection, admission, the stores, the
engine and the writer into their rings, with AW and W ready 80 % of the time and write
responses 1 to 64 cycles late. Every record is compared byte for byte with the
transaction-level model, and the statistics of each stream with the model's counts. On
the RTL this test writes 20 and 7 records. ``top_match_streams`` with seed 65 is the test
that ``top_match_streams_layout`` runs on the RTL. It turns matching on for both streams,
with buckets of 32 and 64 pixels, radii of 16 and 24 and the sign rule, and sends three
frames of a moving scene on each. Every match entry is compared bit for bit with the
matcher model. On the RTL it writes 30 and 18 records and as many entries, of which 16
and 10 found a match.

Verilator cannot read the UDP tables of the platform's sequential cell models, and it
holds about 17 KB for every instance of the other cell models, which would be 14 GB for
this netlist. The step therefore first rewrites the netlist with
``dv/gate/netlist_assigns.py``. Each combinational cell becomes one continuous
assignment of its function, which the script reads from the gate primitives of the
platform's combinational models. Each flop becomes an always block as in ``dff.v`` and
``syn/models/asap7_dff_verilator.v`` (``DFFHQx4``, the netlist's only flop, which
``dff.v`` lacks), and the tap, filler and decap cells of ``empty.v`` are dropped. Macros
stay instances of the models in ``syn/models``. A cell that none of these models
describes stops the step. ``GATE_TOP_CELLS=models`` builds the cell instances with the
models themselves instead.

``make gate-cells`` (``dv/gate/gate_cells.py``) checks the rewriting cell by cell. It
writes a netlist with one instance of every cell in the models that the rewriting is
given, rewrites it, and simulates both forms side by side in Icarus, where the original
form takes the platform's own models (the sequential cells with their UDP tables). The
combinational cells see every combination of their inputs. The flops (``DFFHQNx1`` to
``DFFHQNx3`` and ``DFFHQx4``) see a random sequence of 1,000 steps, each a new D value, a
rising or a falling clock edge, and Q is compared after every step from the first rising
edge on. Any difference, an X on either side, or a cell that the rewriting does not take
fails the check, with one line per failing cell output. The 29 other sequential cells of
the platform (latches, clock gates, scan flops, negative-edge flops and the flop with set
and reset) go into a second netlist, and the rewriting must refuse every one of them.
Inputs are only 0 and 1, because the rewritten netlist runs in Verilator, which has no X.

.. csv-table::
   :header: "Commit", "Checked", "Time", "Result"
   :widths: 12 58 10 20
   :delim: |

   ``c0c1071`` | 169 combinational cells with 171 outputs over 7,876 input combinations, 4 flops over 166 rising edges, 8 tap, filler and decap cells, 29 other sequential cells | 1 s, peak 33 MB | Pass, all 29 refused

The netlist has no interfaces and no unit instances under their RTL names, so
``BS_TB_NETLIST`` leaves out of the build every check that reads ``bs_top`` inside:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Left out
     - What it checks on the RTL
   * - Bound checkers of ``rtl/bs_sva.f``
     - Every unit's handshake, FIFO and invariant assertions, among them the three
       properties (no read from a retired row, every admitted point emitted once or
       dropped, exclusive claims)
   * - ``bs_tb_cand_probe``, ``bs_tb_queue_probe``
     - Admission replayed candidate by candidate: each decision, the admit pulses, and
       the statistics against the replay. The netlist build compares the candidate
       count with the model and, when no queue was full, the admitted count
   * - ``bs_tb_disp_probe``, ``bs_tb_credit_probe``
     - The frame ledger: no ``STAT_FRAMES`` count ahead of the frames whose points are
       all resolved
   * - ``bs_tb_store_probe.sv``, ``bs_tb_hold_probe.sv``
     - Store tokens, frame tables and aborts, and the suppression hold. Only the cut
       and hold tests read them, and ``top_streams`` is neither
   * - Coverage
     - The layout build is compiled without coverage on the RTL too

The second step simulates the netlist in Icarus with the cell models that ``make gate``
uses (``*RVT*.v``, ``empty.v`` and ``syn/models``) and ``dv/gate/tb_top_gate.sv``. Every
flop starts at X, ``rst_n`` is low from time 0 for 10 cycles with every input idle, and
from the third reset cycle on ``pready``, ``s_axis_tready``, ``m_axi_awvalid``,
``m_axi_wvalid``, ``m_axi_bready`` and ``irq`` must be 0. In each of the 20 cycles after
reset these control outputs must be known: ``pready``, ``pslverr``, ``s_axis_tready``,
every signal of the AW channel (``m_axi_awvalid``, ``awid``, ``awaddr``, ``awlen``,
``awsize``, ``awburst``, ``awlock``, ``awcache``, ``awprot`` and ``awqos``),
``m_axi_wvalid``, ``m_axi_wstrb``, ``m_axi_wlast``, ``m_axi_bready`` and ``irq``. APB
reads of ``ID``, ``VERSION``, ``PARAM0``, ``PARAM1``, ``PARAM2`` and ``STATUS`` follow,
which must give ``0x42535246``, ``0x00010001``, ``0x00400712``, ``0x03200140``,
``0x00000100`` and ``IDLE`` without ``pslverr``.

``make gate-top`` takes every unit from this one synthesis of the whole layout build. It
uses no finished layout, so the state of the layout runs does not change its netlist. The
first four rows below are the netlist with the matcher (release 1.1), the others the
netlist of release 1.0, whose Verilator and Icarus steps passed with ``top_streams`` and
the four register reads of that release.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - Figures
   * - Synthesis at ``ffebacd``
     - 900,081 cells, of them 756 macros, and 331,780 um\ :sup:`2`. Yosys took 1 hour 50
       minutes on one core beside layout runs and simulation jobs, with a peak of about
       2.9 GB, and ``synth_check.txt`` reports no problem.
   * - Verilator at ``ffebacd``, rewritten, 12 GB
     - Passes. With ``GATE_TOP_MEM_KB=12000000`` the rewriting took 21 s, verilation
       10 minutes 34 s with a peak of 7.62 GB and the C++ compile 15 minutes 6 s (1,699
       processor s) with a peak of 3.90 GB. ``top_streams`` seed 8 ran in 186 s: both
       streams wrote their records (20 and 7, in 27 bursts), each equal to the
       transaction-level model. ``top_match_streams`` seed 65 ran in 276 s: 30 and 18
       records in 97 bursts and 30 and 18 entries (16 and 10 with a match, 10 and 6
       without a previous frame), every record and entry equal to the models.
   * - Icarus at ``ffebacd``, 12 GB
     - Passes. ``iverilog`` took 3 minutes 46 s with a peak of 9.86 GB and ``vvp`` 87 s
       with a peak of 3.44 GB. Every control output is known in the 20 cycles after
       reset from X, and ``ID``, ``VERSION``, ``PARAM0``, ``PARAM1``, ``PARAM2`` and
       ``STATUS`` read as expected.
   * - ``top_match_streams_layout`` at ``525495e``
     - Passes on the RTL (``make test``), in 8.5 s.
   * - Synthesis at ``8dbe521``
     - 806,031 cells, of them 612 macros (598 ``fakeregfile_128x64``, 12
       ``fakeregfile_32x46``, 2 ``fakeregfile_64x64``), and 279,346 um\ :sup:`2`, of
       which 15 % in flops. Yosys took 56 minutes 42 s with a peak of 2.74 GB beside
       four layout runs, and ``synth_check.txt`` reports no problem. The RTL is that of
       ``0f82eaa``, whose synthesis gave the same cell count and area in 38 minutes.
   * - Verilator, whole netlist, rewritten
     - Passes at ``8dbe521``. The rewriting took 13 s, verilation 9 minutes 38 s with a
       peak of 6.79 GB, the C++ compile with two jobs 9 minutes 12 s (975 processor s)
       with a peak of 3.42 GB, and the run 62 s. Both streams write their records (20
       and 7, in 27 bursts), every record matches the transaction-level model byte for
       byte, and the statistics of both streams match the model's counts, as on the RTL.
   * - Icarus, whole netlist, 12 GB
     - Passes at ``8dbe521``, as it did at ``0f82eaa``. ``iverilog`` took 3 minutes 4 s
       with a peak of 8.78 GB, and ``vvp`` 54 s with a peak of 3.08 GB. The valids and
       readies are 0 in reset, every control output listed above is known in each of
       the 20 cycles after reset, and the four registers read as expected.
   * - Icarus, whole netlist, 8 GB
     - ``iverilog`` stops with ``bad_alloc`` after 2 minutes 34 s at 7.99 GB (netlist of
       ``02a3c75``). It takes about 10 KB an instance (337 MB for the ``bs_norm``
       netlist alone), so ``make gate-top`` needs ``GATE_TOP_MEM_KB=12000000``.
   * - Verilator, whole netlist, cell models
     - Not run to the end. With ``GATE_TOP_CELLS=models`` Verilator holds about 17 KB
       for every cell instance (Verilator on netlists, below), about 14 GB for
       this netlist. A build at ``8dbe521`` held 7.46 GB after 8 minutes of verilation
       and was stopped there, and the rewritten build was run instead.
   * - RTL with ``BS_TB_NETLIST`` at ``8dbe521``
     - ``top_streams`` seed 8 passes on the RTL with the layout parameters as the
       defaults of a copy of ``bs_top``, built from ``dv/top/tb_netlist.f`` without the
       probes and checkers: 20 and 7 records, all matched, in about 68,000 cycles.
       The same RTL passes ``tb_top_gate`` in Verilator, in 38 cycles.

The first Icarus run, on the netlist of ``02a3c75``, failed: ``m_axi_awid``,
``m_axi_awaddr``, ``m_axi_awlen`` and ``m_axi_wlast`` came straight from the heads of the
writer's AW and W FIFOs, whose storage has no reset, and stayed X until the first burst
while their valids were 0. AXI4 allows that, but the check counts them as control
outputs. Since ``0f82eaa`` the writer holds them at 0 while nothing waits (Balasore-SURF
interface, Record output), and the netlist of that commit passes.

At ``525495e`` the netlist build of the testbench had no matcher model, so a test with
matching on failed in it, and it left the testbench's ``MATCH_PTS`` at 2,560. Both are
now in ``dv/top/tb_netlist.f``.

The top-level test therefore runs on the rewritten netlist, whose cells are the
platform's own gate functions, and the reset check runs in Icarus on the platform's cell
models themselves. The rewriting has not been checked beyond ``make gate-cells`` and
the unit netlists of the next section, which pass in both forms.

Verilator on netlists
~~~~~~~~~~~~~~~~~~~~~

``make gate-verilator`` runs the unit testbenches of ``make gate`` in Verilator, with the
options of ``make gate-top`` and the netlist rewritten as there (``GATE_CELLS=models``
keeps the cell instances, and ``GATE_VERILATOR_ARGS`` adds options). It prints the time
and peak memory of verilation, C++ compile (two jobs, the peak of the larger) and run.
We used it on two netlists synthesized from the RTL of ``8dbe521`` with ``syn/unit.sh``,
to find what sets Verilator's memory on an ASAP7 netlist, and on the netlist of
``bs_nms_fifo`` for its 28 macros. All three pass in both forms, as they do in Icarus.
The memory per 1,000 cells of ``bs_nms_fifo`` is higher because it counts the macros
too.

.. csv-table::
   :header: "Netlist", "Cells", "Form", "Verilate", "Peak", "MB per 1,000 cells", "C++ compile", "Compile peak"
   :widths: 18 9 12 10 9 12 14 11
   :delim: |

   ``bs_desc_acc_sum`` | 23,249 | cell models | 18 s | 464 MB | 17.7 | 51 processor s | 417 MB
   ``bs_desc_acc_sum`` | 23,249 | rewritten | 8 s | 186 MB | 6.8 | 47 processor s | 448 MB
   ``bs_norm`` | 33,076 | cell models | 26 s | 620 MB | 17.2 | 54 processor s | 383 MB
   ``bs_norm`` | 33,076 | rewritten | 12 s | 259 MB | 7.0 | 43 processor s | 386 MB
   ``bs_nms_fifo`` | 5,666 | cell models | 4 s | 158 MB | 18.7 | 20 processor s | 328 MB
   ``bs_nms_fifo`` | 5,666 | rewritten | 2 s | 77 MB | 8.8 | 20 processor s | 330 MB

The memory per 1,000 cells leaves out what Verilator takes for the testbench with an
empty netlist (52 MB with the cell models, 27 MB without). The ``--stats`` report of
Verilator shows where the rest goes. With the cell models, reading the netlist takes about 5.5 KB
per cell, and inlining the cell modules, linking the inlined names and building the
scopes add another 12 KB, so the peak is reached before any optimization starts. The
rewritten netlist has no instances to inline, and most of its memory is taken by reading
it. At 806,031 cells the cell models come to about 14 GB and the rewritten netlist to
about 5.6 GB, with the testbench and the 612 macros on top. The remaining figures were
measured by hand with the commands of ``make gate-verilator``. Verilation time grows
about linearly for the rewritten netlist and faster for the cell models. Three copies of the
``bs_desc_acc_sum`` netlist in one wrapper (69,747 cells) took 87 s and 1.31 GB with the
cell models against 20 s and 464 MB for one, and 39 s and 522 MB rewritten against 13 s
and 186 MB.

No option of Verilator lowers the peak of verilation. On the ``bs_desc_acc_sum`` netlist
with the cell models it stayed at 463 to 464 MB with ``-fno-dfg``, ``-fno-gate``,
``--x-assign fast --x-initial fast``, ``--verilate-jobs 1`` or without ``--assert``, and
rose to 585 MB with ``-fno-inline`` and to 797 MB with ``-O0``. Cell models with one
assignment each instead of the gate primitives lowered it to 370 MB, less than half of
what the rewriting saves. The table gives one change at a time on the rewritten
``bs_norm`` netlist, against the options of ``make gate-top`` without its C++ split. The run is 300,000 cycles of a copy of its testbench made longer by
hand, so that the run time can be compared. Every run printed exactly the same
comparison results.

.. csv-table::
   :header: "Change", "Verilate", "Peak", "C++ compile", "Compile peak", "Run (processor)"
   :widths: 34 10 10 16 12 10
   :delim: |

   None | 12 s | 259 MB | 66 processor s | 431 MB | 6.6 s
   Cell models instead of the rewriting | 37 s | 619 MB | 84 processor s | 435 MB | 7.7 s
   ``-fno-dfg`` | 10 s | 244 MB | 73 processor s | 527 MB | 7.7 s
   ``-fno-gate`` | 13 s | 259 MB | 66 processor s | 412 MB | 6.7 s
   ``-O0`` | 10 s | 297 MB | 132 processor s | 573 MB | 12.0 s
   ``--x-assign fast --x-initial fast`` | 11 s | 259 MB | 72 processor s | 431 MB | 7.4 s
   ``--output-split 5000 --output-split-cfuncs 5000`` | 13 s | 259 MB | 48 processor s | 386 MB | 6.9 s
   Without ``--assert`` | 13 s | 259 MB | 71 processor s | 432 MB | 7.7 s
   ``--verilate-jobs 1 --build-jobs 1`` | 14 s | 258 MB | 63 processor s | 432 MB | 6.7 s
   ``OPT_FAST=-O0`` | 13 s | 259 MB | 29 processor s | 390 MB | 20.6 s
   ``OPT_FAST=-O2`` | 12 s | 259 MB | 118 processor s | 439 MB | 5.8 s

``make gate-top`` therefore rewrites the netlist and splits the C++ at 5,000 statements,
which lowered the compile time by a quarter here and by 30 % on the three copies of
``bs_desc_acc_sum``. All times vary with the load of the machine, which other builds
shared. The verilation of ``bs_norm`` with the cell models took 26 s in the first table
and 37 s in the second.
``--no-timing`` was not tried, because the testbenches wait on delays.

The peak of each compile job does not shrink with the split where one statement is
large. In the three copies of ``bs_desc_acc_sum`` the testbench's comparison of the
128-bit ``read_sums`` becomes one statement of 5 MB of C++, with the whole readout
multiplexer of the three netlists in it, and its compile job took 1.07 GB (1.04 GB
with the split). ``-fno-dfg`` keeps that statement small (805 MB), but there it made
the run four times slower. How large the largest statement of the whole ``bs_top``
netlist is was not measured, and its compile did not need more than the estimate.

The compile peak grows with the netlist all the same, because every job reads the
model's header, which declares every signal that is left. Three copies of the rewritten
``bs_norm`` netlist in one wrapper (99,228 cells, with the split) took 39 s and 732 MB to
verilate (7.1 MB per 1,000 cells), 96 processor s to compile and 549 MB per compile job,
with a header of 3.8 MB, against 12 s, 259 MB, 43 s and 386 MB for one copy. Growing at
that rate, the whole netlist would take about 6 GB and 5 minutes to verilate, about
13 processor minutes to compile and 2.3 GB per compile job. Measured on the whole
netlist (Top-level netlist), it took 6.79 GB and 9 minutes 38 s to verilate and 975
processor s to compile, with a peak of 3.42 GB for the two jobs together. The rewriting also passes the testbench on a finished layout of
``bs_desc_acc_sum`` (``6_final.v`` with its clock tree and buffers, 179 MB to verilate).
