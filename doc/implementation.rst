Implementation
==============

The design is laid out with the stock OpenROAD flow scripts (ORFS 26Q2) on the ASAP7
PDK, with Yosys 0.69 and its slang frontend for synthesis. One configuration
(``syn/config.mk``) and one set of constraints (``syn/bs.sdc``) serve every run, whether
the top is ``bs_top`` or a single unit. Arrays over 4,096 bits are built from the PDK's
fakeram macros by the RAM wrappers when ``BS_ASAP7_MACROS`` is defined, which the
configuration does. Everything below was measured at the slow corner (WC) unless a
table says otherwise.

Constraints
-----------

There is one clock, ``clk``, at 2,353 ps (425 MHz) with 50 ps of setup uncertainty and
20 ps of hold uncertainty, because a hold check launches and captures on the same edge
and cycle jitter drops out. Every
data port has a maximum delay of 30% of the period (706 ps) and a minimum delay of
20 ps. Ports are timed against a virtual clock, ``clk_io``, whose source latency of
200 ps stands for the insertion delay of the SoC tree that clocks the flops on the far
side of each port. Without it, an input that goes straight into a flop or a macro would
need a hold fix as long as our own tree, because the port would be launched from the
ideal edge while the capturing flop sees the propagated clock. The same 200 ps is used
as the ideal latency of ``clk`` until clock tree synthesis, so that the port budgets
are the same before and after. The record writer's tree measured 130 to 270 ps.

The reset input has a 235 ps input delay and a ``set_max_delay`` of one period,
because it reaches the flops unbuffered until placement repairs it. This is the only
timing exception.

Constant tables are inferred by Yosys as read-only memories and counted with the RAM
arrays by the ORFS memory check. The largest table (the normalization table in
``bs_norm``, 512 x 16) is 8,192 bits, so ``SYNTH_MEMORY_MAX_BITS`` is 8,192. The
4,096-bit rule for arrays with a write port is checked instead by
``syn/synth_report.sh`` and ``syn/pnr_check.py``, which read the memory list that
synthesis writes.

Running the flow
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command
     - What it does
   * - ``make pnr``
     - Full flow on ``PNR_TOP`` (default ``bs_top``) with ``PNR_PARAMS`` (default the
       layout build), results in ``build/pnr/<PNR_NAME>``, then ``syn/pnr_check.py``
   * - ``make synth``
     - ``syn/synth_units.sh``: every distinct unit of the full-size build synthesized on
       its own and taken to floorplan, results in ``build/synth/<module>``, then the
       totals by instance count (``SYNTH_UNITS`` picks units, ``SYNTH_MEM_KB`` caps
       the memory of each run, 10 GB by default)
   * - ``make gate``
     - Directed Icarus testbenches in ``dv/gate`` on the netlists of ``GATE_UNITS``, each
       from its layout run if there is one, else from ``make synth``, with the ASAP7 cell
       models and ``syn/models``
   * - ``make gate-rtl``
     - The same testbenches on the RTL of ``GATE_RTL_UNITS`` at the layout-build sizes,
       in Verilator with the bound checkers
   * - ``syn/unit.sh <module> [target]``
     - ORFS up to ``target`` (default ``floorplan``) on one unit with the layout-build
       parameters that unit declares (the full-size ones with ``BS_SIZE=full``),
       results in ``build/pnr/<module>``
   * - ``syn/synth_report.sh <work> <name> [top]``
     - Standard cells and macros per unit instance, worst setup slack and the path
       behind it, and any RAM array over 4,096 bits left in flops
   * - ``syn/pnr_check.py <work> <name>``
     - Sign-off checks on a finished run (see below)

The layout build (2 streams, 1 engine, 320-pixel rows, 1 detector lane) is well over
40,000 cells, so ``make pnr`` is run unit by unit from the same configuration and
constraints. Each unit gets the layout-build values of the parameters it declares:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - ``PNR_TOP``
     - ``PNR_PARAMS``
   * - ``bs_regs``
     - ``NUM_STREAMS 2 NUM_ENGINES 1 MAX_WIDTH 320 DET_LANES 1 QUEUE_DEPTH 64``
   * - ``bs_det``, ``bs_nms``
     - ``NUM_STREAMS 2 MAX_WIDTH 320 DET_LANES 1``
   * - ``bs_iig``, ``bs_msr``
     - ``MAX_WIDTH 320``
   * - ``bs_adm``
     - ``MAX_WIDTH 320 QUEUE_DEPTH 64``
   * - ``bs_sched``, ``bs_sri``, ``bs_wr``
     - ``NUM_STREAMS 2 NUM_ENGINES 1``
   * - ``bs_engine``
     - none

For example, the record writer is laid out with::

   make pnr PNR_TOP=bs_wr PNR_PARAMS="NUM_STREAMS 2 NUM_ENGINES 1" PNR_NAME=bs_wr JOBS=2

The units over about 50,000 cells (``bs_msr``, ``bs_det``, ``bs_nms`` and
``bs_engine``), and ``bs_sched``, which reaches that size after global routing, are laid
out as the sub-units listed under Sub-units for layout.

A unit's interface ports are elaborated by slang (``--allow-toplevel-iface-ports``)
with the interface's default parameters, because a top-level interface port cannot be
given parameters. This changes a few widths from the ones ``bs_top`` uses: the Haar
store read port is 28 bits wide instead of 32 (``bs_msr``, ``bs_sri``), the descriptor
lane is 36 bits instead of 32 (``bs_sri``, ``bs_engine``), and the detector response
interface has 2 lanes instead of 1 (``bs_det``, ``bs_nms``). The cell counts of those
units are therefore off by the logic behind those few bits.

Sign-off checks
---------------

