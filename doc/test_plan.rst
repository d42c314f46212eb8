=========================
Talavera-DBS Test Plan
=========================

1. Test levels
==============

Every unit has its own cocotb testbench under ``dv/units``, which compares the
unit with the transaction-level model in ``dv/model``. The top-level tests in
``dv/tb`` drive ``tdbs_top`` through its wrapper with an AXI4-Stream source,
an AXI4-Lite host that owns the descriptor ring, and a DRAM model with
200-cycle latency and 30 % stalls on every channel. Expected values come from
the model or from the scene's truth, never from the design.

``make test`` runs every case that is not marked long, and CI runs the same
set. ``make test-long`` runs the cases marked long (``TDBS_LONG=1``), which
are full-size frames or second seeds.

2. Requirements corner cases
============================

The table names the top-level test of each corner case of the requirements,
whether CI runs it, and the unit tests that cover it as well.

.. list-table:: Corner cases
   :header-rows: 1
   :widths: 28 36 8 28

   * - Corner case
     - Top-level test
     - CI
     - Unit tests
   * - Ego speed crossing 16.2 m/s mid-sequence
     - ``test_top_corner.py::test_alias_crossing`` (15.0 then 17.5 m/s, CAN
       fresh, speed checked against the scene)
     - yes
     - ego ``test_alias_crossing``, dbsm ``test_unwrap_across_span``
   * - Points on the velocity direction (x = ±1)
     - ``test_top_corner.py::test_velocity_direction`` (x = +1 only, two
       points straight ahead beside a field scene)
     - yes
     - dbsm ``test_velocity_direction`` (x = +1 and −1)
   * - Stale CAN while the radar fit is good
     - ``test_top_ego.py::test_ego_stale_can`` (CAN fresh on the first
       frame, then stale, good on every frame);
       ``test_top_frames.py::test_frames[stale_can_128x32x2]`` (CAN 0.5 s
       old from reset, so no frame is good); ``test_top_ego.py``
       ``test_ego_turn_yaw_stale`` (radar yaw rate in a turn) and
       ``test_ego_can_ahead`` (CAN written after the frame end);
       ``test_top_pose.py::test_pose_fast_yaw_stale`` (CAN yaw stale from
       reset at 25 m/s with one TX, section 7)
     - yes
     - ego ``test_stale_can_radar_good``
   * - Radar fit with 60 % movers beside a traffic jam
     - ``test_top_ego.py`` ``test_ego_jam_stale`` (CAN stale) and
       ``test_ego_jam_speed_fresh`` (CAN speed fresh, CAN yaw stale and no
       kept result, so the straight-line CAN velocity is the reference). A
       good record must lie within ``EGO_GATE`` of the scene's speed. The
       same fit list fitted without a reference must land nearer the jam's
       velocity than the scene's and farther than the reference gate from
       the scene's, which shows that the jam still outvotes the stationary
       points.
     - yes
     - ego ``test_traffic_jam``, ``test_jam_fresh_can``,
       ``test_jam_stale_can``, ``test_slow_jam``
   * - Interference burst filling a whole chirp on one RX
     - ``test_top_acq.py::test_acquisition[interference_128x32x1]``
       (loop 12, TX 0, RX 0, samples 0 to 127)
     - yes
     - itfm ``test_whole_chirp``
   * - Whole-chirp burst on all four RX
     - ``test_top_itfm.py::test_itfm_whole_chirp_all_rx``, and
       ``test_itfm_whole_chirp_one_rx`` for one RX
     - yes
     - itfm ``test_whole_chirp_by_median_gap``
   * - 32 loops and 1 TX to 256 loops and 3 TX at a frame boundary under
       traffic
     - ``test_top_mode.py::test_mode_change``
     - yes
     - none
   * - Reset with writes in flight
     - ``test_top_reset.py::test_reset_in_flight``
     - yes
     - dma ``test_dma_soft``
   * - Runs of missing chirps at the fastest legal input rate
     - ``test_top_missing_run.py::test_missing_run`` (128 × 32 × 1, a chirp
       start every 4·N_r + 16 = 528 cycles with the beats back to back, and
       the slot of every missing position left empty: runs of 4, 5, 8 and 16
       positions inside the frame with MAX_MISSING at 16, a run of 17 that
       must drop the frame with MISSING, 16 positions lost at the start of
       the first frame, 10 lost at the end of a frame whose successor's
       (0, 0) takes the next slot, and a frame of positions 0 to 11 ended by
       a CHIRP_GAP of 2,000 followed 50 cycles later by a frame that begins
       at loop 16, with MAX_MISSING at 1,023. The port must show every beat
       at its planned cycle. Records, cube, cell map, image, grid and list
       must match the model, which takes no INPUT_OVERFLOW from a stream at
       this rate while the memory keeps up)
     - yes
     - model ``test_model_frames.py`` (missing runs at the rate, a stream
       one cycle a chirp too fast, the recovery gap, the longer gap where
       N_r falls)
   * - Random runs of missing chirps at the fastest legal input rate
     - ``test_top_missing_random.py::test_missing_random`` (six cases on
       seeds 401 to 406, each of random N_s from 128 to 256, N_l from 32 to
       64 and N_tx of 2 or 3 in its first set, with a chirp start every
       4·N_r + 16 cycles. Every frame holds one to three runs inside it, and
       may lose a run at its start or end. A run is shorter than N_tx, equal
       to it or up to 3·N_tx + 4 long. ``mixed_a`` and ``mixed_b`` send three
       frames back to back, ``boundary`` three frames joined by runs across
       their boundaries, each ended by CHIRP_GAP before the next frame begins
       at its first received chirp. ``size_fall`` commits a set of 128
       samples while the last of two frames of 129 to 256 samples acquires
       and begins the next frame at the gap of the interface specification,
       section 6.1. ``size_rise`` goes from 128 samples up, with the next
       frame one chirp period of the earlier N_r after the last chirp start.
       ``soft_reset`` writes a soft reset with ENABLE cleared in the middle
       of a run of 12 and checks the frames before it and two frames after
       the ring is set up again. CHIRP_GAP lies half a period beyond the
       longest inside run, MAX_MISSING drops only the frame with the most
       missing positions, and the memory latency (20 to 200 cycles) and
       stalls (0 to 30 %) change at random. Each frame's outcome and MISSING
       count must match the specification, sections 5.1 and 5.3, the port
       must show every beat of a case sent as one stream at its planned
       cycle, and records, cube, cell
       map, image, grid and list must match the model, which takes no
       INPUT_OVERFLOW)
     - yes
     - none
   * - Frame sizes changed at every frame boundary
     - ``test_top_probe.py::test_probe_size_sweep`` (128 × 32 × 1, 256 × 33 ×
       2, 128 × 32 × 3 and 160 × 48 × 1 back to back, each set staged and
       committed while the frame before acquires, with the gap of the
       interface specification, section 6.1, where N_r falls)
     - yes
     - none
   * - N_s reduced from 512 to 128
     - ``test_top_probe.py::test_probe_size_shrink`` (512 × 32 × 1 then 128 ×
       32 × 1, every chirp 4·N_r + 96 cycles after the one before in its own
       frame and the first 128-sample chirp 9·512 cycles after the last
       512-sample chirp, interface specification, section 6.1, so both
       frames must be kept and match the model); the chain bench
       ``test_itfm_front.py`` gives the shorter gaps and checks a clean
       INPUT_OVERFLOW drop
     - yes
     - none
   * - Soft reset with ENABLE kept while radar frames arrive
     - ``test_top_probe.py::test_probe_soft_reset_streaming`` (one in the
       acquisition of a frame while the frame before is processed, one in
       pass 2 while the next frame acquires; the ring is set up again in the
       middle of a radar frame, and NO_RING_COUNT and every later frame must
       match the model)
     - yes
     - dma ``test_dma_soft``
   * - Ring of one descriptor returned late, record queue past 16 waiting
       records
     - ``test_top_probe.py::test_probe_ring_of_one`` (60 % stalls, 400-cycle
       latency, descriptor returned 30,000 cycles after its record, then 22
       frame starts on an empty ring, so that records past the 16 kept in the
       queue are counted)
     - yes
     - record liveness over the first wrap of a one-descriptor ring
       (``make test-long``)
   * - Interrupt clear racing a record's interrupt cause, and masking
     - ``test_top_probe.py::test_probe_irq_race`` (IRQ_STATUS cleared back to
       back through every record write; each record's word 0 response must be
       followed by ``o_irq``; with IRQ_ENABLE 0 a kept and a dropped record set
       FRAME and DROP without ``o_irq``, which must rise one cycle after each
       bit is enabled)
     - yes
     - none
   * - Buffers at the top of the 40-bit space, staged fields at their limits
     - ``test_top_probe.py::test_probe_edge_values`` (cube buffer 0 ending at
       2^40, the other buffers and the ring across a carry into bit 32, 33,
       36 or 39, list at address 0; a 512 × 32 × 3 frame with every staged
       field at its largest legal value, then, after a gap of four chirps, a
       128 × 256 × 1 frame with every field at its smallest)
     - yes
     - none
   * - Staged fields outside their legal range
     - ``test_top_probe.py::test_probe_illegal_fields`` (CFAR rank 0 and 25,
       SAT_CTRL.WEIGHT 0x8001, cube and cell-map base not 256-byte aligned;
       every record must match the model, which drops each of these frames
       with BAD_CONFIG, and a frame dropped at its start must cause no data
       burst)
     - yes
     - ctl ``test_start_outcomes``, model ``test_model_config.py`` (every
       legal range of the staged fields at both edges from both sides,
       against its own table)
   * - Frame sizes, cube base 1 and CHIRP_GAP outside their legal range
     - ``test_top_probe.py::test_probe_illegal_sizes`` (N_s 127 and 513, N_l
       31 and 257, N_tx 0, cube base 1 one byte off alignment and CHIRP_GAP
       15, each followed by a legal 128 × 32 × 1 frame, all checked against
       the model. With N_l at 31 the chirp of loop 31 begins a second
       BAD_CONFIG frame, and with CHIRP_GAP at 15 every chirp of the radar
       frame begins one, because the discarding ends after 16 cycles)
     - yes
     - ctl ``test_start_outcomes``, model ``test_model_config.py``

