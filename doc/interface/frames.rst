5.1 Frame delimiting
--------------------

A chirp is identified by its loop index l and TX index t, taken from the
chirp-start beat. Its position in the frame is p = l·N_tx + t. An index with
l ≥ N_l or t ≥ N_tx is out of range: the chirp is discarded and counted as a
duplicate. The sizes used for checking are those of the frame the chirp
belongs to, or, for a chirp that starts a frame, those that frame will take.

A frame starts at a chirp start when ``CTRL.ENABLE`` is 1, ``RING_READY`` is
1, no soft reset is in progress, ``FATAL`` and ``RING_ERROR`` are clear, and
one of the following holds:

* no frame is acquiring and the block is not discarding (below), whatever
  the index; the positions before p count as missing;
* a frame is acquiring and the index is (0, 0), except that a (0, 0) while
  the acquiring frame has accepted only its own (0, 0) is a duplicate.

A (0, 0) that starts a new frame ends the acquiring one first, and that frame's
unreceived positions count as missing.

An acquiring frame ends when

* its last position (l = N_l − 1, t = N_tx − 1) has received its N_s-th beat;
* no chirp start arrives for ``CHIRP_GAP`` cycles, counted from the last chirp
  start;
* a (0, 0) chirp start begins a new frame; or
* it is dropped with INPUT_OVERFLOW or DESC_ERROR (section 5.4).

Every position not accepted when the frame ends counts as missing, unless a
drop ended it (section 6.7). A chirp start in cycle c + CHIRP_GAP or later,
c being the cycle of the last chirp start, finds the frame ended. A chirp
that repeats the last index of a frame that ended at its last position is
discarded, and counted as a duplicate of the next frame.

``CTRL.ENABLE`` gates frame starts only. A frame that is acquiring when
ENABLE falls is not ended or dropped by it. The frame keeps accepting and
counting its chirps as it would with ENABLE at 1, and it ends by one of the
events above. A (0, 0) chirp start while ENABLE is 0 ends it in the same way
as a (0, 0) that begins a new frame, but the (0, 0) chirp itself is
discarded and no frame begins. While ENABLE is 0 and no frame is acquiring,
every chirp is discarded and counted in no record, including a repeat of the
last index of a frame that ended at its last position. Software that must
stop at once uses a soft reset (section 3.2).

A chirp start does not begin a frame while the ingest output queue has fewer
than two free entries; the chirp is discarded and not counted. A (0, 0) chirp
start while no frame may start ends the acquiring frame, and no frame begins.
An out-of-range index with no frame acquiring does not begin a frame and is
counted as a duplicate of the next frame that acquires, except that when the
next frame's staged sizes are themselves out of range the chirp begins a
frame, which is then dropped with BAD_CONFIG, so that a bad configuration
still yields records. After a frame ends at its last position, every chirp
start with that index is discarded and counted as a duplicate of the next
frame, until a chirp start with another index or CHIRP_GAP cycles. All
duplicates counted before a frame starts belong to the next frame that
acquires. A set with ``CHIRP_GAP`` below 16 drops its frames with BAD_CONFIG
(section 4.3), and the discarding after such a drop counts the gap as 16
cycles.

When a frame is dropped at its start or during acquisition, the block
discards chirps until a (0, 0) chirp start (which starts a frame), until a
chirp with the dropped frame's last index (which is discarded, and the next
chirp start begins a frame), or until ``CHIRP_GAP`` cycles pass without a chirp
start. A (0, 0) that cannot begin a frame still ends the discarding. Every
started frame produces exactly one record, so a radar frame whose start is
dropped still costs exactly one record.