``syn/pnr_check.py`` reads the metrics that ORFS writes in
``logs/asap7/<name>/base/*.json`` and fails unless all of these hold:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Check
     - Source
   * - Setup worst slack >= 0
     - ``finish__timing__setup__ws``, the worst over every corner loaded
   * - Hold worst slack >= 0
     - ``finish__timing__hold__ws``, likewise
   * - Both WC and BC loaded in the final timing
     - ``read_liberty -corner`` lines of ``6_report.log``
   * - No router DRC violation
     - ``detailedroute__route__drc_errors``
   * - Every net routed
     - ``5_2_route.log``: ORFS stops the route step on an unrouted net
   * - No RAM array over 4,096 bits in flops
     - ``results/.../mem.json``

Results per unit
----------------

Each unit was synthesized on its own and timed after floorplan with
``syn/unit.sh <module>`` followed by ``syn/synth_report.sh build/pnr/<module> <module>
<module>``. Standard cells are counted after synthesis, before tie cells, tap cells
and buffers are added. The slack is the worst setup slack at WC after the floorplan
step has resized cells. Nets are not yet buffered at that point, so a path through a
net with a large fanout is far slower than it will be after placement, and the table
gives the largest fanout on the worst path.

.. list-table::
   :header-rows: 1
   :widths: 12 11 8 10 45 14

   * - Unit
     - Std cells
     - Macros
     - WNS (ps)
     - Worst path
     - Cells, fanout
   * - ``bs_regs``
     - 24,336
     - 0
     - 672.8
     - ``out_epoch[2]`` (port) to ``arm_pending[1]`` (port)
     - 6, 10
   * - ``bs_iig``
     - 11,785
     - 79
     - 779.2
     - ``s_axis_tuser`` (port) to ``epoch_switch`` (port)
     - 4, 10
   * - ``bs_msr``
     - 78,856
     - 177
     - 513.4
     - ``u_haar/h_flush_slot`` to a Haar bank macro
     - 14, 32
   * - ``bs_adm``
     - 18,785
     - 5
     - 562.0
     - ``cand.cand[53]`` (port) to ``s1_prod_hi[31]``
     - 24, 10
   * - ``bs_det``
     - 112,449
     - 0
     - 600.5
     - ``lb[0].line_seq[1]`` (port) to ``u_sched/s1_n[0]``
     - 24, 9
   * - ``bs_nms``
     - 117,035
     - 100
     - -1,681.0
     - ``u_solve/dn[8]`` to ``u_solve/rcp0[0]``, the reciprocal seed, since replaced by a table (see below); measured again under Sub-units for layout
     - 86, 10
   * - ``bs_sched``
     - 40,008
     - 0
     - 481.8
     - ``cfg[344]`` (port) to ``u_eval/a1_nrows[9]``
     - none
   * - ``bs_sri``
     - 43,270
     - 0
     - 582.1
     - ``u_desc_lane/data_fu[1]`` to ``g_comp[0].prod_top_left[26]``
     - 35, 10
   * - ``bs_engine``
     - 181,442
     - 0
     - 765.7
     - ``ori_lane.rsp_data[3]`` (port) to ``u_haar/row_x[40]``
     - 20, 9
   * - ``bs_wr``
     - 15,991
     - 2
     - 201.5
     - ``out_epoch[2]`` (port) to ``s1_tag[4]``
     - 36, 10

``bs_engine`` holds ``bs_ori`` (83,159 cells), ``bs_desc`` (65,379) and ``bs_norm``
(32,902), and it needs ``SYNTH_MEMORY_MAX_BITS`` of 8,192 for the normalization table.
Its synthesis took 36 minutes on a loaded machine, with a peak of 665 MB, because ABC
runs once per instance of its twelve multipliers. Counts for the blocks inside a unit
(the ``bs_det`` filters, the ``bs_msr`` scales, the ``bs_sched`` evaluators) are
printed by ``syn/synth_report.sh``. Per stream, ``bs_iig``, ``bs_msr`` and ``bs_adm``
appear twice in the layout build, so the units above add up to about 750,000 standard
cells and 620 macros for the layout build.

Each unit was measured after its own last change of area or timing, not all at one
commit. Later changes that touch these units only slightly are not in the figures:
``bs_sched`` was measured before its per-stream credit bank and frame-end count,
``bs_iig`` and ``bs_adm`` before the epoch-only start token of a disabled frame, and
``bs_regs`` at the start of this work, its RTL unchanged since.

Sub-units for layout
--------------------

A layout run of about 30,000 cells routes in an hour here, and one of 60,000 cells
takes 18 GB of the machine's 24 GB. The units over about 50,000 cells (``bs_msr``,
``bs_det``, ``bs_nms`` and ``bs_engine``) are therefore laid out as sub-units. A
sub-unit is a module of the RTL as it stands, given the parameter values that it has
in the layout build, for example one ``bs_msr_scale`` with ``S0`` of 2 and
``MAX_WIDTH`` of 320. We took the largest modules inside each unit that stay under
50,000 cells, and went one level further down where a module was over, as in
``bs_ori`` and ``bs_desc``. Two modules were still over with nothing inside to split
along, the sub-pixel solve (``bs_nms_solve``, 76,393 cells) and the descriptor's
response datapath (``bs_desc_acc``, 56,160 cells). Each of them was split in the RTL
into two modules along its pipeline, and is now a wrapper that only connects the two.
The solve is split after its cofactors (stage 8), and each half carries the entry's
position and the fields that ``bs_nms`` reads through its own stages. The datapath is
split between its products and its sums.

``syn/unit.sh`` takes a sub-module's parameters from ``BS_PARAMS`` and names the run
after ``BS_NAME``, so that one module can be run with several sets of values. Every
sub-unit in the table below was synthesized on its own and taken through the first
floorplan step with the RTL of commit ``9a88fe9``, the halves of ``bs_desc_acc`` with
that of commit ``d7e8fc7`` and the halves of the solve with that of commit ``9fd2dfe``,
by the two commands below with the run name, module and parameters of its row. Each run
took 1 to 5 minutes with two cores, and each run of a half 6 to 16 minutes on the
loaded machine (the halves of the solve with one core each, ``NUM_CORES=1``).

::

   BS_NAME=<run> BS_PARAMS="<params>" syn/unit.sh <module> \
       $PWD/build/pnr/<run>/results/asap7/<run>/base/2_1_floorplan.odb
   syn/synth_report.sh build/pnr/<run> <run> <module>

The layout of a sub-unit uses the same three values as ``PNR_NAME``, ``PNR_TOP`` and
``PNR_PARAMS``, for example::

   make pnr PNR_TOP=bs_msr_scale PNR_PARAMS="S0 2 MAX_WIDTH 320" PNR_NAME=bs_msr_scale2 PNR_JOBS=2

A module without parameters must be given an empty ``PNR_PARAMS=``, because the default
is the parameter list of ``bs_top`` in the layout build, which the module does not
declare.

.. list-table::
   :header-rows: 1
   :widths: 10 20 30 18 10 6 9

   * - Unit
     - Run and module
     - Parameters
     - Module in the unit
     - Std cells
     - Macros
     - WNS (ps)
   * - ``bs_msr``
     - ``bs_msr_scale2``, ``bs_msr_scale``
     - ``S0 2 MAX_WIDTH 320``
     - ``g_scale[0].g_on.u_scale``
     - 21,384
     - 65
     - +674.8
   * -
     - ``bs_msr_scale3``, ``bs_msr_scale``
     - ``S0 3 MAX_WIDTH 320``
     - ``g_scale[1].g_on.u_scale``
     - 20,472
     - 45
     - +506.5
   * -
     - ``bs_msr_scale4``, ``bs_msr_scale``
     - ``S0 4 MAX_WIDTH 320``
     - ``g_scale[2].g_on.u_scale``
     - 18,732
     - 37
     - +607.3
   * -
     - ``bs_msr_scale5``, ``bs_msr_scale``
     - ``S0 5 MAX_WIDTH 320``
     - ``g_scale[3].g_on.u_scale``
     - 18,361
     - 30
     - +575.6
   * - ``bs_nms``
     - ``bs_nms_rows``, ``bs_nms_rows``
     - ``NUM_STREAMS 2 MAX_WIDTH 320 OCTAVE2_EN 1 DET_LANES 1``
     - ``u_rows``
     - 37,917
     - 72
     - +869.8
   * -
     - ``bs_nms_fifo``, ``bs_nms_fifo``
     - ``DEPTH 512 HOLD_FREE 64``
     - ``u_fifo``
     - 5,686
     - 28
     - +1,193.8
   * -
     - ``bs_nms_solve_cof``, ``bs_nms_solve_cof``
     - none
     - ``u_solve.u_cof``
     - 31,506
     - 0
     - +215.5
   * -
     - ``bs_nms_solve_quot``, ``bs_nms_solve_quot``
     - none
     - ``u_solve.u_quot``
     - 39,022
     - 0
     - +158.9
   * - ``bs_engine``
     - ``bs_norm``, ``bs_norm``
     - ``ENGINE_ID 0``
     - ``u_norm``
     - 33,076
     - 0
     - +643.6
   * -
     - ``bs_desc_addr``, ``bs_desc_addr``
     - none
     - ``u_desc.u_addr``
     - 7,165
     - 0
     - +637.9
   * -
     - ``bs_desc_acc_prod``, ``bs_desc_acc_prod``
     - none
     - ``u_desc.u_acc.u_prod``
     - 36,095
     - 0
     - +531.7
   * -
     - ``bs_desc_acc_sum``, ``bs_desc_acc_sum``
     - none
     - ``u_desc.u_acc.u_sum``
     - 23,249
     - 0
     - +540.7
   * -
     - ``bs_ori_haar``, ``bs_ori_haar``
     - none
     - ``g_ori.u_ori.u_haar``
     - 14,908
     - 0
     - +761.2
   * -
     - ``bs_ori_weight``, ``bs_ori_weight``
     - none
     - ``g_ori.u_ori.u_weight``
     - 6,891
     - 0
     - +449.9
   * -
     - ``bs_ori_bin_cordic``, ``bs_ori_cordic``
     - ``IN_W 25 CW 27 COMPANION 0 PAYLOAD_W 2``
     - ``g_ori.u_ori.u_bin_cordic``
     - 10,639
     - 0
     - +836.6
   * -
     - ``bs_ori_sector``, ``bs_ori_sector``
     - none
     - ``g_ori.u_ori.u_sector``
     - 27,746
     - 0
     - +355.0
   * -
     - ``bs_ori_final_cordic``, ``bs_ori_cordic``
     - ``IN_W 27 CW 29 COMPANION 1 PAYLOAD_W 1``
     - ``g_ori.u_ori.u_final_cordic``
     - 16,484
     - 0
     - +796.1
   * - ``bs_det``
     - ``bs_det_sched``, ``bs_det_sched``
     - ``NUM_STREAMS 2 DET_LANES 1``
     - ``u_sched``
     - 8,120
     - 0
     - +667.5
   * -
     - ``bs_det_read``, ``bs_det_read``
     - ``NUM_STREAMS 2 DET_LANES 1``
     - ``u_read``
     - 27,067
     - 0
     - +1,157.1
   * -
     - ``bs_det_filter9``, ``bs_det_filter``
     - ``L 9 LANES 1 EVEN_ONLY 0``
     - ``g_filter[0].u_filter``
     - 10,310
     - 0
     - +939.7
   * -
     - ``bs_det_filter15``, ``bs_det_filter``
     - ``L 15 LANES 1 EVEN_ONLY 0``
     - ``g_filter[1].u_filter``
     - 10,843
     - 0
     - +845.5
   * -
     - ``bs_det_filter21``, ``bs_det_filter``
     - ``L 21 LANES 1 EVEN_ONLY 0``
     - ``g_filter[2].u_filter``
     - 11,797
     - 0
     - +798.4
   * -
     - ``bs_det_filter27``, ``bs_det_filter``
     - ``L 27 LANES 1 EVEN_ONLY 0``
     - ``g_filter[3].u_filter``
     - 13,334
     - 0
     - +798.4
   * -
     - ``bs_det_filter39``, ``bs_det_filter``
     - ``L 39 LANES 1 EVEN_ONLY 1``
     - ``g_filter[4].u_filter``
     - 13,678
     - 0
     - +751.3
   * -
     - ``bs_det_filter51``, ``bs_det_filter``
     - ``L 51 LANES 1 EVEN_ONLY 1``
     - ``g_filter[5].u_filter``
     - 14,264
     - 0
     - +678.2
   * - ``bs_sched``
     - ``bs_sched_eval0``, ``bs_sched_eval``
     - ``SCALE 0 ORIENT_EN 1``
     - ``g_stream[k].g_scale[0].u_eval``
     - 3,578
     - 0
     - +798.8
   * -
     - ``bs_sched_eval1``, ``bs_sched_eval``
     - ``SCALE 1 ORIENT_EN 1``
     - ``g_stream[k].g_scale[1].u_eval``
     - 4,815
     - 0
     - +574.4
   * -
     - ``bs_sched_eval2``, ``bs_sched_eval``
     - ``SCALE 2 ORIENT_EN 1``
     - ``g_stream[k].g_scale[2].u_eval``
     - 3,475
     - 0
     - +764.5
   * -
     - ``bs_sched_eval3``, ``bs_sched_eval``
     - ``SCALE 3 ORIENT_EN 1``
     - ``g_stream[k].g_scale[3].u_eval``
     - 5,033
     - 0
     - +587.7

Standard cells are counted after synthesis and the slack is the worst setup slack at
WC after the floorplan step, as in Results per unit. No sub-unit has a RAM array over
4,096 bits left in flops. The worst path of ``bs_msr_scale3`` and
``bs_msr_scale5`` runs from the Haar producer to a Haar bank macro through the
unbuffered bank address, with a fanout of 32, the problem listed for the full-size
``bs_msr`` under Problems found.

The worst paths of the two halves of ``bs_nms_solve`` start at their input ports, whose
706 ps input delay stands in for the register that feeds them inside ``bs_nms``. In
``bs_nms_solve_cof`` the path runs from the entry to stage 1 (``mag1[26]``, +215.5 ps),
and in ``bs_nms_solve_quot`` from a cofactor through a product of stage 9
(``np[0][63]``, +158.9 ps). Inside ``bs_nms`` both inputs come straight from
registers. In the whole ``bs_nms``, measured before the split, the worst path of the
solve ends in stage 1 (``u_solve/mag1[21]``) with +587.3 ps.

At ``d7e8fc7`` the halves came to 78,836 cells (40,759 and 38,077, with +264.9 and
+241.1 ps), 2,443 more than the whole solve before the split (76,393). The first half
then delayed the whole queue entry through all 24 stages, derivative terms included,
and the second half delayed the scale and position a second time. Since ``9fd2dfe``
the derivative terms stop at stage 1, and each half carries only the position and the
73 bits that ``bs_nms`` reads, through its own stages. The halves now come to 70,528
cells, and ``bs_nms_solve_cof`` has 3,400 flops instead of 11,834. The logic of the two
worst paths did not change, and their slack is 49 and 82 ps lower in these runs.

The halves of ``bs_desc_acc`` add up to 59,344 cells against 56,160 for the whole. The
twelve multipliers are in ``bs_desc_acc_prod`` (31,672 of its 36,095 cells). The worst
path of ``bs_desc_acc_sum`` runs from port to port, from ``read_region`` through the
readout multiplexer to ``read_sums`` (+540.7 ps).

``bs_sched`` is laid out as sub-units too, although it has only 40,693 cells after
synthesis (``syn/unit.sh bs_sched synth`` at ``02b41bd``), because its run of
``a501a23`` had 50,741 cells after global routing and held 14.2 GB in detailed
routing. Its only sub-modules are the head evaluators (``bs_sched_eval``), one per
stream and scale, 32,985 cells together, and the ledger (``bs_sched_ledger``, 2,066
cells). The two evaluators of a scale are one module with the same parameters, so
there is one run per scale (the ``k`` of the table stands for both streams). The
ledger stays in the glue run of ``bs_sched``, which then holds the decision stages,
claims, record slots and virtual times as well, 7,725 cells after synthesis. The rows
above were made at ``02b41bd`` by the two commands above. The worst path of
``bs_sched_eval1`` and ``bs_sched_eval3`` runs from the configuration port through the
row count product of stage 1 (``a1_nrows``). The glue, taken through floorplan the same
way with the die of the ``bs_msr`` glue run (see Glue runs), has +219.2 ps of slack on a
path from one evaluator's ``stale`` to another's ``pop``, from port to port, where both
port budgets of 706 ps apply.

An evaluator has 1,786 port bits, more than the edge of a die at 35 % utilization
holds, so its runs are given a die of 51.84 um square (core from 2.16 um to 49.68 um) on
the command line, as glue runs are.

Eight sub-units are under the 10,000 cells we aimed for (``bs_nms_fifo``,
``bs_desc_addr``, ``bs_ori_weight``, ``bs_det_sched`` and the four evaluator runs). None
of them can share a run with a neighbour, because no module of the RTL holds the two
together below the size limit, so each is a short run of its own.

Two sub-units have interface ports, which are elaborated with the interface's default
parameters as described under Running the flow: the Haar read port of
``bs_msr_scale`` is 28 bits wide instead of 32, and the response port of
``bs_nms_rows`` has 2 lanes instead of 1. The watermark port of ``bs_sched_eval`` is
an interface without parameters, so its widths are those of ``bs_top``, as are the
flat ports of the other sub-units.

The whole units were synthesized again on the same commit, by the same two commands
with the unit as run and module and the parameters of its row in the table of
``PNR_TOP`` values (``ENGINE_ID 0`` for ``bs_ori`` and ``bs_desc``), and ``bs_nms`` by
``syn/unit.sh bs_nms``. The next table gives each of them with the logic that is left
outside its sub-units and is therefore not laid out. That logic is sized as the whole
less its sub-units, both counted in the same run. ``bs_ori`` and ``bs_desc`` stand
for ``bs_engine``, which was not synthesized again as a whole and adds only the OR of
the three busy outputs.

.. list-table::
   :header-rows: 1
   :widths: 11 10 7 9 48 15

   * - Module
     - Std cells
     - Macros
     - WNS (ps)
     - Not laid out
     - Std cells
   * - ``bs_msr``
     - 78,856
     - 177
     - +513.4
     - Input register of the integral stream and the frame size, shared by the four
       scales
     - 199
   * - ``bs_nms``
     - 119,649
     - 100
     - +587.3
     - Frame state, threshold and candidate registers of each stream (``g_out``)
     - 1,156
   * - ``bs_det``
     - 112,419
     - 0
     - +695.2
     - Beat descriptors beside the filters, border marks and the response register
     - 3,261
   * - ``bs_ori``
     - 82,784
     - 0
     - +765.7
     - Held point, sample position products, lattice requests, answer tracking, the
       weight delay line and the rounded output
     - 6,265
   * - ``bs_desc``
     - 66,040
     - 0
     - +507.0
     - Point contexts, response counters, abort and the transfer of the sums to
       ``bs_norm``
     - 2,434

The worst path of ``bs_nms`` runs from ``u_fifo/ptr_pipe[10]`` through 30 cells, so
the reciprocal table has removed the miss of 1,681 ps that ``bs_nms`` had at this size
before.

Layout
------

Units are laid out one at a time with ``make pnr``, each run from a clean worktree of a
named commit, so that every figure below belongs to one commit. For example::

   git worktree add --detach ../pnr-92bcfe4 92bcfe4
   cd ../pnr-92bcfe4
   make pnr PNR_TOP=bs_det_filter PNR_PARAMS="L 9 LANES 1 EVEN_ONLY 0" PNR_NAME=bs_det_filter9 PNR_JOBS=2

``syn/pnr_check.py`` runs at the end of ``make pnr``. Besides the sign-off checks it
prints the core area, the run time (the sum of the flow's steps) and the peak memory of
the largest step, read from the ``Elapsed time`` line that ends each step's log.

Port timing after clock tree synthesis
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Until clock tree synthesis the ports are timed against the virtual clock ``clk_io`` of
``syn/bs.sdc``, whose 200 ps of latency stands in for the SoC tree. A unit's own tree
then turns out much longer and different per corner (``bs_iig``: about 650 ps at WC and
440 ps at BC, of which 300 ps is the wire from the clock port to the middle of the
block), so the fixed figure left every input a hold miss at WC and every output one at
BC. Since the far side of each port sits on the same balanced tree as our own flops,
``syn/post_cts.tcl`` (run by the flow right after clock tree synthesis) times the
ports against the clock at the register whose latency is closest to the mean, with the
same budgets, and runs the repair there. On ``bs_regs`` the hold fixes at that step
went from 4,033 to 152.

Hold repair margin
~~~~~~~~~~~~~~~~~~

Hold is repaired at clock tree synthesis and again after global routing, to a margin of
15 ps over the 20 ps hold uncertainty (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``).
The margin was 30 ps until ``92bcfe4``, and at that value ``bs_det_filter`` (L 9) and
``bs_nms_fifo`` stopped at clock tree synthesis on the resizer's buffer limit (20 % of
the cells). ``syn/post_cts.tcl`` now prints the endpoints under the margin before the
repair, split by the kind of startpoint. On ``bs_det_filter`` (L 9) 82 of the 1,445
endpoints started at a port and 1,363 at a register, and 929 of those had 16 to 18 ps
of slack at BC. These are flops fed directly by another flop, chiefly the column
alignment line of the filter (22 stages of 33 bits at L 9) and its strips. At BC the
clock-to-output delay of such a pair leaves 16 to 18 ps after the uncertainty, so a
30 ps margin gave each of them one or two hold buffers. The input ports were not the
cause, as we had first read it. The six runs that passed at 30 ps lost at most 8.3 ps
of hold slack between the last repair and the end of detailed routing, which the
15 ps margin still covers. At 15 ps ``bs_det_filter`` (L 9) repaired 312 endpoints
with 360 hold buffers and finished with 11.6 ps of hold slack at BC.

Units with macros
~~~~~~~~~~~~~~~~~

The macro clock tree had up to 400 ps of skew against the register tree on ``bs_iig``,
so clock buffers are placed every 60 um (``CTS_BUF_DISTANCE``).

``bs_iig`` has 79 ``fakeregfile_128x64`` macros (two per line buffer bank and three for
the column sums), each 8.36 um x 33.6 um with all of its 210 signal pins on M4 along
one long edge, at a pitch of 96 nm. Placed by the flow's macro placer at 25 % core
utilization and a 6 um halo, its detailed routing ran out of memory. The macros are
now placed by ``syn/macro_columns.tcl`` (``MACRO_PLACEMENT_TCL``) in a die sized to
them (``DIE_AREA`` and ``CORE_AREA`` in ``syn/config.mk``) instead of a utilization.
They go in name order into 14 columns of six. Each pair of columns faces one channel
of standard cells 13.8 um wide, the left column mirrored so that its pins point into
the channel, and neighbouring pairs stand back to back 2.2 um apart, where no cell rows
are left. The pins of a mirrored macro are kept centred on M5 tracks. The I/O pins are
on the top and bottom edges, where the channels end. The core is 55,800 um\ :sup:`2`
against 97,400 um\ :sup:`2` at 25 %, and the run uses two router threads
(``PNR_JOBS=2``).

Glue runs
~~~~~~~~~

Every cell of a unit that is laid out as sub-units must be in some run. The logic
outside the sub-units (the glue, sized under Sub-units for layout) is laid out by a run
of the whole unit with ``PNR_GLUE`` set to the sub-unit modules. ``syn/glue.tcl``
then flattens the rest of the unit, removes each sub-unit instance and turns its pins
into ports of the run, which ``syn/bs.sdc`` times like any other port (30 % of the
period each way). The sub-unit clock pins are dropped, and so is the port of every
sub-unit input that is wired straight to an input of the unit, because it would only
repeat that input and holds no cell. In the glue of ``bs_sched`` this leaves 5,236 of
19,196 port bits. A glue run still has few cells and thousands of ports, so its die is
given on the command line, large enough for the pins, for example for ``bs_msr`` (199
cells, 5,150 port bits before the repeated inputs were dropped)::

   make pnr PNR_TOP=bs_msr PNR_PARAMS="MAX_WIDTH 320" PNR_NAME=bs_msr_glue PNR_GLUE=bs_msr_scale \
       DIE_AREA="0 0 140.4 140.4" CORE_AREA="2.16 2.16 138.24 138.24"

``bs_engine`` has one glue run for itself, ``bs_ori`` and ``bs_desc`` together, with
every leaf sub-unit of the three in ``PNR_GLUE``. The glue run of ``bs_sched`` has ``PNR_GLUE=bs_sched_eval``
and keeps the ledger.

Runs
~~~~

The table has every layout run, with the figures that ``syn/pnr_check.py`` prints at
the end of ``make pnr``. Standard cells are counted after layout, with buffers, tie and
tap cells, and without fill cells. The run time is the sum of the flow's steps and the
peak memory that of the largest step. Every run shared the machine with one other
layout run and several simulation and synthesis jobs, so the run times are long. The
runs of ``02b41bd`` and ``415b7e2`` shared it with two other layout runs and with other
work, and the load average of the eight cores stayed near 20. The runs of ``bb0e158``
were made two at a time on four cores of their own (``taskset -c 4-7``), with test
runs and builds on the other four. The runs of ``a7c25d0`` were made three at a time,
each on two cores of its own (``taskset -c 2,3``, ``4,5`` and ``6,7``), with tests,
proofs and gate-level runs on the remaining two.

The first six rows passed every check at the commits given, before the flow recorded
the core area, run time and peak memory. Their slack per corner was read from the final
database with ``make pnr-corners`` where the flow had not printed it. Their results
were not kept, so they must be run again before their netlists can be used (by
``make gate``, for example). ``bs_det_sched`` has been run again at ``02b41bd``, and
``bs_adm``, ``bs_ori_weight`` and ``bs_desc_addr`` at ``bb0e158``, in the rows after them.

.. list-table::
   :header-rows: 1
   :widths: 10 10 7 7 5 7 10 10 4 6 6 18

   * - Run
     - Module
     - Commit
     - Std cells
     - Macros
     - Core (um\ :sup:`2`)
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - DRC
     - Time
     - Peak
     - Result
   * - ``bs_regs``
     - ``bs_regs``
     - ``2df5429``
     - 26,036
     - 0
     - not recorded
     - +492.5 / +772.5
     - +53.2 / +26.2
     - 0
     - about 2 h
     - not recorded
     - Passes every check
   * - ``bs_wr``
     - ``bs_wr``
     - ``6bbf34f``
     - 18,557
     - 2
     - not recorded
     - +161.4 / +913.0
     - +58.9 / +21.7
     - 0
     - not recorded
     - not recorded
     - Passes every check
   * - ``bs_adm``
     - ``bs_adm``
     - ``2df5429``
     - 24,540
     - 5
     - not recorded
     - +227.3 / +924.9
     - +60.3 / +23.6
     - 0
     - not recorded
     - not recorded
     - Passes every check
   * - ``bs_det_sched``
     - ``bs_det_sched``
     - ``6bbf34f``
     - 9,057
     - 0
     - not recorded
     - +591.7 / +1,142.6
     - +67.1 / +29.0
     - 0
     - not recorded
     - not recorded
     - Passes every check
   * - ``bs_ori_weight``
     - ``bs_ori_weight``
     - ``6bbf34f``
     - 7,267
     - 0
     - not recorded
     - +223.3 / +939.6
     - +78.5 / +30.4
     - 0
     - not recorded
     - not recorded
     - Passes every check
   * - ``bs_desc_addr``
     - ``bs_desc_addr``
     - ``6bbf34f``
     - 7,719
     - 0
     - not recorded
     - +491.1 / +1,089.4
     - +60.5 / +28.1
     - 0
     - not recorded
     - not recorded
     - Passes every check
   * - ``bs_det_filter9``
     - ``bs_det_filter``
     - ``54eaa5e``
     - 11,375
     - 0
     - 4,677
     - +822.0 / +1,234.4
     - +45.4 / +11.6
     - 0
     - 0:53 h
     - 4.0 GB
     - Passes every check, second attempt. The first stopped at clock tree
       synthesis at the 30 ps hold margin.
   * - ``bs_nms_fifo``
     - ``bs_nms_fifo``
     - ``a501a23``
     - 13,064
     - 28
     - 24,541
     - none
     - none
     - none
     - 0:34 h
     - 0.6 GB
     - Stopped at clock tree synthesis, first attempt: 1,186 endpoints under the
       30 ps hold margin of that commit, and the resizer's buffer limit was reached
       after 2,644 hold buffers. RTL before the threshold wait.
   * - ``bs_iig``
     - ``bs_iig``
     - ``92bcfe4``
     - 34,859
     - 79
     - 55,813
     - +444.3 (route guides)
     - +15.2 (route guides)
     - none
     - 1:19 h
     - 7.6 GB
     - Stopped in detailed routing (fifth attempt, the first four before this
       table), see below. Clock tree synthesis and global routing pass.
   * - ``bs_msr_scale2``
     - ``bs_msr_scale``
     - ``94f05a3``
     - 30,945
     - 65
     - 59,892
     - +393.8 (placement)
     - none
     - none
     - 0:18 h
     - 1.0 GB
     - Stopped during the hold repair of clock tree synthesis (3,784 endpoints under
       the margin, worst -205.2 ps), first attempt. It was not a flow error: we stopped
       it because the machine had less than 1.8 GB of memory left beside a CI run.
   * - ``bs_sched``
     - ``bs_sched``
     - ``a501a23``
     - 50,741
     - 0
     - 16,483
     - +79.7 (route guides)
     - +30.0 (route guides)
     - none
     - 3:10 h
     - 14.2 GB
     - Stopped in detailed routing at 80 % of the first pass (5,487 violations), first
       attempt, to keep memory for a CI run. The ``bs_sched`` RTL of ``a501a23`` is
       before the ledger fix of the current main.
   * - ``bs_det_sched``
     - ``bs_det_sched``
     - ``02b41bd``
     - 8,779
     - 0
     - 3,040
     - +591.5 / +1,142.7
     - +42.0 / +14.6
     - 0
     - 2:15 h
     - 2.3 GB
     - Passes every check, with its results kept
   * - ``bs_sched_eval0``
     - ``bs_sched_eval``
     - ``415b7e2``
     - 4,501
     - 0
     - 2,258
     - +682.2 / +792.8
     - +30.6 / +11.2
     - 0
     - 0:20 h
     - 1.7 GB
     - Passes every check
   * - ``bs_sched_eval1``
     - ``bs_sched_eval``
     - ``415b7e2``
     - 5,636
     - 0
     - 2,258
     - +187.0 (route guides)
     - +15.1 (route guides)
     - none
     - 0:26 h
     - 1.9 GB
     - Stopped in detailed routing (third pass, one violation left) when the machine had
       2.7 GB of memory available, to keep 3 GB free for the ``bs_iig`` and ``bs_adm``
       runs. First attempt.
   * - ``bs_sched_eval2``
     - ``bs_sched_eval``
     - ``415b7e2``
     - 4,410
     - 0
     - 2,258
     - +658.7 / +796.9
     - +27.9 / +14.6
     - 0
     - 0:27 h
     - 1.7 GB
     - Passes every check
   * - ``bs_sched_eval3``
     - ``bs_sched_eval``
     - ``415b7e2``
     - 5,878
     - 0
     - 2,258
     - +214.9 / +794.7
     - +31.1 / +13.0
     - 0
     - 0:32 h
     - 1.9 GB
     - Passes every check
   * - ``bs_iig``
     - ``bs_iig``
     - ``02b41bd``
     - 34,610
     - 79
     - 55,813
     - +403.0 (route guides)
     - +15.0 (route guides)
     - none
     - 3:44 h
     - 9.0 GB
     - Stopped in detailed routing at 80 % of the first pass (1,718 violations), sixth
       attempt, after the machine's available memory had stayed under 3 GB for a
       minute. Of the two large runs it had the least progress (``bs_adm`` was at 90 %).
       Clock tree synthesis and global routing pass, with the sparse rail vias.
   * - ``bs_nms_fifo``
     - ``bs_nms_fifo``
     - ``bb0e158``
     - 14,864
     - 28
     - 24,540
     - +514.3 / +983.7
     - +48.3 / +1.4
     - 0
     - 1:54 h
     - 5.7 GB
     - Passes every check, second attempt
   * - ``bs_adm``
     - ``bs_adm``
     - ``bb0e158``
     - 30,807
     - 8
     - 17,233
     - +156.9 / +979.6
     - +48.3 / +6.2
     - 0
     - 1:58 h
     - 6.8 GB
     - Passes every check, with ``QUEUE_DEPTH`` 64
   * - ``bs_sched_eval1``
     - ``bs_sched_eval``
     - ``bb0e158``
     - 5,636
     - 0
     - 2,258
     - +233.6 / +778.7
     - +29.3 / +11.4
     - 0
     - 0:21 h
     - 2.4 GB
     - Passes every check, second attempt, with the die of the other evaluator runs
   * - ``bs_ori_weight``
     - ``bs_ori_weight``
     - ``bb0e158``
     - 7,255
     - 0
     - 2,394
     - +218.7 / +942.4
     - +77.0 / +22.4
     - 0
     - 0:19 h
     - 2.0 GB
     - Passes every check, with its results kept
   * - ``bs_desc_addr``
     - ``bs_desc_addr``
     - ``bb0e158``
     - 7,552
     - 0
     - 2,607
     - +492.6 / +1,090.8
     - +32.2 / +13.7
     - 0
     - 0:23 h
     - 2.0 GB
     - Passes every check, with its results kept
   * - ``bs_nms_solve_cof``
     - ``bs_nms_solve_cof``
     - ``bb0e158``
     - 34,458
     - 0
     - 12,404
     - +31.2 / +871.6
     - +28.8 / +9.0
     - 0
     - 1:40 h
     - 6.4 GB
     - Passes every check
   * - ``bs_nms_solve_quot``
     - ``bs_nms_solve_quot``
     - ``a7c25d0``
     - 41,761
     - 0
     - 15,258
     - +34.8 / +832.2
     - +20.5 / +12.1
     - 0
     - 1:36 h
     - 7.6 GB
     - Passes every check
   * - ``bs_det_filter15``
     - ``bs_det_filter``
     - ``a7c25d0``
     - 12,099
     - 0
     - 5,170
     - +707.6 / +1,193.9
     - +44.9 / +5.6
     - 0
     - 0:34 h
     - 2.9 GB
     - Passes every check
   * - ``bs_det_filter21``
     - ``bs_det_filter``
     - ``a7c25d0``
     - 13,411
     - 0
     - 5,760
     - +674.5 / +1,168.7
     - +40.6 / +10.1
     - 0
     - 0:44 h
     - 3.1 GB
     - Passes every check
   * - ``bs_det_filter27``
     - ``bs_det_filter``
     - ``a7c25d0``
     - 15,437
     - 0
     - 6,452
     - +624.1 / +1,132.4
     - +42.8 / +7.2
     - 0
     - 0:49 h
     - 3.6 GB
     - Passes every check
   * - ``bs_ori_bin_cordic``
     - ``bs_ori_cordic``
     - ``a7c25d0``
     - 10,931
     - 0
     - 4,077
     - +702.3 / +1,192.5
     - +31.9 / +15.1
     - 0
     - 0:28 h
     - 2.6 GB
     - Passes every check
   * - ``bs_ori_final_cordic``
     - ``bs_ori_cordic``
     - ``a7c25d0``
     - 17,026
     - 0
     - 6,482
     - +665.3 / +1,182.2
     - +37.9 / +16.1
     - 0
     - 0:47 h
     - 3.6 GB
     - Passes every check
   * - ``bs_wr``
     - ``bs_wr``
     - ``a7c25d0``
     - 18,212
     - 2
     - 7,521
     - +163.0 / +913.5
     - +27.9 / +6.5
     - 0
     - 1:15 h
     - 4.1 GB
     - Passes every check
   * - ``bs_msr_glue``
     - ``bs_msr``
     - ``a7c25d0``
     - 3,022
     - 0
     - 18,518
     - +1,168.2 / +1,402.3
     - +9.2 / +5.9
     - 0
     - 0:14 h
     - 2.4 GB
     - Passes every check
   * - ``bs_msr_scale2``
     - ``bs_msr_scale``
     - ``a7c25d0``
     - 32,413
     - 63
     - 60,249
     - none
     - none
     - none
     - 0:14 h
     - 0.8 GB
     - Stopped at clock tree synthesis at 35 % utilization: six of its 4,365 hold
       buffers found no legal site (``DPL-0036``), see below
   * - ``bs_msr_scale2``
     - ``bs_msr_scale``
     - ``a7c25d0``
     - 31,213
     - 63
     - 70,228
     - none
     - none
     - none
     - 1:14 h
     - 1.5 GB
     - Stopped at global routing at 30 % utilization: 24 edges still over capacity
       after 30 extra iterations (``GRT-0116``), see below
   * - ``bs_msr_scale5``
     - ``bs_msr_scale``
     - ``a7c25d0``
     - 39,252
     - 31
     - 45,554
     - +399.3 / +1,024.5
     - +39.4 / +11.1
     - 0
     - 2:27 h
     - 8.7 GB
     - Passes every check

``bs_adm`` of ``2df5429`` is the RTL before the holding queue and the grid by
reciprocals, and ``bs_wr`` passed at its third attempt. The ``bs_regs`` RTL of
``2df5429`` and the ``bs_wr``, ``bs_det_sched``, ``bs_ori_weight`` and ``bs_desc_addr``
RTL of ``6bbf34f`` are those of ``58cd209``.

The ``bs_adm`` run of ``bb0e158`` has the holding queue and the grid by reciprocals,
and it is laid out with the ``QUEUE_DEPTH`` of 64 that ``bs_top`` gives it. Its eight
macros are six for the candidate queues and two for the cell counts. Its worst setup
path at WC runs in the grid, from ``u_grid/step[0]`` to ``u_grid/prod[36]``, the same
path as in its full-size synthesis, and its worst hold path at BC goes from a queue
entry register into a queue macro. The worst hold path of ``bs_nms_fifo`` at BC, with
1.4 ps, starts at an input port (``ent2[260]``) and ends at the write data of a bank
macro. The hold repair after global routing reached its margin of 15 ps, but the
incremental route that follows it left five endpoints with a worst hold slack of
-7.1 ps in the metrics of that step, and detailed routing ended at +1.4 ps. The run
passes, with little to spare at BC.

The worst setup path of ``bs_nms_solve_cof`` at WC (+31.2 ps) runs from the entry port
(``ent[272]``) to stage 1 (``mag1[9]``), the path that had +215.5 ps after floorplan.
Its 706 ps input delay stands for the register that feeds the port inside ``bs_nms``.
The worst path between registers, from ``mv[35]`` to the stage 4 product ``cp[2][95]``,
has +461.0 ps.

The worst setup path of ``bs_nms_solve_quot`` at WC (+34.8 ps) also starts at its entry
port (``in_rhs[6]``) and ends in a stage product (``np[2][92]``). Between registers its
worst path, from ``rcp19[0]`` to ``q20[8]``, has +563.6 ps.

The store scales are the first runs with many macros beside few cells: 63
``fakeregfile_128x64`` macros take about 17,700 um\ :sup:`2` of the 21,100 um\ :sup:`2`
of ``bs_msr_scale2``. Two attempts at ``a7c25d0`` failed on them. At the default 35 %
utilization, the macro clock tree reached the macros between 441 and 729 ps at WC,
against 495 to 610 ps at the registers, so 3,954 endpoints fed by registers had up to
-230.6 ps of hold slack before repair, nearly all at the macros' write pins. The repair
added 4,365 hold buffers, and six of them found no legal site. At 30 % the hold repair
needed 3,369 buffers and placed them, but global routing ended after its 30 extra
iterations (58.5 minutes) with 24 edges over capacity (14 on M6, 6 on M4), all next to
the read data pins of the macros. ``syn/config.mk`` now gives the scales and
``bs_nms_rows`` 25 % utilization and a 4 um macro halo, so that the pins have room to
leave.
At those settings ``bs_msr_scale3``, ``bs_msr_scale4`` and ``bs_msr_scale5`` passed clock
tree synthesis (with 3,032, 2,794 and 3,666 hold buffers) and global routing without
overflow, after 4 to 6 extra iterations and about 12 minutes each. Their detailed
routing needs more memory than that of the runs without macros. ``bs_msr_scale5`` held
8.7 GB in its first repair pass, and ``bs_msr_scale3`` had reached 7.9 GB at 20 % of its
first pass, growing by about 0.5 GB a minute. With 3.2 GB of the machine left, the runs
of scales 3 and 4 were stopped in detailed routing so that ``bs_msr_scale5`` could
finish. It did, with 0 DRC after five repair passes of detailed routing (5,831
violations after the first pass, 592 after the second), and passes every check. Its
39,252 cells are about twice its synthesis, chiefly buffers on the long nets between
the macros and the hold buffers.

``bs_msr_glue`` is the first glue run to finish. It holds the 199 cells that ``bs_msr``
keeps outside its scales, buffered to 3,022 cells for the 5,150 port bits, in the die of
140.4 um square given on its command line.

The ``bs_iig`` run of ``92bcfe4`` shows where its detailed route spends memory. The
netlist grows from 13,121 cells at floorplan to 34,859 after global routing: 2,392
output buffers (most of its 3,108 ports are line buffer read data), 4,313 buffers on
long or wide nets across the 240 um die, 3,375 hold buffers and 2,035 end caps and tap
cells along the rows that the macro columns cut. Global routing used 15.8 % of the
resources with no overflow. In detailed routing the memory then rose from 1.4 GB at
the start by about 0.6 GB a minute with two threads, 5.8 GB at 10 % of the first pass
with no violation, so we stopped it at 7.6 GB. Of the four earlier attempts, two
stopped at clock tree synthesis, where legalization could not place the hold buffers
among macros packed with a 2 um halo, and one did not fit the macros at a 10 um halo.
The last, at a 6 um halo and 25 % utilization with four threads, ran out of memory
the same way at 24.4 GB, 90 % through the first pass. On a copy of the global
route database without the M1-M2 rail vias of the platform's power grid (2.3 million
cuts, one every 36 nm of rail), the route reached 10 % at 3.4 GB. Those vias are now
1.08 um apart (``syn/pdn.tcl`` from ``381186d``). The rest of the growth is not
explained, and it is about what a 35,000-cell run needs here. The growth is not
particular to ``bs_iig``: the detailed route of ``bs_sched`` (50,741 cells after global
routing, 16,483 um\ :sup:`2`) held 14.2 GB at 80 % of its first pass, so two runs of that
size do not fit on this machine together.

The sixth run (``02b41bd``) is the first with the sparse rail vias. Its detailed route
held 3.6 GB at 10 % of the first pass, against 5.8 GB before, but it still grew by
about 0.7 GB for every further 10 %, to 9.0 GB at 80 %, and it was stopped there for
the machine's memory. At that rate the first pass needs about 10.5 GB, so ``bs_iig``
should be run with no other large layout beside it. The die cut to the macros'
channels has not been tried.

Not laid out
~~~~~~~~~~~~

These units and sub-units of the layout build have no finished layout run at the current
RTL:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Unit
     - Runs not made at the current RTL
   * - ``bs_iig``
     - ``bs_iig`` (six attempts, the last stopped for memory in detailed routing)
   * - ``bs_regs``
     - ``bs_regs`` (passed at ``2df5429`` with the same RTL, but with a ``QUEUE_DEPTH``
       of 16 and without its results kept)
   * - ``bs_sched``
     - The glue run ``bs_sched_glue``
   * - ``bs_sri``
     - ``bs_sri``
   * - ``bs_msr``
     - ``bs_msr_scale2`` (two attempts at ``a7c25d0``, see above), ``bs_msr_scale3`` and
       ``bs_msr_scale4`` (stopped in detailed routing for memory, see above)
   * - ``bs_nms``
     - ``bs_nms_rows`` and the glue run
   * - ``bs_det``
     - ``bs_det_read``, ``bs_det_filter39``, ``bs_det_filter51`` and the glue run
   * - ``bs_engine``
     - ``bs_norm``, ``bs_ori_haar``, ``bs_ori_sector``, ``bs_desc_acc_prod``,
       ``bs_desc_acc_sum`` and the glue run of ``bs_engine``,
       ``bs_ori`` and ``bs_desc``

Runs of ``bs_ori_haar`` and ``bs_det_filter39`` were started last at ``a7c25d0`` and had
not finished detailed routing when this was written, so they are not in the table. Of
the glue runs only that of ``bs_msr`` has been made. The mechanism was taken through
floorplan on ``bs_sched`` too. The ``bs_regs`` run of ``2df5429`` had the default
``QUEUE_DEPTH`` of 16, which only sets a constant of ``PARAM0``, where ``bs_top`` gives
it 64. ``syn/unit.sh`` now gives ``bs_regs`` and ``bs_adm`` the 64 of the layout build.

A run takes about an hour per 15,000 cells after global routing on two cores of its own
(``bs_nms_solve_quot``, 41,761 cells, 1:36 h), and its detailed routing needs 0.2 to
0.4 GB per 1,000 cells (``bs_nms_solve_quot`` 7.6 GB, ``bs_nms_fifo`` 5.7 GB for 14,864
cells with 28 macros). Runs with many macros spend far longer in global routing
(``bs_msr_scale2`` at 30 %, 58.5 minutes for 31,213 cells).

Full-size synthesis
-------------------

The full-size build (4 streams, 3 engines, 1280 x 800, two detector lanes, queues of
64) is synthesized unit by unit by ``make synth``. One flat run was not attempted. The
layout build alone is over 700,000 cells, so the full size is several million, which
at about 3 minutes per 90,000 cells is hours of synthesis and far more memory than the
10 GB a run may take here. Each distinct unit is instead synthesized with the
parameters ``bs_top`` gives it (``QUEUE_DEPTH 64`` for ``bs_adm`` and ``bs_regs``, the
defaults otherwise), taken through the first floorplan step (``2_1_floorplan``, which
resizes cells and writes the timing report) and timed at WC, and the units are added
up by their number of instances. Macro placement and the power grid add nothing to
the timing and are left out. ``ENGINE_ID`` and ``STREAM_ID`` only change constants, so
one instance of each stands for all. The glue in ``bs_top`` itself is wiring and is
not counted. The interface ports of a unit have their default widths, as for the
layout runs above.

Three rounds were run. The first synthesized commit ``e5a0c83`` (``bs_regs``,
``bs_nms``, ``bs_sri`` and ``bs_wr``; ``bs_wr`` and ``bs_regs`` at ``931e7c5``, whose RTL
of those two units is the same). The second synthesized commit ``1e8caf3``, after the
line buffer, store and dispatch changes (``bs_sched``, ``bs_iig``, ``bs_msr``,
``bs_det``), and the third commit ``4191b69`` (``bs_adm``, ``bs_sri``). ``bs_adm`` was
synthesized again at ``056469d`` with ``make synth SYNTH_UNITS=bs_adm``, after the holding
queue (4,820 cells) and the grid by reciprocals (8,499 cells, against 5,040 for the grid
with serial dividers) were added. At ``4191b69`` it had 19,355 cells and 579.6 ps of
slack. ``bs_msr`` was synthesized again at ``31371f6`` with ``make synth SYNTH_UNITS=bs_msr``,
after the registered bank write port and the four-cycle read. ``bs_nms`` was
synthesized at ``a501a23`` (171,322 cells, 568 macros, 582.0 ps of slack, worst path in
the solve), at ``6bd00cc`` with the dense row RAMs (163,647 cells, 376 macros,
-4,596.6 ps) and again at ``dcd9a08``, where the row RAM address is registered once per
group of macro rows, all with ``make synth SYNTH_UNITS=bs_nms``. At ``e5a0c83`` it had
171,631 cells. Its row in the table is from ``9fd2dfe`` (see below). The run at
``6bd00cc`` wrote its floorplan and timing report and then failed to move
its temporary floorplan log. A first run at the same commit had been
stopped in the same folder, which is the likely cause, and it was not repeated. ``bs_engine`` has no size parameters, so its full-size figure is the one of the
table above. The table gives one instance of each unit, and "Count" is the number
of instances in ``bs_top``.

.. list-table::
   :header-rows: 1
   :widths: 11 7 10 7 9 42 14

   * - Unit
     - Count
     - Std cells
     - Macros
     - WNS (ps)
     - Worst path
     - Commit
   * - ``bs_regs``
     - 1
     - 49,200
     - 0
     - 675.2
     - ``out_epoch[0]`` to ``arm_pending[0]``
     - ``931e7c5``
   * - ``bs_iig``
     - 4
     - 23,766
     - 200
     - 738.6
     - ``s_axis_tuser`` (port) to ``col[5]``, 12 cells, fanout 11
     - ``1e8caf3``
   * - ``bs_det``
     - 1
     - 179,665
     - 0
     - 574.6
     - ``lb[2].line_seq[2]`` (port) to ``u_sched/s1_n[12]``, 23 cells, fanout 9
     - ``1e8caf3``
   * - ``bs_nms``
     - 1
     - 158,606
     - 376
     - 723.9
     - ``u_solve.u_cof/mv[3]`` to ``u_solve.u_cof/cp[0][62]``, 32 cells, fanout 10
     - ``9fd2dfe``
   * - ``bs_msr``
     - 4
     - 140,652
     - 622
     - 124.5
     - ``u_haar_ring/u_rd/s2_slot[0]`` of scale 2 to a Haar bank's read address, 21 cells,
       fanout 33
     - ``31371f6``
   * - ``bs_adm``
     - 4
     - 27,509
     - 8
     - 458.4
     - ``u_grid/step[1]`` to ``u_grid/prod[36]``, 37 cells, fanout 10
     - ``056469d``
   * - ``bs_sched``
     - 1
     - 81,284
     - 0
     - 468.5
     - not printed by the report
     - ``1e8caf3``
   * - ``bs_sri``
     - 1
     - 142,923
     - 0
     - 582.1
     - ``u_desc_lane/data_fu[1]`` to ``g_comp[0].prod_top_left[26]``, 35 cells, fanout 10
     - ``4191b69``
   * - ``bs_engine``
     - 3
     - 181,442
     - 0
     - 765.7
     - ``ori_lane.rsp_data[3]`` (port) to ``u_haar/row_x[40]``
     - ``cd9ded4``
   * - ``bs_wr``
     - 1
     - 22,131
     - 6
     - 272.5
     - ``out_epoch[2]`` to ``s1_tag[3]``, 34 cells, fanout 10
     - ``931e7c5``

No RAM array over 4,096 bits is left in flops in any unit, and every unit meets timing
after floorplan. ``bs_msr`` missed by 156 ps at ``1e8caf3``, because the Haar ring's bank
write address was one unbuffered net per bit with a fanout of 64. Its RAM wrapper now
registers the write port once per group of macro rows (at most 16 macros per net) and
forwards a write to a read of the same entry in the cycle it lands, and the read port
forms the slot in a stage of its own, which made the store's read latency four cycles.
The engine rate is unchanged (``top_perf_engine``, 580.6 cycles per record). ``bs_nms``
failed by 4,596.6 ps at ``6bd00cc`` for the same reason, with one address register
driving 642 macro address pins of its row RAMs (see Problems found). Weighted by
their instance counts, the units add up to 1,945,843 standard cells and 3,702 macros for
the full-size build, from runs at the commits in the table. Later changes to ``bs_iig``,
``bs_det`` (the epoch-only start token) and ``bs_sched`` (the per-stream credit bank and
the deadline age at a frame end) are not in these figures.

At ``9fd2dfe`` the sub-pixel solve stopped carrying the derivative terms past stage 1.
``make synth SYNTH_UNITS=bs_nms`` gives these figures for ``bs_nms`` before and after
that change. The run at ``9fd2dfe`` took 34 minutes with two cores on the loaded
machine.

.. list-table::
   :header-rows: 1
   :widths: 12 10 8 10 60

   * - Commit
     - Std cells
     - Macros
     - WNS (ps)
     - Worst path
   * - ``dcd9a08``
     - 164,717
     - 376
     - +591.1
     - ``u_fifo/ptr_pipe[11]`` to ``u_solve.u_cof/mag1[26]``, 30 cells, fanout 10
   * - ``9fd2dfe``
     - 158,606
     - 376
     - +723.9
     - ``u_solve.u_cof/mv[3]`` to ``u_solve.u_cof/cp[0][62]``, 32 cells, fanout 10

Gate-level simulation
---------------------

``make gate`` simulates the netlists of units, and of the sub-units listed under
Sub-units for layout, in Icarus Verilog 13 with the ASAP7 standard cell models
(``*RVT*.v`` and ``empty.v`` from the platform) and the macro models in ``syn/models``.
Every flop of a netlist starts at X. Each line of ``dv/gate/runs.txt`` names a run (the
``PNR_NAME`` or ``BS_NAME`` of a layout or synthesis), its testbench, and the defines
that select the testbench's parameters, so that a sub-unit run such as
``bs_ori_final_cordic`` finds ``tb_ori_cordic_gate`` at its own sizes. ``GATE_UNITS``
lists the runs to simulate and defaults to every line of the table. For each run the
target takes the first of these netlists that exists and prints which one it used:

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Netlist
     - Build
   * - ``$(GATE_PNR_DIR)/<run>/results/asap7/<run>/base/6_final.v``
     - Layout build, finished layout (``make pnr PNR_NAME=<run>``)
   * - ``1_2_yosys.v`` in the same folder
     - Layout build, synthesis of that run (``make pnr`` or ``syn/unit.sh``)
   * - ``$(GATE_SYNTH_DIR)/<run>/results/asap7/<run>/base/1_2_yosys.v``
     - Full size (``make synth``)

``GATE_PNR_DIR`` defaults to ``build/pnr`` and ``GATE_SYNTH_DIR`` to ``build/synth``.
To simulate a layout that runs in another checkout, point the first at its folder, for
example::

   make gate GATE_PNR_DIR=/path/to/checkout/build/pnr GATE_UNITS="bs_sched bs_iig"

A run with none of them fails. For a netlist of the layout build the testbench is
compiled with ``BS_GATE_LAYOUT``, which selects the layout-build sizes of the
testbench's ports and traffic. A netlist for a sub-unit alone is made with
``BS_NAME=<run> BS_PARAMS="<params>" syn/unit.sh <module> synth``, with the run name,
module and parameters of its row in Sub-units for layout.

``make gate-rtl`` runs the same testbenches on the RTL in Verilator, with the bound
checkers of the units that have them, at the layout-build sizes. The units with
interface ports are wrapped by the modules in ``dv/gate/flat``, which flatten them under
the netlist's names and keep the interfaces' default parameters, as a unit's own
synthesis does. A unit's interface ports are flat ports of its netlist (``\q.head``,
``\disp[0].valid``), and an unpacked array in an interface, such as ``q.head``, is
flattened with element 0 in the top bits.

Directed testbenches
~~~~~~~~~~~~~~~~~~~~

The seven units that came first have a directed testbench that works out its expected
values itself from the unit's specification. Each holds reset for 10 cycles, checks that
no valid, request or event leaves the unit in reset, and checks in each of the next 20
cycles that every control output is known. All but the ``bs_regs`` testbench, which
checks once more at the end, keep checking this while the traffic runs. A testbench
prints ``PASS tb_<name>_gate`` only when every check holds. Because Icarus can switch
between processes that wait on the same edge, no gate-level testbench changes an input
or its reference on a falling edge on which another process samples (it waits 0.3 ns),
and none reads an output at the rising edge that moves it (it reads on the falling edge,
or 0.1 ns after the edge before).

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Unit
     - Test
   * - ``bs_wr``
     - Ring of stream 1 with 100 records at ``0x8_4000_0F80``, taken by an output epoch
       change. Engine 0 writes a record into slot 0 and the last engine one into slot 3.
       The first record crosses a 4 KB boundary and must go out as bursts of 8 and 1
       beats at ``0x8_4000_0F80`` and ``0x8_4000_1000``, the second as 9 beats at
       ``0x8_4000_1010``. Every W beat is compared with the data written, and the test
       ends with producer index 2, fill level 2, two resolves as emitted, two slot
       releases and ``idle`` high.
   * - ``bs_regs``
     - Reads of ``ID``, ``VERSION`` and the reset values of ``WEIGHT`` and ``GRID`` of
       the last stream, write and read back of its window and ring base registers, a
       write and a read of ``STAT_CLEAR``, an unmapped read and a write to ``ID`` (both
       with ``pslverr``), then an arm taken at an epoch switch and the window and ring
       settings checked in active bank 1.
   * - ``bs_nms``
     - A start of frame token for stream 0, five rows of 16 columns (two a beat at full
       size, one in the layout build) with every response 1 except 100 in map 1 at
       column 6, row 2, and an end of frame token. Exactly one candidate must follow
       the start token, at x = 6.0 and y = 2.0 (``0x0060`` and ``0x0020`` in 12.4),
       scale 0, response 100 and frame tag 1, before the end token, and the other
       streams must stay silent.
   * - ``bs_adm``
     - Queues of 64 entries, as ``bs_top`` and both builds have them. Bank 0 is
       320 x 240 pixels in 4 x 3 cells with a cell cap of 2 and a frame cap of 20, bank 1
       is 100 x 64 in 3 x 2 cells with a cap of 1 (column bounds 33 and 66). A candidate
       before the first start of frame must be ignored. Then five frames: 40 candidates
       at repeatable random positions and scales, some back to back, a frame of the same
       epoch whose 24 candidates of scale 2 follow the token at once while that scale is
       not popped, a new epoch with points at the cell bounds and the frame borders,
       where the window rows clamp and the frame base of scale 2 wraps, and a frame of
       tag 0. The fifth frame starts epoch 2 with bank 0 set to 8 x 8 cells with a cap
       of 3 and a frame cap of 160. Scale 2 is not popped and gets one candidate in
       every cell, which fills its queue with 64 points, and then eight more, which
       must find the queue full while a candidate of scale 1 is still admitted. Scale 2
       is then popped for 12 cycles, and the testbench offers as many candidates as the
       pops made places, plus four, of which exactly the last four must find the queue
       full. Every outcome (admitted, cell cap, frame cap, queue full), every popped
       head in full, with its rows as sequence numbers, the ledger pulses and the
       threshold after each end of frame are compared (156 candidates, 115 admitted,
       12 to a full queue).
   * - ``bs_iig``
     - Frame 0 at epoch 1 (64 x 32 pixels, line period 80). Frame 1, whose second row
       starts 5 cycles early (one timing error) and whose third row is cut by
       ``tlast`` at column 19 (one ingress error, end token truncated with 2 rows),
       followed by 10 stray beats that count no error. A disabled frame that takes an
       arm, which may only send an epoch-only token to the line buffer side. Frame 2 at
       epoch 3 (96 x 32, period 112), whose rows wrap the line buffer slots, then two
       stray beats (one ingress error). Every integral on ``int_o``, both token
       streams, the progress outputs and the epoch are compared, and after frames 0 and
       2 the line buffer is read back at words 0 to 47 in every slot. Then the detector
       model holds its pops, and frames 3 and 4 (96 x 32, cut by ``tlast`` after two
       rows and one) fill the four token places. With three tokens held an enabled
       frame is refused and a disabled frame with an arm fills the last place with its
       epoch-only token. With four held a disabled frame with an arm and an enabled
       frame with an arm are refused, and a disabled frame that sends no token is
       taken. Frame 5 is taken when a pop comes in the cycle of its ``tuser`` beat, and
       the frame after it is refused when the pop comes a cycle later. Frame 6 is ended
       by a ``tuser`` beat whose frame is refused, because frame 6's end token makes
       three held. A refused frame must count one ingress error and change nothing
       else but the epoch of an arm: no token, pixel, frame number, line start or line
       buffer write, and no timing error from its rows, which come 68 or 100 cycles
       apart at a line period of 112. Once the pops are released, frame 7 (64 x 32) is
       taken whole less than a line period after the last refused row, and the line
       buffer is read back after the first refusal and at the end. The run fails if a
       token arrives with all four places taken.
   * - ``bs_sched``
     - Streams 0 and 1 on engine 0, with watermarks that make every head ready and
       keep frame ends out of reach, so that a head's time left is its rows times
       ``s0`` times the line period. The engine model takes one point at a time and
       raises ``ready`` 16 cycles after its last point, so that every decision sees
       settled flags. 24 live points (stream 0 oriented at weight 1, stream 1 upright at
       weight 3) must be dispatched in the order of a reference of the fair-share rule
       (credit floor, smallest virtual time, least recently served), earliest deadline
       first within a stream. Then a dead head on each stream, one dropped as
       ``DEADLINE`` and one as ``RING_FULL`` while the ring of stream 1 is full and
       holds back its live head, and a new epoch on stream 0 that makes a frame 0 head
       stale and moves ``out_epoch``. Every pop must be one dispatch or one drop with
       its reason, frame and epoch, and the record slot, the upright flag, the claim at
       dispatch and ``frame_done`` are checked.

       Pool traffic follows a second reset, which must again give no pop, dispatch or
       resolve and leave the unit idle, unclaimed and at epoch 0. Bank 0 of stream 0
       becomes oriented at weight 3 with a line period of 500 cycles, against 1,000 in
       its bank 1, so that its row period comes from the shorter one. Stream 0 moves
       to epoch 2 on that bank and stream 1 (upright, weight 3) starts a new frame.
       160 points arrive in bursts, stream 1 one burst ahead, with seven in ten of
       stream 0's points at scale 2 and a halt of 100 cycles. One point in 25 has no
       rows left, and one in five of stream 0's points has a single row left, which is
       too little time at scales 0 and 1. Whether a point is dead is worked out from
       the deadline rule. The engine model holds up to two points, each for 20 to 120
       cycles, lowers ``ready`` after the dispatch pulse and raises it 0 to 7 cycles
       later, and returns each slot 6 to 15 cycles after its ``haar_done``. The writer
       model resolves one record a cycle. As in ``tb_sched_pool_gate``, the testbench
       keeps the last 16 cycles of what the unit can see and predicts every cycle's
       dispatch (head, slot, upright flag), pops and drops. Here it uses only the timing
       that the dispatch specification gives: flags 8 cycles after a head is shown,
       ``ready`` and ``halt`` of the decision cycle, ``haar_done`` and slot releases
       from the next cycle, and an engine open in both stages. The claim table and
       ``out_epoch`` are compared in every cycle, and both frames must be done at the
       end. On the RTL, 106 of the 148 dispatches went to an engine that already held a
       point, 118 were contested by both streams and 57 of those were ties of virtual
       time.
   * - ``bs_sched`` on three engines (run ``bs_sched_e3``, ``NUM_STREAMS 2 NUM_ENGINES
       3``, testbench ``tb_sched_pool_gate``)
     - The same watermarks, with 240 points in bursts (stream 0 oriented at weight 1,
       seven in ten of its points at scale 2, stream 1 upright at weight 3 and one burst
       ahead of stream 0, one point in 25 dead) and a halt of 100 cycles. Each engine
       model holds up to two points, each for 20 to 120 cycles, lowers ``ready`` after
       the dispatch pulse and raises it 0 to 7 cycles later, returns each point's slot 6
       to 15 cycles after its ``haar_done``, and a shared writer model resolves one
       record a cycle. The testbench keeps the last 16 cycles of what the unit can see:
       the heads shown and since when, ``ready``, ``halt``, ``haar_done`` and slot
       releases, and the claims, slots and points in flight as registered after each
       dispatch pulse. From these it predicts the outputs of every cycle with the
       dispatch specification: whether a dispatch leaves and to which engine, with which
       head (fair share with the credit floor, then least time left), slot and upright
       flag, which heads are popped, and which are dropped as ``DEADLINE``. Where the
       specification leaves the cycle of an input open (Test plan, Assumptions), every
       reading is predicted, a reading leaves the set at its first wrong prediction, and
       the run fails if none is left. The claim table is compared in every cycle, and
       the run ends idle and unclaimed with both frames done.
   * - ``bs_sri``
     - Layout build only. Engine 0 holds six of the eight stores; one store is free
       and one belongs to another engine, and those two and the absent stores of stream
       2 see constant reads only. For 600 cycles both lanes make a request in 4 cycles
       of 5, at positions from 4 cells outside the frame to 40 cells into it. Every
       store port request (row, column, frame tag) is compared in the cycle it is due,
       the store models answer ``STORE_RD_LAT`` cycles later with hashed words and a row
       that is not live now and then, and every response is compared ``SRI_LAT``
       cycles after its request (``rsp_ok``, ``rsp_last`` and the interpolated value).
       Those were 3 and 10 cycles at ``9a88fe9`` and are 4 and 11 now.

The unit's Haar ports have the interface's default 28-bit words, so the ``bs_sri``
netlist reads the 112 bits of a block zero-extended into four 32-bit words, and the top
half of the last word is always 0. The testbench computes its expected values from the
words as the netlist reads them. This is a property of the unit's own synthesis only,
because ``bs_top`` gives the port its 32-bit words.

Comparison with the RTL
~~~~~~~~~~~~~~~~~~~~~~~

The sub-units of ``bs_det``, ``bs_msr``, ``bs_nms`` and ``bs_engine`` and the
evaluators of ``bs_sched`` are checked against the RTL instead. Their testbenches
include ``dv/gate/bs_gate_vec.svh``. On the RTL (``make gate-rtl``) the testbench
drives repeatable random traffic with the directed phases of its row below, and writes
one line per cycle to ``build/gate-rtl/<run>.vec``:
every output, a mask of the output bits that must match in that cycle, and the inputs
it applies next. On the netlist the testbench reads the same file, applies the same
inputs and compares the outputs wherever the mask is set, and prints each mismatch with
its cycle, output, expected and seen value. Control outputs (valids, flags, counters of
reset state) are compared in every cycle, and data outputs only with their valid. A unit
without reset or valid (``bs_ori_weight``, ``bs_det_filter``) is compared in full once
its pipeline has filled. The halves of the sub-pixel solve hold nothing but their
pipeline, and their inputs are always known, so they too are compared in full from
cycle 40, between entries as well. From the third reset cycle on, both runs check that every
control output is known and every valid output is 0 in reset, and every testbench
asserts reset once more in mid-traffic. ``make gate`` makes the vectors again first when
the file is missing or older than the testbench or an RTL file of its list. The random
numbers come from the testbench's own generator. Icarus cannot read the packages of
these units, so the testbenches give their widths as numbers, and the RTL run checks
them against the packages and against the ports.

These testbenches are of the layout build only. A testbench that reacts to outputs,
such as the read stage that launches when the issue is free, does so on the RTL, and the
netlist must give the same outputs for the replayed inputs to pass.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Run
     - Test
   * - ``bs_det_sched``
     - Two streams, each with a line every 30 to 49 cycles, frames of 24 to 40 rows
       and 12 to 35 pixels with start and end tokens, some frames cut short and some
       epoch-only tokens. A read-stage model keeps ``issue_free`` low for the length of
       each launched row, ``hold`` is high in 2% of cycles, and ``issue_free`` stays low
       for 2,500 cycles so that rows overrun (26 ``overrun`` pulses). 102 launches
       in 8,000 cycles, reset at cycle 3,500.
   * - ``bs_det_read``
     - Launches as the scheduler makes them, a cycle after ``issue_free`` and never in
       two cycles running: tokens and rows, near the top of the frame and further down,
       widths of 1 to 48 and 320 pixels. The line-buffer words are random in every
       cycle. 4,000 cycles, reset at cycle 2,000.
   * - ``bs_det_filter9`` to ``bs_det_filter51``
     - ``tb_det_filter_gate`` at each filter size (``BS_GATE_L9`` to ``BS_GATE_L51``,
       9 when none is given). Rows of 20 to 59 columns with and without gaps,
       ``first`` on each row's first beat, and window columns that are integrals of
       flat black, flat white, a bright blob, a checkerboard or random pixels. 3,000
       cycles, compared from cycle 150.
   * - ``bs_msr_scale2`` to ``bs_msr_scale5``
     - ``tb_msr_scale_gate`` at each scale (``BS_GATE_S3`` to ``BS_GATE_S5``, scale 2
       when none is given). Integral stream of frames of 40 to 100 x 30 to 50 pixels,
       lines with gaps, the start token with pixel (0, 0) and the end token with the
       last pixel, or alone after a frame cut short at row 12 to 21. Both read ports
       ask in half of the cycles for rows and columns around those written, of the
       current frame or another tag. 9,000 cycles, reset at cycle 5,200.
   * - ``bs_norm``
     - Descriptors of 16 beats whenever the unit is not busy, back to back or with
       gaps, with sums that are all zero, at the extremes of their width, of 4, 20 or
       32 random bits, or mostly zero. 16 records in 3,000 cycles, reset at cycle
       1,500.
   * - ``bs_ori_haar``
     - Lattices of 225 values after a start pulse, back to back or with gaps, with
       some values all ones. 3,000 cycles, reset at cycle 1,300.
   * - ``bs_ori_weight``
     - Random responses and weights in every cycle, with the largest and smallest
       responses and a weight of all ones now and then. 2,000 cycles.
   * - ``bs_ori_bin_cordic``, ``bs_ori_final_cordic``
     - ``tb_ori_cordic_gate`` at each parameter set (``BS_GATE_BIN_CORDIC``,
       ``BS_GATE_FINAL_CORDIC``). Vectors on the axes and diagonals, at the largest
       values, small and zero, and random, in 40% of cycles, then back to back, then
       in 80%. 3,000 cycles, reset at cycle 1,500 with input valid still toggling.
   * - ``bs_ori_sector``
     - Sets of 109 samples after a clear, most in a run of six bins, some at the
       extremes of the weighted responses, one in ten not a sample, and the next
       clear once ``done`` has been seen. 16 results in 3,000 cycles, reset at cycle
       1,200.
   * - ``bs_desc_addr``
     - A start whenever the generator is idle, after a gap of 0 to 19 cycles, at
       random positions near the origin and elsewhere, every scale, and angles on the
       axes, the diagonals and at random. 4,200 cycles, reset at cycle 1,500 in the
       middle of a walk.
   * - ``bs_desc_acc_prod``
     - Points of 576 samples in raster order, each with its own angle (on the axes,
       the diagonals or random), in every cycle or with a gap in a quarter of the
       cycles, and one point in four cut short as an aborted one would be. The Haar
       values are zero, at the extremes that saturate the rotation, or random at 8, 16
       and 24 bits. Between samples the data and position inputs carry random values.
       4,000 cycles, reset at cycle 1,700.
   * - ``bs_desc_acc_sum``
     - Points of 576 contributions with the slot flags that the product half forms
       at each position, paced and cut short as for ``bs_desc_acc_prod``, and in one
       point of four a tenth of the samples with random flags. The contributions
       take the same kinds of values at 12, 20 and 26 bits. The readout address is
       random while a point runs and walks the 16 subregions between points. The sums
       have no reset, so a subregion's sums are compared only once the first sample
       of that subregion has loaded them. 4,000 cycles, with the testbench's reset at
       cycle 1,900, which only stops the traffic.
   * - ``bs_nms_fifo``
     - Maxima and, one in twelve, start or end tokens, arriving one or two a cycle at a
       rate that changes every 250 cycles, and none while ``hold`` is high. After each
       end token read out, ``pause`` is held for 0 to 40 cycles as the threshold wait
       does, and twice for 600 cycles, so that the queue fills to ``hold`` (788 cycles
       of ``hold``, 2,305 heads). 6,000 cycles, reset at cycle 3,000.
   * - ``bs_nms_rows``
     - Both streams, with rows interleaved in random order as the detector's scheduler
       launches them and a start and an end token around every frame. Each stream has
       one frame of 320 x 5, stream 1 first and stream 0 after the reset, so that both
       octaves find maxima across the whole row and both streams reach their last RAM
       words. The other frames are 6 to 48 columns by 6 to 11 rows and get
       more of the rows, so several run beside a wide one. A row runs one column a
       cycle, rows and tokens are 0 to 5 cycles apart, and none starts while ``hold``
       is high (a hold of 1 to 30 cycles starts in 1% of cycles). The responses of a
       frame are random 32-bit values, values of 0 to 15 with many ties, or a floor
       below 256 with spikes of about 2**20 in 4% of cells. They are valid away from a
       side border of 1, 2 or 4 columns, for maps 4 and 5 only at even rows and
       columns, and 1% of them are dropped at random. Lane 1 of the port and every
       field outside a beat or token carry random values. 9,000 cycles, reset for 3
       cycles at cycle 2,386, in the middle of a stream 0 row once the wide frame of
       stream 1 has ended. The RTL gives 253 octave 1 maxima, 49 octave 2 maxima and
       44 tokens.
   * - ``bs_nms_solve_cof``, ``bs_nms_solve_quot``
     - ``tb_nms_solve_gate``, with ``BS_GATE_QUOT`` for the quotient half. Each entry
       is made from a 3x3x3 neighbourhood by the unit's own derivative terms: a
       quadratic with its top within 0.45 of the centre (35% of entries), beyond half
       a step on one axis, a saddle, flat along one axis or everywhere, with
       curvatures of 1 to 2**27, or random, small (-8 to 7) or extreme 32-bit
       responses. One entry in ten has random derivative terms instead. Scales 0 to 3
       cover both octaves, positions include 0, 1 to 3 and 4,095, one entry in twelve
       is a token, and the carried fields are random. Entries come back to back or in
       70%, 30% or 5% of cycles, changed every 200 cycles, with random inputs between
       them. For the quotient half the RTL of the cofactor half turns these entries
       into its inputs, and in one cycle in seven the matrix, right side and cofactors
       are replaced by random 16-bit or 4-bit values. 3,000 cycles, reset at cycle
       1,500. The RTL gives 1,204 results from the cofactor half, and 1,370 from the
       quotient half, of which 480 are accepted.
   * - ``bs_sched_eval0`` to ``bs_sched_eval3``
     - ``tb_sched_eval_gate`` at each scale (``BS_GATE_SCALE1`` to ``BS_GATE_SCALE3``,
       scale 0 when none is given). Heads at random base rows (one in five near the
       wrap of the row numbers) stay for 10 to 60 cycles and are popped for two cycles.
       The watermarks of the head's scale are set around its rows, complete a row now
       and then, and close a frame now and then, and both configuration banks change
       every 400 cycles (heights, line periods, upright, a bank of zeros). All outputs
       are compared in every cycle. 5,000 cycles, reset at cycle 2,600.

``bs_desc_acc`` itself has no gate-level run, because its two halves are laid out in
its place.

Results
~~~~~~~

The runs below were made with the testbenches and RTL of ``fd30933``, except those of
a finished layout, which were made with the RTL of the layout's own commit. The other
netlists are of ``fd30933`` or of ``a501a23``, whose RTL differs from it only in ``bs_msr``. Up to
``791221d`` the RTL of every sub-unit below is unchanged except ``bs_msr_scale``, and of
the whole units only the ledger of ``bs_sched`` has changed, so the ``bs_msr_scale2``,
``bs_sched`` and ``bs_sched_e3`` netlists are older than that commit's RTL. A netlist
named as a synthesis comes from ``syn/unit.sh <module> synth`` with the parameters of
its row in Sub-units for layout (``NUM_STREAMS 2 NUM_ENGINES 3`` for ``bs_sched_e3``).
The ``bs_sched_e3`` run was made again at ``02b41bd``, with its netlist synthesized there
and the testbench that predicts every cycle.
The store runs of ``bb0e158`` and ``7265d9f`` and the ``bs_iig`` run of ``c7233ac`` were
made with the testbench and RTL of their own commit, each netlist synthesized there into
a folder outside the checkout (``BS_WORK`` and ``GATE_PNR_DIR``). The ``bs_iig`` synthesis
took 51 s and its RTL run (``make gate-rtl``) passed in 26 s.
The ``bs_iig`` run of ``a7c25d0`` was made in the same way, with the testbench that
holds the detector's pops back (``8ed4507``), by these commands::

   BS_WORK=/path/to/runs NUM_CORES=1 syn/unit.sh bs_iig synth
   make gate-rtl GATE_UNITS=bs_iig
   make gate GATE_UNITS=bs_iig GATE_PNR_DIR=/path/to/runs

Its synthesis took 52 s with a peak of 340 MB and gave 12,007 cells, 79 of them macros,
and the RTL run passed in 120 s. The ``bs_iig`` RTL is the same at ``a7c25d0`` as at
``80cb9c1``, the commit of the frame refusal. Six one-line faults of the refusal were
also run on copies of the RTL against this testbench: each flag's threshold one place
off, pops or end tokens left out of the count, a disabled frame refused without an
epoch-only token to send, and a refusal without its ingress error. Every one failed,
the end tokens left out through the ``bs_iig`` checker at the first pop and the others
through the testbench.

The three suppression runs were made with the RTL of ``a7c25d0``, whose ``bs_nms`` is
the same as that of ``bb0e158``, and with the testbenches of ``69073e3``, except the
synthesis of ``bs_nms_solve_quot``, which was run at ``925c374``. The two commits give
the same vectors. The ``bs_nms_rows`` netlist was made with ``BS_WORK`` pointing
outside the checkout, by ``syn/unit.sh bs_nms_rows synth`` with the parameters of its
row in Sub-units for layout, because no layout run of ``bs_nms_rows`` had reached synthesis yet. It has
35,329 standard cells and 48 macros, and its synthesis took 17.5 minutes on the
loaded machine with one core.
The time is the wall-clock time of ``make gate`` for that run on a machine shared with
two layout runs and several syntheses and Verilator builds, and it includes the RTL run
that makes the vectors where the vectors were out of date. Cycles run from the start of
reset.

.. list-table::
   :header-rows: 1
   :widths: 18 30 10 10 32

   * - Run
     - Netlist
     - Cycles
     - ``make gate``
     - Result
   * - ``bs_ori_weight``
     - Synthesis of run ``bs_ori_weight`` (``syn/unit.sh``), ``a501a23``
     - 2,000
     - 228 s
     - Pass
   * - ``bs_ori_bin_cordic``
     - Synthesis of run ``bs_ori_bin_cordic`` (``syn/unit.sh``), ``a501a23``
     - 3,000
     - 461 s
     - Pass
   * - ``bs_ori_final_cordic``
     - Synthesis of run ``bs_ori_final_cordic`` (``syn/unit.sh``), ``fd30933``
     - 3,000
     - 834 s
     - Pass
   * - ``bs_ori_haar``
     - Synthesis of run ``bs_ori_haar`` (``syn/unit.sh``), ``fd30933``
     - 3,000
     - 406 s
     - Pass. The first run failed with 122 errors, because the testbench compared
       ``out_hx`` and ``out_hy`` outside samples, where they take the row delay before
       it has been written (X in the netlist, 0 in Verilator, from cycle 13 in the first
       lattice). The testbench now compares them only with ``out_sample``.
   * - ``bs_ori_sector``
     - Synthesis of run ``bs_ori_sector`` (``syn/unit.sh``), ``fd30933``
     - 3,000
     - 208 s
     - Pass
   * - ``bs_desc_addr``
     - Synthesis of run ``bs_desc_addr`` (``syn/unit.sh``), ``a501a23``
     - 4,200
     - 27 s
     - Pass
   * - ``bs_norm``
     - Synthesis of run ``bs_norm`` (``syn/unit.sh``), ``fd30933``
     - 3,000
     - 248 s
     - Pass
   * - ``bs_det_sched``
     - Synthesis of run ``bs_det_sched`` (``syn/unit.sh``), ``a501a23``
     - 8,000
     - 59 s
     - Pass
   * - ``bs_det_read``
     - Synthesis of run ``bs_det_read`` (``syn/unit.sh``), ``fd30933``
     - 4,000
     - 279 s
     - Pass, after the fix of the testbench width below
   * - ``bs_det_filter9``
     - Synthesis of run ``bs_det_filter9`` (``syn/unit.sh``), ``a501a23``
     - 3,000
     - 265 s
     - Pass
   * - ``bs_msr_scale2``
     - Synthesis of run ``bs_msr_scale2`` (``syn/unit.sh``), ``fd30933``
     - 9,000
     - 737 s
     - Failed, 52,066 errors. ``haar_rd.rsp_row_ok`` is X where the RTL gives 3 at
       cycles 45 and 47, and from cycle 161 ``haar_any``, ``fbase_valid``, the read
       valids and later ``sii_any`` and ``closed`` are X in every cycle. The X first
       reaches the sampling logic of the first sampled line (``next_x``, ``col``, the
       input valid of the hold queue) at cycle 155. The flop of ``next_x[2]``, which is
       not reset, never becomes known in the netlist, although the RTL writes it at the
       beat of the start token and at every beat after, so this is most likely X
       pessimism of the mapped next-position logic rather than a difference in function.
       Either way the netlist does not keep its control outputs known after reset from
       X.
   * - ``bs_sched_e3``
     - Synthesis of run ``bs_sched_e3`` (``syn/unit.sh``), ``02b41bd``
     - 4,657
     - 113 s
     - Pass with the testbench that predicts every cycle: 233 dispatches and 7 drops,
       all 4,657 cycles predicted by one reading of 288, the same on the RTL
       (``make gate-rtl``, 47 s)
   * - ``bs_sched``
     - Synthesis of the layout run ``bs_sched`` in another checkout (``GATE_PNR_DIR``),
       ``a501a23``
     - 1,591
     - 155 s
     - Pass
   * - ``bs_iig``
     - Synthesis of the layout run ``bs_iig`` in another checkout (``GATE_PNR_DIR``),
       ``92bcfe4``, whose ``bs_iig`` RTL is that of ``fd30933``
     - 7,058
     - 295 s
     - Pass, so the fix of the ``int_o`` tokens holds in the netlist
   * - ``bs_wr``
     - Full size, ``make synth`` in another checkout (``GATE_SYNTH_DIR``), ``a501a23``
     - not printed
     - 26 s
     - Pass
   * - ``bs_det_sched``
     - Finished layout (``6_final.v``) of run ``bs_det_sched`` in another checkout
       (``GATE_PNR_DIR``), ``02b41bd``
     - 8,000
     - 108 s
     - Pass
   * - ``bs_sched_eval0``
     - Finished layout of run ``bs_sched_eval0`` in another checkout, ``415b7e2``
     - 5,000
     - 5 s
     - Pass
   * - ``bs_sched_eval2``
     - Finished layout of run ``bs_sched_eval2`` in another checkout, ``415b7e2``
     - 5,000
     - 5 s
     - Pass
   * - ``bs_sched_eval3``
     - Finished layout of run ``bs_sched_eval3`` in another checkout, ``415b7e2``
     - 5,000
     - 5 s
     - Pass
   * - ``bs_det_filter15``
     - Synthesis of run ``bs_det_filter15`` (``syn/unit.sh``), ``02b41bd``
     - 3,000
     - 115 s
     - Pass
   * - ``bs_desc_acc_sum``
     - Synthesis of run ``bs_desc_acc_sum`` (``syn/unit.sh``), ``02b41bd``
     - 4,000
     - 381 s
     - Pass
   * - ``bs_nms_fifo``
     - Synthesis of run ``bs_nms_fifo`` (``syn/unit.sh``), ``02b41bd``
     - 6,000
     - 79 s
     - Pass
   * - ``bs_msr_scale3``
     - Synthesis of run ``bs_msr_scale3`` (``syn/unit.sh``), ``02b41bd``, before the
       store change of ``415b7e2``
     - 9,000
     - 405 s
     - Failed, 20 errors. ``haar_rd.rsp_row_ok`` is X where the RTL gives 3 at cycles
       46 and 47, as in the scale 2 netlist of ``fd30933``, and from cycle 355 one bit
       of ``haar_rd.rsp_data`` is X in 18 Haar reads. Every control output stayed known
       and no other output differs. The causes are given below the table.
   * - ``bs_msr_scale3``
     - Synthesis of run ``bs_msr_scale3`` (``syn/unit.sh``), ``bb0e158``
     - 9,000
     - 277 s
     - Failed, 20 errors of the same two kinds as at ``02b41bd``. ``rsp_row_ok`` is X at
       cycles 46, 47, 4,430, 8,800 and 8,801, and one bit of the Haar data in 15 reads.
   * - ``bs_msr_scale3``
     - Synthesis of run ``bs_msr_scale3`` (``syn/unit.sh``), ``7265d9f``
     - 9,000
     - 380 s
     - Pass
   * - ``bs_msr_scale2``
     - Synthesis of run ``bs_msr_scale2`` (``syn/unit.sh``), ``7265d9f``
     - 9,000
     - 408 s
     - Pass
   * - ``bs_msr_scale4``
     - Synthesis of run ``bs_msr_scale4`` (``syn/unit.sh``), ``7265d9f``
     - 9,000
     - 805 s
     - Pass
   * - ``bs_msr_scale5``
     - Synthesis of run ``bs_msr_scale5`` (``syn/unit.sh``), ``7265d9f``
     - 9,000
     - 787 s
     - Pass
   * - ``bs_iig``
     - Synthesis of run ``bs_iig`` (``syn/unit.sh``), ``c7233ac``, with the frame
       refusal of ``80cb9c1``
     - 7,058
     - 57 s
     - Pass. The testbench pops every token in the cycle after it arrives, so no frame
       is refused in this run.
   * - ``bs_iig``
     - Synthesis of run ``bs_iig`` (``syn/unit.sh``), ``a7c25d0``, with the testbench
       of ``8ed4507``
     - 13,707
     - 106 s
     - Pass. Five frames are refused (11 ingress errors and 1 timing error in all),
       and every control output stays known. The RTL run gives the same result in
       13,708 cycles.
   * - ``bs_nms_fifo``
     - Finished layout of run ``bs_nms_fifo`` in another checkout, ``bb0e158``
     - 6,000
     - 155 s
     - Pass
   * - ``bs_adm``
     - Finished layout of run ``bs_adm`` in another checkout, ``bb0e158``
     - 405
     - 10 s
     - Failed, 22 errors, with the testbench before ``381a7fa``, which expected a
       ``QUEUE_DEPTH`` of 16 at the layout-build sizes while the run has the 64 of
       ``bs_top``. Candidates 56 to 59 were admitted where the testbench expected a
       full queue, and every later error followed from those four admissions.
   * - ``bs_adm``
     - Finished layout of run ``bs_adm`` in another checkout, ``bb0e158``
     - 1,148
     - 22 s
     - Pass with the testbench of ``381a7fa``, which fills a queue of 64: 156
       candidates, 115 admitted, 21 over the cell cap, 8 over the frame cap and 12 to a
       full queue. The RTL run (``make gate-rtl``) passes with the same counts in 50 s.
   * - ``bs_adm``
     - Synthesis of the same run (its ``1_2_yosys.v``), ``bb0e158``
     - 1,148
     - 13 s
     - Pass, with the same counts
   * - ``bs_sched_eval1``
     - Finished layout of run ``bs_sched_eval1`` in another checkout, ``bb0e158``
     - 5,000
     - 29 s
     - Pass
   * - ``bs_ori_weight``
     - Finished layout of run ``bs_ori_weight`` in another checkout, ``bb0e158``
     - 2,000
     - 25 s
     - Pass
   * - ``bs_desc_addr``
     - Finished layout of run ``bs_desc_addr`` in another checkout, ``bb0e158``
     - 4,200
     - 4 s
     - Pass
   * - ``bs_sched``
     - Synthesis of run ``bs_sched`` (``syn/unit.sh`` into a folder outside the
       checkout), ``a7c25d0``, 40,693 cells
     - 7,858
     - 162 s
     - Pass with the testbench of ``bd77665``: 176 dispatches and 15 drops, of which
       148 dispatches and 12 drops in the pool traffic, every pool cycle predicted.
       The RTL run (``make gate-rtl``) passes with the same counts in 31 s.
   * - ``bs_nms_solve_cof``
     - Finished layout of run ``bs_nms_solve_cof`` in another checkout, ``bb0e158``
     - 3,000
     - 291 s
     - Pass
   * - ``bs_nms_solve_quot``
     - Synthesis of the layout run ``bs_nms_solve_quot`` in another checkout
       (``GATE_PNR_DIR``), ``a7c25d0``
     - 3,000
     - 306 s
     - Pass
   * - ``bs_nms_solve_quot``
     - Finished layout of run ``bs_nms_solve_quot`` in another checkout, ``a7c25d0``,
       simulated before that run had written its final report
     - 3,000
     - 542 s
     - Pass
   * - ``bs_nms_rows``
     - Synthesis of run ``bs_nms_rows`` (``syn/unit.sh``), ``a7c25d0``, into a folder
       outside the checkout
     - 9,000
     - 238 s
     - Pass
   * - ``bs_det_filter15``
     - Finished layout of run ``bs_det_filter15`` in another checkout, ``a7c25d0``
     - 3,000
     - 471 s
     - Pass
   * - ``bs_det_filter21``
     - Finished layout of run ``bs_det_filter21`` in another checkout, ``a7c25d0``
     - 3,000
     - 82 s
     - Pass
   * - ``bs_det_filter27``
     - Finished layout of run ``bs_det_filter27`` in another checkout, ``a7c25d0``
     - 3,000
     - 527 s
     - Pass
   * - ``bs_ori_bin_cordic``
     - Finished layout of run ``bs_ori_bin_cordic`` in another checkout, ``a7c25d0``
     - 3,000
     - 43 s
     - Pass
   * - ``bs_adm``
     - Finished layout of run ``bs_adm`` in another checkout, ``bb0e158``
     - 1,149
     - 140 s
     - Pass with the testbench of ``d792355``, whose stimulus is driven clear of the
       checker's edge: 156 candidates, 115 admitted, 12 to a full queue
   * - ``bs_iig``
     - Synthesis of run ``bs_iig`` at ``a7c25d0`` in a folder outside the checkout
     - 13,708
     - 107 s
     - Pass with the testbench of ``d792355``
   * - ``bs_sched``
     - Synthesis of run ``bs_sched`` at ``a7c25d0`` in a folder outside the checkout
     - 7,858
     - 88 s
     - Pass with the testbench of ``d792355``: 12 drops in the pool traffic, every
       output predicted in 6,263 cycles
   * - ``bs_nms_solve_quot``
     - Finished layout of run ``bs_nms_solve_quot`` in another checkout, ``a7c25d0``,
       after that run had finished
     - 3,000
     - 1,860 s
     - Pass
   * - ``bs_wr``
     - Finished layout of run ``bs_wr`` in another checkout, ``a7c25d0``
     - not printed
     - 28 s
     - Pass
   * - ``bs_msr_scale5``
     - Finished layout of run ``bs_msr_scale5`` in another checkout, ``a7c25d0``
     - 9,000
     - 88 s
     - Pass
   * - ``bs_ori_final_cordic``
     - Finished layout of run ``bs_ori_final_cordic`` in another checkout, ``a7c25d0``
     - 3,000
     - 75 s
     - Pass

The store of scale 3 failed for two reasons, both flops without reset, and both are
fixed at ``7265d9f``. A start of frame sets the tag's ``fbase_valid`` three cycles
before its column count reaches the frame table, and the table was not reset. The first
read of each tag after reset therefore judged its columns from flops that had never
been written, which left ``rsp_row_ok`` X in the netlist where the RTL run gave 3. The
frame table is now reset, as the store specification already required. The X data bit
was HY bit 15 of Haar column -1 in the first Haar row after reset, written to the ring
once and then read back as live data. The Haar producer masks its two-column window at
the first column of a line, but synthesis folded that mask into the carry logic of the
response adders, so the window flops, never loaded yet, made the sign bit X. The window
is now reset. Both fixes add 123 cells to the 24,473 of the scale 3 synthesis, and the
17 store unit tests (``run_tests.py --filter '^msr_'``) pass at ``7265d9f``.

Every netlist that passed left reset with every control output known, and so did the
``bs_adm`` layout with the testbench before ``381a7fa``, whose errors were all of the
queue depth. The ``bs_msr_scale2``
netlist of ``fd30933`` did too but lost them in traffic, as above. The
``bs_det_read`` run first failed on a width in its own testbench: ``STIM_W`` was one
``POS_W`` too wide, so the reset bit it read back was always 0 and the netlist's valid
outputs were reported as raised in reset. The RTL run now checks ``STIM_W`` and
``RESULT_W`` against the ports. Not run: ``bs_nms``, ``bs_sri`` and ``bs_regs``, which
have no netlist of ``a501a23`` or later (the one full-size synthesis of ``bs_regs`` in
progress elsewhere did not finish in time), ``bs_desc_acc_prod`` and the filter sizes
21 to 51, whose netlists have not been made. ``make gate-rtl`` passed for all 19 runs of
``dv/gate/runs.txt`` on the RTL of ``791221d``, in 21 to 54 s each, and for the 15 runs
added since (the two halves of ``bs_desc_acc``, the filter sizes 15 to 51, the store
scales 3 to 5, ``bs_nms_fifo`` and the four evaluators) on the RTL of ``02b41bd``, in 67
to 294 s each on the loaded machine. At ``7265d9f`` the RTL runs of the four stores passed
within their ``make gate`` runs, and at ``bb0e158`` those of ``bs_adm``, ``bs_nms_fifo``,
``bs_sched_eval1``, ``bs_ori_weight`` and ``bs_desc_addr``, in 40 to 107 s each. With
the testbenches of ``bd77665`` and the RTL of ``a7c25d0``, the RTL runs of ``bs_adm`` and
``bs_sched`` passed in 50 and 31 s, and that of ``bs_sched_e3`` in 117 s. At
``a7c25d0`` the three suppression runs passed on the RTL in 29 to 109 s each. No top-level test
has run on a netlist yet. The netlist of the whole layout build and what it needs are
described below.

Top-level netlist
~~~~~~~~~~~~~~~~~

The whole layout build is synthesized in one run, with the configuration and file lists
of ``make pnr``::

   BS_NAME=bs_top_gate BS_PARAMS="NUM_STREAMS 2 NUM_ENGINES 1 MAX_WIDTH 320 DET_LANES 1" \
     NUM_CORES=2 syn/unit.sh bs_top synth

``make gate-top`` (``dv/gate/gate_top.sh``) takes its netlist from
``$(GATE_PNR_DIR)/bs_top_gate/results/asap7/bs_top_gate/base/1_2_yosys.v`` and runs two
steps, each under a memory cap of ``GATE_TOP_MEM_KB`` (8 GB unless set). A step that
cannot finish under the cap fails.

The first step builds the top-level testbench in Verilator with
``dv/top/tb_netlist.f`` and runs ``top_streams`` with seed 8 and ``+tlm``, the test that
``top_streams_layout`` runs on the RTL. Both streams carry two generated frames (128 and
64 pixels wide, 64 rows, weights 1 and 2) through detection, admission, the stores, the
engine and the writer into their rings, with AW and W ready 80 % of the time and write
responses 1 to 64 cycles late. Every record is compared byte for byte with the
transaction-level model, and the statistics of each stream with the model's counts. On
the RTL this test writes 20 and 7 records. The platform's sequential cell models are
UDP tables, which it replaces with ``dff.v`` for Verilator, so the netlist's flops come
from ``dff.v`` and ``syn/models/asap7_dff_verilator.v`` (the netlist's only flop,
``DFFHQx4``, which ``dff.v`` lacks), and the other cells from the combinational models
and ``empty.v``.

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
``m_axi_wvalid``, ``m_axi_wstrb``, ``m_axi_wlast``, ``m_axi_bready`` and ``irq``. APB reads of ``ID``, ``PARAM0``, ``PARAM1`` and ``STATUS`` follow, which must
give ``0x42535246``, ``0x00400712``, ``0x03200140`` and ``IDLE`` without ``pslverr``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - Figures
   * - Synthesis at ``02a3c75``
     - 805,053 cells, of them 612 macros (598 ``fakeregfile_128x64``, 12
       ``fakeregfile_32x46``, 2 ``fakeregfile_64x64``) and 116,257 flops, and
       279,216 um\ :sup:`2`. Yosys took 34 minutes 15 s (2,097 processor s) with a peak
       of 2.74 GB, under ``ulimit -v`` of 12 GB, and ``synth_check.txt`` reports no
       problem. The netlist is 115 MB. A first attempt was stopped in technology mapping
       when the machine ran out of memory beside two layout runs.
   * - Verilator, whole netlist
     - Not run to the end. Under the 8 GB cap Verilator had reached 7.66 GB after 6
       minutes of verilation when it was stopped from outside (``SIGTERM``), while the
       machine had under 2 GB free. Its front end took 615 MB for the 32,690 instances
       of the ``bs_norm`` netlist alone and 845 MB for a generated netlist of 50,000
       cells, about 17 KB an instance, so the whole netlist needs about 13 GB before its
       C++ is compiled. Hierarchical verilation (``--hierarchical``) of a generated
       netlist of four 20,000-cell blocks took 1.21 GB in its top-level pass, no less
       than a flat build.
   * - Icarus, whole netlist, 8 GB
     - ``iverilog`` stops with ``bad_alloc`` after 2 minutes 34 s at 7.99 GB. It had
       taken 337 MB for the ``bs_norm`` netlist alone, about 10 KB an instance.
   * - Icarus, whole netlist, 12 GB
     - ``iverilog`` took 2 minutes 44 s with a peak of 8.77 GB, and ``vvp`` 49 s with a
       peak of 3.08 GB. Fails: ``m_axi_awid``, ``m_axi_awaddr``, ``m_axi_awlen`` and
       ``m_axi_wlast`` are X from the third reset cycle on and stay X through the 20
       cycles and the four reads, while ``m_axi_awvalid`` and ``m_axi_wvalid`` are 0.
       Every other check holds: the valids and readies are 0 in reset, every other
       control output is known, and the four registers read as expected.
   * - RTL with ``BS_TB_NETLIST``
     - ``top_streams`` seed 8 passes on the RTL with the layout parameters as the
       defaults of a copy of ``bs_top``, built from ``dv/top/tb_netlist.f`` without the
       probes and checkers: 20 and 7 records, all matched, in about 68,000 cycles.
       The same RTL passes ``tb_top_gate`` in Verilator, in 38 cycles.

The four unknown outputs are driven straight from the heads of the writer's AW and W
FIFOs (``aw_head`` in ``bs_wr``, ``out_head.tag.last`` in ``bs_wr_wch``), whose storage
has no reset, so they hold X until the first burst is queued. AXI4 does not require
these signals to be known while their valid is low, and the unit testbench
``tb_wr_gate`` does not check them. The top-level check counts them as
control outputs and fails. The fix belongs in the RTL: reset the head entries, or drive
the payload to 0 while the FIFO is empty.

So the sign-off check on the top-level netlist is still open. Icarus needs a machine
with about 10 GB free and ``GATE_TOP_MEM_KB=12000000``, which ``dv/gate/gate_top.sh
icarus`` runs alone. Verilator needs about 16 GB, or a build that verilates the units
separately with less memory than 5.052's hierarchical mode takes. Until then records
are checked at gate level only by the unit testbenches.

Problems found
--------------

These are the problems in the RTL that the runs above show, worst first.

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - Unit
     - Where
     - Problem
   * - ``bs_engine``
     - ``rtl/ori``, ``rtl/desc``, ``rtl/norm``
     - 181,442 standard cells per engine, over the size that routes in about two
       hours here, so it must be laid out as the sub-units listed under Sub-units for
       layout.
   * - ``bs_wr``
     - ``rtl/wr/bs_wr.sv``, ``rtl/wr/bs_wr_wch.sv``
     - ``m_axi_awid``, ``m_axi_awaddr``, ``m_axi_awlen`` and ``m_axi_wlast`` are X after
       reset from X until the first burst, because they come from FIFO storage without
       reset (Top-level netlist).
   * - ``bs_sched``, ``bs_norm``
     - ``rtl/sched/bs_sched_pkg.sv`` (256 x 17), ``rtl/norm/bs_norm_tab_pkg.sv``
       (512 x 16)
     - Constant tables over 4,096 bits, inferred as read-only memories. They are
       legal, but they need ``SYNTH_MEMORY_MAX_BITS`` of 8,192.

Earlier problems of this table are fixed: the ``int_o`` tokens of ``bs_iig`` leave
with their pixels, the ``bs_iig`` line buffer is now 38
masked two-port RAMs per stream with registered and replicated write data, the
``bs_adm`` cell counts are in a two-port RAM, the ``bs_msr`` banks pack two words per
macro word, and ``bs_sched`` registers ``pop``. The ``bs_nms`` row RAMs are addressed
densely (stream times beats per row plus beat), which took them from 512 to 320
``fakeregfile_128x64`` tiles at full size. Yosys merged the octave 1 and octave 2
address registers, which are equal at full size, into one that drove 642 macro address
pins and failed floorplan timing by 4,596.6 ps at ``6bd00cc``. The RAM wrapper now takes
the address a cycle early and registers a copy per group of macro rows, kept from
merging, so no net loads more than 15 macro address pins. With ``make synth
SYNTH_UNITS=bs_nms`` at ``dcd9a08``, ``bs_nms`` has 164,717 cells, 376 macros and
591.1 ps of slack.

Yosys crash in the sub-pixel solve
----------------------------------

Yosys 0.69 used to crash in ``opt_clean`` on ``bs_nms`` and on every build that holds it,
by stack overflow with the default 8 MB stack and by running out of memory (19 GB)
without a stack limit. We bisected it on a copy of the unit's RTL. Only
``bs_nms_solve`` crashes on its own, and the trigger was the bit length of the
determinant in stage 13, which was registered as ``len13`` and loaded from a chain of
constants (``if (det_mag[i]) len = i + 1`` for every bit). Yosys's FSM detection takes
such a register for a state machine. The hierarchical ORFS flow runs coarse synthesis
twice, so the register is extracted and re-encoded a second time, and that leaves the
cells of stage 14 that read it (the subtracts ``len13 - 16`` and ``16 - len13``) with
inputs of zero width. The first ``opt_clean`` of the fine synthesis step then recurses
without end.

Stage 13 now registers the two shift amounts and their select instead of the bit
length, so the register is fed by arithmetic and is no longer taken for a state
machine. The logic is the same. Stage 13 is in ``bs_nms_solve_quot`` since the solve
was split, and neither half crashes. The front-end tests (``fe_blobs_single``,
``fe_four_streams``, ``fe_one_lane_blobs``, ``fe_octave1_blobs``,
``fe_reset_mid_frame``) and ``top_smoke`` pass after this change and after the one
below.

With the crash gone, the first timing of ``bs_nms`` (``syn/unit.sh bs_nms``, layout
parameters) missed by 1,681 ps, on the seven low bits of the reciprocal seed ``rcp0``
only. The seed was a function call with a signal index, which Yosys built as a 64-bit
divider of 86 cells in depth. The seeds are now a constant table of 128 entries built
at elaboration. The next worst endpoint of that run was a stage 4 product
(``u_solve/cp[0]``) at +202 ps. The unit with the table was timed at its full size by
``make synth`` (see Full-size synthesis).

Not run
-------

The following parts of sign-off have not been run: the layouts listed under Layout, Not
laid out, a finished layout of ``bs_iig``, a flat synthesis of the full-size build, a
gate-level run of the finished layout (``6_final.v``) of any unit or sub-unit but
``bs_det_sched``, the four evaluators, ``bs_nms_fifo``, both halves of the solve,
``bs_adm``, ``bs_ori_weight`` and ``bs_desc_addr``, a gate-level run of ``bs_det``,
``bs_msr`` or ``bs_engine``, and a top-level test on the netlist of the whole build
(``make gate-top``, whose Verilator step needs more memory than the machine has, see
Top-level netlist).
