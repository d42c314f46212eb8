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
       only a half-missing pair writes a zero slot (section 6.2). A run of
       missing positions passes itfm and the range FFT as one token with
       its count, and the cube writer spends at most N_tx cycles on it, so a
       run inside a frame or across a frame boundary costs the range path a
       few cycles whatever its length (section 11.1).
     - Cube unit testbench with wholly missing pairs and with runs
       (``test_cube.py::test_missing_runs``); range FFT and itfm runs
       (``test_rfft.py::test_missing_runs``,
       ``test_itfm_mitig.py::test_missing_runs``); the ingest, itfm and
       range FFT chain at the fastest legal chirp rate with runs inside a
       frame and at a frame boundary (``test_itfm_front.py``); top-level
       ``test_top_missing_run.py`` (eight cases at 4·N_r + 16 cycles a
       chirp, six of which dropped the frame with INPUT_OVERFLOW before the
       runs became one token); top-level full-size case with the first 60
       positions missing, run by ``make test-long``.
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

4. Review of the changed architecture
=====================================

The architecture changes made after the plan review were reviewed by a
reviewer who had no part in them and read only the requirements, the
architecture and the interface specification. The changes were the grid
merge rate of one cell every other cycle, the interference detector on each
chirp's own level with a running level per RX, the ego consensus held to a
reference velocity, the radar yaw rate, the per-stage watchdogs, the ring
lock-out, the per-burst response timer, the lone radix-2 stage first in both
FFTs and the registered ready outputs around a flush. No fault could be shown
in the FFT stage order, the response timer or the grid merge rate and its
budget. The table lists the findings.

