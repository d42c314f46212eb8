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
  per-RX DC removal and input-overflow drop.
- Interference mitigation against each chirp's own median level per RX,
  burst flags, an 8-sample raised-cosine taper and a whole-chirp rule by RX
  median gap (on after reset).
- Range FFT of 128 to 512 points (radix-2² SDF, one sample a cycle) and the
  corner turn through DRAM with a 16-slot reorder buffer.
- Two-lane pass 1: Doppler FFT of 32 to 256 points, NCI and log2 power,
  OS/CA CFAR with a cap of 1,024 detections, calibration, TDM motion
  correction, 32-bin beam transform with three alias hypotheses and an
  interpolated peak, and the cell map.
- Ego estimator: CAN speed and yaw rate at the mount point, 64-hypothesis
  RANSAC around the CAN velocity when it is fresh, two least-squares refits
  (the second in a narrower band), fusion, staleness and disagreement gates,
  a jump gate that grows with the age of the last good result, CORDIC speed
  and heading, yaw rate held while CAN yaw is stale, health word.
- Pass 2: shared Doppler unwrap, 1/v_s, double-rotation CORDIC arcsine, ±
  resolution, mover classification at any speed, fractional splat into the
  600-bin polar row, target list.
- World-aligned scrolling 256 × 256 grid in one-port RAM with pose
  integration, decay and restart after a dropped frame.
- AXI4 master with 16 reads and 16 writes outstanding and a response
  timer per burst, descriptor ring with ownership, no frame before a ring is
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
make elab        # Yosys elaboration checks
make test        # model tests, unit and top-level testbenches
make formal      # SymbiYosys proofs
make mutants     # mutation campaign (deliberate test bugs on copies)
make latency     # end-of-frame latency at 128 x 64 x 12
make test-long   # top-level cases and proofs too long for CI
make coverage    # the tests on coverage builds, code and functional coverage
make fcov        # functional bins alone, on plain builds of the top level
make synth       # ASAP7 synthesis, units in parallel joined under the top
                 # (DESIGN_NAME=tdbs_<unit> for one unit)
make sta         # slow-corner timing of the synthesized netlist
make pnr         # OpenROAD layout of one unit (DESIGN_NAME=tdbs_<unit>)
make pnr-report  # routed timing, size and DRC of that layout
make gls         # the unit's own test on its routed netlist in Icarus
```

The test command, which CI runs through `bash .ci/run` after installing what
it needs, is:

```
make lint elab test && make formal && make mutants MUTANT_JOBS=3
```

On a machine with fewer than three cores the mutants run with one job a
core. Model builds copy Verilator's runtime objects from `build/objcache`
once they have been compiled.

## Results

The main measured figures are listed below. doc/known_issues.rst gives every
figure with the make target that measured it, the synthesis of each unit,
and the open issues.

| Item | Target | Measured | Make target |
|---|---|---|---|
| End-of-frame latency, 128 × 64 × 12 | 287,626 cycles | 96,787 cycles | `make latency` |
| Ego speed and heading, 200 frames, CAN fresh | 0.1 m/s, 0.5° RMS | 0.021 m/s, 0.124° | `make test` |
| Ego beside a jam of 60 % movers, CAN fresh | 0.1 m/s, 0.5° RMS | 0.039 m/s, 0.278° | `make test` |
| Mapper azimuth, 256 loops, 20 dB, 10 m/s | 0.25° RMS | 0.062° | `make test` |
| Arcsine against double precision | 0.01° | 0.000603° | `make test` |
| Noise-floor rise with one 20 dB burst a chirp | 3 dB | −0.13 dB at most | `make test` |
| RAM macros at full size | none set | 105 | architecture, section 7 |
| Whole-block slow-corner timing before placement | 3.0 ns | +944 ps worst slack, no failing endpoint | `make synth sta` |
| Line and branch coverage per unit | 90 % | at least 97.1 % and 95.4 % (part of the test set) | `make coverage` |
| Functional coverage bins | every bin | 77 of 77 | `make fcov` |
| tdbs_ingest after global routing, WC register paths and BC hold | 3.0 ns, no hold violation | +697 ps, +0.7 ps | `make pnr pnr-timing` |

## Status

This is release 1.0. Every unit runs at the top level under the top-level
testbench. The whole block, synthesized unit by unit with the stock ASAP7
flow and joined under the top, has no failing path at the slow corner before
placement (on the RTL before its last four changes, known issues section
2.1). One unit, tdbs_ingest, has been placed and globally routed, and its
own testbench passes on its gate netlists. Layout of the other units and of
the whole block, the full coverage run and the unbounded forms of two proofs
are open, as listed in doc/known_issues.rst with every other weakness.
