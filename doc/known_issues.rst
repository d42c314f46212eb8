=========================
Talavera-DBS Known Issues
=========================

1. Status
=========

Every unit has RTL and its own testbench, and the units run together in the
top-level testbench. This document lists the measured results with the make
target that measured them, and every open failure, missed or unmeasured
target and weakness, one line and one reason each.

2. Measured results
===================

The table gives each figure with the make target that measured it.

.. list-table:: Measured results
   :header-rows: 1
   :widths: 40 20 20 20

   * - Item
     - Target
     - Measured
     - Make target
   * - Ego speed and heading error, 200 frames, CAN fresh (fused)
     - 0.1 m/s, 0.5° RMS
     - 0.021 m/s, 0.124° RMS
     - ``make test`` (ego unit testbench)
   * - Ego speed and heading error, 200 frames, CAN stale (radar fit alone)
     - 0.1 m/s, 0.5° RMS
     - 0.026 m/s, 0.140° RMS
     - ``make test`` (ego unit testbench)
   * - Ego beside a traffic jam, 60 % movers moving together, CAN fresh,
       40 frames
     - 0.1 m/s, 0.5° RMS, health good
     - 0.039 m/s, 0.278° RMS, 40 of 40 good
     - ``make test`` (ego unit testbench)
   * - Ego fit bias beside a slow jam (movers about 1 m/s from the
       stationary band)
     - none set
     - −0.088 m/s
     - ``make test`` (ego unit testbench)
   * - Mapper azimuth error, 256 loops, 20 dB, 10 m/s, ±45° of broadside,
       248 points, N_tx 1 and 3
     - 0.25° RMS
     - 0.062° RMS at the reset angle tolerance (worst 0.352°), 0.048° RMS
       at ATOL 0x0300
     - ``make test`` (dbsm unit testbench)
   * - Mapper azimuth error through the whole block, one frame, 31 points
     - 0.25° RMS
     - 0.096° RMS (worst 0.261°)
     - ``make test-long`` (top-level azimuth case)
   * - CORDIC arcsine error, abs(x) ≤ 0.99
     - 0.01°
     - 0.000603°
     - ``make test`` (dbsm unit testbench)
   * - Noise-floor rise after mitigation, one 20 dB burst per chirp
     - 3 dB
     - −3.16 to −0.13 dB (floor falls); −1.41 and −1.34 dB on road scenes
     - ``make test`` (itfm target test)
   * - Road scenes (guardrails, parked cars, vehicles) with mitigation on
     - no chirp lost
     - 0 bursts flagged on 10 scenes; top-level road cases bit exact
     - ``make test`` (itfm unit testbench, top-level road cases)
   * - Range FFT against NumPy, every scale bit set
     - 3 LSB
     - 1.24 LSB worst
     - ``make test`` (rfft unit testbench)
   * - End-of-frame latency, 128 × 64 × 12, 200-cycle latency, 30 % stalls
     - 287,626 cycles
     - 96,787 cycles
     - ``make latency``
   * - RAM macros at full size
     - none set
     - 105 macros, 159,731 µm² (577 and 157,250 µm² before the re-banking)
     - Yosys elaboration of ``rtl/tdbs_syn.f`` (architecture, section 7)
   * - Mutants killed
     - 30, at most two waived
     - 28 killed, 2 waived with reasons (M14, M31), 0 open
     - ``make mutants`` (the two rows changed last, M31 and M34, run alone
       with ``dv/mutants/run.py --id``)
   * - Formal proofs
     - every property proved
     - ring, staged set and cube slots unbounded by k-induction; record
       liveness bounded at depth 70 (``make formal``) and at depth 78 over
       the first wrap of a one-descriptor ring (``make test-long``); cube
       data order bounded at depth 18, its unbounded form undecided
       (section 3)
     - ``make formal``, ``make test-long``
   * - Line and branch coverage, per unit
     - 90 %
     - every unit at least 97.1 % of lines and 95.4 % of branches after
       five exclusions, on part of the test set (section 2.2)
     - ``make coverage`` (part of its test set, section 3)
   * - Functional coverage bins
     - every bin hit or a listed reason
     - 77 of 77 bins hit
     - ``make fcov``
   * - Whole-block timing at the slow corner before placement, 333 MHz
     - 3.0 ns, with 2.4 ns of logic before placement
     - worst slack +944 ps (a 2,056 ps path), TNS 0, no failing
       endpoint (section 2.1)
     - ``make synth sta``
   * - CI run time on a clean clone (lint, elab, test, formal, mutants)
     - 90 minutes
     - 54 minutes on 8 cores with other jobs on the machine (tests 24
       minutes, proofs 10, the rest lint, elaboration and mutants); about
       75 minutes estimated on 2 cores from the CPU time of each step
       (section 3)
     - ``bash .ci/run``