3. Stage watchdogs
==================

3.1 Boundary
------------

The stage events are internal, so each stage is timed from the master port.
The frame end is taken from the record's T_LAST, the pass-1 start from the
frame's first cube AR, the pass-1 end from its last cell-map B, the ego result
from its first cell-map AR and the pass-2 end from its last image, grid or
list B. Each port cycle trails its event by a few cycles, so the boundary
runs sit 16 cycles beyond the specified band of 64 cycles.

``test_top_ctl.py::test_watchdog_boundary`` first runs one 128 × 32 × 1
field-scene frame with the reset limits and times every stage. The same frame
then runs with every limit at its stage time + 80, where it must be kept,
match the model and repeat the first run's times exactly. Four more runs set
one limit at a time to its stage time − 80, where the record must be a
WATCHDOG drop with that stage. The table gives the times of the current
design.

==========  ===========  ===========  ===========
Register    Stage time   Kept limit   Drop limit
==========  ===========  ===========  ===========
WDOG_ACQ    1,724        1,804        1,644
WDOG_PASS1  10,188       10,268       10,108
WDOG_EGO    7,575        7,655        7,495
WDOG_PASS2  34,640       34,720       34,560
==========  ===========  ===========  ===========

3.2 Stage times at full size
----------------------------

Every top-level acquisition case saves its kept frames' stage times in
``stage_times.json`` beside its run log. The table gives them for the
full-size case (``late_first_512x256x3``, 512 × 256 × 12 with a point scene,
run by ``make test-long``) beside the reset limits. The point scene leaves few
detections, so the ego time is also given for
``field_low_alpha_256x128x1`` (653 detections, also in ``make test-long``).
The ego stage takes about 32 cycles a detection there. The ego unit
testbench measures 35,636 cycles at 1,024 detections.