No frame starts until a ``RING_SETUP`` write has been accepted since the last
hardware or soft reset. ``STATUS.RING_READY`` reads 1 from then on, and only a
hardware reset or the end of a soft reset clears it. While it is 0, no frame
is acquiring, and a chirp start is treated exactly as one while
``CTRL.ENABLE`` is 0: the chirp is discarded, it is not counted in any
record, it begins no frame and it queues no record, so it can never block a
later ``RING_SETUP``. Each such
chirp start that arrives while ``CTRL.ENABLE`` is 1 increments
``NO_RING_COUNT``. A write to ``CTRL`` takes effect in the cycle before
``o_s_axil_bvalid`` rises for it: a chirp-start beat in that cycle or later
sees the new ``ENABLE``, a new ``COMMIT`` and, after an accepted
``RING_SETUP``, ``RING_READY`` = 1 and the new ring, and an earlier beat sees
the old values.

5.2 Frame start and configuration
---------------------------------

At a frame start the block assigns the next sequence number (``FRAME_COUNT``
increments) and decides the outcome in one cycle from the state of the cycle
before:

1. If ``COMMIT`` is pending and not held back (section 4.5), the staged set is
   copied into the frame's context and ``COMMIT`` clears; otherwise the frame
   takes the set of the previous committed frame. Until the first COMMIT after
   a hardware reset, that set holds the reset values of the staged registers,
   and table contents are undefined.
2. If the set is out of range, the frame is dropped with BAD_CONFIG.
3. Otherwise, if no descriptor is available (``RING_STATUS.COUNT`` = 0, or
   records are waiting for descriptors), the frame is dropped with
   NO_DESCRIPTOR.
4. Otherwise, if no cube buffer or no context entry is free, the frame is
   dropped with BUSY.
5. Otherwise the frame acquires into the free cube buffer with the lower
   index, claims the descriptor at ``HEAD`` and reads it. A refused
   descriptor (section 5.5) drops the frame with DESC_ERROR.

A frame dropped at its start acquires nothing. Its record joins the record
queue (section 5.6) at once and stays there until it is written. It takes the
descriptor at HEAD at once when COUNT is not 0 and no record waits for a
descriptor; otherwise it takes one, in sequence order, when the host adds
descriptors. A kept frame's descriptor claim completes before its pass 1
starts.

The block has two cube buffers and four frame contexts. A frame that passes
step 4 takes a context and holds it until its record is written, whether it
is kept or dropped later. A frame dropped during acquisition therefore holds
its context while its record waits behind the record of an earlier kept
frame. While four contexts are held, every frame start is dropped with BUSY,
or with NO_DESCRIPTOR once the record queue is full (section 5.6). A frame
dropped at its start takes no context. ``STATUS.LIVE`` reads the number of
contexts held.

Frame starts are numbered from 0 after a hardware or soft reset.
``FRAME_COUNT`` reads the number of frame starts, which is the sequence number
of the next frame. ``DROP_COUNT`` counts frames whose drop has been decided.

5.3 Chirp errors
----------------

The table lists the chirp-level conditions. None of them stops the
pipeline, and each is counted in the frame's record.

=================================  =============================================================
Condition                          Action
=================================  =============================================================
CRC flag on any beat of the chirp  Chirp zeroed, counted in CRC, quality bit CRC
Short chirp (a chirp start, gap    Chirp zeroed (received beats included), counted in
or frame end before N_s beats)     SHORT_LONG, quality bit SHORT_LONG
Long chirp (beats after the N_s-th Extra beats discarded, chirp zeroed, counted in SHORT_LONG,
and before the next chirp start)   quality bit SHORT_LONG. The frame's last position closes at
                                   its N_s-th beat, so its extra beats are beats outside any
                                   chirp.
Missing position                   Zero chirp substituted, counted in MISSING, quality bit
                                   MISSING. A frame with more than MAX_MISSING missing positions
                                   is dropped with MISSING when it ends.
Duplicate, backward or out-of-     Chirp discarded, counted in DUPLICATE, quality bit DUPLICATE
range index
RX clipped above threshold         That RX of that chirp multiplied by SAT_CTRL.WEIGHT (0 zeroes
                                   it), counted in SAT_RX, quality bit SATURATION
Beat outside any chirp             Discarded, not counted
=================================  =============================================================

