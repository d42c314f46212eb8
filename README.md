# Talavera-DBS

Talavera-DBS is a Doppler-beam-sharpening imaging subsystem for one 3-TX,
4-RX corner radar, written in SystemVerilog for one 333 MHz clock on ASAP7.
It takes the radar's ADC stream and, every frame, writes a polar DBS image, a
world-aligned grid and a moving-target list to DRAM through one AXI4 master,
and reports each frame as a record in a descriptor ring with an interrupt.

```
 s_axis ─► ingest ─► itfm ─► rfft ─► cube writer ─┐            AXI4 master
                                                  ├─► dma ◄──► DRAM
 cube reader ─► dfft ─┬─► cfar ──┐                │
                      └─► dbf  ◄─┘─► cell map ────┤
                          detections ─► ego       │
 cell map reader ─► dbsm ─┬─► row splat ─► image ─┤
                          ├─► grid ─────────► grid┤
                          └─► movers ───────► list┤
 s_axil ─► ctl (registers, contexts, sequencer, records, irq) ─► o_irq
```

## Documents

| Document | Content |
|---|---|
| doc/interface.rst | Ports, registers, memory formats, arithmetic, ordering rules |
| doc/architecture.rst | Units, two-lane pass 1, frame context, budgets |
| doc/design_review.rst | Review findings with their fixes and tests |
| doc/known_issues.rst | Open failures, missed targets and features not built |
| doc/test_plan.rst | Corner cases, watchdog, lost-response and skid tests, cover points |
| sw/tdbs_regs.h | C register header |

## Layout

| Folder | Content |
|---|---|
| rtl/ | Units (`tdbs_*.sv`), package (`pkg/`), primitives (`common/`), behavioural macro models (`macros/`), file lists `tdbs.f` (simulation) and `tdbs_syn.f` (synthesis) |
| dv/ | Reference model (`model/`), scene generator (`scene/`), top-level testbench (`tb/`), unit testbenches (`units/`), test inputs (`tests/cases/`) |
| syn/ | OpenROAD flow configuration and constraints for ASAP7 |

## Features

- ADC stream ingest with frame delimiting by index and time, sequence
  checking, missing, duplicate, backward, short, long, CRC and clipped chirps,
  per-RX DC removal with its estimate kept across frames, and
  input-overflow drop.
- Interference mitigation with burst flags against each chirp's own median
  and first-quartile levels per RX, an 8-sample raised-cosine taper, and a
  whole-chirp rule against a running level per RX kept across frames (on
  after reset).
- Range FFT of 128 to 512 points (radix-2² SDF with the lone radix-2 stage
  first, one sample a cycle) and the corner turn through DRAM with a 16-slot
  reorder buffer.
- Two-lane pass 1: Doppler FFT of 32 to 256 points, NCI and log2 power,
  OS/CA CFAR with a cap of 1,024 detections, calibration, TDM motion
  correction, 32-bin beam transform with three alias hypotheses and an
  interpolated peak, and the cell map.
- Ego estimator: CAN speed and yaw rate at the mount point, 64-hypothesis
  RANSAC held to a reference velocity (the CAN velocity when fresh, the last
  good result when stale, the CAN speed for straight-line motion when only
  the yaw rate is stale), two least-squares refits, fusion, a CAN speed
  gate whatever the yaw freshness, staleness, jump and disagreement gates,
  CORDIC speed and heading, a radar yaw rate while CAN yaw is stale, an
  unwrap prediction from a fresh CAN speed alone, health word, and a pose
  velocity with its source on every frame.
- Pass 2: shared Doppler unwrap, 1/v_s, double-rotation CORDIC arcsine, ±
  resolution, mover classification at any speed, fractional splat into the
  600-bin polar row, target list.
- World-aligned scrolling 256 × 256 grid in one-port RAM with pose
  integration on every frame (the ego result, the CAN velocity or the last
  good result, with the source in the quality word), decay, and restart
  after a dropped frame or when no velocity is known.