==========  ===========  ==================  ========
Register    Reset        Measured            Margin
==========  ===========  ==================  ========
WDOG_ACQ    65,536       5,871               11×
WDOG_PASS1  4,194,304    802,310             5.2×
WDOG_EGO    262,144      995 (20,712 at 653  7.4× at 1,024
                         detections)         detections
WDOG_PASS2  2,097,152    282,362             7.4×
==========  ===========  ==================  ========

The reset limits were set from these times (interface specification,
section 5.8).

4. Lost responses
=================

``test_top_lost.py`` withholds the response of one burst of one client in a
128 × 32 × 1 frame with ``FATAL_TIMEOUT`` at 4,000. The memory model answers
no later burst of that AXI ID either, as AXI ordering requires. The table
lists the clients with the bursts let through before the withheld one on each
seed. Seed 101 runs in CI and seed 102 in ``make test-long``.

.. list-table:: Withheld bursts
   :header-rows: 1
   :widths: 24 40 18 18

   * - Client
     - Address window
     - Seed 101
     - Seed 102
   * - Cube writer
     - Cube buffer 0
     - 0
     - 77
   * - Cube reader
     - Cube buffer 0
     - 0
     - 60
   * - Cell-map writer
     - Cell map
     - 0
     - 13
   * - Cell-map reader
     - Cell map
     - 0
     - 9
   * - Descriptor reader
     - Ring
     - 0
     - 1 (second frame)
   * - Image, grid, list writers
     - Buffers of descriptor 0
     - 0
     - 150, 300, 0
   * - Record body, record word 0
     - Bytes 64 to 127 and 0 to 63 of descriptor 0
     - 0
     - 0

Every case checks that ``FATAL`` and ``IRQ.FATAL`` are set 4,001 to 4,064
cycles after the withheld burst's address handshake. The frame with the
missing response must not hand back a record. Its word 0 keeps OWN without
DONE, ``IRQ.FRAME`` and ``IRQ.DROP`` stay clear and ``STATUS.LIVE`` is not 0.
A lost B of a record's word 0 leaves that word in memory, so that record must
match the model while its interrupt stays clear. In the two-frame descriptor
case the first frame's record must match the model.

``test_top_ctl.py::test_acq_drop_lost_write`` sets ``WDOG_ACQ`` to 256 and
withholds the frame's last cube write, whose handshake comes after the
watchdog has expired. No record may be written, and ``FATAL`` follows the
handshake as above. A soft reset must then end with ``HARD_RESET_REQUIRED``,
no record and ``RING_READY`` clear, and after a hardware reset the next frame
must match the model. A second case of the same run checks that the expired
drain also clears ``FATAL``.