2.1 Synthesis and timing
------------------------

``make synth`` synthesizes the twelve units in parallel, each with the stock
ASAP7 flow as its own design, and the top with its units as black boxes. The
netlists are then joined under tdbs_top, and ``make sta`` times the whole
block at the slow corner before placement with ``syn/constraint.sdc``
(600 ps of each port's cycle outside the block, data pins only). The table
compares the whole block before and after this release.

==========================  ==========================  ==========================
Figure                      Before                      This release
==========================  ==========================  ==========================
WNS (ps)                    −2,145                      0 (worst slack +944)
TNS (ps)                    −2,462,809                  0
Failing endpoints           1,574                       0
Flop-to-flop slack (ps)     not recorded                +944
Cells                       1,229,583                   1,290,394
Flops                       122,062                     133,968
Area (µm²)                  315,381                     321,391
Macros                      577                         105
==========================  ==========================  ==========================

The earlier RTL was synthesized flat in a scratch copy whose memory limit was
raised to 100,000 bits, because its constant tables then failed the flow's
memory check, and took 3 hours 48 minutes. Its worst paths were the
unbuffered fanout of a Doppler delay-line pointer into its register-file
addresses (−2,145 ps) and of the ctl pass state into the 128 grid register
files (−1,657 ps). Both stores have since moved to a few wide RAMs.

The figures of this release come from unit netlists of the RTL before four
late changes: the datapath registers that lost their reset, the smaller
beam stage of tdbs_dbf (section 2.3), the DMA output skids that clear in
the flush cycle and the ingest gap time-out compare taken a cycle early. The
first removes reset logic, the second removes logic from tdbs_dbf (its unit
run of the new RTL gave a flop-to-flop slack of +1,278 ps), and the last
takes the compare off the worst whole-block path, from the ingest gap
counter to the ctl sequencer's start decision (+944 ps). The next are the
squares of the tdbs_dbf beam stage (+971 ps).

The macros of this release, by type, are listed below.

======================  =====
Macro                   Count
======================  =====
fakeram7_256x256           30
fakeregfile_128x64         23
fakeram7_2048x39           12
fakeram_256x128            12
fakeregfile_32x46          12
fakeram7_256x32             4
fakeram_256x64              4
fakeregfile_64x64           4
fakeram7_128x64             3
fakeram7_64x256             1
======================  =====

Each unit was also timed alone with the unit budget of ``syn/unit.sdc``
(1,800 ps of the 3,000 ps cycle outside the unit on each port), by
``make synth sta DESIGN_NAME=<unit>``. The table gives the unit's worst slack
under that budget, its failing endpoints, its worst flop-to-flop slack and
its size. Cells include the macros. Every failing endpoint is a port-to-port
path of a flush or soft-reset consume, which cannot meet two 1,800 ps port
budgets in one 3,000 ps cycle. In the whole block every one of these paths
meets.

=============  ==========  =======  ============  =======  ======  ==========  ======
Unit           Worst (ps)  Failing  Flop (ps)     Cells    Flops   Area (µm²)  Macros
=============  ==========  =======  ============  =======  ======  ==========  ======
tdbs_ingest        −1,253        2         1,171   23,374   2,726       2,971       0
tdbs_itfm            −642        1         1,723   78,330  10,210      15,440       4
tdbs_rfft            −643        1         1,321  135,866   8,924      18,783       7
tdbs_cube            −903       18         1,861   46,725   7,948      29,508      12
tdbs_dfft            −752        1         1,237  226,772  19,904      88,235      22
tdbs_cfar            +326        0         1,433   33,435   3,467       8,464       3
tdbs_dbf             −853       17           971  411,007  38,291      57,435       3
tdbs_ego             +735        0         1,521   71,675   6,293      14,836       6
tdbs_dbsm          −1,014        4         1,356  126,060  15,597      22,232      20
tdbs_grid            −774        1         1,470   52,954   4,003      50,405      16
tdbs_dma             +343        0         1,797   39,165   7,294       6,507      12
tdbs_ctl             +157        0         1,768   45,024   9,311       6,576       0
=============  ==========  =======  ============  =======  ======  ==========  ======

Before this release's timing changes the designers' own unit runs found
register paths that missed the budget in tdbs_cfar (−134 ps, the rank select
from the frame context), tdbs_dbf (−63 ps, the motion exponent) and tdbs_dfft
(−2,318 ps, a delay-line address), and port-to-port paths in tdbs_dma
(−1,216 ps, the arbiter). Those runs used other settings, so they compare by
path only.

2.2 Code coverage
-----------------

The table gives line and branch coverage per unit from the RTL, raw and after
the exclusions of ``dv/coverage/exclusions.txt`` (each with its reason). The
data comes from the unit testbenches listed in section 3 and seven top-level
cases, merged by ``dv/coverage/report.py``.

========  ===========  ===========  ==============  ==============  ==========
Unit      Lines (%)    Lines net    Branches (%)    Branches net    Excluded
========  ===========  ===========  ==============  ==============  ==========
ingest    99.8         100.0        97.9            100.0           2
itfm      99.6         99.6         98.1            98.1            0
rfft      99.0         99.0         97.8            97.8            0
cube      98.8         98.8         98.3            98.3            0
dfft      98.7         98.7         97.4            97.4            0
cfar      99.4         99.4         98.2            98.2            0
dbf       98.8         98.9         98.1            98.3            1
ego       98.2         98.2         95.4            95.4            0
dbsm      100.0        100.0        99.9            99.9            0
grid      98.9         98.9         99.4            99.4            0
dma       98.2         98.2         95.8            95.8            0
ctl       100.0        100.0        98.6            98.6            0
common    97.1         97.1         98.1            98.2            2
========  ===========  ===========  ==============  ==============  ==========

2.3 Size by unit
----------------

The beam stage of tdbs_dbf was out of proportion to its rate. It kept a store
of every log power (6,144 flops with nine 64-to-1 read multiplexers a lane)
where only the peak bin and its two neighbours are read, computed its squares
as 41-bit signed multiplies, and the front rotated by 28 constant multipliers
where 14 suffice. The log powers around the running peak are now captured as
the bins stream past, the squares are built from the one's-complement
magnitude, and the constant products from signed digits. The outputs are bit
exact with the reference model, and the throughput is unchanged. The table
gives the unit synthesis (``make synth sta DESIGN_NAME=tdbs_dbf``) before and
after.

=====================  ===========================  ===========================
Figure                 Before                       After
=====================  ===========================  ===========================
tdbs_dbf cells         411,007                      331,899
tdbs_dbf flops         38,291                       33,135
tdbs_dbf area (µm²)    57,435                       46,747
beam stage cells       299,253                      243,863
beam stage flops       28,318                       23,892
front cells            74,691                       51,159
Flop-to-flop (ps)      +971                         +1,278
=====================  ===========================  ===========================

The Doppler FFT (226,772 cells) and the range FFT (135,866) keep a general
twiddle multiplier in every stage, and dbsm (126,060) is in proportion to one
cell a cycle (section 3).

2.4 Layout
----------

tdbs_ingest was laid out alone with the stock flow (``make pnr
DESIGN_NAME=tdbs_ingest``, ``syn/unit.sdc``) on the RTL before the datapath
reset changes. The table gives its figures after global routing, with
global-route parasitics, from ``make pnr-timing`` and
``syn/pnr_report.py``. Detailed routing reached 0 violations in its fourth
pass (5,194, 565, 260, 2, then 0), after 66 minutes, but the run was stopped
in its post-processing before the routed database was written, so the
routed timing, the final DRC report and the finishing step are missing.

==================================================  ==========
Figure                                              Value
==================================================  ==========
WNS at WC, every path (ps)                          −1,252
TNS at WC, every path (ps)                          −2,009
Failing endpoints (port-to-port feed-throughs)      2
Register-to-register setup slack at WC (ps)         +697
Input-to-register setup slack at WC (ps)            +15
Register-to-output setup slack at WC (ps)           −106
Worst hold slack at BC (ps)                         +0.7
Worst hold slack at WC (ps)                         +28.9
Area (µm²)                                          3,238
Utilization                                         44 %
Macros                                              0
==================================================  ==========

The register-to-output miss was the path from the gap counter through the
24-bit time-out compare to ``o_frame_start``. The compare is now taken a
cycle early into a register, so it is off that path. The layout was not
run again after the change.

The unit's own testbench passes on its gate netlists in Icarus with the
ASAP7 cell models, starting from X (``make gls DESIGN_NAME=tdbs_ingest``):
8 of 8 cases on the synthesized netlist and the 5 short cases on the
globally routed netlist with its clock-tree and hold buffers. The 3 long
cases were not run on the routed netlist. ``make gls`` also has benches for
cube, grid, dma and ctl, which have not been run.

3. Open items
=============

The table lists the open failures, missed or unmeasured targets, features not
built and weaknesses found by tests, probes or reasoning.

.. list-table:: Open items
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Whole-block timing of the last RTL
     - The whole-block figures of section 2.1 were taken from unit netlists
       of the RTL before the reset, beam-stage, DMA flush and gap time-out
       changes. A
       whole ``make synth`` of the last RTL was started but had not
       finished when the figures were written, because the beam stage alone
       maps for about an hour.
   * - Layout of one unit only, not finished
     - tdbs_ingest was placed and globally routed by ``make pnr`` with
       ``syn/unit.sdc`` (section 2.4). Its detailed routing reached 0
       violations, but the run stopped before the routed database was
       written, so the routed timing, DRC report and finishing step are
       missing.
       No other unit was laid out. grid, cube, ctl, dma and cfar (33,000 to
       53,000 cells) could not finish on the loaded machine in the time,
       and ego, itfm, dbsm, rfft, dfft and dbf are too large for its memory
       (about 18 GB for 60,000 cells against 24 GB). The whole block was not
       laid out.
   * - Layout report script
     - ``make pnr-report`` reads the reports of a finished layout. No layout
       has finished, so it has run on stand-in reports only.
   * - Timing of the other units before placement only
     - Wire delay, buffering of the reset and high-fanout nets, and hold are
       known for tdbs_ingest only.
   * - Hold padding at unit inputs
     - The 30 ps minimum input delay of ``syn/unit.sdc`` is measured against
       about 170 ps of clock insertion at BC, so the hold repair of the
       ingest layout added about 1,350 buffers on input paths. A unit budget
       that counts the neighbouring unit's clock tree would need fewer.
   * - Unit budget feed-through paths
     - The flush and soft-reset consume paths pass straight from an input
       to a ready output in ingest (``o_axis_tready``, ``o_frame_start``),
       itfm (``o_beat_ready``), rfft (``o_smp_ready``), dfft
       (``o_col_ready``) and the dbf merge (``o_cm_w``, ``o_dec_ready``).
       They fail the unit budget of ``syn/unit.sdc`` by construction
       (−0.6 to −1.3 ns). Every one meets in the whole block before
       placement. A unit laid out alone keeps them as failing port paths.
   * - Doppler delay address fanout
     - The write and read pointers of each Doppler delay line drive the
       address pins of its macros. They meet in the whole block before
       placement, and the Doppler FFT has not been laid out, so their wire
       delay is not known.
   * - Code coverage measured in part
     - The figures of section 2.2 come from the common, table, dram, ctl,
       ingest, itfm, grid, dbsm and cube benches and seven top-level cases
       (registers, ring lock-out, lost responses and the four watchdog
       stages). The ego, dbf, dma, rfft and pass-1 benches and the other 26
       top-level cases have not run on coverage builds, and the DMA figure
       predates its flush change. A full ``make coverage`` on a loaded
       machine was estimated at about 3 hours on 3 workers and was not run.
   * - Uncovered lines above the goal
     - In units already above 90 % the remaining uncovered lines have not
       been sorted into tests or exclusions. Among them the grid pose shift
       clamp shows no hits although its step runs every frame (cause not
       found), the itfm taper's clipping-weight saturation and one arm of
       its magnitude compare are never taken, and the ctl sequencer's size
       branches above 128 samples and 32 loops are never taken on the data
       used.
   * - Coverage report and goal
     - ``make coverage`` fails on a missing coverage file, a unit without
       data or an exclusion that matches nothing, but not on a unit below
       90 %. Exclusions work by whole line. Toggle coverage has no goal.
   * - Functional bin definitions
     - Reorder buffer full means 16 cube reads in flight, which every frame
       reaches at 200-cycle latency. Alias +1 and the unwrap override are
       hit by the two- and three-TX road frames, not by a directed case.
       The stage of an AXI_ERROR drop is inferred from the error's time.
   * - Coverage outside CI
     - A coverage build of the top level takes about 13 minutes and each
       top-level case runs two to four times slower, so CI runs
       ``make test`` and not ``make coverage``.
   * - AXI error case outside CI
     - The top-level SLVERR and DECERR case on every frame-data client
       takes about 40 minutes and runs under ``make test-long``. Shorter CI
       cases give both responses on every client, record writes and
       descriptor reads included. The model does not predict AXI_ERROR
       drops, so those records are checked against the specification only.
   * - Top-level cases outside CI
     - The full-size acquisition case (512 × 256 × 12, 708 chirps, about
       2.5 million cycles, about 20 minutes) and the whole-block azimuth
       frame (about 12 minutes) run only under ``make test-long``.
   * - Bounded proofs
     - The record-liveness proof of ``make formal`` covers the first two
       frames after ring setup, on a ring of four descriptors with units
       that answer within one cycle (depth 70). A second proof, run by
       ``make test-long``, covers the first wrap of a one-descriptor ring
       with every unit at its full one-cycle delay and a host that writes
       only doorbells. The first reused descriptor is claimed at step 45 and
       the proof runs to depth 78, past that frame's 32-cycle record bound.
       It passed in 1,325 s at a load near 36. abc pdr did not decide the
       unbounded form in 25 minutes. A wrap of the four-descriptor ring and
       wraps with prompt units are covered by simulation only.
   * - Cube data order bounded
     - The data-order proof of ``make formal`` covers the first eight lane
       transfers (depth 18), because a wrap of the 16-slot reorder buffer
       takes at least 512 lane transfers. Its unbounded form is split into
       two induction proofs run by ``make test-long`` (the lane positions on
       a data-free reorder buffer, and the words of one watched beat with
       the lane and slot helpers assumed). Neither decided in 30 to 56
       minutes, and they count as expected failures only when they run past
       their limit. Simulation covers the rest, including about 6,100
       frames on a one-descriptor ring.
   * - CI on two cores
     - The two-core figure is an estimate from CPU time measured per test
       at a load of 14 to 45 (tests about 60 core-minutes, proofs 19,
       mutants 45 to 50). It has not been measured on a two-core machine,
       and the cases added since then add about 8 core-minutes.
   * - Proof time limits
     - The proof limits are wall-clock. The cube slot k-induction ran past
       600 s on a loaded machine, so its limit is 1,200 s, and the ctl
       shadow proof ran past its 300 s limit once at a load near 35 (246 s
       in another run). A busy CI host can fail a proof that passes alone.
   * - Datapath registers that keep a reset
     - Every unit has been reviewed. The ego result (``ego_r``) and the
       frame-context payload keep their reset because dbsm, grid and the
       units that read a context by tag read them without a valid bit.
       Valid qualification at those readers would be needed first.
   * - Ego beside a jam with stale CAN
     - The jump gate grows by about 12 m/s² from the last good result and
       never lapses. A fit on a jam 8 m/s away is reported good once that
       allowance exceeds the change, about 0.85 s after the last good
       result (7 of 20 frames in the unit test).
   * - Ego beside a dense jam with fresh CAN
     - When the jam is more than about three quarters of the fit list, fewer
       than a quarter of the detections lie near the CAN velocity, the
       overall best hypothesis (the jam) is refitted and health drops on
       disagreement.
   * - Ego heading beside a 2 m/s jam
     - A jam at 2 m/s with 60 % movers gave 0.48° to 0.52° heading RMS in
       model runs, at the 0.5° target. No unit test covers it.
   * - Stale CAN yaw
     - With CAN yaw stale the result's yaw rate is 0 and YAW_HELD is set,
       so the grid pose does not turn until CAN yaw is fresh again.
   * - CAN speed error inside the gate
     - A CAN speed wrong by less than EGO_GATE is followed by the
       consensus.
   * - Interference burst over half a chirp
     - A burst that covers more than half of a chirp on all four RX becomes
       that chirp's median level and is not flagged.
   * - Interference detector margins
     - Road scenes spread RX medians by up to 8 quarter-octaves against the
       whole-chirp gap of 11, and a 20 dB burst sits about 13 above. Pure
       noise can trip the factor-6 threshold about 0.13 times a full-size
       frame at the worst bin alignment, which sets the INTERFERENCE
       quality bit on a clean frame. Bursts well below 20 dB are not found.
   * - FFT twiddle multipliers
     - The Doppler and range FFTs keep a general twiddle multiplier in every
       stage because the radix-2² pairing shifts with the transform size.
       Placing the lone radix-2 stage first would about halve them (about
       45,000 cells in dfft, 24,000 in rfft), but it changes the rounding and
       needs a specification and model change.
   * - Small arrays in flops
     - The RAM wrapper keeps arrays up to 4,096 bits in flops at about five
       cells a bit, so the Doppler window banks (2 × 4,096 bits) and the
       pass-2 point FIFO (2,860 bits) cost about 59,000 cells together.
   * - Signed multiplies in synthesis
     - The stock flow maps signed multiplies without Booth recoding, so each
       costs about twice the cells of its unsigned core. The beam stage
       still computes the identical √3/2 products of the +1 and −1 alias
       hypotheses twice.
   * - itfm size
     - The per-chirp level histograms (2 × 4 × 72 ten-bit counters) are
       flops, so tdbs_itfm grew to about 77,700 cells.
   * - Chirp store read start
     - A chirp's first read starts about 20 cycles after its end, while the
       median scan runs, and the next chirp end waits for that scan.
   * - Watchdog reset values
     - The reset limits are checked against budget estimates of the
       full-size frame, not a measured run. WDOG_EGO has a margin of 1.6
       times the 40,000-cycle ego budget.
   * - Watchdog tests
     - Each stage's expiry is forced with a small limit. The ±64-cycle
       boundary of the specification is not tested.
   * - Lost write response after an acquisition watchdog drop
     - The acquisition drop cannot stop the frame's cube writes, so a lost B
       response leaves the record waiting for FATAL.
   * - Lost-response tests
     - One case for a withheld read and one for a withheld write, one seed
       each.
   * - FATAL_TIMEOUT of zero
     - A zero limit now also removes the soft-reset drain bound, where it
       used to end every soft reset in HARD_RESET_REQUIRED.
   * - NO_RING_COUNT
     - Counts only chirp starts that arrive while ENABLE is 1.
   * - Output skid after a flush
     - A beat offered to a dma output skid in the flush cycle or the cycle
       after it is dropped. Producers are flushed in the same cycle, and no
       test reaches the second cycle.
   * - dma size
     - The skid buffers on every client request and output stream grew
       tdbs_dma from about 22,500 to 39,200 cells.
   * - Azimuth measurement conditions
     - The mapper bench skips ingest (DC removal and mitigation off) and
       uses unity calibration. SNR is defined at the cell centre, so points
       between Doppler bins sit up to 1.4 dB lower. The read-out rule
       assumes one point per range row. The whole-block frame asserts bit
       exactness and good health and prints its error only.
   * - Grid merge rate
     - The grid takes one cell every other cycle so that it fits one-port
       RAMs. This adds about 1,850 cycles to the 128 × 64 × 12 latency and
       131,072 cycles to pass 2 at full size.
   * - Register files left
     - The dbsm row buffer (16 register files, partly used) and the dma
       FIFOs (12) still use register files.
   * - Review of this release's architecture changes
     - The changed grid merge rate, the interference detector on each
       chirp's own median, the ego consensus around the CAN velocity, the
       per-stage watchdogs, the ring lock-out and the per-burst response
       timer have not had an independent plan review.
   * - CFAR fill per row
     - CFAR spends 2·g + 24 cycles filling its window per row, so at
       N_d = 32, N_tx = 1 and g = 3 it uses 496 of its 512 cycles per block.
   * - Receiver margin
     - The range FFT needs 4·N_r cycles per chirp, which equals the
       receiver's average limit; two chirps in a faster burst overflow the
       chirp store.
   * - Processing is serial across frames
     - One cell-map buffer, so a frame's pass 1 starts only after the previous
       frame's output is complete.
   * - Pass-2 flush release
     - A pass-2 flush waits for the whole AXI master to be idle, including
       cube writes of the acquiring frame.
   * - Mutant rows found by moved lines
     - Twelve rows of the mutant table (M01, M03, M05, M08, M14, M18, M22,
       M23, M25, M27, M29, M30) are found by the rule that follows a moved
       line, not at their drawn line, so a strict run would report them
       gone. Each still mutates its intended statement.
   * - File length
     - tdbs_ingest, tdbs_ctl_seq, tdbs_ctl_regs, tdbs_cube_wr (939 lines),
       tdbs_ego (809) and tdbs_ego_fit (676) are above the guide of about
       600 lines.