.. list-table:: Findings on the changed architecture
   :header-rows: 1
   :widths: 6 34 8 27 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - AR-1
     - CAN speed fresh, CAN yaw stale and no kept result after a reset: the
       consensus had no reference, a queue of 60 % movers at 3 m/s won the
       fit, no gate applied, and the result was reported good 3 m/s off the
       CAN speed. It then became the reference of later frames.
     - critical
     - A fresh CAN speed gates the fit's forward speed at the vehicle
       reference point whatever the yaw freshness, and a result with neither
       a fresh CAN speed nor a kept result is not good (section 9.5.6).
     - Ego unit testbench (queue beside the sensor with the CAN speed fresh
       or stale and no kept result); model self-tests.
   * - AR-2
     - A CAN value written between the frame end and the ego start carried
       a timestamp later than T_LAST and counted as stale, so about a
       quarter of full-size frames at a 10 ms CAN period lost the CAN gate.
     - major
     - A CAN value is fresh when its timestamp lies within CAN_MAX_AGE of
       T_LAST on either side (section 9.4).
     - Ego unit testbench (timestamps 1 ms and 2.4 ms after T_LAST, and the
       bound on both sides); model self-tests.
   * - AR-3
     - One TX, 25 m/s, CAN stale: after two frames that were not good the
       unwrap prediction lapsed at CAN_MAX_AGE, aliased stationary points
       entered the fit 32.4 m/s off, and no frame was good again while the
       speed stayed above 16.2 m/s.
     - major
     - The kept result predicts at any age while four times its jump gate
       stays below the velocity span (section 9.5.1).
     - Ego unit testbench (two frames not good, then recovery); model
       self-tests.
   * - AR-4
     - A 20 dB burst over 45 % of every chirp on all four RX lifted the
       chirp medians so far that the flag threshold lay above the burst, and
       a burst over 60 % of a frame's first chirp set the running level at
       the burst level. The noise floor rose 17 to 18 dB.
     - major
     - The flag threshold is the lesser of the median and first-quartile
       thresholds, the running level follows the first quartile and is kept
       across frames, and the whole-chirp rule compares the median with it
       (section 7.5).
     - itfm target test (20 dB and 18.4 dB bursts over 40 and 45 % of
       every chirp from reset, and 55 to 65 % from a frame's first chirp);
       itfm unit testbench (long bursts, level jump); model self-tests.
   * - AR-5
     - RING_SETUP with the reset RING_SIZE of 0 was accepted. The first
       frame was dropped with NO_DESCRIPTOR and queued its record, after
       which every RING_SETUP and doorbell was refused and only a soft reset,
       which abandons started frames, got out.
     - major
     - RING_SETUP is refused with SLVERR while RING_SIZE is 0 (section 4.2).
     - ctl unit testbench (ring set-up refusals); top-level register test.
   * - AR-6
     - The WDOG_PASS2 estimate did not count the grid merge at one cell
       every other cycle (about 280,000 cycles at full size, not 200,000).
     - minor
     - The reset limits are now set from measured stage times (section 5.8).
     - Top-level watchdog boundary case; full-size acquisition case under
       ``make test-long``.
   * - AR-7
     - The port table and the soft-reset section held the stream ready low
       during a soft reset, while the flush table had it high in the first
       cycle.
     - minor
     - The port table and section 3.2 state the first-cycle acceptance.
     - Document change.
   * - AR-8
     - The specification did not say which FATAL_TIMEOUT value applies to a
       burst already waiting when the register is rewritten.
     - minor
     - The register is read live and applies at once to every waiting burst,
       request and drain (section 5.9).
     - Document change, matching the design.
   * - AR-9
     - With DC removal off after reset, an RX with a large DC offset beside
       quiet RX has a much higher level and could be zeroed whole.
     - minor
     - The whole-chirp rule now compares each RX with its own running
       level, not with the quietest RX, so a steady DC offset with DC removal
       off raises that level instead. With DC removal on, its estimate is
       kept from frame to frame (RR-17).
     - itfm target test (an RX with a DC offset of 200 and 2,000 LSB is
       kept).
   * - AR-10
     - A frame whose ego health is not good leaves the grid pose unmoved, so
       the grid shifts against the world by the distance travelled.
     - minor
     - The pose moves by the pose velocity of the ego result on every frame,
       and the grid restarts when there is none (sections 9.4 and 9.13).
     - ``test_pose_grid_aligned`` and ``test_pose_none_restart`` at the top
       level; grid and ego unit testbenches.
   * - AR-11
     - A doorbell accepted before RING_SETUP was wiped by the set-up
       without an error.
     - minor
     - A doorbell is refused with SLVERR while RING_READY is 0 (section
       4.2).
     - ctl unit testbench (ring set-up refusals); top-level register test.

5. Review of the pose source and flush changes
==============================================

The grid pose on frames that are not good, the CAN-speed prediction while
the CAN yaw rate is stale, the registered readies of dfft and dbf after a
flush and the dma's held flush were reviewed in the same way, by a reviewer
who read only the requirements, the architecture and the interface
specification. No fault could be shown in the grid pass time, a drop on a
frame with no pose velocity, reverse driving or the 16.2 m/s crossing. The
table lists the findings, with two found by the flush benches (PR-10 and
PR-11).

.. list-table:: Findings on the pose source and flush changes
   :header-rows: 1
   :widths: 6 34 8 27 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PR-1
     - A pass-1 flush while cfar holds a decision that dbf has not taken.
       With dbf's ready low until the cycle after the flush, the general
       rule that a raised valid is held until taken would either keep the
       stage busy or let dbf take a decision of the flushed frame.
     - critical
     - cfar and dfft drop their held beats from cycle 1 of the flush, as
       the RTL already did; the dfft → cfar and dbf and cfar → dbf streams
       are now listed among the streams flushed at both ends (section 11.3).
     - ``test_p1_flush_ready`` (dfft and dbf flush sweeps).
   * - PR-2
     - CAN speed fresh, CAN yaw stale, no kept result, mount at (3.7 m,
       0.9 m, 45°), 10 m/s straight, 24 stationary and 36 queue
       detections: the queue won the consensus with a forward speed equal
       to the CAN speed, passed DIS_S and was reported good 24° off in
       heading, and the new CAN pose would then carry its yaw rate.
     - major
     - The CAN velocity for straight-line motion is the reference in this
       case, with a gate widened by the lever arm of a yaw rate up to
       YAW_MAX (section 9.5.1).
     - Ego unit testbench (queue with a stale yaw rate and no kept
       result); ``test_ego_queue_yaw_stale`` and
       ``test_ego_jam_speed_fresh`` at the top level.
   * - PR-3
     - The WDOG_EGO reset value of 131,072 was 3.5 times the ego schedule
       at 1,024 detections, below the four times that section 5.8 asks.
     - minor
     - Reset value 0x0004_0000 (section 4.3).
     - ctl unit testbench (register reset values).
   * - PR-4
     - CAN speed stale, CAN yaw fresh at 0.3 rad/s and three frames not
       good: the kept pose turned the grid at the kept yaw rate and missed
       0.86° a frame.
     - minor
     - The kept pose turns at ω of section 9.3, which is the CAN yaw rate
       when it is fresh.
     - Ego unit testbench (pose sources, kept with CAN yaw fresh).
   * - PR-5
     - The quality bits of the pose source were undefined for a drop record
       after the ego stage and for the first frame after a reset.
     - minor
     - Bits 10 to 15 are set with the record's ego fields (section 5.7).
     - ctl unit testbench (pose quality bits); ``test_pose_none_restart``.
   * - PR-6
     - A two-cell bound on an object's grid cell can fail with a perfect
       pose, because cells of a frame that is not good keep their coarse
       angle (4.7 cells at 40 m).
     - minor
     - The pose is bounded to one cell and the object to two cells within
       15 m (section 9.13).
     - ``test_pose_grid_aligned``.
   * - PR-7
     - "Until the cycle after the flush falls" left open whether that cycle
       is included, and a soft reset does not fall as a flush.
     - minor
     - The port table uses cycle n of section 11.2.
     - Document change; ``test_p1_flush_ready``.
   * - PR-8
     - The port-visible result of the dma's held flush was undefined: an
       open burst could be dropped or sent short.
     - minor
     - An open burst is filled to 16 beats with strobes off and closes with
       AWLEN 15 (section 11.4).
     - ``test_dma_flush_hold``.
   * - PR-9
     - Text left stale by the change: the design review's AR-10 and the
       known issues described the old rules.
     - minor
     - Updated.
     - Document change.
   * - PR-10
     - A one-cycle pass-1 flush while a cell-map burst was open left a
       beat of the flushed frame in dbf's cell-map buffer, so the next
       frame's map was shifted by a beat and its p1_done never came. ctl
       holds the flush until dbf is idle, so the block was not affected.
     - major
     - dbf holds a flush of any length for its cell-map writer until it is
       idle, as the dma does.
     - ``test_p1_flush_ready`` (dbf sweeps, lengths and soft resets).
   * - PR-11
     - A one-cycle pass-2 flush while a writer's header queue was full
       closed the open burst short and let the flushed frame's error
       response reach the next frame's out_done.
     - major
     - The dma holds the flush for its writers until they are idle
       (section 11.3).
     - ``test_dma_flush_hold``.

6. RTL review and top-level probes
==================================

The itfm, rfft, dfft, dbsm and ego RTL and the top were read against the
interface specification and the house style by a reviewer who had not
written them. Separately, new top-level cases probed combinations that no
earlier case exercised (frame sizes changed between frames, a ring of one
descriptor with a late host, soft resets while frames stream, interrupt
clears racing record writes, buffers at the top of the address space, every
field at its largest and smallest legal value, and illegal fields). No data
corruption, hang or lost beat was found in the RTL that was read. The cube
and grid RTL were then read the same way. Three bugs of the cube writer
were found and fixed (RR-14 to RR-16), each shown first by a failing cube
unit case, and none in the grid. The dma record writer and response
time-out and the ctl record fields were later read against sections 5.4,
5.5, 5.9 and 6.7 of the interface specification, which found RR-41 to
RR-44. RR-45 and RR-46 came from reading the minimum input delays of the
constraint file against the block's ports and the top. The table lists the
findings of all of these.

.. list-table:: Findings of the RTL review and the probes
   :header-rows: 1
   :widths: 6 34 8 27 25

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RR-1
     - VEL_SPAN 0xC8_0000 (200 m/s), N_d 32, N_tx 3, v = (30, 0) m/s,
       cell d 15: the alias candidates v_0 ± VEL_SPAN were cut to 24 bits,
       so 293.75 m/s wrapped to 37.75 m/s and won the choice (k = +1
       instead of −1). VEL_SPAN is legal up to 256 m/s. At 0xFF_FFFF the
       image, grid and target list of a 512 × 32 × 3 frame differed from
       the model.
     - major
     - The dbsm candidates and v_r are 26 bits wide, exact up to 1.5 times
       the span, and the target-list v_r saturates to 16 bits (section
       9.7). The ego candidates were already 26 bits wide.
     - dbsm ``test_dbsm_large_span``, ego ``test_large_span``,
       ``test_probe_edge_values``.
   * - RR-2
     - A flush while dbsm's cell-map read request was raised and not taken
       withdrew the request and gave back its 16 beats, against the rule
       that a raised valid is held until taken (section 11.3). A dma that
       commits a grant on valid alone would then send beats the reader no
       longer counted, and the flush would never end.
     - major
     - The request stays raised until taken, its beats stay reserved and
       are dropped on arrival, and the reader is idle only when they have
       all come.
     - dbsm ``test_dbsm_flush_request``.
   * - RR-3
     - The Doppler FFT's datapath enable of all eight stages and their
       delay-line macros was formed in one cycle from ``i_col_valid``,
       ``o_col_ready`` and ``i_flush``, with +80 ps before placement.
     - minor
     - The advance is decided a cycle ahead and registered in each stage.
     - ``make synth sta DESIGN_NAME=tdbs_dfft`` (+439 ps); dfft flush and
       ready tests.
   * - RR-4
     - A one-cycle pass-1 flush with three detections in dbf's queue and
       ego's ready low: the three detections of the flushed frame went to
       ego after the flush. ctl holds the flush until dbf is idle, so the
       block was not affected.
     - minor
     - The queue is emptied while the held flush is high.
     - dbf ``test_flush_detection_queue``.
   * - RR-5
     - The model checked only frame sizes for BAD_CONFIG and took the
       staged values before the first COMMIT, so a test writing any other
       illegal field would have expected the frame kept.
     - major (testbench)
     - The model predicts every BAD_CONFIG condition of section 4.3 and
       takes the reset set before the first COMMIT.
     - Model ``test_model_config``; ``test_probe_illegal_fields`` and
       ``test_probe_illegal_sizes``.
   * - RR-6
     - Section 5.1 said CHIRP_GAP values below 16 act as 16, while section
       4.3 makes them a bad configuration.
     - minor
     - Such a set drops its frames with BAD_CONFIG, and the discarding
       after the drop counts 16 cycles.
     - ``test_probe_illegal_sizes``.
   * - RR-7
     - The host model's poll read a one-descriptor ring without returned
       descriptors forever, and the simulation grew to 6.8 GB.
     - minor (testbench)
     - A poll reads the ring at most once round.
     - ``test_probe_ring_of_one``.
   * - RR-8
     - tdbs_top had no assertions, and tdbs_rfft_path and tdbs_ego_sums
       none either. Some widths were unnamed and some files began with a
       summary of their steps.
     - style
     - Port, fork, AXI hold and flush assertions at the end of the top and
       of both modules; widths named; summaries removed.
     - Every top-level case (assertions run in the Verilator build).
   * - RR-9
     - A 512 × 32 × 1 frame followed by a 128 × 32 × 1 frame, every chirp
       4·N_r + 96 cycles after the one before in its own frame and the first
       short chirp 2,144 cycles after the last long one: the second frame
       was dropped with INPUT_OVERFLOW. The range FFT was still draining the
       512-point transforms while the short chirps filled the chirp store.
       The receiver rate of section 6.1 was also a few cycles short of what
       the range FFT takes a chirp.
     - major
     - Section 6.1 gives the gap at a frame boundary where N_r falls or the
       range FFT scaling changes (9·N_r after the earlier frame's last chirp
       start and 5·N_r after its end) and the average rate as one chirp per
       4·N_r + 16 cycles. Holding several short chirps in the store would
       need a new chirp store.
     - ``test_itfm_front.py`` (ingest, itfm and rfft together: gaps on
       both sides of the rule, a clean drop below it);
       ``test_probe_size_shrink`` and ``test_probe_size_sweep``.
   * - RR-10
     - Section 5.1 did not say what ENABLE falling during a frame's
       acquisition does, and ingest counted a repeat of a finished frame's
       last index as a duplicate of the next frame while ENABLE was 0.
     - minor
     - ENABLE gates frame starts only: an acquiring frame ends by the usual
       events and a (0, 0) while ENABLE is 0 ends it without beginning a
       frame. Ingest counts duplicates only while ENABLE is 1.
     - ingest ``enable_low_repeat_of_last``.
   * - RR-11
     - tdbs_ego synthesized alone failed the unit budget by 194.5 ps at 12
       endpoints: a soft reset or flush chose the kinematics' CORDIC
       operands through its start decision, ahead of the 30-bit negation
       at the CORDIC's start.
     - major
     - The kinematics holds the result-start operands at the CORDIC and
       the CAN-start operands at the multiplier while idle, and a start
       only enables the loads.
     - ``make synth sta DESIGN_NAME=tdbs_ego`` (+546 ps); ego unit and
       top-level ego cases.
   * - RR-12
     - The dbf beam module was one module of about 239,000 cells, which no
       layout by sub-unit could take.
     - minor
     - Split into the bin accumulators (real and imaginary), the rotation,
       the power, the log and the peak stages, each below 37,000 cells,
       with the same registers at the same stages.
     - dbf and pass-1 unit tests; a co-simulation of the old and new beam
       modules over 600,000 cycles without a mismatch.
   * - RR-13
     - The mapper's azimuth target is met on the bench's scene seeds but
       not on seeds 300 to 307 (0.283° RMS, 3.2° worst): near broadside
       a Doppler neighbour of a point, with a coarse angle about 3° off,
       is classed as a mover and drawn at its coarse angle brighter than
       the point's DBS cells.
     - major
     - A cell is a mover only outside the stationary band, VTOL widened
       by the change of the prediction over the angle tolerance, so a
       coarse-angle error inside the tolerance no longer makes a mover.
       Slow movers near broadside are no longer listed (known issues).
     - dbsm ``test_dbsm_azimuth_second_seeds`` (0.031° RMS) and
       ``test_mover_band`` against double-precision geometry; dbsm and
       top-level tests.
   * - RR-14
     - A soft reset of five cycles, as ctl gives once the dma is idle,
       ended before the cube writer had dropped the abandoned frame's
       jobs and bursts. The job in progress was then written out with its
       strobes on, and queued jobs read and freed staging slots that the
       next frame owned.
     - critical
     - The writer counts the stale jobs, bursts and frame ends at the
       soft reset and keeps dropping exactly those after it falls. A job
       caught mid-way stops at its next burst boundary.
     - cube ``test_soft_reset_short``; cube, grid and top-level soft-reset
       cases.
   * - RR-15
     - A write error of a frame abandoned by a soft reset stayed set and
       was reported with the next frame, which was then dropped with
       AXI_ERROR.
     - major
     - The error flag is cleared during a soft reset.
     - cube ``test_soft_reset_error``.
   * - RR-16
     - A frame with no written pair shares the burst number of the frame
       before it. When the next frame's first B retired in the cycle the
       first frame end was reported, the retired count passed the second
       one, whose frame end then never left the queue and stalled the
       writer until a soft reset.
     - major
     - The frame end leaves once the count has reached or passed its
       number, and a frame without bursts is marked so that a later
       frame's error is not charged to it.
     - cube ``test_empty_frame_done``.
   * - RR-17
     - With DC removal on, the estimators were cleared at every frame start,
       so the estimate took about 2^K samples to settle and the first chirps
       of every frame (loop 0) carried the offset. After the Doppler FFT the
       transient spread over every Doppler bin of the near range bins, and
       itfm could zero the first chirps of an RX with a large offset.
     - minor
     - The estimate is kept across frames. It is cleared at a reset, at a
       soft reset and at a frame start whose K differs from the K in use,
       frames dropped at their start included, and K = 0 leaves it unchanged.
     - ingest ``test_dc_kept_across_frames``, ``test_dc_restart_on_shift_change``
       and ``test_dc_soft_reset``; top-level acquisition case
       ``dc_carry_128x32x2``.
   * - RR-18
     - With ego's ready low at the end of a pass-1 frame whose last four
       cells are detected back to back, the dbf merge raised its decision
       ready with two detections queued without counting the detected
       decision just taken. The final detection then met a full queue and
       was lost while ``p1_done`` was reported. ego keeps its ready high
       through pass 1, so the block was not affected.
     - major
     - The decision ready counts the detected decision in flight and keeps
       two places for the final decision's two pushes. Assertions check the
       queue for overflow, underflow, conservation and order.
     - dbf ``test_det_queue_tail``.
   * - RR-19
     - A soft reset whose drain expired (``FATAL_TIMEOUT``) ended while a
       record body's B was still missing. When that B arrived late, the
       ring wrote word 0 with its strobes on, so the host saw OWN = 0 and
       DONE = 1 on a descriptor whose body was never written. A late
       descriptor read also let a queued claim issue an AR after the drain
       had expired.
     - major
     - The ring counts the claims queued or in progress at the soft reset
       and drops them until the last has left, answering none. A record
       stays abandoned, with its strobes off and no word 0, until its
       writer is idle.
     - dma ``test_record_late_response`` and ``test_claim_late_response``.
   * - RR-20
     - A claim made in the first cycle after a hardware reset was lost,
       because the claim queue's ready is low in that cycle. ctl cannot
       claim then, so only the unit bench shows it.
     - minor
     - Claims are registered before they are queued, and a claim made
       during a soft reset is ignored.
     - dma ``test_access_first_cycle_after_reset``.
   * - RR-21
     - grid ``o_pt_ready`` stays high in the first cycle after a pass-2
       flush or soft reset, and a cell taken there is discarded. The table
       of ports around a flush did not list the port. dbsm holds its cell
       valid low in that cycle, so no cell is lost in the block.
     - minor
     - The port's behaviour is specified, and a grid assertion checks that
       no cell is offered in that cycle.
     - grid ``test_short_stop_first_cycle``; the assertion runs in every grid
       and top-level run.
   * - RR-22
     - A frame that was not good and started the grid (the first grid pass
       after a hardware or soft reset, or the first after a drop in a grid
       pass) set POSE_CAN or POSE_KEPT from its ``POSE_SRC``. On that frame
       Δt is 0 and the pose is set from the mount, so nothing moved it.
     - minor
     - The pose bits are set only on a frame whose grid pass advances the
       pose. ctl keeps its own copy of the grid's start after a reset and
       clears both bits on every grid start.
     - ctl ``test_pose_bits_grid_start``; ctl assertions on the pose bits and
       a top-level assertion that ctl's grid start agrees with the grid's;
       top-level pose cases and ``test_health_gate``.
   * - RR-23
     - A drop in a grid pass followed by a soft reset left the restart
       pending, so the first frame after the soft reset set GRID_RESTART,
       unlike the model.
     - minor
     - A soft reset cancels a pending restart, because the grid starts
       after it anyway.
     - ctl ``test_pose_bits_grid_start`` (soft-reset step).
   * - RR-24
     - The top-level model read CAN as it stood at the frame end, while the
       block samples it at the ego start, so a CAN write between the two
       was mispredicted (testbench).
     - minor
     - The model samples CAN at the ego start seen on the ports, and a write
       within 64 cycles of it fails the check as ambiguous.
     - ``test_ports_can_at_ego_start``, ``test_ports_can_freshness_limit``.
   * - RR-25
     - After a frame dropped in pass 1 the checker assigned cell-map bursts
       to frames by order, and at a ring wrap the host poll could read a
       collected descriptor again and hand a record back twice (testbench).
     - minor
     - Cell maps are assigned by the descriptor buffers and pass-2 writes,
       and the host polls only the descriptors it gave and has not
       collected.
     - ``test_ports_processing_drops``, ``test_ports_odd_ring_wrap``.
   * - RR-26
     - The testbench logged each register write one cycle late, so the
       model mispredicted a chirp start in the cycle before BVALID
       (testbench).
     - minor
     - Writes are logged in the cycle before BVALID rises, where they take
       effect.
     - ``test_ports_enable_edge``.
   * - RR-27
     - The routed netlist of range FFT stage 7, started from X, gave an X
       saturation bit on its first valid output after reset, and
       test_numpy_bound and test_throughput failed on it. The netlist forms
       the saturation bits written into a delay word from (a | b) and
       ~(a | b) of the same unwritten words (an AO31x2 cell), which the cell
       models leave X although the word takes the input's count.
     - minor
     - No RTL change, because the RTL reads no unwritten delay word into an
       output. The gate-level run starts the stage's 84 delay-word flops at
       a random value held through reset.
     - rfft ``test_first_transforms`` at 512, 256 and 128 points from two
       random initial states; ``make gls DESIGN_NAME=tdbs_rfft_stage_7``, all
       seven cases on the routed netlist.
   * - RR-28
     - On a ring of five, records of frames dropped at their start that
       held descriptors behind a kept frame's record filled the 16-record
       queue, and the block counted the next frame as NO_DESCRIPTOR. The
       specification did not say which records the limit counts, and the
       model counted only records waiting for a descriptor.
     - major
     - Every unwritten record of a frame dropped at its start counts,
       whether or not it holds a descriptor, and the model follows it.
     - ``test_ports_odd_ring_wrap[5]``; model test of records behind a kept
       frame.
   * - RR-29
     - The unit synthesis of tdbs_ctl under the unit budget left +70.4 ps
       before placement. ``i_frame_start`` reached the start decision
       through the record queue's counts and back into the sequencer in one
       cycle, and ``i_out_done_tag`` reached the 32-bit drop count through
       the drop decode.
     - minor
     - The sequencer makes the start outcome for each value of the frame
       start, an accepted RING_SETUP, a commit, a stage drop and a free
       context, and those select last. The record queue gives its flags for
       both values of the frame start, with the record-done response
       selecting last. Drops are added to the count a cycle later, on the way
       out, so DROP_COUNT reads the same. A Yosys equivalence check of the
       unit against the earlier RTL proved every output.
     - ``make synth sta DESIGN_NAME=tdbs_ctl`` (+319.0 ps); ctl unit and
       formal cases; ``test_record_conservation``, ``test_busy_discard``,
       ``test_ports_odd_ring_wrap``, ``test_ring_lockout``.
   * - RR-30
     - On a ring of 256 with two-chirp frames behind a kept frame, frames
       dropped with MISSING held the four contexts, the starts after them
       were BUSY until 16 records were queued, and the block then counted
       frames 20 to 60 as NO_DESCRIPTOR. The model took BUSY only from the
       record and did not count a start that found a free context while
       counted records waited. The specification gave neither the number of
       contexts nor when one is freed.
     - minor
     - The specification gives four contexts, each held until the B response
       of its record's first word, and a 64-cycle window in which a start
       may see the record either way. The model predicts BUSY from held
       contexts and counts every start while counted records wait. The RTL
       is unchanged.
     - ``test_ports_ring_256_queued``; model tests of contexts held by
       frames dropped in acquisition and of counting until the records are
       written.
   * - RR-31
     - tdbs_grid synthesized alone with the unit budget had its worst path
       from ``i_soft_reset`` and ``i_flush`` through the write-out read issue
       to the address and enable pins of all 16 grid RAM macros (+241 ps
       before placement, with long unbuffered fanout across the unit).
     - minor
     - The write-out issues its read whatever the abort, and a read issued
       in an abort cycle is dropped behind the RAM, so no port reaches the
       RAM pins.
     - ``make synth sta DESIGN_NAME=tdbs_grid``; grid flush and reset cases.
   * - RR-32
     - With RR-31 fixed, the worst grid paths ran from ``i_p2_start_tag``
       through the context select and the mount adds into the pose
       registers (+302 ps), and from ``i_frame_time`` through the 65-bit
       time difference (+565 ps).
     - minor
     - The pose loads its inputs into registers at the start and computes
       the first-frame pose and the time step a cycle later. The first
       frame's pose takes one more cycle, which the specification does not
       fix.
     - ``make synth sta DESIGN_NAME=tdbs_grid`` (+726 ps); every grid case
       compares the pose and the grid with the model bit for bit;
       top-level pose cases.
   * - RR-33
     - tdbs_cube synthesized alone had its worst path from ``i_ctx``
       through the context select and the 40-bit base and pair-offset adder
       into the writer's address register (+457 ps).
     - minor
     - The writer looks the context up in its setup state and adds the base
       a cycle later, one cycle a pair job, well inside its input rate.
     - ``make synth sta DESIGN_NAME=tdbs_cube`` (+510 ps); every cube case.
   * - RR-34
     - A COMMIT or a RING_SETUP of a ready ring that takes effect one cycle
       after a (0,0) chirp start applies to that chirp start's frame, and
       staged writes up to two cycles later are refused. ENABLE changes on
       the chirp start's own cycle.
     - minor
     - ctl takes COMMIT from the register as it stood in the chirp
       start's cycle, less the commit taken by a frame starting then. A
       staged or table write that meets a pending COMMIT in the two cycles
       after a chirp start is held (BVALID up to two cycles later), and
       RING_SETUP is refused in the cycle after a chirp start while ENABLE
       and RING_READY are 1 (interface specification, sections 4.2 and
       4.3). Unit synthesis of tdbs_ctl +320 ps.
     - ``test_stress_commit_edge``, ``test_stress_staged_edge``,
       ``test_stress_ring_resetup_edge``; tdbs_ctl ``test_chirp_start_boundary``.
   * - RR-35
     - A chirp start exactly CHIRP_GAP cycles after the last one joins the
       acquiring frame, where the specification ends it. The model had the
       same fault.
     - minor
     - Model corrected. In ingest the gap time-out ends an acquiring
       frame in its own cycle, and a chirp start there starts the next
       frame as after any frame end. Unit synthesis of tdbs_ingest +278 ps.
     - ``test_stress_gap_edge``; tdbs_ingest ``test_gap_edge``.
   * - RR-36
     - A Doppler sub-unit netlist run in its unit's bench gave X on
       ``o_sat_count`` (tdbs_dfft_stage_0, ``test_window_saturation``). The X
       came from Yosys's x constants in the written RTL of another stage,
       selected by a position word that starts unknown, and not from the
       netlist.
     - minor
     - The gate-level harness writes those constants as 0 in the rest of the
       unit and starts its registers and memories at random values; the
       netlist under test starts from X.
     - ``make gls DESIGN_NAME=tdbs_dfft_stage_0`` with its four cases.
   * - RR-37
     - An ego result with v_x or v_y of at least 2^23 − 32 (about 128 m/s,
       GOOD set, IN_RANGE clear) wrapped in the mapper's rounding to vx10 and
       vy10, which gave −131,072 instead of +131,072, so the alias choice,
       coarse angle, mover test, list and image differed from the model
       (7,429 pixels in the first frame).
     - minor
     - vx10 and vy10 are rounded in 25 bits and held in 19, as in tdbs_ego.
       This changes tdbs_dbsm_unwrap and tdbs_dbsm_classify, which are laid
       out again.
     - dbsm ``test_velocity_limits``.
   * - RR-38
     - A RING_SETUP taking effect in the cycle after a chirp start that
       begins no frame (loop index 40 or TX index 2 of a 32 × 1 set), with
       ENABLE and RING_READY at 1, was accepted by the model, where the
       specification refuses it. The block refused it (testbench).
     - minor
     - The model refuses a RING_SETUP in the cycle after any chirp start
       seen with ENABLE and RING_READY at 1.
     - ``test_stress_ring_setup_idle_chirp``; model tests of the refusal
       cycle.
   * - RR-39
     - The tdbs_cfar assertion that a held Doppler sample stays stable had
       no flush exception, so a sample offered while the ready was low in
       the first cycle of a pass-1 flush or soft reset would fail it,
       although the Doppler unit may then drop its valid. Found by reading;
       no case reaches that cycle.
     - minor
     - The assertion excludes the cycle of a clear, as the same assertion
       of tdbs_dbf does. The netlist is unchanged.
     - cfar unit bench and ``test_p1_flush_ready`` (pass, but do not reach
       the cycle).
   * - RR-40
     - A chirp end that follows no DATA beat (a zeroed chirp) was accepted
       by tdbs_itfm while the half of the chirp store it closes was still
       being read. Its level scan overwrote that half's levels, and the read
       side then waited for a level flag that was already cleared, so the
       unit hung until a reset. Found by reading the RTL.
     - major
     - The chirp end waits for an open half, as a DATA beat does, and the
       admission assertion covers both tokens. No top-level case with a
       lost chirp under back-pressure reaches it yet.
     - itfm ``test_chirp_end_without_beats`` and
       ``test_chirp_end_without_beats_levels`` (fail before the fix); itfm
       bench 51 pass, ``test_top_lost.py`` and ``test_top_itfm.py`` pass.
   * - RR-41
     - A record body write answered with SLVERR or DECERR still moved the
       record writer to word 0, which was written with OWN 0 and DONE 1. The
       host took a record whose bytes 64 to 127 were not written, while ctl
       set RING_ERROR for the same record.
     - critical
     - tdbs_dma_ring ends the record at an error on the body's B and
       reports the error to ctl as for word 0. Word 0 stays unwritten and
       the frame stays live behind RING_ERROR.
     - dma ``test_dma_resp.py::test_record_body_error`` (SLVERR and DECERR;
       fails before the fix); top-level
       ``test_top_axi_error.py::test_record_error_keeps_frame_live``.
   * - RR-42
     - The response time-out checked one of 16 slots a cycle, and a
       response frees its slot. A burst answered from h + FATAL_TIMEOUT + 1
       to about h + FATAL_TIMEOUT + 16 set FATAL only when the scan reached
       its slot before the response, so most such bursts set none.
     - major
     - tdbs_dma_age also compares the answered slot's stamp with
       FATAL_TIMEOUT when the response arrives (matched slot registered,
       stamp read the next cycle, compared with FATAL_TIMEOUT + 3). A
       response at h + FATAL_TIMEOUT sets nothing and one a cycle later
       raises the level three cycles after it. Read and write bursts use
       the same module.
     - dma ``test_dma_resp.py::test_timeout_bounds`` (offsets 0 to 9 on both
       directions and across the wrap of the 25-bit stamp counter; fails
       before the fix) and ``test_timeout_disabled_and_raised``; top-level
       ``test_top_lost.py::test_fatal_late_response`` (cube write, grid write
       and cube read bursts answered at h + FATAL_TIMEOUT + 1 or + 2, and at
       the limit).
   * - RR-43
     - With the time-out on answered bursts of RR-42, a late burst whose
       response arrived during a soft reset drain raised the dma's FATAL
       level three cycles later. The soft reset can end two cycles after
       the last response, so ctl no longer masked the level and FATAL was
       set again after the soft reset meant to clear it. The slot scan had the same
       fault when it reached the slot in the response's cycle.
     - major
     - tdbs_dma_age times no response taken and no slot scanned while the
       soft reset is high.
     - dma ``test_dma_resp.py::test_timeout_drained_response`` (fails with
       RR-42 alone).
   * - RR-44
     - The itfm burst count and the range saturation count reach ctl behind
       the frame's FRAME_END, but were taken only for a frame not yet
       dropped. A frame dropped with MISSING, INPUT_OVERFLOW or DESC_ERROR
       had ITFM_BURSTS, RFFT_SAT, INTERFERENCE and RFFT_SAT quality at 0.
     - minor
     - tdbs_ctl_seq takes both counts for every live context, dropped or
       not. The Doppler, CFAR, ego and output fields stay guarded, because
       a dropped frame's later stages are flushed and report nothing.
     - ctl ``test_ctl.py::test_drop_records_carry_range_counts`` (fails
       before the fix); top-level ``test_top_acq.py::test_drop_record_counts``
       (MISSING and INPUT_OVERFLOW drops).
   * - RR-45
     - The constraint file gave every data input of a unit design the unit
       minimum input delay of 165 ps, which counts a driving unit's clock
       tree. The ADC stream and time inputs of ingest, the AXI4 response and
       ready inputs of dma, the AXI4-Lite inputs of ctl and the reset pin
       of every design are pins of the block, which promises only 60 ps, so
       their hold margin was about 105 ps smaller than the layouts showed.
     - major
     - These inputs keep the block's minimum input delay in every unit
       design (``syn/block_pins.tcl``), and the final timing report gives
       their paths as a class of their own. tdbs_dma needed a larger
       hold-buffer allowance to meet it.
     - Layouts of tdbs_ingest, tdbs_dma, tdbs_ctl and tdbs_itfm_read
       (``make pnr pnr-report``, Known Issues, section 2.4). Designs laid out
       before it have not been checked at 60 ps on their reset pin.
   * - RR-46
     - tdbs_top makes the chirp start of ctl from ``i_s_axis_tvalid``,
       ``o_s_axis_tready`` and the start bit of ``i_s_axis_tuser`` in one
       gate, and ctl registers it at once. The block-pin list named only
       unit ports that are block pins by name, so this input kept the unit
       minimum of 165 ps. At the block's 60 ps its hold slack at BC after
       clock tree synthesis was −81.7 ps, and the final report's pin class
       left the path out.
     - major
     - The list holds every unit input that a block pin drives with no flop
       between, and ``make elab`` checks it against the forward cone of the
       block's inputs in the elaborated top (``syn/block_pin_check.py``).
       The final timing report sets the block's minimum input delay on the
       listed ports before it reports their class.
     - ``make elab``; ``dv/syn/test_block_pin_check.py`` (the check fails on
       a list without the chirp start); layout of tdbs_ctl (``make pnr
       pnr-report``, Known Issues, section 2.4).
