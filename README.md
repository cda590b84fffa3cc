# Hoddesdon-J2K

Hoddesdon-J2K is a JPEG 2000 Part 1 (ITU-T T.800) encoder IP in SystemVerilog.
It reads multispectral tiles from DRAM over AXI4, transforms, quantizes and
block-codes them on up to sixteen lanes, and writes a codestream back to DRAM.
Software drives it through an APB4 register slave with a queue of eight tile
jobs. The target is IHP SG13G2 at 64 MHz on one clock.

```
            APB4 ──► hd_ctrl ──► irq
                        │ tile tokens
   AXI A ◄──┬── hd_ingest ─► hd_dwt ─► hd_quant ──┐ block rows
            └── hd_cbsched ◄─────────────────────┘
                   │ dispatch, fill
                   ▼
            lanes ×16: hd_bpc ─► hd_mq ─► hd_rdhull
                   │ code bytes, pass tables
   AXI B ◄──┬──────┘
            ├── hd_rate ─► hd_t2 ─► hd_cs
            └───────────────────────┘ codestream
```

## Features

- APB4 register slave with a queue of eight tile descriptors, a status queue
  of eight entries, one level interrupt, abort, resume and flush, and
  performance counters (`doc/interface.rst`, `sw/hd_regs.h`).
- Validation of every descriptor against the build and the specification's
  limits, with a refusal reason in the status.
- Two AXI4 masters of 128 bits with round-robin arbiters per burst, read data
  routed by ID, and the reader and writer rules that keep a stalled client
  from holding a channel.
- Pixel fetch with DC level shift, RCT and ICT with Q24 constants; a shared
  2-D lifting engine for 5/3 and 9/7 (Q29 constants, shift-add products,
  13 fraction bits in the 9/7 words) over up to five levels, rows lifted
  vertically first.
- Deadzone quantizer (reversible and irreversible), ROI flag, and code-block
  layout in DRAM with readiness reports per block row.
- Code-block scheduler with a 32-entry reorder buffer, a two-entry queue per
  lane and least-loaded dispatch to 4 to 16 lanes. A lane's next block is
  fetched and started while the previous one finishes its pass table, and a
  block one or two coefficients wide is fetched one beat a row.
- Pass-parallel bit-plane coder with run mode and all six code-block style
  flags and a stripe-change window preload that keeps the passes' lag, an
  MQ coder with exact pass lengths, and a convex-hull unit with two
  pass-table buffers.
- Rate allocation by 16-step bisection with exact header dry runs,
  effective budgets, block state and an 8,192-entry pass cache, with every
  sweep in the tile's canonical order, a bounded fill step 1 with one exact
  check and an exact fill step 2 (one cut in up to four trials, each
  stepping the count down by the last overshoot, at most sixteen
  whole-pass trials), fill step 1's bound registered over five steps, the
  next precinct set up while a packet is walked, the marking operations of
  a threshold sweep read up to three blocks ahead and every clock of a
  sweep counted by cause; precinct geometry in a RAM table filled once a
  tile; a pipelined packet header coder taking one code-block contribution
  a clock, with its tag-tree levels in one-port banks and no per-tile node
  clear; all five
  progression orders over precincts; SOP and EPH; SIZ, COD, COC, QCD, QCC,
  RGN, SOT, SOD and EOC with tile-header rules for later tiles; tile-part
  split.
- Abort on AXI error responses and on request, with status entries for every
  tile in flight and resume or flush afterwards.
- The packet stage runs its walks as one stream of steps, gathers bodies
  and pass entries through two readers with deep buffers, takes two pass
  entries a clock and sends four segment lengths a beat, and finds the next
  packet of the position orders in a fixed number of clocks; the rate
  stage runs each fill trial over the one packet it changes, loads each
  pass table as a head sized from the read latency and a rest asked for as
  soon as the head's summary arrives, and walks the tile's layout while the
  tables load.
- `make memories` lists every RAM by unit with the macros the wrappers
  choose and their area against the budget.
- Not built yet: one walk a packet in the rate stage's sweeps, windows of
  a tile beyond the pass cache requested ahead, the cell and flop
  reductions of the rate and packet stages to their budgets, clean layouts
  of nine of the thirteen units and the gate-level top-level test.
  `doc/known_issues.rst` lists these and every failing test.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, with `rtl/hd_top.f` as the file list of the design and `rtl/hd_chk.f` for the bound checkers |