CRC counts a flag on any beat up to the chirp's close, long beats included.
Clipping is judged on the chirp's first N_s beats. SAT_RX counts every
over-threshold RX of every closed chirp, zeroed or not.

A chirp is closed (its zeroing decided) at the next chirp start, at the gap
time-out, or, for the frame's last position, at its N_s-th beat. A sample is
clipped when its raw I or Q equals −32,768 or +32,767. An RX is over the
threshold when its clipped-sample count in the chirp exceeds
``SAT_CTRL.THRESH``.

5.4 Drops
---------

A dropped frame's record is a drop record. An AXI error on a cube write drops
the frame when its cube writes are complete (section 7.4). A frame that is
still acquiring acquires to its end, and its record has the T_LAST and counts
of that end. The table gives every drop reason with its code.

====  ==============  ==========================================================================
Code  Reason          Cause
====  ==============  ==========================================================================
1     BAD_CONFIG      Staged set out of range at the frame start
2     INPUT_OVERFLOW  A beat arrived while the chirp store could not take it
3     BUSY            No free cube buffer or context entry at the frame start
4     NO_DESCRIPTOR   No descriptor available at the frame start
5     MISSING         More than MAX_MISSING positions missing at the frame end
6     AXI_ERROR       SLVERR or DECERR on a cube, cell-map, image, grid or list access
7     DESC_ERROR      Descriptor not owned by hardware, or a buffer address not 256-byte aligned
8     WATCHDOG        A stage ran longer than its watchdog register allows (section 5.8). The
                      record's stage field names the stage.
====  ==============  ==========================================================================

A dropped stage stops issuing requests and drains: granted write bursts send
their remaining beats with strobes off and every outstanding response is
received and discarded. A stage takes its next frame only when all its
outstanding requests have returned. A drop after the grid pass of the frame
has begun restarts the grid: the decay pass of the next frame whose grid pass
begins clears every grid cell to 0, and that frame's record sets quality bit
GRID_RESTART. A hardware or soft reset before that frame cancels the restart,
because the grid starts after a reset anyway. The first frame after the reset
then has GRID_RESTART = 0 unless its own result has no pose velocity. A
frame whose ego result has no pose velocity (``POSE_SRC`` = NONE, section
9.4) restarts the grid in the same way on that frame itself.

An AXI error on a descriptor read or a record write is not a drop. It sets
``RING_ERROR``, records the index in ``RING_ERROR_INFO`` and raises
``IRQ.RING_ERROR``; no frame starts until a soft reset completes. While
RING_ERROR is set no record is written, so the frame whose record failed stays
live and RING_SETUP is refused. A descriptor read error also drops its frame,
whose record is never written. A burst that waits ``FATAL_TIMEOUT`` cycles for
its response sets ``FATAL`` and ``IRQ.FATAL`` (section 5.9), and no frame
starts until a reset.

5.5 Descriptor ring
-------------------

The ring is ``RING_SIZE`` descriptors of 128 bytes at ``RING_BASE``
(128-byte aligned), descriptor i at ``RING_BASE + 128·i``. The host fills a
descriptor, sets its OWN bit, and writes the number of new descriptors to
``RING_DOORBELL``. The block claims descriptors in ring order at ``HEAD``.

A claimed descriptor is refused when its OWN bit is 0, or when an image, grid
or list address is not 256-byte aligned. A refused descriptor still receives
the frame's record, a DESC_ERROR drop record, and raises ``IRQ.DESC_ERROR``.

Records are written in sequence order, each into its own descriptor, and
ownership of descriptor i+1 returns only after that of descriptor i. For each
record the block writes the record body (bytes 64 to 127), waits for its B
response, and then writes the first word with OWN = 0 and DONE = 1, with only
the strobes of bytes 0 to 3 on. The interrupt is raised after that word's B
response. A kept frame's record is written only after every B response of its
data writes. A record counts as written, for the record queue and for its
frame's context, from the B response of its first word. A frame start in the
cycle of that response or earlier sees the record unwritten, one more than
64 cycles later sees it written, and one in between may see either.

