# Balasore-SURF

Balasore-SURF is a SURF keypoint and descriptor engine for four tracking cameras. Each
camera streams 8-bit pixels on its own AXI4-Stream port and is never throttled. The
block builds integral images, detects Hessian maxima at six scales in two octaves,
admits points per stream under grid and frame caps, and dispatches them by weight to a
pool of orientation and descriptor engines. Every keypoint leaves as a 144-byte record
written by a 128-bit AXI4 manager into a ring owned by its stream. Software drives it
over APB4 and gets one interrupt per stream.

```
 s_axis[0..3]                                                     APB4      irq[0..3]
      |                                                             |           ^
      v                                                             v           |
 +---------+  integral rows  +--------+   +--------+   +--------+  +-------------+
 | bs_iig  |---------------->| bs_det |-->| bs_nms |-->| bs_adm |  |   bs_regs   |
 | x4      |                 | shared |   | shared |   | x4     |  | config,     |
 +---------+                 +--------+   +--------+   +--------+  | stats, irq  |
      | integral stream                                     | queue heads   +-------------+
      v                                                     v
 +---------+  watermarks    +----------------------------------------+
 | bs_msr  |--------------->| bs_sched: claims, deadlines, weighted  |
 | x4      |                | fair dispatch                          |
 +---------+                +----------------------------------------+
      ^ store reads                     | points
      |                                 v
 +---------+  samples  +--------+   +---------+   +---------+   +-------+
 | bs_sri  |---------->| bs_ori |-->| bs_desc |-->| bs_norm |-->| bs_wr |--> m_axi (AW, W, B)
 | crossbar|---------->| x3     |   | x3      |   | x3      |   |       |
 +---------+           +--------+   +---------+   +---------+   +-------+
```

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, one folder per unit, file lists `rtl/bs_<build>.f` |
| `dv/` | Testbenches, reference models, test lists and the test runner |
| `doc/` | Interface, specification, design review, test plan and known issues |
| `syn/` | Yosys checks, OpenROAD flow configuration and constraints |
| `sw/` | Register header for firmware |

## Builds

| Build | File list | Parameters |
|---|---|---|
| default | `rtl/bs_default.f` | 4 streams, 3 engines, 1280 x 800, two detector lanes |
| upright only | `rtl/bs_upright.f` | `ORIENT_EN=0` |
| one octave | `rtl/bs_octave1.f` | `OCTAVE2_EN=0` |
| layout | `rtl/bs_layout.f` | 2 streams, 1 engine, 320-pixel rows, one detector lane |

## Running

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with Yices,
Bitwuzla, btormc and ABC, and Python 3 with NumPy and SciPy. The test command is

```
bash .ci/run
```

It installs the Python packages of `dv/requirements.txt` and runs six make targets
through `dv/scripts/ci.py`, with as many jobs as `nproc` reports. lint, elab and formal
run alongside the tests, and coverage and mutants follow them. Each target's output is
kept in `build/ci`, and the run ends with one line `N passed, N failed` that adds up the
targets' own counts. A target that cannot finish (a missing tool, a crash, an undecided
proof, or the run's budget of 110 minutes) counts as failed. A test or target listed in
the failing tests of `doc/known_issues.rst` is reported and not counted.

| Target | What it runs | Counts |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the four builds | one per build |
| `make elab` | Yosys reads every build and checks for latches, loops, undriven and multiply driven nets | one per build |
| `make test` | The tests of `dv/tests.txt`, each Verilator build compiled once, all but four top-level builds with line and user coverage | one per test |
| `make coverage` | Merges the coverage files of the tests that passed in `make test`: 90% of lines and branches, and every cover point of the test plan | one per figure and cover point |
| `make formal` | The SymbiYosys tasks of `dv/formal/proofs.txt`, each in its own sby process, with its mode, depth and processor time | one per task |
| `make mutants` | The 54 rows of `dv/mutants/table.tsv` (at least four drawn for every unit, and one for each of the three properties), each applied to a copy, built as in `make test` with the objects of that build reused, and run against its catching test | one per row |

Verilator's C++ of the model is compiled with `-O1` and its runtime with `-O2`. The
run-once construction code is compiled without optimization. The unit builds and the
default top-level build have coverage. The other four top-level builds run the same RTL
under other parameters and add nothing to the merged figure, so they are compiled
without coverage (Test plan, Builds). Each compile takes one slot, so two builds share
two cores. The tests of the top-level testbench are static methods of one class, so that
Verilator compiles each as a function of its own instead of inlining them all into the
test's initial block, which gcc took about 170 processor seconds to compile in every
top-level build. The file lists of the mutation table keep their C++ in small files that
are not grouped, and `make mutants` builds each row as `make test` did and takes the
objects of that build, so a row compiles only the files that its fault changes (Test
plan, Mutation table).