4.1 Responses at the time-out
-----------------------------

``test_top_lost.py::test_fatal_late_response`` answers one burst of a
128 × 32 × 1 frame at a set number of cycles after its address handshake,
with the memory ready in every cycle. Each case draws ``FATAL_TIMEOUT`` from
300 to 800 and the memory latency from 4 to 20 cycles from its own seed. The
memory model sends the held response ahead of other IDs and the later bursts
of its ID right behind it. A monitor samples the master port in the middle
of each cycle and confirms that the response was taken exactly as planned,
which also shows the handshake cycle stamped by the memory model. The table
lists the cases.

.. list-table:: Response time-out cases
   :header-rows: 1
   :widths: 30 30 40

   * - Case
     - Held response
     - Taken
   * - ``cube_write_plus1``, ``_plus2``
     - B of the first cube write (ID 0)
     - ``FATAL_TIMEOUT`` + 1 and + 2
   * - ``grid_plus1``, ``_plus2``
     - B of the first grid write (ID 3)
     - ``FATAL_TIMEOUT`` + 1 and + 2
   * - ``cube_read_plus1``
     - Last R beat of the first cube read
     - ``FATAL_TIMEOUT`` + 1
   * - ``cube_write_at_limit``, ``grid_at_limit``
     - As above
     - ``FATAL_TIMEOUT``

A response past the limit must set ``FATAL`` and ``IRQ.FATAL`` from
``FATAL_TIMEOUT`` + 1 to + 64 cycles after the handshake, taken from the
first cycle of ``o_irq`` less one. A response at the limit must leave
``o_irq``, ``FATAL`` and ``IRQ.FATAL`` clear, and the frame must match the
model. Those two cases also check that no other burst waited longer than the
limit, since that burst would set ``FATAL`` by right.

4.2 Record write errors
-----------------------

``test_top_axi_error.py::test_record_error_keeps_frame_live`` gives the
record of the first 128 × 32 × 1 frame, in a ring of four descriptors, an
error response on its body (SLVERR or DECERR) or on its word 0 (SLVERR).
``RING_ERROR``, ``IRQ.RING_ERROR`` and ``RING_ERROR_INFO`` = 0x100 must be
set, and ``IRQ.FRAME`` and ``IRQ.DROP`` must stay clear. After a body error
word 0 must never be written, and after a word 0 error it must be written
once. Word 0 must keep OWN without DONE in both cases, ``STATUS.LIVE`` must
stay above 0 and a RING_SETUP must be refused. A soft reset must then clear
the error and the live frame, and the next frame in a new ring must match the
model.

5. Output skid after a flush
============================

``dv/units/dma/test_dma_flush.py`` cuts one frame's image, grid and list
streams with a pass-2 flush of 1 or 4 cycles and offers the next frame's first
beats on all three streams in the cycle after the flush, or 1 or 2 cycles
later. Every beat offered outside the flush is held until taken, so the next
frame's image, grid and list must land whole in its own buffers and its
``out_done`` must carry its list count.

5.1 Ready and held flushes
--------------------------

``dv/units/p1/test_p1_flush_ready.py`` offers a column to dfft and a
decision to dbf in every cycle around a pass-1 flush or soft reset. The flush
starts at each cycle of windows where the beats are refused, start to be
taken, are taken back to back and while a cell-map burst is sent, and lasts
1, 2, 6 cycles or until the unit is idle. Each ready is checked in every
cycle against the port table (interface specification, section 11.4), and
the next frame's Doppler samples, decisions, cell words, detections and
p1_done must match the model bit for bit. ``dv/units/dma/test_dma_flush_hold.py``
gives the dma pass-2 flushes of 1, 2, 250 and 300 cycles while the writers'
header queues are full, in the middle of a W burst and while a burst is being
collected. On the AXI side every burst must carry exactly AWLEN + 1 beats
with WLAST on the last, an open burst of the flushed frame must close with
AWLEN 15 and its strobes off, and the next frame's bursts must be whole with
the data that was driven.

``test_dbf.py::test_flush_detection_queue`` cuts a dbf frame with a flush of
1 or 2 cycles or a soft reset while the detection queue is full with ego
stalled, while the frame's last detection is queued and 0 to 3 cycles after a
detection is taken. ``o_det_valid`` must be low from cycle 1 to cycle n, and
every detection after the flush must be the model's list for the next frame.

``test_dbf.py::test_det_queue_tail`` holds ego's ready low while the frame's
final 1 to 6 detected cells are decided back to back. Every detection of the
model must come out in order, and ``p1_done`` must follow the final one.

``test_dbf.py::test_flush_frame_tail`` gives a one-cycle flush or soft reset
0 to 150 cycles after a frame's final decision is taken, while cell-map
bursts and their responses are still owed. Until ``o_idle`` rises the
decision ready and the detection valid must stay low and no AW may be taken
beyond one raised before the flush. No ``p1_done`` may follow for the cut
frame, and the next frame, of another TX count, must match the model bit for
bit.

