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

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, and Python 3.11
with cocotb 2.1.0, cocotbext-axi 0.1.28, NumPy and pytest in a virtual
environment under `build/`.

```
make venv        # Python environment
make lint        # Verilator -Wall and slang on each file list
make elab        # Yosys elaboration checks
make test        # model tests, unit and top-level testbenches
```

CI runs `bash .ci/run`, which installs what it needs and runs
`make lint elab test`.

## Status

The features that work, the measured results and the open issues are listed
in doc/known_issues.rst, each figure with the make target that measured it.
