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
       liveness bounded at depth 70 and cube data order at depth 18
       (section 3)
     - ``make formal``
   * - Line and branch coverage, per unit
     - 90 %
     - partial data only (section 3)
     - ``make coverage``
   * - CI run time on a clean clone (lint, elab, test, formal, mutants)
     - 90 minutes
     - about 39 minutes to the end of the proofs (tests 22 minutes on 8
       workers) and 26 minutes for the mutants, each measured with other
       jobs on the machine
     - ``bash .ci/run``

2.1 Synthesis by unit
---------------------

Each unit was synthesized alone with the stock ASAP7 flow and timed at the
slow corner before placement, with the unit budget of ``syn/unit.sdc`` (each
port has 1,800 ps of the 3,000 ps cycle outside the unit). The table gives
the worst slack of all paths, the number of failing endpoints, the worst
flop-to-flop slack, and the size. Every failing endpoint is a port-to-port
path of a flush or soft-reset consume (section 3). The run for tdbs_dbf did
not finish in the time available.

=============  ==========  =======  ============  =======  ======  ==========  ======
Unit           Worst (ps)  Failing  Flop (ps)     Cells    Flops   Area (µm²)  Macros
=============  ==========  =======  ============  =======  ======  ==========  ======
tdbs_ingest        −1,253        2         1,171   23,374   2,726       2,971       0
tdbs_itfm            −642        1         1,723   78,330  10,210      15,440       4
tdbs_rfft            −643        1         1,321  135,866   8,924      18,783       7
tdbs_cube            −903       18         1,861   46,725   7,948      29,508      12
tdbs_dfft            −752        1         1,237  226,772  19,904      88,235      22
tdbs_cfar            +326        0         1,433   33,435   3,467       8,464       3
tdbs_ego             +735        0         1,521   71,675   6,293      14,836       6
tdbs_dbsm          −1,014        4         1,356  126,060  15,597      22,232      20
tdbs_grid            −774        1         1,470   52,954   4,003      50,405      16
tdbs_dma             +343        0         1,797   39,165   7,294       6,507      12
tdbs_ctl             +157        0         1,768   45,024   9,311       6,576       0
=============  ==========  =======  ============  =======  ======  ==========  ======

The figures come from ``make synth sta DESIGN_NAME=<unit>``. Cells include
the macros. Before this release's timing changes the designers' own unit
runs found register paths that missed the budget in tdbs_cfar (−134 ps, the
rank select from the frame context), tdbs_dbf (−63 ps, the motion exponent)
and tdbs_dfft (−2,318 ps, a delay-line address), and port-to-port paths in
tdbs_dma (−1,216 ps, the arbiter). Those runs used other settings, so they
compare by path only.

The whole block as it stood before this release was synthesized with the
same flow in a scratch copy whose memory limit was raised to 100,000 bits,
because its constant tables then failed the flow's memory check, and timed
with ``make sta`` (``syn/constraint.sdc``). It gave WNS −2,145 ps, TNS
−2,462,809 ps and 1,574 failing endpoints, with 1,229,583 cells, 122,062
flops, 315,381 µm² and 577 macros. Its worst paths were the unbuffered
fanout of a Doppler delay-line pointer into its register-file addresses
(−2,145 ps) and of the ctl pass state into the 128 grid register files
(−1,657 ps). Both stores have since moved to a few wide RAMs. The synthesis
took 3 hours 48 minutes of wall time on a loaded machine.

3. Open items
=============

The table lists the open failures, missed or unmeasured targets, features not
built and weaknesses found by tests, probes or reasoning.