6. Functional cover points
==========================

The top-level tests record functional bins (``dv/tb/fcov.py``), reported by
``make coverage`` and ``make fcov``. The table lists the groups.

.. list-table:: Functional bins
   :header-rows: 1
   :widths: 30 10 60

   * - Group
     - Bins
     - Sampled from
   * - Frame sizes
     - 9
     - N_s of 128, 512 and not a power of two; N_l of 32, 256 and odd; N_tx
       of 1, 2 and 3
   * - Drops
     - 13
     - Drop records by reason and stage
   * - Chirp faults
     - 9
     - Missing, duplicate, backward, short, long, CRC, clipped, mitigated
       burst and whole-chirp burst
   * - Ego health
     - 12
     - Health bits of kept records
   * - Pose source
     - 4
     - Pose source of the model's ego result on kept frames
   * - Alias index
     - 4
     - Detection alias codes and unwrap overrides of the model
   * - Register refusals
     - 2
     - Refused table and staged-register writes
   * - Soft reset
     - 5
     - Stage in flight at each soft reset
   * - AXI errors
     - 18
     - SLVERR and DECERR on each write and read client
   * - Ring and reorder buffer
     - 5
     - Reorder buffer full, ring full, doorbell refused, descriptor not
       owned or misaligned
   * - Lost responses
     - 10
     - Withheld response on each write client (record body and word 0
       apart) and each read client

7. Grid pose and CAN-speed prediction
=====================================

``test_top_pose.py`` holds the cases for the pose velocity and the prediction
from a fresh CAN speed (interface specification, sections 9.3, 9.4, 9.5.1 and
9.13). Every frame is checked against the model bit for bit, and each case
also checks the scene's truth. The table names each test with the case it
runs.

.. list-table:: Pose and prediction cases
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``test_pose_grid_aligned``
     - 512 × 32 × 1 at 10 m/s, CAN fresh and accurate, six frames 50 ms
       apart. On frames 2 to 4 the stationary points are hidden and a convoy
       of 40 movers at 4 m/s wins the consensus, so the fit disagrees with
       CAN. Those records must show EGO_NOT_GOOD and POSE_CAN, and the others
       neither. ``RANGE_BIN`` matches the scene (0x6400) and ``GRID_DECAY``
       is 0x0400. The window origin of each grid is taken from the grid
       start and the move of the decayed content between consecutive
       grids, so it comes from the block's output alone and must equal the
       model's. The highest grid value within 10 cells of a fixed target
       10 m from the sensor must lie within two cells of its true world
       cell on every frame. The model's pose, whose window equals the
       block's, must lie within one cell of the scene's true sensor position
       on every frame, and the target must stay within 15 m of the sensor.
       The same frames with the pose held while not good must exceed the
       two-cell bound.
   * - ``test_pose_fast_yaw_stale``
     - 128 × 128 × 1 at 25 m/s, above half the velocity span, four frames.
       CAN speed fresh and accurate, CAN yaw stale from reset with a wrong
       value (0.2 rad/s). Every record must show PRED_CAN, and every frame
       after the first must be good with a speed within 0.1 m/s of the scene.
   * - ``test_pose_none_restart``
     - 128 × 32 × 1 at 10 m/s, frames at 0, 50, 100, 1,200, 1,250 and
       1,300 ms. Frame 0 has CAN stale from reset, so it has no pose
       velocity. Frames 2 and 3 have CAN stale and a scene of two points, so
       no fit is valid. Frame 2 moves by the kept result of frame 1
       (POSE_KEPT), and on frame 3 that result is too old to predict, so it
       has no pose velocity either. On frame 5 CAN is fresh but 4 m/s above
       the scene, so the frame is not good and moves by CAN. Frames 0 and 3
       must set GRID_RESTART, and frame 3's grid must equal a grid started on
       that frame alone. Frames 1 and 4 (CAN fresh) set none of
       GRID_RESTART, POSE_CAN and POSE_KEPT. POSE_CAN and POSE_KEPT of every
       record must equal the model's, be 0 on the grid starts (frames 0 and
       3) and name the pose source on the other frames (POSE_KEPT on frame 2,
       POSE_CAN on frame 5).
   * - ``test_pose_can_grid_start``
     - 128 × 32 × 1 at 10 m/s, three frames 50 ms apart, CAN fresh on every
       frame and 4 m/s above the scene on frames 0 and 1, so that those two
       are not good and take their pose from CAN. Frame 0, the first after
       reset, starts the grid, so its POSE_CAN and POSE_KEPT must be 0 and
       GRID_RESTART must be clear. Frame 1 moves the pose and must set
       POSE_CAN, and frame 2 is good and sets neither.

8. DC offset across frames
==========================