- AXI4 master with 16 reads and 16 writes outstanding and a response
  timer per burst, flushes of any length held in dma and dbf until their
  writers are idle, descriptor ring with ownership, no frame before a ring is
  set up, record queue, drops with reasons, watchdogs per stage, quality
  word, interrupt, staged configuration with COMMIT, double-banked tables,
  soft reset.

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, and
Python 3.11 with cocotb 2.1.0, cocotbext-axi 0.1.28, NumPy, SciPy, pytest and
pytest-xdist in a virtual environment under `build/`.

```
make venv        # Python environment
make lint        # Verilator -Wall and slang on each file list
make elab        # Yosys elaboration checks, and the block-pin list
                 # against the elaborated top
make test        # model tests, unit and top-level testbenches
make formal      # SymbiYosys proofs
make mutants     # mutation campaign (deliberate test bugs on copies)
make latency     # end-of-frame latency at 128 x 64 x 12
make test-long   # top-level cases and proofs too long for CI
make coverage    # the tests on coverage builds, code and functional coverage
make fcov        # functional bins alone, on plain builds of the top level
make coverage-ci # CI form of make coverage, every test once
make synth       # ASAP7 synthesis, units in parallel joined under the top,
                 # only the units whose RTL changed again
                 # (DESIGN_NAME=tdbs_<unit> for one unit alone)
make sta         # slow-corner timing of the synthesized netlist
make pnr         # OpenROAD layout of one unit (DESIGN_NAME=tdbs_<unit>)
make pnr-report  # routed timing, size and DRC of that layout
make gls         # the unit's own test on its routed netlist in Icarus
make gls-top     # the whole-block netlist from X, and one frame on it
```

The test command, which CI runs through `bash .ci/run` after installing what
it needs, is:

```
make lint elab coverage-ci && make formal && make mutants MUTANT_JOBS=3
```

`make coverage-ci` takes the place of `make test` in CI and runs each of its
tests once. The unit and model tests run on line and branch coverage builds,
and the top-level cases run on the plain build with their functional bins,
the two sessions side by side. The target fails on a failing test, on a unit below 90 % of its lines or
branches after the exclusions, on a functional bin that no case hits, and on
a missing coverage file, a unit without data or an exclusion that matches no
coverage point.

On a machine with fewer than three cores the mutants run with one job a
core. Model builds copy Verilator's runtime objects from `build/objcache`
once they have been compiled.

## Results

The main measured figures are listed below. doc/known_issues.rst gives every
figure with the make target that measured it, the synthesis of each unit,
and the open issues.

| Item | Target | Measured | Make target |
|---|---|---|---|
| End-of-frame latency, 128 × 64 × 12 | 287,626 cycles | 96,977 cycles | `make latency` |
| Ego speed and heading, 200 frames, CAN fresh | 0.1 m/s, 0.5° RMS | 0.021 m/s, 0.121° | `make test` |
| Ego beside a jam of 60 % movers, CAN fresh | 0.1 m/s, 0.5° RMS | 0.030 m/s, 0.159° | `make test` |
| Ego beside a jam 8 m/s away, CAN stale | no frame good beyond the gate | none | `make test` |
| Grid heading in a turn with CAN yaw stale | 0.5° | 0.120° worst | `make test` |
| Grid alignment, CAN fresh, three frames not good | 2 cells | 1.41 cells worst (pose within 0.13 cell) | `make test` |
| Ego at 25 m/s, one TX, CAN yaw stale from reset | every frame after the first good, 0.1 m/s | every frame good, 0.017 m/s worst | `make test` |
| Mapper azimuth, 256 loops, 20 dB, 10 m/s, two sets of scene seeds | 0.25° RMS | 0.031° and 0.031° (0.055° at the reset ATOL) | `make test` |
| Mapper azimuth through the whole block, one frame, its own ego result | 0.25° RMS | 0.259°, missed (ego speed 1.1 % low) | `make test-long` |
| Arcsine against double precision | 0.01° | 0.000603° | `make test` |
| Noise-floor rise with one 20 dB burst a chirp | 3 dB | −0.1 dB at most | `make test` |
| Noise-floor rise, 20 dB burst over 45 % of every chirp on all RX | 3 dB | −6.8 dB | `make test` |
| Noise-only full-size frames flagged, 3.6 and 206 LSB RMS | under 1 % | 0 of 150 each | `make test` |
| Whole-block slow-corner timing before placement | 3.0 ns | +1,276.0 ps, no failing endpoint, 1,105,543 cells, on the RTL before the latest repairs | `make synth sta` |
| Line and branch coverage per unit, on its unit testbenches | 90 % | at least 98.5 % of lines and 97.7 % of branches after exclusions | `make coverage-ci` |
| Functional coverage bins | every bin | 92 of 92 | `make coverage-ci` |
| Layout of the units below 60,000 cells | no violation | tdbs_ingest, tdbs_cfar, tdbs_dma and tdbs_ctl: all nets routed, 0 DRC, worst setup +313.9, +209.8, +138.3 and +182.5 ps (WC), worst hold +26.6, +9.1, +4.0 and +40.1 ps (BC), hold from block pins +45.4, not checked, +75.3 and +79.6 ps (BC); tdbs_cube −26.3 ps WC after global routing, missed (detailed route beyond 24 GB); tdbs_grid not laid out | `make pnr pnr-report` |
| Layout of the sub-unit designs of the six larger units | no violation | 32 of 41 designs clean (doc/known_issues.rst, section 2.4) | `make pnr pnr-report` |