.. list-table:: Open items
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Whole-block synthesis not finished
     - ``make synth`` on tdbs_top of this release passes the memory check
       with the flow's 4,096-bit limit, but its per-module mapping was still
       running when the figures were taken (the same flow took 3 hours 48
       minutes on the earlier RTL), so there is no top-level WNS, TNS, cell
       count or list of the worst paths between units for this release.
   * - tdbs_dbf not timed in this release
     - Its unit run was still mapping the beam transform when the figures
       were taken. The designer's earlier run gave a worst flop-to-flop
       arrival of 2.05 ns at the 21 × 21 beam squares, inside the 2.4 ns
       aim before placement.
   * - Timing before placement only
     - No unit has been placed, so wire delay, buffering of the reset and
       high-fanout nets, and hold are not known.
   * - Layout not run
     - ``make pnr`` has not completed on any unit. One layout of tdbs_itfm
       was started and stopped during routing, so no routed WNS, hold,
       utilization or DRC figure exists, and no gate-level simulation was
       run.
   * - Unit budget feed-through paths
     - The flush and soft-reset consume paths pass straight from an input
       to a ready output in ingest (``o_axis_tready``, ``o_frame_start``),
       itfm (``o_beat_ready``), rfft (``o_smp_ready``), dfft
       (``o_col_ready``) and the dbf merge (``o_cm_w``, ``o_dec_ready``).
       They fail the unit budget of ``syn/unit.sdc`` by construction
       (−0.6 to −1.2 ns), although each holds under 0.1 ns of logic.
       Whether the whole paths meet 3.0 ns is known only from a top-level
       timing run.
   * - Doppler delay address fanout
     - The write and read pointers of each Doppler delay line drive about
       100 macro address pins without buffers before placement.
   * - Code coverage measured in part
     - ``make coverage`` has run only on part of the test set (four
       top-level runs and the common and table benches). On that data
       ingest (82.7 % lines, 72.6 % branches), itfm (branches 82.2 %), ego
       (87.4 %, 78.3 %) and ctl (85.8 %, 72.8 %) are under 90 %. No
       uncovered line has been judged reachable or not, and the exclusion
       list is empty.
   * - Functional coverage measured in part
     - 45 of 76 bins were empty on the same partial data. Most are reached
       only by cases that were outside CI when the data was taken. Soft
       reset per stage and the table and staged-write refusals are reached
       only by the ctl unit testbench, which is not sampled. Record-write
       and descriptor-read errors are reached by no test.
   * - Coverage outside CI
     - A coverage build of the top level takes about 13 minutes and each
       top-level case runs two to four times slower, so CI runs
       ``make test`` and not ``make coverage``.
   * - AXI error case outside CI
     - The top-level SLVERR and DECERR case on every frame-data client
       takes about 40 minutes and runs under ``make test-long``. The model
       does not predict AXI_ERROR drops, so the records are checked against
       the specification only.
   * - Top-level cases outside CI
     - The full-size acquisition case (512 × 256 × 12, 708 chirps, about
       2.5 million cycles, about 20 minutes) and the whole-block azimuth
       frame (about 12 minutes) run only under ``make test-long``.
   * - Bounded proofs
     - The record-liveness proof covers the first two frames after ring
       setup, on a ring of four descriptors with units that answer within
       one cycle. On a ring of one descriptor with every unit at its full
       delay the first reused descriptor is claimed at step 45; the proof
       that covers that frame's record needs depth 78, does not finish in
       120 s and runs as an expected failure. The cube data-order proof
       covers the first eight lane transfers, because reusing all 16
       reorder-buffer slots takes at least 512 cycles. Simulation covers the
       rest, including about 6,100 frames on a one-descriptor ring.
   * - Cube slot proof time
     - Its k-induction ran past 600 s on a loaded machine, so its limit is
       1,200 s.
   * - Reset of datapath registers
     - Only the dbsm row-count register has lost its reset in this release.
       The other units' datapath registers have not been reviewed for a
       reset they do not need.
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
     - A beat offered to a dma output skid in the first cycle after a flush
       is dropped. Producers are idle then, and no test reaches it.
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
   * - File length
     - tdbs_ingest, tdbs_ctl_seq, tdbs_ctl_regs, tdbs_cube_wr (939 lines),
       tdbs_ego (809) and tdbs_ego_fit (676) are above the guide of about
       600 lines.