| Run | Command | Time | Result |
|---|---|---|---|
| Two cores | `taskset -c 0,1 bash .ci/run` (`nproc` gives 2) in a clean clone at `d58147e`, with an empty `HOME` | 77.8 minutes (test 67.3, then coverage and mutants 10.6) | 280 passed, 0 failed |

The other six cores ran layout runs during that run, and gate-level runs in Icarus shared
its two cores for about 40 processor minutes, so the time is higher than the run needs
alone. lint, elab and formal ran one after another alongside the tests and took 2.3,
7.2 and 9.1 minutes. The test stage took 53.6 processor minutes of compiles in 31 builds
and 63.5 of test runs. Coverage was 98.9 % of lines and 99.1 % of branches. The commits
after `d58147e` change only documents. The same command took 68.8 minutes at `817c213`,
before the tests and proofs added since, and 99.1 minutes at `259d31a`, before the tests
became class methods and the formal tasks moved to faster engines. The compile times
of the run at `d58147e` were:

| Build | Coverage | Compile, processor seconds |
|---|---|---|
| `dv/top/tb_default.f` | yes | 392 |
| `dv/top/tb_one_engine.f` | no | 225 |
| `dv/top/tb_upright.f` | no | 249 |
| `dv/top/tb_octave1.f` | no | 233 |
| `dv/top/tb_layout.f` | no | 262 |
| 26 unit and model builds | yes | 1,855 |

A mutant row whose fault leaves Verilator's headers alone compiles one to four files and
takes 4 to 24 seconds. The nine rows that change a header, or build `dv/mutants/sri_gate.f`
for the first time, compile most of their build and take 31 to 182 seconds.

The proofs of `bs_ori` under reset in any cycle and of the upright point register came
after that run too. They add four formal tasks and 18 processor seconds, and four rules
of `bs_engine_sva` that check the upright point register in simulation.

The proofs of `bs_desc`, `bs_norm` and `bs_wr` under reset in any cycle came later still.
They add seven formal tasks and 68 processor seconds, and `make formal` then took 400
processor seconds for its 29 tasks.

Outside CI:

| Target | What it does |
|---|---|
| `make pnr` | OpenROAD flow on one unit of the layout build (`PNR_TOP`, `PNR_PARAMS`, `PNR_NAME`), then the sign-off checks of `syn/pnr_check.py` |
| `make synth` | Every unit of the full-size build synthesized on its own and timed after floorplan, added up by instance count (`syn/synth_units.sh`) |
| `make gate` | The netlists of the runs in `dv/gate/runs.txt` (units and layout sub-units) in Icarus with the ASAP7 cell models, from the run's layout if there is one (`GATE_PNR_DIR`), else from its synthesis. Whole units have directed testbenches, sub-units are compared cycle by cycle with vectors of the RTL, and every run checks the control outputs after reset from X |
| `make gate-rtl` | The same testbenches on the RTL in Verilator at the layout-build sizes, which also write the vectors of the sub-units |
| `make gate-top` | The synthesized layout build as a whole (`syn/unit.sh bs_top synth`, run `bs_top_gate`): `top_streams` against the transaction-level model in Verilator, then reset from X in Icarus, each under a memory cap (`GATE_TOP_MEM_KB`) |
| `make pnr-corners` | Worst setup and hold slack per corner of a finished `make pnr` run, then its sign-off checks again |

The layout build (2 streams, 1 engine, 320-pixel rows) is far over 40,000 cells, so
`make pnr` lays it out unit by unit from one configuration (`syn/config.mk`) and one
set of constraints (`syn/bs.sdc`), and the units over about 50,000 cells after global
routing as sub-units, which are modules of their RTL. The units, sub-units and their parameters are listed
in `doc/implementation.rst`.

## Features

- Four AXI4-Stream camera ports, 8-bit pixels, never throttled; ingress checks of line
  length, frame height and line period, counted per stream.
- Integral images with word-length reduction for the detector's line buffer and the full
  28-bit integral for the stores.
- One shared detector with Hessian responses at L = 9, 15, 21, 27 (every pixel) and 15,
  27, 39, 51 (every second pixel), rows scheduled by the time left before their window is
  overwritten; one or two output columns per clock.