``test_top_dc.py::test_dc_offset_carried`` checks that the DC estimate is
kept from frame to frame (interface specification, section 7.1). Three
128 × 32 × 1 frames of a single point at 30 m carry 5 LSB RMS noise, and RX 1
carries an offset of 2,000 LSB on I and Q. ``DC_CTRL.SHIFT`` is 8,
interference mitigation runs with the reset value of ``ITFM_CTRL``, and the
range FFT is not scaled, so that the near range bins hold the noise and any
offset left. Every frame must match the model bit for bit. The records of
frames 1 and 2 must count no interference burst and leave INTERFERENCE
clear. On frame 2 the mean linear power of range bins 0 to 7 of the block's
cell map must lie within 0.5 dB of the model's for the same beats without the
offset. The model with the estimate cleared at every frame start must fail
one of these targets, which shows that the case tells the two apart (it is
17 dB off and counts one burst in each of frames 1 and 2).

9. Port cases
=============

``test_top_ports.py`` drives the block through its ports only and checks
every record, cube, cell map, image, grid and list against the model. The
table names each case and what it must show.

.. list-table:: Port cases
   :header-rows: 1
   :widths: 30 60 10

   * - Test
     - Case
     - CI
   * - ``test_ports_can_at_ego_start``
     - Two 128 × 32 × 1 field-scene frames. Frame 0 ends with a CAN speed
       3 m/s above the scene. The right speed is written once its pass 1
       has begun, and a speed 3 m/s low once its pass 2 has begun. The
       model samples CAN at the ego start taken from the port (section 9.1).
       Frame 0 must be good and frame 1 must show DISAGREE.
     - yes
   * - ``test_ports_processing_drops``
     - Frames dropped by ``WDOG_PASS1`` at 3,000 cycles (part of its cell
       map written) and by ``WDOG_EGO`` at 32 cycles, each followed by a kept
       frame, every set committed while the frame before is live. No log is
       trimmed. Every record must carry the planned drop and stage, and the
       kept frames must match the model. ``test_ports_processing_drops_all``
       adds a ``WDOG_PASS2`` drop at 6,000 cycles.
     - yes (all: no)
   * - ``test_ports_odd_ring_wrap[3]``, ``[5]``
     - A ring of 3 or 5 descriptors wrapped at least three times by
       two-chirp frames (MISSING drops) and two kept frames. The interrupt
       handler collects records without returning them, and another task
       returns them in batches 3,000 cycles later, so drop records wait for
       descriptors. Every frame start must yield exactly one record in the
       model's descriptor, RING_STATUS, FRAME_COUNT and DROP_COUNT must
       match the model at the end, and a doorbell of one more descriptor
       must then be refused.
     - yes
   * - ``test_ports_ring_256_wrap``
     - A ring of 256 descriptors wrapped by 270 frames, a kept frame at each
       end and two-chirp frames between, which follow once the first
       frame's record is collected. ``test_ports_ring_256_queued`` sends
       them at once, so frames dropped with MISSING hold the four contexts,
       the next starts are BUSY until 16 drop records wait behind the first
       frame's record, and later starts are counted as NO_DESCRIPTOR until
       the counted records are written.
     - yes (queued: no)
   * - ``test_ports_enable_toggle``
     - ENABLE cleared between frames (the next radar frame leaves no
       record), set inside a radar frame (the frame begins at the next chirp
       with the earlier positions missing), and cleared inside an acquiring
       frame, which keeps acquiring until the next (0, 0) ends it.
     - yes
   * - ``test_ports_soft_reset_waiting``
     - A soft reset while one frame is processed and four drop records wait
       for descriptors. No record may be written after it until the next
       frame starts in the new ring, the counters must read 0, and that
       frame must be kept as sequence 0.
     - yes
   * - ``test_ports_chirp_edges``
     - CRC on the first and last beat of a frame, a repeated first chirp,
       lost first and last positions, a short and a long last chirp, and a
       repeat of the last index after the frame, counted as a duplicate of
       the next.
     - yes
   * - ``test_ports_detection_cap``
     - CFAR offsets of 0, OS rank 1 and no guard cells on a field scene
       with uniform noise of ±2,000 LSB on every ADC sample.
       The record must show DET_CAPPED and DET_COUNT 1,024.
     - yes
   * - ``test_ports_slow_memory``
     - Two frames back to back with 1,500-cycle memory latency and 70 %
       stalls on every channel, chirps 2,000 cycles apart so that the cube
       writes keep up.
     - yes
   * - ``test_ports_table_swap``
     - After frame 0, Doppler window words 0 to 15 and calibration word 3
       are written and COMMIT is set. A table write and a staged-register
       write while COMMIT is pending must be refused. Range window words 64
       to 127 are written while frame 1 is processed, as soon as the block
       takes them, and committed after its record. Frames 1 and 2 must run
       with the new words and the old rest of each table.
     - yes
   * - ``test_ports_can_freshness_limit``
     - ``CAN_MAX_AGE`` of 1 ms, CAN written after each frame end with
       timestamps exactly ``CAN_MAX_AGE`` from T_LAST (fresh) and one
       nanosecond beyond it (stale), before and after T_LAST.
     - yes
   * - ``test_ports_enable_edge``
     - ENABLE written at eleven cycles around the (0, 0) chirp start of a
       two-chirp radar frame. The frame must begin at (0, 0) exactly when the
       chirp start falls in the cycle before BVALID rises for the write, or
       later. The testbench logs every register write in that cycle.
     - yes
   * - ``test_ports_random_mixture``
     - Seed 331: five full 128 × 32 × 1 radar frames, each with a CRC chirp
       and sometimes a missing or duplicated chirp at random positions,
       mixed with runs of two-chirp frames, radar frames sent while ENABLE
       is 0 and idle gaps, on a ring of four descriptors returned 2,000
       cycles late. ``test_ports_random_mixture_seed2`` runs seed 332.
     - yes (seed 332: no)

