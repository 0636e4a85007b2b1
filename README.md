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

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys and Python 3
with NumPy and SciPy. The test command is

```
bash .ci/run
```

which installs the Python packages, then runs `make lint`, `make elab` and `make test`
and ends with a line `N passed, N failed`. The targets can be run alone:

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build |
| `make elab` | Yosys reads every build and checks for latches, loops, undriven and multiply driven nets |
| `make test` | Unit and top-level tests listed in `dv/tests.txt` |
| `make formal` | SymbiYosys proofs listed in `dv/formal/proofs.txt` |
| `make pnr` | OpenROAD flow, unit by unit: the layout build is over 40,000 cells (`PNR_TOP`, `PNR_PARAMS`) |
| `make synth` | Synthesis of the full-size build |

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
  of 50 rows in four parity banks, tag-checked reads, border clamp and margins.
- Weighted fair dispatch over exclusive store claims with a per-point deadline check;
  points that cannot finish are dropped with a reason.
- Engines with orientation (109 Gaussian-weighted Haar samples, sliding pi/3 sector,
  CORDIC) and a rotated 24x24 descriptor with 4x4 overlapping subregions, normalized to
  int16; upright mode per stream.
- 128-bit AXI4 writer into per-stream rings with address windows, 4 KB splitting, up to 8
  bursts outstanding, ring switch at reconfiguration without losing records.
- APB4 registers with shadow sets armed at a start of frame, statistics per stream and
  per engine, three interrupt causes per stream, and `sw/bs_regs.h`.

## Measured results

Each figure names the test or target that measured it. Targets are the requirements'.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Cycles per oriented descriptor, one engine, steady state | at most 640 | 581 (580.5 at the top level) | `engine_ori_interval`, `top_perf_engine` (`make test`) |
| Cycles per record across the pool, four streams saturated | at most 214 | 193.5 | `top_perf_pool` (`make test`) |
| Pool utilization, one stream at five times its share | at least 0.90 | 0.805 | `top_share` (`make test`), a known issue |
| Matched points within 0.1 pixel of the float model | 0.99 | 0.999 to 1.000 | `tlm_float_*`, `top_accuracy` (`make test`) |
| Descriptor components within 2 LSB of the float model | 0.99 | 0.83 to 0.97 | `tlm_float_*`, `top_accuracy` (`make test`), a known issue |
| Matching recall against the float model at equal precision | within 0.03 | within 0.03, except 0.08 on one 25-match set | `tlm_float_*` (`make test`) |
| Records bit-exact against the transaction-level model | all | all compared | top-level tests with `+tlm` (`make test`) |
| Faults of the mutation table caught | 30, at most 2 waived | 26 caught, 1 waived, 3 survive | `mutants` (`make test`) |
| RTL lines and branches covered | 90% | 99.5% and 97.6% | `make coverage` |
| Worst setup slack per unit after floorplan, slow corner | 0 or more | -1,114 ps (`bs_iig`) to +690 ps | `syn/unit.sh`, see `doc/implementation.rst` |

## Status

Failing tests, missed targets and known limits are listed in `doc/known_issues.rst`.