## Status

This is not a release. Every unit runs at the top level under the top-level
testbench, and every feature listed above is exercised by a top-level test.
Four unit layouts (tdbs_ingest, tdbs_cfar, tdbs_dma and tdbs_ctl) have
finished clean at full size, tdbs_ingest, tdbs_dma and tdbs_ctl on their
current RTL with the block's minimum input delay on every input that a
block pin drives with no flop between.
tdbs_ingest and tdbs_ctl pass their unit benches on their routed netlists.
32 of the 41 sub-unit designs of the six larger units have finished clean,
among them every sub-unit of tdbs_ego, all laid out before the block-pin
delays. tdbs_cube missed setup by 26.3 ps at WC after global routing, on
its column output, and its detailed route does not fit in the machine's
24 GB; tdbs_grid has not been laid out on its current RTL. The whole block
was synthesized and timed on the RTL before the
repairs of missing-chirp runs, record-body errors, answered-burst time-outs
and registered cube outputs, and its netlist leaves reset from X with every
control output known; no frame has run on the whole netlist. The figures of
each layout are in doc/known_issues.rst (section 2.4, `make pnr-report`),
which also lists every other weakness.

## Physical design

`make pnr` takes one design at a time, named by `DESIGN_NAME`, through the
stock OpenROAD flow with `syn/config.mk` and the one constraint file
`syn/constraint.sdc`. The constraint file applies the whole-block budget to
`tdbs_top` and the unit budget to every other design. The six units below
60,000 cells (tdbs_ingest, tdbs_cfar, tdbs_dma, tdbs_ctl, tdbs_cube and
tdbs_grid) are laid out whole at full size. tdbs_ego, tdbs_itfm, tdbs_dbsm,
tdbs_rfft, tdbs_dfft and tdbs_dbf are too large for a 24 GB machine whole and
have no size parameters, so they are laid out by sub-unit. Each sub-unit
design is a module of the unit's RTL, elaborated with the parameters of its
instance, and none but tdbs_dbf_front is above 41,000 cells. The 22 arcsine
CORDIC stages of tdbs_dbsm differ only in their shifts and angle constant, so
the largest (`ITER` 5) stands for all of them. The FFT stages differ in their
delay memory and rotator, so each is laid out under a `DESIGN_NICKNAME` made
of the module name and the stage index. The beam accumulators of tdbs_dbf
are laid out the same way, one design for the real part (`IMAG` 0) and one for
the imaginary part (`IMAG` 1):

```
make pnr DESIGN_NAME=tdbs_ego_sums
make pnr DESIGN_NAME=tdbs_rfft_stage DESIGN_NICKNAME=tdbs_rfft_stage_2
make pnr-report DESIGN_NAME=tdbs_rfft_stage_2
make pnr DESIGN_NAME=tdbs_dbf_beam_acc DESIGN_NICKNAME=tdbs_dbf_beam_acc_1
```