9.1 Frame windows on the port
-----------------------------

The checks find each frame's traffic from the addresses the specification
gives, not from the order of the bursts alone. A kept frame's image, grid and
list bursts are those in its descriptor's buffers, issued after the host last
collected a record from that descriptor and before it collected this one.
Pass 2 starts after the frame's last cell-map B response, and the next
frame's pass 1 starts after the frame's processing has ended, so the frame's
cell map is the run of cell-map bursts just before its first pass-2 burst.
The bursts left over must lie in the cell map of a frame that acquired and
was dropped in processing, between the kept frames around them. The ego
start, at which the block samples CAN, is taken as the cycle after the
frame's last cell-map B response. The model samples CAN there, or at the
frame end when no such response is seen, and a CAN write within 64 cycles of
the ego start fails the check, because the sample is then not known. Every output burst of a kept frame must have
its B response before the frame's record body is issued. Where several
frames are dropped, a WATCHDOG drop in pass 1 or later counts as a whole cube,
because it comes after the frame's last cube write response. A table write
that the model cannot decide, because frames are live, is applied to the
staging bank when the block accepts it. The host collects only descriptors
that it has given to the block and not yet collected, so a descriptor whose
record it holds is never read again when the ring wraps.

10. Stress cases
================

``test_top_stress.py`` combines events that the cases above take one at a
time. The DRAM latency and the stall rate of every AXI channel change at
random every few hundred to few thousand cycles where a case says so, and
every kept frame is checked against the model as in section 9. Each case
runs in ``make test`` on the seed written in it. The table names each case
with what it must show.