- 3x3x3 maxima at the four middle scales with a fixed-point sub-pixel fit.
- Per-stream admission with grid-cell and frame caps and a threshold loop on the admitted
  count, four deadline-ordered queues per stream.
- Multi-scaled stores per stream and scale: scaled integral ring of 42 rows and Haar ring
  of 50 rows in four parity banks, reads checked against each slot's live flag and frame
  tag, border clamp and margins. In a frame cut short, points that need a row past the
  cut are dropped with a reason.
- Weighted fair dispatch over exclusive store claims with a per-point deadline check and
  a wait bound given by the weights; points that cannot finish are dropped with a reason.
- Engines sampling at 1/4096 of a cell, with orientation (109 Gaussian-weighted Haar
  samples, sliding pi/3 sector, CORDIC) and a rotated 24x24 descriptor with 4x4 overlapping subregions, normalized to
  int16; upright mode per stream.
- 128-bit AXI4 writer into per-stream rings with address windows, 4 KB splitting, up to 8
  bursts outstanding, ring switch at reconfiguration without losing records.
- APB4 registers with shadow sets armed at a start of frame, statistics per stream and
  per engine, three interrupt causes per stream, and `sw/bs_regs.h`.

## Measured results

Each figure names the test or target that measured it. Targets are the requirements'.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Cycles per oriented descriptor, one engine, steady state | at most 640 | 581 (580.6 at the top level) | `engine_ori_interval`, `top_perf_engine` (`make test`) |
| Cycles per record across the pool, four streams saturated | at most 214 | 193.5 | `top_perf_pool` (`make test`) |
| Pool utilization, one stream offered five times its share, weights 3, 1, 2, 2 | at least 0.90, no drop within the shares | 0.998 (overloaded at weight 3) and 0.982 (at weight 1), no drop within the shares | `top_share_high`, `top_share_low` (`make test`) |
| Matched points within 0.1 pixel of the float model | 0.99 | 0.999 to 1.000 (model), 1.000 (block) | `tlm_float_*`, `tlm_recall_*`, `top_accuracy` (`make test`) |
| Descriptor components within 2 LSB of the float model | 0.99 | 0.994 to 1.000 (model), 0.999 (block) | `tlm_float_*`, `tlm_recall_*`, `top_accuracy` (`make test`) |
| Matching recall against the float model at equal precision | within 0.03 | 0.004 to 0.015 on 241 to 727 correspondences per set | `tlm_recall_*` (`make test`) |
| Records bit-exact against the transaction-level model | all | all compared | top-level tests with `+tlm` (`make test`) |
| Faults of the mutation table caught | 30, at most 2 waived | 54 rows, at least four drawn for every unit and one for each property: 52 caught, 2 waived as equivalent | `make mutants`, `mutants.py run --discover` for the new rows |
| RTL lines and branches covered, test plan cover points | 90%, every point | 98.9% of lines and 99.1% of branches over the 165 tests of the builds with coverage at `d58147e`, the listed `tlm_float_texture` among them, every cover point reached | `make coverage` |
| Worst setup slack per unit of the layout build after floorplan, slow corner | 0 or more | +202 ps (`bs_wr`) to +779 ps (`bs_iig`) | `syn/unit.sh`, see `doc/implementation.rst` |
| Worst setup slack per unit of the full-size build after floorplan, slow corner | 0 or more | +125 ps (`bs_msr`) to +766 ps (`bs_engine`) | `make synth`, see `doc/implementation.rst` |
| Units through layout with every sign-off check | every unit | Twenty runs pass at the current RTL (`bs_det_filter` at L 9, 15, 21 and 27, `bs_det_sched`, the four `bs_sched_eval` runs, `bs_nms_fifo`, `bs_nms_solve_cof`, `bs_nms_solve_quot`, `bs_adm`, `bs_ori_weight`, `bs_ori_bin_cordic`, `bs_ori_final_cordic`, `bs_desc_addr`, `bs_wr`, the store scale `bs_msr_scale5` and the glue run `bs_msr_glue`), and `bs_regs` at an earlier commit. `bs_msr_scale2` failed twice (hold buffers unplaced at clock tree synthesis, then 24 overflowing edges in global routing) and `bs_iig` six times. The other units and sub-units are not laid out at the current RTL, a known issue | `make pnr`, see `doc/implementation.rst` |

## Status

Failing tests, missed targets and known limits are listed in `doc/known_issues.rst`.
