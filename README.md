# Balasore-SURF

Balasore-SURF is a SURF keypoint and descriptor engine for four tracking cameras. Each
camera streams 8-bit pixels on its own AXI4-Stream port and is never throttled. The
block builds integral images, detects Hessian maxima at six scales in two octaves,
admits points per stream under grid and frame caps, and dispatches them by weight to a
pool of orientation and descriptor engines. Every keypoint leaves as a 144-byte record
written by a 128-bit AXI4 manager into a ring owned by its stream. Where software turns
it on, every record is also matched against the keypoints of its stream's previous frame
near its position, and a 16-byte match entry goes into a second ring of the stream.
Software drives it over APB4 and gets one interrupt per stream.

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
                                                  records, commits |  ^ match entries
                                                                   v  |
                                                           +---------------------+
                                                           | bs_match: frame     |
                                                           | regions, buckets,   |
                                                           | compare engine      |
                                                           +---------------------+
```

This is release 1.1 of the block, and its `VERSION` register reads `0x00010001`. Where
the block falls short of the requirements is listed in Known issues.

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
- Previous-frame matching per stream: the first `MATCH_PTS` records of each frame are
  kept in three frame regions with a bucket index, and each record of the next frame is
  compared in int8 with the keypoints within a radius, one candidate per clock, at most
  `VISIT_MAX` of them. Entries give the best and second-best distance, the ratio test and
  the best match's ring index, in ring order, into a match ring with its own window
  check, full rule and statistics.
- APB4 registers with shadow sets armed at a start of frame, statistics per stream and
  per engine, four interrupt causes per stream, and `sw/bs_regs.h`.

## Builds

| Build | File list | Parameters |
|---|---|---|
| default | `rtl/bs_default.f` | 4 streams, 3 engines, 1280 x 800, two detector lanes |
| upright only | `rtl/bs_upright.f` | `ORIENT_EN=0` |
| one octave | `rtl/bs_octave1.f` | `OCTAVE2_EN=0` |
| layout | `rtl/bs_layout.f` | 2 streams, 1 engine, 320-pixel rows, one detector lane, `MATCH_PTS` 256 |

The layout build is far over 40,000 cells, so `make pnr` lays it out unit by unit from
one configuration (`syn/config.mk`) and one set of constraints (`syn/bs.sdc`). The units
over about 50,000 cells are laid out as sub-units, which are modules of their RTL, and
their remaining logic as a glue run. The 45 runs are listed in `syn/pnr_runs.txt`, and
`make pnr` runs them several at once, checks each with `syn/pnr_check.py` and fails if
any run misses a check. The units, sub-units and their parameters are given in
Implementation, Sub-units for layout.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, one folder per unit, file lists `rtl/bs_<build>.f` |
| `dv/` | Testbenches, reference models, test lists, proofs, mutation table and scripts |
| `doc/` | Design, interface, unit specifications, reference models, design review, test plan, implementation and known issues |
| `syn/` | Yosys checks, OpenROAD flow configuration, constraints and sign-off checks |
| `sw/` | Register header for firmware (`sw/bs_regs.h`) |

## Running

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with Yices,
Bitwuzla, btormc and ABC, Icarus Verilog 13, the OpenROAD flow scripts with the ASAP7
platform, and Python 3 with NumPy and SciPy. The test command is

```
bash .ci/run
```

It checks that the tools are on the path, installs the Python packages of
`dv/requirements.txt` and runs `make ci`, which ends with one line `N passed, N failed`.
The make targets are:

| Target | What it runs | In CI |
|---|---|---|
| `make lint` | Verilator `-Wall` and slang on the four builds | yes |
| `make elab` | Yosys reads every build and checks for latches, combinational loops, undriven and multiply driven nets | yes |
| `make test` | The unit, model and top-level tests of `dv/tests.txt` | yes |
| `make coverage` | Merged line, branch and cover point coverage of the tests that passed | yes |
| `make formal` | The SymbiYosys tasks of `dv/formal/proofs.txt` | yes |
| `make mutants` | The rows of `dv/mutants/table.tsv`, each against its catching test | yes |
| `make ci` | The six targets above with one closing count (`dv/scripts/ci.py`) | yes |
| `make pnr` | OpenROAD flow on every run of `syn/pnr_runs.txt` (`PNR_RUNS` names some), each followed by the sign-off checks of `syn/pnr_check.py`, with one closing count | no |
| `make pnr-run` | OpenROAD flow on one module by hand (`PNR_TOP`, `PNR_PARAMS`, `PNR_NAME`, `PNR_GLUE`), then its sign-off checks | no |
| `make pnr-corners` | Worst setup and hold slack per corner of a finished `make pnr` run, then its sign-off checks again | no |
| `make pnr-synth` | Synthesis of the whole layout build with its cell report | no |
| `make synth` | Every unit of the full-size build synthesized on its own and timed after floorplan (`syn/synth_units.sh`) | no |
| `make gate` | Netlists of the runs in `dv/gate/runs.txt` in Icarus with the ASAP7 cell models, with a check of the control outputs after reset from X | no |
| `make gate-rtl` | The same testbenches on the RTL in Verilator, which also write the vectors that the sub-unit netlists are compared with | no |
| `make gate-verilator` | The `make gate` netlists in Verilator, rewritten with one statement per cell as for `make gate-top`, with the time and peak memory of each step | no |
| `make gate-top` | The synthesized layout build as a whole (`syn/unit.sh bs_top synth`, run `bs_top_gate`): `top_streams` and `top_match_streams` against the transaction-level models in Verilator, then reset from X in Icarus | no |
| `make gate-cells` | Every ASAP7 cell that `gate-top` and `gate-verilator` rewrite, in both forms side by side in Icarus over every input combination, the flops over random D and clock sequences. Passes at `c0c1071` on 169 combinational cells (7,876 combinations) and 4 flops in 1 s | no |

What each CI target counts, its budget and the time of a full run are given in Test
plan, Continuous integration. The layout, synthesis and gate-level flows are described
in Implementation.

## Measured results

Targets are the requirements' and, for matching, those of its specification. Each figure
names the make target and test that measured it and the commit at which it was
recorded. Figures of release 1.0 that the matcher does not touch keep their commit.

| Figure | Target | Measured | Make target and test | Commit |
|---|---|---|---|---|
| Cycles per oriented descriptor, one engine, steady state | at most 640 | 581 | `make test`, `engine_ori_interval` | `a6a5848` |
| The same at the top level, B latency 300 | at most 640 | 580.6 | `make test`, `top_perf_engine` | `31371f6` |
| Cycles per record across the pool, four streams saturated | at most 214 | 193.5 | `make test`, `top_perf_pool` | `cb65544` |
| Pool utilization with one stream overloaded, weights 3, 1, 2, 2 | at least 0.90, no drop within the shares | Missed on small frames. On 320 x 128 frames with the other streams offered their full shares, 0.993 with the overloaded stream at weight 3 offered 2.35 shares and 0.985 at weight 1 offered 5.09 shares. On 128 x 64 and 64 x 64 frames with the others offered 0.60 of their shares, 0.925 at weight 3 (3.88 shares) and 0.907 at weight 1 (5.08 shares) at the seeds of the suite, 0.853 to 0.926 and 0.871 to 0.914 over 12 other seeds, and 0.793 to 0.848 at weight 3 on the one-octave build. No drop within the shares in any run (Known issues) | `make test`, `top_share_high`, `top_share_low`, `top_share_small_high`, `top_share_small_low`, `top_share_small_high_octave1` | `03a5712` |
| Matched points within 0.1 pixel of the float model, model | 0.99 | 0.9992 to 1.0000 on 1,144 to 6,142 points per set | `make test`, `tlm_float_*`, `tlm_recall_*` | `b8e5271` |
| Descriptor components within 2 LSB of the float model, model | 0.99 | 0.9916 to 1.0000 | `make test`, `tlm_float_*`, `tlm_recall_*` | `b8e5271` |
| Matching recall against the float model at equal precision | within 0.03 | 0.000 to 0.014 on 549 to 799 correspondences per set | `make test`, `tlm_float_*`, `tlm_recall_*` | `b8e5271` |
| Points within 0.1 pixel and components within 2 LSB, block | 0.99 | 1.000 and 0.999 | `make test`, `top_accuracy` | `a6a5848` |
| Records bit-exact against the transaction-level model | all | all compared | `make test`, top-level tests with `+tlm` | `37cf4cd` |
| Match entries bit-exact against the matcher model | all | all compared, in the 45 `top_match_*` tests, and every entry equals the model in all of them | `make test`, `top_match_*` | `e2585fb` |
| Compare engine cycles per query, one bucket of 200 keypoints, `VISIT_MAX` 128 | at most visits + 16 (144) | 142 at most, 139.9 on average over 16 queries | `make test`, `match_engine_one_bucket` | `b09c087` |
| The same at the top level, 240 keypoints in one bucket | at most visits + 16 | 134 per query over 15 back-to-back queries | `make test`, `top_match_capped` | `37cf4cd` |
| Record targets with matching on every stream, `VISIT_MAX` 128 | 640, 214, 0.90 | 580.6, 193.4, 0.998 and 0.985 | `make test`, `top_perf_engine_match`, `top_perf_pool_match`, `top_share_high_match`, `top_share_low_match` | `6524650` |
| int8 best match equal to the exact int16 best match, ratio-passing queries, model | 0.99 | 1.000 on 426 to 994 queries per set | `make test`, `tlm_match_*` | `2be1dce` |
| Precision and recall of ratio-passing matches against the homography, model | within 0.02 of the float matcher | within 0.003 (precision) and 0.003 (recall) on 430 to 1,084 correspondences per set | `make test`, `tlm_match_texture`, `_mixed`, `_blobs`, `_small`, `_upright` | `2be1dce` |
| int8 best match equal to the exact int16 best match, ratio-passing queries, block | 0.99 | 1.000 on 1,949 and 1,828 queries | `make test`, `top_match_sequence`, `top_match_sequence_2` | `1424397` |
| Precision and recall of ratio-passing matches against the homography, block | within 0.02 of the float matcher | precision 0.952 and 0.932 (float matcher 0.952 and 0.931), recall 0.913 and 0.934 (equal to the float matcher's) on 2,032 and 1,822 correspondences | `make test`, `top_match_sequence`, `top_match_sequence_2` | `1424397` |
| RTL lines and branches covered per unit, cover points of the test plan | 90 % in every unit, every point | 5,134 of 5,136 lines and 1,642 of 1,645 branches over 321 tests, every unit at least 99.4 % of lines and 98.6 % of branches, the matcher, the writer and the registers fully covered, every cover point of the test plan reached | `make coverage` | `5bc0659` |
| Faults of the mutation table caught | 30, at most 2 waived | 81 rows: 78 caught, 1 proved equivalent by eqy, 2 waived as equivalent | `make mutants` | `5bc0659` |
| Worst setup slack per unit of the full-size build after floorplan, WC | 0 or more | +157.0 ps (`bs_msr`) to +765.7 ps (`bs_engine`), +223.5 ps for `bs_match`, 2,415,244 cells and 6,243 macros in all | `make synth` | `bb5cb39` for `bs_match`, `525495e` for `bs_wr`, `bs_regs` and `bs_sched`, `e80a19f` for `bs_nms`, `f14b57a` for the others |
| Layout runs through every sign-off check | every unit | `make pnr` lays out the 45 runs of `syn/pnr_runs.txt`. With a `BUFx2` driving every input and 10 fF on every output, 31 runs pass at the current RTL and configuration, 20 of them at `f4cc0de` and `f7434d8`. 13 runs passed at earlier commits only with an ideal input edge and no load and were not laid out again, and `bs_nms_solve_cof` has not been laid out since `e80a19f` changed it, so `make pnr` is not shown to pass as a whole (Known issues, Layout runs not made again) | `make pnr` | per run, Implementation, Layout runs |
| Matcher and writer netlists against the RTL, reset from X | every cycle equal, control outputs known | `bs_match` passes on its synthesis of the layout build (78,067 cells, 144 macros), `bs_match_dist` and `bs_wr` on their finished layouts | `make gate`, `tb_match_gate`, `tb_match_dist_gate`, `tb_wr_gate` | `ffebacd` for `bs_match`, `fc6dff8` for `bs_wr`, `fe57cf5` for `bs_match_dist` |
| Synthesized layout build, top-level tests | records and entries bit-exact against the models | `top_streams` seed 8 and `top_match_streams` seed 65 pass on 900,081 cells with 756 macros, every record and entry equal to the models | `make gate-top GATE_TOP_MEM_KB=12000000`, Verilator step | `ffebacd` |
| Synthesized layout build, reset from X with every control output known | every control output known | passes on the same netlist | `make gate-top GATE_TOP_MEM_KB=12000000`, `tb_top_gate` in Icarus | `ffebacd` |

The match accuracy figures of the block are taken from its own records and entries,
read back from memory after four-stream runs of generated homography sequences.