5.6 Record queue
----------------

The record of a frame dropped at its start is queued in sequence order with
its reason and start time until it is written. A queued record waits either for
a descriptor or, holding one, for the records ahead of it, including that of an
earlier kept frame still being processed. Both kinds count toward the queue,
which keeps full records for 16 frames. When 16 records are queued, a further
frame that would be dropped at its start is dropped with NO_DESCRIPTOR and
counted, whatever its reason. While counted records are queued, every frame
start is dropped with NO_DESCRIPTOR and counted, so that the count covers
consecutive sequence numbers. Counted records are written later with
``START_KEPT`` = 0 and zero times. A record of a frame dropped at its start has
T_LAST = 0 and zero counts. No record is ever lost. Queued records take
descriptors, in order, before any new frame.

5.7 Quality word
----------------

The table lists the quality bits of a record. A bit is set when its condition
happened at least once in the frame.

===  ================  ============================================================
Bit  Name              Condition
===  ================  ============================================================
0    CRC               A chirp was zeroed for its CRC flag
1    SHORT_LONG        A chirp was short or long
2    MISSING           A position was missing
3    DUPLICATE         A chirp was discarded as duplicate, backward or out of range
4    SATURATION        An RX of a chirp was over the clipping threshold
5    INTERFERENCE      An interference burst was mitigated
6    RFFT_SAT          The range FFT saturated
7    DFFT_SAT          The Doppler FFT saturated
8    DET_CAPPED        More than 1,024 CFAR detections
9    LIST_CAPPED       More targets than the list capacity
10   EGO_NOT_GOOD      Ego health not good, no DBS azimuths
11   SPEED_RANGE       Speed outside 1.5 to 40 m/s, no DBS azimuths
12   CAN_STALE         CAN speed or yaw rate not fresh (section 9.4)
13   GRID_RESTART      The grid was cleared after a drop, or because no velocity could
                       move its pose (``POSE_SRC`` = NONE, section 9.4)
14   POSE_CAN          Ego not good, and the grid pose advanced by the CAN velocity
15   POSE_KEPT         Ego not good, and the grid pose advanced by the last good
                       result
===  ================  ============================================================

Bits 10 to 15 are set from the frame's ego result when the ego stage
delivers it, together with the record's ego fields. The frame's grid pass
begins with that result. A record dropped before that has them at 0, and a
record dropped later keeps them as they were set, because its grid pass has
begun. GRID_RESTART is set when a restart after a drop is pending at that
point or the result has ``POSE_SRC`` = NONE, which includes the first frame
after a reset whose result has no usable velocity.

POSE_CAN and POSE_KEPT are set only on a frame whose grid pass advances the
pose. On the first frame of a grid start (section 9.13) both are 0 whatever
``POSE_SRC`` is, because Δt is 0 and the pose is set from the mount. That
frame is one of the following:

* the first frame whose grid pass begins after a hardware or soft reset;
* the first frame whose grid pass begins after a frame that was dropped
  once its own grid pass had begun (GRID_RESTART = 1);
* a frame whose result has ``POSE_SRC`` = NONE (GRID_RESTART = 1).

A frame dropped before its ego result begins no grid pass, so it is passed
over in this count as it is for T_prev (section 9.13). When such a frame is
the first after a reset or a drop, the grid start falls to the next frame
that reaches its ego result. A frame whose result is good sets neither bit.

5.8 Stage watchdogs
-------------------

Each stage of a kept frame is timed by its own staged register, taken from
the frame's context. A watchdog counts from its start event, and the frame is
dropped with WATCHDOG when the end event has not happened within the
register's value in cycles. The record's stage field names the stage. The
table gives the windows.

============  =====  ======================================  ======================================
Register      Stage  Start event                             End event
============  =====  ======================================  ======================================
WDOG_ACQ      0      The frame's end (the event recorded in  The B response of the frame's last
                     T_LAST)                                 cube write burst