`make gls DESIGN_NAME=<design>` runs a layout's routed netlist from X in
Icarus in its unit's own testbench, against the RTL run of the same cases. A
sub-unit design runs inside its unit's bench, with the rest of the unit
written out as Verilog by Yosys and every instance of the module at the
design's layout parameters bound to the netlist. `GLS_NETLIST` overrides the
netlist path and `GLS_TESTCASE=a,b` runs only the named cases. The
registers and memories of the Yosys-written rest of a unit start at random
values, as in silicon and in the Verilator RTL run, and Yosys's unused-branch
x constants there are written as 0, while the netlist under test starts from
X. `GLS_CASE_TIMEOUT` sets each case's wall-clock limit in seconds (7,200 by
default), and a case that reaches it fails as a time-out.

A unit input that the top drives from a block pin with no flop between keeps
the block's minimum input delay of 60 ps instead of the unit's 165 ps. These
inputs are listed in `syn/block_pins.tcl`, with the reset pin of every
design, and `make elab` fails where the list and the forward cone of the
block's inputs in the elaborated top disagree (`syn/block_pin_check.py`).

A sub-unit keeps the unit budget on its ports with two exceptions. An input
that goes into arithmetic straight from a flop of the unit or of a neighbouring
sub-unit sees 750 ps outside instead of 1,800 ps, and a path from an input
straight to an output is held to 600 ps inside the sub-unit.

The table lists every layout design with its size. Cells are standard cells
and area is standard-cell area, with the RAM macros counted apart. Whole
units are counted in the unit synthesis of `make synth`, sub-units in
`make synth DESIGN_NAME=<module>` (with `DESIGN_NICKNAME` for a stage), and
the part of each large unit that its designs leave out in the unit synthesis.
tdbs_ingest, tdbs_dma, tdbs_ctl and tdbs_itfm_read are counted in the
synthesis step of their current layouts (`make pnr`), which is the same run.