.. list-table:: Stress cases
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Case
   * - ``test_stress_random_configs``
     - Seed 501: four segments of two radar frames back to back, each with
       a random legal set (N_s of 128, 144, 200 or 256, N_l of 32, 33, 40 or
       48, N_tx of 1 to 3, DC removal, clipping weight, mitigation and range
       scaling) and random chirp faults, on a ring of two. Latency 20 to
       700 cycles, stalls 0 to 50 %. A random register is read every 20 to
       400 cycles and must read what the host's writes and the model's frame
       starts allow between its issue and its answer, and ENABLE is cleared
       for a while at a random cycle of every other segment. The third set
       is staged and committed while the second segment is processed, and
       every descriptor has a random list capacity from 0 to 300.
   * - ``test_stress_soft_reset_early``, ``_late``
     - Rounds of two or three 128 × 32 × 2 frames with DC removal and
       mitigation on, latency 200 to 1,000 cycles and stalls 30 to 55 %. A
       soft reset with ENABLE kept or cleared at random is written in the
       acquisition,
       the next frame's descriptor read, pass 1, ego, pass 2, a record body
       write or a record word-0 write of the first frame. The drain must end
       within 200,000 cycles with every response received, the frame state
       must read cleared, a cut record must be whole with its interrupt or
       leave word 0 untouched without one (section 10 of the interface
       specification), and every later frame must match the model.
   * - ``test_stress_hard_reset_early``, ``_late``
     - The same rounds of 128 × 32 × 1 frames with a hardware reset of 2 to
       6 cycles in pass 1, ego, the next frame's descriptor read, pass 2 or
       a record word-0 write. No port may accept a transfer in reset, every
       register must read its reset value after it, and the two frames after
       the block is set up again must match the model.
   * - ``test_stress_commit_soft_reset``
     - A set and new tables committed during frame 0's pass 1 and a soft
       reset at once: COMMIT must still be pending after the drain and the
       next frame must take the new set. A soft reset right after the chirp
       start that swaps the tables: the refresh of the staging bank must run
       to its end, so that a frame with a later partial range-window write
       matches the model.
   * - ``test_stress_overflow_backpressure``
     - A frame under 95 % stalls and 1,500 cycles of latency must be dropped
       with INPUT_OVERFLOW with ``o_s_axis_tready`` high throughout, and the
       next two frames under 20 % stalls must be kept.
   * - ``test_stress_dc_drop_k``
     - Four 128 × 32 × 1 frames with an offset of 1,500 LSB on RX 2: kept
       with ``DC_CTRL.SHIFT`` 4, dropped at its start with NO_DESCRIPTOR
       after a commit of SHIFT 2, then kept twice with SHIFT 2, so that the
       third frame starts from a cleared estimate and the fourth carries it
       (section 7.1 of the interface specification).
   * - ``test_stress_ring_two_late``
     - Seed 531: a ring of two wrapped by full and two-chirp frames while the
       host returns each descriptor 0 to 15,000 cycles late and switches
       IRQ_ENABLE at random. ``o_irq`` must equal the OR of IRQ_STATUS and
       IRQ_ENABLE whenever IRQ_STATUS reads the same twice, and a doorbell
       beyond the ring must be refused at the end.
   * - ``test_stress_axil_stalls``
     - Three 128 × 32 × 2 frames while the AXI4-Lite master holds back AW,
       W and AR valid and B and R ready on 40 % of the cycles, reads a random
       register and writes a random staged or ring register every few tens
       of cycles. Every response must be OKAY and every read value one that
       the writes allow.
   * - ``test_stress_fatal_live``
     - A cube write burst left unanswered while ``FATAL_TIMEOUT`` is 4,000,
       which is lowered to 1,000, raised to 20,000 or set to 0 3,000 cycles
       after the burst's handshake (section 5.9 of the interface
       specification). FATAL must follow within 64 cycles of the lower value
       taking effect, 20,001 to 20,064 cycles after the handshake with the
       higher one, never while the time-out is off and within 64 cycles of
       4,000 being written again.
   * - ``test_stress_doorbell_edge``, ``test_stress_commit_edge``,
       ``test_stress_staged_edge``, ``test_stress_ring_setup_edge``,
       ``test_stress_ring_resetup_edge``, ``test_stress_soft_reset_edge``,
       ``test_stress_disable_edge``
     - A one-descriptor doorbell, a COMMIT, a staged-register write with
       COMMIT pending, a RING_SETUP before or after the ring is ready, a
       soft reset, or ENABLE cleared while a frame acquires, written at one
       cycle after another around the (0, 0) chirp start of a two-chirp
       frame. A chirp start in the cycle in which
       the write takes effect (the cycle before BVALID) or later must see it,
       as for ENABLE (section 5.1 of the interface specification), and every
       record must match the model. After a soft reset the frame state must
       read cleared whichever side of it the chirp start falls.
   * - ``test_stress_ring_setup_idle_chirp``
     - With ENABLE and RING_READY at 1, no frame live and two descriptors
       given, a chirp start with loop index 40 or TX index 2 (32 × 1 set),
       which begins no frame, and a RING_SETUP that takes effect (the cycle
       before BVALID) from 2 cycles before to 3 cycles after it. The
       response, CTRL, STATUS,
       RING_STATUS and NO_RING_COUNT after the write, and the records and
       ring of the next two two-chirp frames, must match the model, which
       refuses RING_SETUP exactly in the cycle after such a chirp start
       (sections 4.2 and 10 of the interface specification).
   * - ``test_stress_gap_edge``, ``test_stress_gap_last_beat``
     - The second chirp start of a two-chirp frame 3 cycles before to 3
       cycles after ``CHIRP_GAP`` (700) from the first. From the boundary on
       the frame must have ended and the second chirp begin a frame of its
       own (section 5.1 of the interface specification).
       ``test_stress_gap_last_beat`` sends the last beat of the second chirp
       2 cycles before to 4 cycles after the same boundary, from which the
       chirp must be short (section 5.3).

11. Counts of dropped frames
============================

``test_top_acq.py::test_drop_record_counts`` checks that a frame dropped at
or during its acquisition reports the range saturations and interference
bursts of the chirps closed before the drop (interface specification,
section 6.7). Both cases run 128 × 32 × 1 frames of a point with the range
FFT unscaled, so that it saturates, mitigation on (``ITFM_CTRL`` 0x86021) and
bursts in loops 2, 9 and 17. The record must match the model, which must
expect RFFT_SAT and ITFM_BURSTS above 0 with both quality bits set. The table
lists the cases with the model's counts.

.. list-table:: Dropped-frame count cases
   :header-rows: 1
   :widths: 20 56 12 12

   * - Case
     - Stream
     - RFFT_SAT
     - Bursts
   * - ``missing``
     - Loop 14 not sent and ``MAX_MISSING`` 0, so the frame is dropped with
       MISSING at its last position
     - 1,920
     - 3
   * - ``overflow``
     - Loops 0 to 11 at the normal rate, then zero chirps back to back, so
       the frame is dropped with INPUT_OVERFLOW. The drop cycle is taken from
       the record's T_LAST. The chirps near the drop hold zeros, so the counts
       do not depend on its exact cycle.
     - 744
     - 2
