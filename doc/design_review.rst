==============================
Talavera-DBS Design Review
==============================

1. Scope
========

The microarchitecture plan was reviewed before design work by reviewers who
had no part in it and worked only from the requirements and the plan. Each
finding below is a case that failed on the plan, with its severity, the fix
now in the specification and the test or run that covers it. A second
reading of the plan against the requirements added the cases of section 3.

Severity is critical (data corruption, hang or a missed target by a wide
margin), major (a lost frame, record or status, or a stall under a legal
input) or minor.

2. First review
===============

The table lists the findings of the first review.

.. list-table:: First-review findings
   :header-rows: 1
   :widths: 6 34 8 27 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - Three live frames but two stage contexts: a commit at the next frame's
       start overwrote the sizes, buffer and tables of a frame whose last
       chirp was still in the range FFT, and a table refresh overwrote a
       Doppler window still in use.
     - critical
     - Four-entry context file indexed by a 2-bit frame tag carried with the
       data; units look parameters up by tag; a bank is refreshed only when
       no live context refers to it (sections 2 and 4.5 of the interface
       specification).
     - Top-level mode-change test (32 loops, 1 TX to 256 loops, 3 TX at a
       frame boundary under traffic), run by ``make test-long``; formal
       staged-set proof.
   * - DR-2
     - A drop with 16 cube reads outstanding let the next frame reuse the
       IDs; late beats landed in the new frame's slots. A flushed writer
       with a granted AW never sent its W beats and blocked the W channel.
     - critical
     - Every drop drains: owed W beats go out with strobes off, every R and
       B is received and discarded, and a stage or slot is reused only after
       its responses have returned.
     - Cube unit testbench, flush in mid-column followed by a clean frame.
   * - DR-3
     - A reset of one instance with writes outstanding left the shared
       interconnect waiting for W beats, or late responses reached cleared
       counters.
     - major
     - The AXI peers must be reset with the block; a soft reset drains the
       master and then clears frame state (section 3).
     - Top-level reset test: hardware reset with writes in flight, soft reset
       in mid-burst, an access in the first cycle after each.
   * - DR-4
     - A lost last chirp kept the frame open until the next frame's first
       chirp; a lost first chirp made the whole frame look backward.
     - major
     - Frames end at the last index or after CHIRP_GAP cycles; when idle,
       any chirp start begins a frame with the earlier positions missing
       (section 5.1).
     - Ingest directed testbench; top-level acquisition test with lost first
       and last chirps.
   * - DR-5
     - A DECERR on a record write dropped the frame, whose drop record failed
       again on the same descriptor; the ring stalled silently.
     - major
     - An AXI error on a descriptor read or record write latches RING_ERROR
       with the index and raises the error interrupt (section 5.4).
     - ctl unit testbench; formal ring proof. No top-level error injection
       on a record write has been run.
   * - DR-6
     - Cell words held for two blocks were overwritten before rows 4 to 7 of
       a block were decided, because those need the next block.
     - critical
     - CFAR and dbf hold three blocks; rows 0 to 3 are decided at the end of
       their block and rows 4 to 7 at the end of the next.
     - Pass-1 unit testbench (cfar decisions against the model over several
       columns); dbf unit testbench.
   * - DR-7
     - The mapper's one-port row buffer needed two reads per splat and
       600 cycles a row drain, over the pass-2 budget.
     - major
     - Eight banks by pixel index mod 8; a row drains eight pixels a cycle.
     - dbsm unit testbench (splat against the model). Pass-2 cycle count within
       the latency run (``make latency``).
   * - DR-8
     - Loop counts that are not powers of two zero-pad the Doppler FFT and
       pushed pass 1 to 1.94 cycles per cube sample; legal sizes not a
       multiple of 16 were refused.
     - critical
     - Two-lane pass 1 at two samples a cycle; any N_s and N_l in range is
       accepted; the reader supplies zeros above the stored loops.
     - Cube unit testbench at odd and non-power-of-two loop counts;
       ``make latency``.
   * - DR-9
     - A double-rotation CORDIC stage took 3.3 ns before flop overhead.
     - major
     - One carry-save stage and one add per iteration, direction from
       registered sign bits, at least 20 fractional bits.
     - dbsm unit testbench (arcsine error); two arcsine stages synthesized
       alone at the slow corner with +360 ps of slack. The whole unit has not
       been timed.
   * - DR-10
     - The range-window refresh needed the active bank's only read port,
       which the range FFT uses every cycle; host writes waited and CAN
       writes behind them went stale.
     - major
     - The refresh copies a word when the active bank is read anyway or is
       idle; table writes during a refresh are refused with TABLE_BUSY.
     - ctl unit testbench (table refusal rules).
   * - DR-11
     - Ego fitted wrapped Doppler; at 20 m/s 44 % of the field of view was
       wrong.
     - critical
     - One unwrap rule shared by ego and the mapper (section 9).
     - dbsm unit testbench across ±16.2 m/s.
   * - DR-12
     - At a standstill or with DBS off, no mover test existed, so a crossing
       car never reached the target list.
     - major
     - Movers are classified by the velocity tolerance at any speed; with
       ego health not good every detection is listed as unclassified.
     - dbsm unit testbench, movers at a standstill.

3. Second review
================

The cases below were found on a second reading of the plan. Each held for the
plan as it then stood.

.. list-table:: Second-review findings
   :header-rows: 1
   :widths: 6 34 8 27 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - A frame dropped in pass 2 left part of its max-hold merge in the grid,
       and the next clean record delivered it, by an amount that depended on
       response timing.
     - major
     - A drop after the grid pass began makes the next frame's decay pass
       clear the grid, and that record sets GRID_RESTART (section 5.4).
     - Grid unit testbench: flush in the decay pass, the merge and the
       write-out, each followed by a restart frame compared bit for bit with
       the model.
   * - R2-2
     - Every missing chirp was written to DRAM as a zero slot, so a run of
       60 missing chirps at full size overflowed the input and dropped a
       frame that should be kept.
     - major
     - Pairs whose two chirps are missing are not written and read as zeros;
       only a half-missing pair writes a zero slot (section 6.2).
     - Cube unit testbench with wholly missing pairs; top-level full-size
       case with the first 60 positions missing, run by ``make test-long``.
   * - R2-3
     - A table update begun while a commit was pending took effect half
       written at the frame start, with no error.
     - major
     - Table writes are refused from the COMMIT write until its frame start
       (section 4.5).
     - ctl unit testbench.
   * - R2-4
     - A repeated (0, 0) chirp, or a free buffer appearing in mid-frame after
       a BUSY drop, split one radar frame into several records.
     - major
     - A repeated (0, 0) while it is the only accepted index is a duplicate;
       after a drop, chirps are discarded until (0, 0), the dropped frame's
       last index or CHIRP_GAP (section 5.1).
     - Ingest directed testbench; top-level duplicate (0, 0) case and BUSY
       case (the latter by ``make test-long``).
   * - R2-5
     - When the mapper overrode a weak alias index, it still tested the point
       against the coarse angle of the wrong hypothesis, so stationary points
       became movers at the wrong angle.
     - major
     - The coarse sine is shifted by the chosen hypothesis' offset before
       the mover, sign and angle tests, in ego and the mapper alike
       (section 9).
     - dbsm unit testbench.
   * - R2-6
     - A soft reset after a lost response waited for that same response, hit
       the fatal time-out again and never ended, holding the stream port.
     - major
     - The soft-reset drain is bounded by FATAL_TIMEOUT and ends with
       HARD_RESET_REQUIRED, the master idle and stream beats discarded
       (section 3.2).
     - ctl unit testbench.