| Unit | Design | Instances | Cells | Area (µm²) | RAM macros |
|---|---|---:|---:|---:|---:|
| tdbs_ingest | tdbs_ingest (whole) | 1 | 24,474 | 3,159 | 0 |
| tdbs_cfar | tdbs_cfar (whole) | 1 | 35,886 | 4,600 | 3 |
| tdbs_dma | tdbs_dma (whole) | 1 | 41,418 | 5,787 | 12 |
| tdbs_ctl | tdbs_ctl (whole) | 1 | 46,184 | 6,661 | 0 |
| tdbs_cube | tdbs_cube (whole) | 1 | 49,501 | 6,588 | 12 |
| tdbs_grid | tdbs_grid (whole) | 1 | 53,015 | 6,389 | 16 |
| tdbs_ego, 79,458 cells | tdbs_ego_pair | 1 | 10,848 | 1,356 | 0 |
| | tdbs_ego_sums | 1 | 21,276 | 2,868 | 0 |
| | tdbs_ego_solve | 1 | 8,684 | 1,196 | 0 |
| | tdbs_ego_prep | 1 | 12,331 | 1,544 | 0 |
| | tdbs_ego_kinematics | 1 | 6,810 | 882 | 0 |
| | left out: own logic of tdbs_ego and tdbs_ego_fit, detection and fit-list RAMs | | 19,277 | | 6 |
| tdbs_itfm, 66,749 cells | tdbs_itfm_track | 1 | 40,541 | 5,115 | 0 |
| | tdbs_itfm_read | 1 | 21,908 | 2,990 | 4 |
| | left out: own logic of tdbs_itfm | | 3,855 | | 0 |
| tdbs_dbsm, 110,302 cells | tdbs_dbsm_unwrap | 1 | 23,360 | 3,010 | 0 |
| | tdbs_dbsm_rowbuf | 1 | 23,549 | 3,272 | 16 |
| | tdbs_dbsm_reader | 1 | 3,276 | 472 | 2 |
| | tdbs_dbsm_splat | 1 | 2,562 | 340 | 0 |
| | tdbs_dbsm_classify | 1 | 1,362 | 242 | 0 |
| | tdbs_dbsm_asin_stage (`ITER` 5) | 22 | 2,575 | 334 | 0 |
| | left out: own logic of tdbs_dbsm with the reciprocal divider, point queue and target-list FIFO | | 5,257 | | 3 |
| tdbs_rfft, 102,537 cells | tdbs_rfft_stage_0 | 1 | 13,416 | 1,561 | 2 |
| | tdbs_rfft_stage_1 | 1 | 2,079 | 243 | 1 |
| | tdbs_rfft_stage_2 | 1 | 30,130 | 3,783 | 0 |
| | tdbs_rfft_stage_3 | 1 | 9,566 | 1,325 | 0 |
| | tdbs_rfft_stage_4 | 1 | 16,221 | 1,998 | 0 |
| | tdbs_rfft_stage_5 | 1 | 3,847 | 506 | 0 |
| | tdbs_rfft_stage_6 | 1 | 13,803 | 1,650 | 0 |
| | tdbs_rfft_stage_7 | 1 | 2,403 | 298 | 0 |
| | tdbs_rfft_stage_8 | 1 | 1,620 | 194 | 0 |
| | left out: own logic of tdbs_rfft and tdbs_rfft_path, window RAMs | | 9,064 | | 4 |
| tdbs_dfft, 124,706 cells | tdbs_dfft_stage_0 | 1 | 4,844 | 622 | 8 |
| | tdbs_dfft_stage_1 | 1 | 23,363 | 2,854 | 4 |
| | tdbs_dfft_stage_2 | 1 | 4,931 | 629 | 3 |
| | tdbs_dfft_stage_3 | 1 | 23,782 | 2,887 | 2 |
| | tdbs_dfft_stage_4 | 1 | 4,599 | 587 | 1 |
| | tdbs_dfft_stage_5 | 1 | 23,336 | 2,844 | 3 |
| | tdbs_dfft_stage_6 | 1 | 4,590 | 588 | 1 |
| | tdbs_dfft_stage_7 | 1 | 21,503 | 3,121 | 0 |
| | tdbs_dfft_out | 1 | 2,383 | 315 | 0 |
| | left out: own logic of tdbs_dfft with the window, window RAMs | | 11,234 | | 4 |
| tdbs_dbf, 326,680 cells | tdbs_dbf_front | 1 | 50,954 | 6,389 | 0 |
| | tdbs_dbf_merge | 1 | 26,906 | 3,610 | 3 |
| | tdbs_dbf_pick | 1 | 5,268 | 895 | 0 |
| | tdbs_dbf_cal | 1 | 4,482 | 626 | 0 |
| | tdbs_dbf_beam_acc_0 | 2 | 32,372 | 4,235 | 0 |
| | tdbs_dbf_beam_acc_1 | 2 | 31,809 | 4,164 | 0 |
| | tdbs_dbf_beam_rotate | 2 | 21,182 | 2,564 | 0 |
| | tdbs_dbf_beam_power | 2 | 36,767 | 4,240 | 0 |
| | tdbs_dbf_beam_log | 2 | 3,922 | 504 | 0 |
| | tdbs_dbf_beam_peak | 2 | 5,570 | 818 | 0 |
| | left out: own logic of tdbs_dbf_beam | | 349 | | 0 |
| | left out: own logic of tdbs_dbf | | not measured | | 0 |

The beam stage of tdbs_dbf is laid out by lane and pipeline stage. Each of
its two lanes holds the bin accumulators with the TX-group sums (one design
for each part), the hypothesis rotation, the squares and powers, the log2
powers and the peak tracking. The unit total above is from the unit synthesis
before the beam stage was split, and the beam designs were synthesized alone,
so together they come to more than that total. The unit has not been
synthesized since, so the own logic of tdbs_dbf is not given. The own logic
of tdbs_dbf_beam is counted with its stage modules as black boxes.
tdbs_dbf_front has no sub-module of useful size (its two quarter-wave
tables have about 1,100 cells each), so it is laid out whole above the
40,000-cell size that the other sub-units keep to. The whole block is
synthesized and timed by `make synth sta` but not laid out.