| `dv/` | reference model (`dv/model`), top-level testbench (`dv/tb`, `dv/top`), unit tests (`dv/unit`) |
| `doc/` | specification (`interface.rst`, `encoder.rst`), unit notes, verification plan, design review, known issues |
| `sw/` | `hd_regs.h`, the register header for software |
| `syn/` | synthesis, timing and layout scripts |
| `scripts/` | test runner, table generator, mutant script |

## Running

The test command is `make ci`, which runs lint, elaboration, the proofs, the
mutants, the tests on coverage builds and the coverage check, and prints the
wall and CPU seconds of each stage. `JOBS` sets the cores it uses (all of
them by default). `.ci/run`
installs the packages it needs (ffmpeg, OpenJPEG's tools, NumPy and
ccache, which serves the C++ objects of the mutant copies and the test
builds) and calls it.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build, the small build (4 coders, 16x16 blocks, one level) and a middle build (8 coders, 32x32 blocks, three levels) |
| `make elab` | Yosys with read_slang elaborates the three builds and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make test` | builds and runs every self-checking test of `dv/unit/*/tests.list`, `dv/top/tests.list` and `dv/top/top_small/tests.list`, builds and runs side by side on `JOBS` cores; `make test T=dwt` runs one folder or test; `COVERAGE=1` builds with line and user coverage |
| `make coverage` | merges the coverage data of the last `make test COVERAGE=1`, prints line and branch coverage of the RTL by unit and the cover points, and fails under 90% or on a missed cover point bin unless `dv/known_failures.list` names it |
| `make formal` | SymbiYosys proofs of `dv/formal/*.sby` |
| `make mutants` | applies each mutant of `dv/mutants.tsv` to a copy and runs its test, up to four at a time and never more than `JOBS` |
| `make perf` | the target-tile figures (lossless with one layer, 9/7 with sixteen budgeted layers, 64x64 and 32x32 blocks), the same at the workload's top (11.5 to 12 pairs a sample), back-to-back 64x64 tiles, lossless and 9/7, a target-size ROI tile beyond the pass cache, and 1,024 x 1,024 tiles of 16x16 blocks (one component) and of 64x64 blocks (three components) (outside CI) |
| `make regress` | the `regress.list` of every folder: longer top-level seed lists, top-level tests whose cases a CI test covers, the smoke cases and the middle build (outside CI) |
| `make synth` | Yosys and OpenSTA per unit (each unit flattened, `hd_dwt` with its hierarchy kept) with the memory table and the cell, flop and macro budgets, then the whole encoder timed from the unit netlists, at the slow corner; `make synth U=lane` runs one unit (outside CI) |
| `make pnr` | every unit, each whole, through the OpenROAD flow, one at a time on every core, with `syn/pnr_report.py` printing routed nets, DRC count, setup and hold slack at the slow and fast corners and the area; the encoder is past 40,000 cells, so it is laid out unit by unit, and one lane layout stands for all sixteen; `U=` runs one unit (outside CI) |
| `make gate` | the small build's gate-level netlist: reset from unknown values in Icarus, and one top-level test (outside CI; the test does not build in time yet) |
| `make memories` | every RAM and FIFO of a build by unit with depth, width, the macros chosen and their area, against the macro budget, from an elaboration of a few seconds (`B=small` or `B=mid` for the other builds; outside CI) |
| `make widths` | the fixed-point 9/7 and ICT constant widths against the 0.2 dB rule, by `scripts/dwt_width.py` (outside CI) |
| `make equiv` | SymbiYosys proofs that mutants M21 and M38 are equivalent to the design, also run first by `make mutants` |

Verilator 5.052, slang, Verible, Yosys 0.69 with read_slang, SymbiYosys,
Python 3 with NumPy, ffmpeg, OpenJPEG's `opj_decompress`, and Java with
Maven are needed. `.ci/run` fetches JJ2000 (`jai-imageio-jpeg2000` 1.4.0,
the third decoder of the top-level tests) into the local Maven repository.

## Measured results

The target-tile figures come from testbench-made 256 x 256 three-component
12-bit tiles (smooth fields with noise), five levels and a 100-cycle read
latency, four tiles a run, with the tile period taken over tiles 2 to 4.
Each row names the commit it was measured on. 749e0ba holds the RTL of the
previous revision and f8ab09b the same RTL with the four-trial cut in the
specification. 33ee00a holds the RTL before reference-grid coordinates at
full width, the rate stage's pass-table head reads, validation that ends at
the first settled refusal and the registered `irq`, and b15dcbc the RTL
before the rate stage's heads sized from the read latency and its layout
walk beside the load. Of `make perf` only `perf_lossless`, `perf_lossy`,
`perf_cb32`, `perf_cb32_lossless` and the two light-end lines were run
with the RTL of 33ee00a, and none since; c207dbe holds the rate
stage's marking read-ahead alone. Each `make perf` line of a target tile
fails on a missed target, and the misses are listed known failures. 375fdc6 came before the packet
stage's read-ahead, the rate stage's canonical sweeps and bounded fill
steps and the coder's stripe preload. The 5/3 tiles average 10.9
context-decision pairs a sample and the 9/7 tiles 10.1, and the worst-case
tiles 11.8 to 11.9. The rate and packet clocks run from
a tile's first pass-table read to its first packet-stage read, and from
there to its last codestream write response.

| Figure | Result | Make target |
|---|---|---|
| Steady-state tile period, lossless, 64 x 64 blocks (target at most 1.1) | 0.839 cycles a sample on commit 33ee00a and on commit 749e0ba, 0.906 on commit 2f81536 | `make perf` |
| MQ coders busy during block coding, lossless, 64 x 64 blocks (target at least 75%) | 74.2% on commit 33ee00a and on commit 749e0ba, missed (`perf_lossless` fails on it, listed) | `make perf` |
| MQ coders busy at the light end of the target workload, three back-to-back 64 x 64-block tiles, lossless at 8.39 and 9/7 with sixteen budgeted layers at 9.00 pairs a sample (target at least 75%) | 59.7% (tile period 0.821 cycles a sample) and 53.1% (0.780), missed (listed), with the RTL of commit 33ee00a | `make perf` (`perf_light_*`) |
| Steady-state tile period, lossless, 32 x 32 blocks (target at most 1.1) | 0.783 cycles a sample with the RTL of commit 33ee00a, 0.794 on commit 2f81536 | `make perf` |
| MQ coders busy during block coding, lossless, 32 x 32 blocks (target at least 75%) | 84.6% with the RTL of commit 33ee00a, 83.4% on commit 2f81536 | `make perf` |
| Rate and packet stage clocks a lossless tile, 64 x 64 blocks | 4,941 and 19,327 (0.025 and 0.098 a sample) on commit 33ee00a, 4,903 and 19,313 on commit 749e0ba | `make perf` |
| Rate and packet stage clocks a lossless tile, 32 x 32 blocks | 18,965 and 21,905 (0.096 and 0.111 a sample) on commit 2f81536 | `make perf` |
| Steady-state tile period, 9/7 with sixteen budgeted layers, 64 x 64 blocks (target at most 1.1) | 0.827 cycles a sample (162,598 clocks) on commit 33ee00a, with the rate stage at 139,022 clocks a tile (0.855 of the period, target at most 0.9), the packet stage at 59,272 and MQ busy 69.3% (missed); 0.798 cycles a sample (156,907 clocks) on commit 749e0ba, with the rate stage at 140,789 clocks a tile (0.897 of the period, target at most 0.9; load 3,818, base 3,640, bisection 107,643, fill step 1 13,241, fill step 2 6,026 in 40 trials, commit 4,908 on tile 3), the packet stage at 59,582 and MQ busy 69.6% (target at least 75%, missed) | `make perf` |
| Steady-state tile period, 9/7 with sixteen budgeted layers, 32 x 32 blocks (target at most 1.1) | 1.548 cycles a sample (304,257 clocks) on commit 33ee00a, missed, set by the rate stage at 304,497 clocks a tile (bisection 231,216 on tile 3), packet stage 121,574, MQ busy 74.8%; 1.527 cycles a sample (300,155 clocks) on commit c207dbe, set by the rate stage at 300,387 clocks a tile (an average bisection sweep 895.0 clocks: block beats 400.5, band beats 81.7, packet ends 42.3, window scans 337.2, set-up 11.4, drain 21.0), MQ busy 73.0%; 1.644 cycles a sample (323,138 clocks) on commit 749e0ba, set by the rate stage at 323,373 clocks a tile (bisection 250,752 on tile 3), packet stage 121,726, MQ busy 74.0%; 1.856 on commit 2f81536 and 2.054 on commit cc04a5e | `make perf` |
| Worst-case target tiles (11.8 to 11.9 pairs a sample), tile period and MQ busy: lossless 64 x 64 and 32 x 32 blocks, 9/7 with sixteen budgeted layers 64 x 64 and 32 x 32 blocks (targets at most 1.1 and at least 75%) | 0.894 and 75.1%, 0.843 and 85.6%, 0.968 and 67.9% (MQ busy missed; rate stage 0.774 of the period), 1.705 and 79.5% (period missed, set by the rate stage at 334,791 clocks a tile) on commit 10c4007 (testbench) with the RTL of f8ab09b | `make perf` (`perf_worst_*`) |
| Rate stage clocks, target-size three-component ROI tile of 32 x 32 blocks beyond the pass cache (14,892 passes, 9/7, sixteen budgeted layers, reported) | 4,342,748 (3,832,689 in bisection), whole tile 4,848,551 clocks, on commit 5f9e84e (testbench) with the RTL of f8ab09b | `make perf` (`perf_roi`) |
| Tile period, back-to-back 64 x 64 three-component lossless tiles | 1.562 cycles a sample on commit 749e0ba, with the packet stage at 2,418 clocks a tile and MQ busy 42.5% | `make perf` |
| Rate stage clocks, 54-block budgeted unit tile (`t2_budget_s15` tile 0) | 27,338 on commit 605fad6, 27,591 (20,520 in bisection) on commit 2626174, against 30,099 on commit 4e54045 | `make test T=t2_budget_s15` |
| Rate stage clocks against the bound C of the encoder specification, section 10.6: the 32 x 32 ROI tile of 5,029 passes at a 100-clock latency in the t2 testbench (`t2_roi_load_s82`) and at the top level as the port B interval against C + 131 (`rate_read_bound`), the one-column tile of four components and five levels at a 2-clock latency in the t2 testbench and at the ports (`t2_load_short_l2`, `rate_load_short`), an ROI-shaped unit tile within the pass cache (`t2_roi_cost_s76`), and beyond it (`t2_stream_cost_s78`) | 4,931 against 5,537 on commit d0e009d (5,041 on commit b15dcbc); 5,034 against 5,669; 738 against 884 and 869 against 1,015 (1,029 and 1,163 on commit b15dcbc); 78,550 against 171,238; 615,381 against 387,565, missed (listed) | `make test T=t2_roi_load_s82,rate_read_bound,t2_load_short_l2,rate_load_short,t2_roi_cost_s76,t2_stream_cost_s78` |
| Rate stage within the pass cache at read latencies of 1 to 100 clocks, random small tiles | no tile over C: 102 tiles of the CI lines `t2_load_*` (at most 83.7% of C) and 396 of the regression lines `t2_rg_load_*` (at most 80.6%) on commit d0e009d; at the ports, the 336 tiles of the `rate_bound_sweep_*` lines of CI and regression within C + 131, at most 89.3% of it, on commit d0e009d | `make test`, `make regress` |
| Rate stage clocks, one 1,024 x 1,024 one-component tile of 16 x 16 blocks, 9/7 with sixteen budgeted layers (reported only) | 5,967,703 clocks for layer 0 on commit 2f81536; the run ends on the testbench's CPU limit in layer 1, so the tile was not measured | `make perf` (`perf_big16`) |
| Bit-plane coder symbols a clock, 4 and 64 columns wide | 0.877 and 0.969 | `make test T=bpc` |
| Lossless tiles through the whole encoder, decoded by ffmpeg bit for bit and compared byte for byte with the reference model | every top-level test of the CI list passes except the listed known failures (three ffmpeg faults, the 9/7 accuracy of `lossy_0` and three one-layer tiles below 97% of their budgets, known issues, section 1) | `make test` |
| Tiles anywhere on the 32-bit reference grid (precincts past 2^16 cells, the grid's last code block, the last tile column, the position orders at the top of the grid, random origins), byte for byte with the model | every `grid_*` test of the CI list passes; ffmpeg and OpenJPEG refuse such grids, so the decoders read a twin moved down by a multiple of the largest precinct step | `make test` |
| Refusal of a descriptor that breaks a field rule, and the interrupt's clock | every rule of the refusal table refused with its reason, field rules within 2,000 clocks (136 to 152 seen); `irq` one clock after its cause and after a clearing write (`validate_fields`, `irq_clock`) | `make test` |
| Each layer's bytes at least 97% of its budget when the lossless size is larger | missed: 356 of 1,584 such layers of 800 random small tiles end below 97%, lowest 13.1%, by case in the known issues (section 3), on commit f50e6ec | `make regress` (`fill_sweep_*_400`) |
| ROI with bypass (shift 11, styles 0x01 and 0x05), decoded bit for bit by ffmpeg and JJ2000 | passes (`roi_bypass`) | `make test T=roi_bypass` |
| Budgeted tiles through the rate and packet stages against the model's thresholds, fill choices and packets, with each fill step 1 bound checked against an exact dry run | every `t2_*` test of the CI list passes | `make test` |
| 9/7 reconstruction against the double-precision model on the encoder's indices (rule: within 0.2 dB) | `lossy_0` (16-bit ICT, steps a quarter LSB) misses by 0.191 dB (listed); the eight random tiles of `lossy_random` in CI and the forty of `lossy_random_40` are within the rule wherever judged (30 of 40 judged; the others reconstruct exactly in the double model), on commit f08e833; 39 of 40 random tiles of the `lossy_0` kind within it by `scripts/dwt_width.py --tiles 40`, missed | `make test`, `make regress` |
| 9/7 and ICT constant widths against the 0.2 dB rule | Q29 lifting, Q24 ICT constants, 13 fraction bits in the words and a reciprocal of 2^36: the whole 0.2 dB at the finest steps over precisions 1 to 16, and 0.151 dB on the judged random tiles | `make widths` |
| SRAM macro area, default build (budget 45 mm²) | 41.80 mm² in 525 macros on this revision | `make memories` |
| SRAM macro area a lane (budget 1.5 mm²), `hd_rate` (8), `hd_t2` (5), `hd_dwt` (4) | 1.45, 7.87, 4.94 and 3.70 mm² on this revision, each within its budget | `make memories` |
| Lane cells, SRAM macros excluded (budget 60,000) | 52,873 (6,332 flops) on commit 44c3792, within budget | `make synth` |
| `hd_rate` and `hd_t2` cells and flops (budget 90,000 and 15,000 each) | `hd_rate` 160,014 and 21,337, `hd_t2` 117,663 and 16,947 on commit 00f50ec, over budget | `make synth` |
| Default build cells, SRAM macros excluded (budget 1.3 million) | 1,495,405 (206,446 flops), the lane on commit 44c3792 and the other units on 00f50ec, over budget | `make synth` |
| Worst setup slack at 64 MHz, slow corner, before placement | every unit and every inter-unit path met, the lane by +1.417 ns, `hd_rate` by +1.168 ns and `hd_t2` by +1.544 ns, +2.817 ns between units (hold down to -1.010 ns before placement), the lane and the whole encoder on commit 44c3792, the other units on 00f50ec | `make synth` |
| Layout at 64 MHz, slow and fast corners (every net routed, no DRC, no negative slack) | the four AXI arbiters routed clean (the write arbiter of port B with 18,340 nets, setup +3.411 and +7.850 ns, hold +0.149 and +0.068 ns, on commit 4c949ee); `hd_cs` and `hd_quant` failed in global routing with congestion, `hd_ingest` and `hd_dwt` did not finish in the session, the lane, `hd_ctrl`, `hd_cbsched`, `hd_rate` and `hd_t2` were not laid out; `make pnr` fails | `make pnr` |
| Gate level, small build | reset from unknown values in Icarus leaves every control output known; the top-level test on the netlist has not run | `make gate` |
| Scheduler ownership rule | proved by k-induction with two lanes; three properties bounded to 22 clocks | `make formal` |
| MQ interval register invariant and stuffing rule | proved by k-induction (depth 2) in 87 s on commit 953c9b3 | `make formal-mq` |
| Line and branch coverage of the RTL, whole CI test list (target 90%) | 98.9% of lines, 98.3% of branches on commit 37e911e | `make coverage` |
| Test plan cover points, whole CI test list | 127 of 127 bins on commit 37e911e | `make coverage` |
| CI from a clean clone, eight cores (limit 150 CPU-minutes) | 28.3 minutes and 148 CPU-minutes on commit 37e911e with an empty HOME (lint, elaboration and proofs 17, mutants 44, tests 86), 415 passed, 0 failed, ten listed known failures; 17.7 minutes and 77 CPU-minutes on commit f62d9b2 on another machine | `.ci/run` |
| Mutants | 31 rows: 27 killed, 2 proved equivalent (M21 and M38, `make equiv`), 2 waived (M01 and M31), none surviving | `make mutants` |

## Known issues

See `doc/known_issues.rst`.