WDOG_PASS1    1      Pass-1 start                            Pass-1 end, after the B response of
                                                             the last cell-map write
WDOG_EGO      2      Pass-1 end                              The ego result
WDOG_PASS2    3      The ego result, which starts pass 2     The B response of the last image, grid
                                                             or list write
============  =====  ======================================  ======================================

Only the acquisition window can include time spent on another frame: the
cube writer finishes the previous frame's writes before the frame's own, and
that time counts. Pass 1 of a frame starts only when its cube writes and its
descriptor claim are complete and the previous frame's processing has ended,
so time waiting for the previous frame does not count in stages 1 to 3. The
processing stages follow one another without a gap.

The events are internal. An end event tied to a B response follows that
response within a few cycles, and pass 2 reads the cell map only after the
ego result. A stage whose start and end events are fewer than its register
value minus 64 cycles apart is never dropped by the watchdog, and one whose
events are more than the register value plus 64 cycles apart always is. A
value of 0 drops the frame as soon as the stage starts.

A watchdog drop drains the stage as any drop does (section 5.4). After a pass-1
or ego drop, pass 1 and ego are flushed; after a pass-2 drop, pass 2 and the
output writers are flushed and the grid restarts. An acquisition drop cannot
stop the frame's cube writes, because their data is already past ingest: the
cube writer completes them into the frame's own buffer, and the buffer is
released and the drop record becomes ready at the last B response, as for any
drop during acquisition. A frame that was already dropped is not timed.

The reset values are at least four times the stage times of the largest
frame (512 × 256 × 12) with 200-cycle memory latency and 30 % stalls. The
table gives the times measured by the full-size acquisition case of
``make test-long``, except the ego time, which is the schedule of section
9.5.8 at 1,024 detections (the fit list, the consensus and both refits).

==========  =========  ====================================================  ======
Register    Reset      Stage time at 512 × 256 × 12 (cycles)                 Margin
==========  =========  ====================================================  ======
WDOG_ACQ    65,536     5,871                                                 11×
WDOG_PASS1  4,194,304  802,310                                               5.2×
WDOG_EGO    262,144    about 37,400 at 1,024 detections (40,000 budget)      7×
WDOG_PASS2  2,097,152  282,362                                               7.4×
==========  =========  ====================================================  ======

5.9 Response time-out
---------------------

Every AR and AW handshake on the AXI4 master starts the wait of its burst,
which ends with the burst's last R beat or its B response. When a burst whose
address handshake was in cycle h has not received its response by cycle
h + ``FATAL_TIMEOUT``, ``FATAL`` and ``IRQ.FATAL`` are set in a cycle from
h + ``FATAL_TIMEOUT`` + 1 to h + ``FATAL_TIMEOUT`` + 64, whatever the responses of
other bursts and IDs. A burst answered by cycle h + ``FATAL_TIMEOUT`` never sets
``FATAL``. Responses are matched to bursts in address order within each ID.

A request that the interconnect does not take sets ``FATAL`` in the same way.
When ``o_m_axi_awvalid``, ``o_m_axi_arvalid`` or ``o_m_axi_wvalid`` is high from
cycle v through cycle v + ``FATAL_TIMEOUT`` without its ready, ``FATAL`` is set
in a cycle from v + ``FATAL_TIMEOUT`` + 1 to v + ``FATAL_TIMEOUT`` + 64.

``FATAL`` stops frame starts until a hardware or soft reset. While a soft reset
drains the master, the time-out does not set ``FATAL``; the drain has its own
bound of ``FATAL_TIMEOUT`` cycles from the ``SOFT_RESET`` write (section 3.2).
A value of 0 turns off the response and ready time-outs and the drain bound.

``FATAL_TIMEOUT`` is read live. A new value applies from the cycle after its
write to every burst, request and drain already waiting, each still timed
from its own start, so a lower value can set ``FATAL`` at once for a burst
that has already waited longer.
