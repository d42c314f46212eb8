=========================
Talavera-DBS Known Issues
=========================

1. Status
=========

Every unit has RTL and its own testbench, and the units run together in the
top-level testbench. This document lists what works, the measured results
with the make target that measured them, and every open failure, missed or
unmeasured target and weakness, one line and one reason each.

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
   * - Ego speed error, 200 frames, CAN fresh (fused)
     - 0.1 m/s RMS
     - 0.036 m/s RMS
     - ``make test`` (ego unit testbench)
   * - Ego heading error, 200 frames, CAN fresh (fused)
     - 0.5° RMS
     - 0.141° RMS
     - ``make test`` (ego unit testbench)
   * - Ego speed and heading, 200 frames, CAN stale (radar fit alone)
     - 0.1 m/s, 0.5° RMS
     - 0.045 m/s, 0.152° RMS
     - ``make test`` (ego unit testbench)
   * - CORDIC arcsine error, abs(x) ≤ 0.99
     - 0.01°
     - 0.000603°
     - ``make test`` (dbsm unit testbench)
   * - Noise-floor rise after mitigation, one 20 dB burst per chirp
     - 3 dB
     - −0.15 to −3.15 dB (floor falls)
     - ``make test`` (itfm target test, bit-accurate model of section 7.5)
   * - Range FFT against NumPy, every scale bit set
     - 3 LSB
     - 1.24 LSB worst
     - ``make test`` (rfft unit testbench)
   * - End-of-frame latency, 128 × 64 × 12, 200-cycle latency, 30 % stalls
     - 287,626 cycles
     - 94,709 cycles
     - ``make latency``
   * - Mutants killed
     - 30, at most two waived
     - 28 killed, 2 waived with reasons, 0 open
     - ``make mutants``
   * - Formal proofs (ring ownership and order, staged-set atomicity, cube
       reorder buffer)
     - every property proved
     - unbounded by k-induction for ring, staged set and cube slots;
       bounded at depth 70 (record liveness) and 18 (cube data order)
     - ``make formal``

3. Open items
=============

The table lists the open failures, missed or unmeasured targets, features not
built and weaknesses found by tests, probes or reasoning.

.. list-table:: Open items
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Timing at 333 MHz not shown
     - No unit or whole-design synthesis has been timed to sign-off.
       ``make synth`` and ``make pnr`` have not been run on the full design.
   * - Coverage not measured
     - The coverage target (90 % of lines and branches) has not been run.
   * - Top-level cases outside CI
     - Thirteen top-level cases (full-size late first chirp, mode change from
       32 × 1 to 256 × 3, record conservation over seven frames, the BUSY
       case, road scenes and most chirp-error scenes) run only under
       ``make test-long`` because each takes from 2 to 21 minutes; they
       passed when last run, but CI does not run them.
   * - Ring lock-out after a reset with ENABLE set
     - A chirp that arrives after a reset while ENABLE is 1 and before
       RING_SETUP starts a frame that is dropped NO_DESCRIPTOR; its queued
       record then makes RING_SETUP refused, and only a soft reset with
       ENABLE cleared recovers. The specification requires the host to set
       the ring up before ENABLE; the block does not enforce it.
   * - Bounded proofs
     - The record-liveness proof covers only the first two frames after ring
       setup with prompt answers from the units, and the cube data-order
       proof only the first eight lane transfers; simulation covers the
       rest.
   * - CI run time
     - CI runs lint, elaboration, the tests and the proofs in about
       20 minutes and the mutants in about 16 more on a clean clone, above
       the aim of 10 minutes.
   * - Interference mitigation off after reset
     - The threshold of 6 times the running median false-alarms on the beat
       signal of several strong targets, whose crest factor is higher than
       noise; a road scene of the top-level testbench lost four RX chirps.
   * - Interference bursts in the first 90 samples after a tracker restart
     - The median tracker falls from its start value for about 90 samples
       after each frame start or whole-chirp restart and misses bursts there.
   * - Ego beside a traffic jam with stale CAN
     - Once the last good result is older than CAN_MAX_AGE, the jump gate no
       longer holds and a fit on the jam can be reported good about 5 m/s off.
   * - Ego beside a traffic jam with fresh CAN
     - Health drops on such frames, which turns DBS off and freezes the grid
       pose, rather than following CAN.
   * - Slow traffic jam
     - Movers at about 1 m/s relative fall inside the inlier tolerance and
       bias the fit by about 0.25 m/s while health stays good.
   * - Stale yaw rate in a good result
     - When the radar fit makes a result good while CAN yaw is stale, the
       stale yaw rate is passed to the grid pose.
   * - CFAR fill per row
     - CFAR spends 2·g + 24 cycles filling its window per row, so at
       N_d = 32, N_tx = 1 and g = 3 it uses 496 of its 512 cycles per block.
   * - Lost response among live traffic
     - The fatal timer counts cycles without any response while requests are
       outstanding, so a lost response is found only once the other traffic
       has stopped.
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
   * - Macro use
     - The cube staging maps to 128 register-file macros at half width, the
       dbf result store to 24, and the grid to 128; write masks or one-port
       banking would halve these.
   * - File length
     - tdbs_ingest, tdbs_ctl_seq, tdbs_ctl_regs, tdbs_cube_wr and tdbs_ego
       are above the guide of about 600 lines.
