4.1 Register map
----------------

The table lists every register. Reset values are given in hexadecimal.

======  ===================  ======  ==========  ============================================
Offset  Name                 Access  Reset       Class
======  ===================  ======  ==========  ============================================
0x000   ID                   RO      5444_4253   constant "TDBS"
0x004   VERSION              RO      0001_0000   constant
0x008   CTRL                 mixed   0000_0000   live
0x00C   STATUS               RO      0000_0000   live
0x010   IRQ_STATUS           W1C     0000_0000   live
0x014   IRQ_ENABLE           RW      0000_0000   live
0x018   RING_DOORBELL        WO      n/a         live
0x01C   RING_STATUS          RO      0000_0000   live
0x020   RING_BASE_LO         RW      0000_0000   taken at RING_SETUP
0x024   RING_BASE_HI         RW      0000_0000   taken at RING_SETUP
0x028   RING_SIZE            RW      0000_0000   taken at RING_SETUP
0x02C   FATAL_TIMEOUT        RW      0010_0000   live
0x030   FRAME_COUNT          RO      0000_0000   live
0x034   DROP_COUNT           RO      0000_0000   live
0x038   RING_ERROR_INFO      RO      0000_0000   live
0x03C   NO_RING_COUNT        RO      0000_0000   live
0x040   FRAME_SIZE           RW      3100_0200   staged
0x044   FFT_SCALE            RW      0000_0000   staged
0x048   CUBE_BASE0_LO        RW      0000_0000   staged
0x04C   CUBE_BASE0_HI        RW      0000_0000   staged
0x050   CUBE_BASE1_LO        RW      0000_0000   staged
0x054   CUBE_BASE1_HI        RW      0000_0000   staged
0x058   CMAP_BASE_LO         RW      0000_0000   staged
0x05C   CMAP_BASE_HI         RW      0000_0000   staged
0x060   CHIRP_GAP            RW      0001_0000   staged
0x064   MAX_MISSING          RW      0000_0010   staged
0x068   DC_CTRL              RW      0000_0000   staged
0x06C   SAT_CTRL             RW      0000_0010   staged
0x070   CFAR_CTRL            RW      0000_0112   staged
0x074   CFAR_ALPHA           RW      0300_0300   staged
0x078   ALIAS_MARGIN         RW      0000_0080   staged
0x080   MOUNT_POS            RW      0000_0000   staged
0x084   MOUNT_YAW            RW      0000_0000   staged
0x088   CAN_MAX_AGE          RW      05F5_E100   staged
0x08C   EGO_GATE             RW      0000_0080   staged
0x090   DBS_TOL              RW      0100_0080   staged
0x094   DBS_XTOL             RW      0000_0148   staged
0x098   GRID_DECAY           RW      0000_0040   staged
0x09C   WDOG_PASS1           RW      0040_0000   staged
0x0A0   VEL_SPAN             RW      0020_7230   staged
0x0A4   RANGE_BIN            RW      0000_199A   staged
0x0A8   ITFM_CTRL            RW      000B_7021   staged
0x0AC   WDOG_ACQ             RW      0001_0000   staged
0x0B0   WDOG_EGO             RW      0004_0000   staged
0x0B4   WDOG_PASS2           RW      0020_0000   staged
0x100   CAN_SPEED_TS_LO      RW      0000_0000   live
0x104   CAN_SPEED_TS_HI      RW      0000_0000   live
0x108   CAN_SPEED            RW      0000_0000   live
0x10C   CAN_YAW_TS_LO        RW      0000_0000   live
0x110   CAN_YAW_TS_HI        RW      0000_0000   live
0x114   CAN_YAW              RW      0000_0000   live
0x1000  RANGE_WINDOW[512]    RW      n/a         table, 0x1000 to 0x17FC
0x1800  DOPPLER_WINDOW[256]  RW      n/a         table, 0x1800 to 0x1BFC
0x1C00  CALIBRATION[12]      RW      n/a         table, 0x1C00 to 0x1C2C
======  ===================  ======  ==========  ============================================

Staged registers read back their staged value. Table words are write only
and read 0.

4.2 Control and status fields
-----------------------------

The fields of the live control and status registers are listed below. Bits
not listed read 0.

=================  ======  ======  ===================================================================
Field              Bits    Access  Meaning
=================  ======  ======  ===================================================================
CTRL.ENABLE        0       RW      Frames may start. When 0, chirps are discarded and no frame starts.
                                   A soft reset keeps ENABLE. Frames start only once RING_READY is
                                   also 1, so ENABLE may be set before the ring is set up.
CTRL.COMMIT        1       W1S     Apply the staged set at the next frame start. Reads 1 while pending.
CTRL.SOFT_RESET    2       W1S     Start a soft reset (section 3.2). Reads 1 until it ends.
CTRL.RING_SETUP    3       W1S     Take RING_BASE and RING_SIZE, clear head, tail, count and
                                   RING_ERROR, and set RING_READY. Self-clearing. Refused (SLVERR,
                                   the whole CTRL write changes nothing) while a frame is live or
                                   queued, in the cycle after a chirp start while ENABLE and
                                   RING_READY are 1, during a soft reset, with HARD_RESET_REQUIRED
                                   set, when RING_SIZE is 0 or exceeds 256, or when RING_BASE is not
                                   128-byte aligned.
STATUS.FATAL       0       RO      A burst waited FATAL_TIMEOUT cycles for its response, or a request
                                   for its ready (section 5.9).
STATUS.RING_ERROR  1       RO      An AXI error hit a descriptor read or record write.
STATUS.COMMIT_PEND 2       RO      Same as CTRL.COMMIT.
STATUS.SOFT_RESET  3       RO      Soft reset in progress.
STATUS.TABLE_BUSY  4       RO      The staging bank of some table is referenced or being refreshed.
STATUS.ACQUIRING   5       RO      A frame is acquiring (ingest's acquiring flag).
STATUS.PROCESSING  6       RO      A frame is in pass 1, ego or pass 2.
STATUS.HARD_RESET  7       RO      HARD_RESET_REQUIRED: a soft reset could not drain (section 3.2).
STATUS.LIVE        10:8    RO      Number of live frames with a context (0 to 4).
STATUS.RING_READY  11      RO      A RING_SETUP has been accepted since the last hardware or soft
                                   reset (section 5.1).
IRQ.FRAME          0       W1C     A record with DONE and not DROPPED was written.
IRQ.DROP           1       W1C     A drop record was written.
IRQ.DESC_ERROR     2       W1C     A descriptor was refused (not owned or misaligned buffer).
IRQ.RING_ERROR     3       W1C     RING_ERROR was set.
IRQ.FATAL          4       W1C     FATAL was set.
IRQ.TABLE_BUSY     5       W1C     A table or staged-register write was refused.
RING_STATUS.HEAD   7:0     RO      Index of the next descriptor to be claimed.
RING_STATUS.TAIL   15:8    RO      Index of the next descriptor whose ownership returns to the host.
                                   A descriptor counts as returned from the B response of its first
                                   word, seen by the block up to 64 cycles later (section 5.5).
RING_STATUS.COUNT  24:16   RO      Descriptors given by the host and not yet claimed (0 to 256).
RING_DOORBELL.N    8:0     WO      Add N descriptors. A write that would make COUNT plus the
                                   descriptors claimed and not yet returned (RING_STATUS.TAIL)
                                   exceed the RING_SIZE taken at RING_SETUP, that comes while
                                   RING_READY is 0, during a soft reset or with HARD_RESET_REQUIRED
                                   set, is refused with SLVERR and changes nothing.
RING_ERROR_INFO    7:0     RO      Descriptor index of the failing access; bit 8: 1 record write,
                                   0 descriptor read.
FATAL_TIMEOUT      23:0    RW      Cycles a burst may wait for its response, or a request for its
                                   ready, before FATAL, and the bound of the soft-reset drain
                                   (section 5.9). 0 turns all three off.
NO_RING_COUNT      15:0    RO      Chirp starts discarded while ENABLE was 1 and RING_READY was 0,
                                   saturating at FFFF. Cleared by a hardware or soft reset only.
RING_SIZE          8:0     RW      Descriptors in the ring, 1 to 256 when RING_SETUP takes it.
=================  ======  ======  ===================================================================

The interrupt output is ``o_irq = |(IRQ_STATUS[5:0] & IRQ_ENABLE[5:0])``,
updated one cycle after its cause. A cause in the same cycle as a W1C write
of its bit leaves the bit set. Bits not listed in this section or in
section 4.3 read 0.

4.3 Staged fields
-----------------

The staged set configures one frame. It is checked at the frame start that
takes it, and a frame whose set is out of range is dropped with BAD_CONFIG.
Fixed-point formats are given as Qm.n, signed unless marked unsigned.

==========================  ======  ================================================================
Field                       Bits    Meaning and legal range
==========================  ======  ================================================================
FRAME_SIZE.N_S              9:0     Samples per chirp, 128 to 512
FRAME_SIZE.N_L              24:16   Loops, 32 to 256
FRAME_SIZE.N_TX             29:28   TX count, 1 to 3
FFT_SCALE.RFFT              8:0     Bit s: halve after range butterfly stage s
FFT_SCALE.DFFT              23:16   Bit s: halve after Doppler butterfly stage s
CUBE_BASE0/1                39:0    Cube buffer addresses (HI holds bits 39:32), 256-byte aligned
CMAP_BASE                   39:0    Cell-map buffer address, 256-byte aligned
CHIRP_GAP                   23:0    Cycles without a chirp start that end a frame, at least 16
MAX_MISSING                 9:0     Missing chirps allowed in a kept frame
DC_CTRL.SHIFT               3:0     DC estimator shift K; 0 turns DC removal off
SAT_CTRL.THRESH             9:0     Clipped samples an RX may have in a chirp before it is weighted
SAT_CTRL.WEIGHT             31:16   Weight of an RX over the threshold, unsigned Q1.15, at most 0x8000
CFAR_CTRL.RANK              4:0     OS-CFAR rank k, 1 to 24
CFAR_CTRL.GUARD             9:8     Guard cells on each side along Doppler, 0 to 3
CFAR_ALPHA.OS               15:0    OS offset, unsigned Q8.8 of log2 power
CFAR_ALPHA.CA               31:16   CA offset, unsigned Q8.8 of log2 power
ALIAS_MARGIN                15:0    Hypothesis margin, unsigned Q8.8 of log2 power
MOUNT_POS.X                 15:0    Mount x in the vehicle frame, Q8.8 m
MOUNT_POS.Y                 31:16   Mount y in the vehicle frame, Q8.8 m
MOUNT_YAW                   15:0    Mount yaw, binary angle (65,536 units a turn)
CAN_MAX_AGE                 31:0    Largest distance in ns of a CAN timestamp from T_LAST that counts as fresh
EGO_GATE                    15:0    Gate of the radar fit around its reference velocity, unsigned Q8.8 m/s
DBS_TOL.VTOL                15:0    Mover velocity tolerance, unsigned Q8.8 m/s
DBS_TOL.ATOL                31:16   Angle tolerance, binary angle
DBS_XTOL                    15:0    Tolerance on abs(x) above 1, unsigned Q1.15
GRID_DECAY                  15:0    Grid decay per frame, unsigned Q8.8 of log2 power
WDOG_PASS1                  23:0    Cycles allowed for pass 1 (section 5.8)
WDOG_ACQ                    23:0    Cycles allowed from the frame end to the last cube write response
WDOG_EGO                    23:0    Cycles allowed for the ego stage
WDOG_PASS2                  23:0    Cycles allowed for pass 2 and the output writes
VEL_SPAN                    23:0    Doppler velocity span λ/(2·T_loop), unsigned Q8.16 m/s
RANGE_BIN                   15:0    Range bin size at the frame's N_r, unsigned Q0.16 m
ITFM_CTRL.ENABLE            0       Interference mitigation on (section 7.5), on after reset
ITFM_CTRL.DILATE            5:4     Samples zeroed on each side of a flagged sample, 0 to 3
ITFM_CTRL.FACTOR            15:8    Flag factor over the median (1.5 times over the quartile), Q4.4
ITFM_CTRL.WHOLE             19:16   Median rise over the running level that zeroes an RX whole, quarter-octaves
==========================  ======  ================================================================

A staged write while ``COMMIT`` is pending is refused with SLVERR, changes
nothing and sets ``IRQ.TABLE_BUSY``. A staged or table write that meets a
pending ``COMMIT`` in either of the two cycles after a chirp start is held, and
its ``BVALID`` comes up to two cycles later, so that it sees whether that chirp
start's frame took the commit.

4.4 Live CAN values
-------------------

The network processor writes each value after its 64-bit timestamp. The
timestamp halves are held in a shadow, and the value write makes the value
and its timestamp visible together in one cycle. ``CAN_SPEED`` is the vehicle
speed along its x axis, Q16.16 m/s. ``CAN_YAW`` is the yaw rate, Q16.16 rad/s,
positive counter-clockwise seen from above. Reads return the visible pair.

4.5 Tables
----------

Each table has two banks. Host writes go to the staging bank. A table
written since the last commit swaps banks at the commit's frame start, and
from then on the new staging bank is refreshed from the new active bank. A table write is refused with SLVERR, changes nothing and sets
``IRQ.TABLE_BUSY`` while ``COMMIT`` is pending, while the staging bank is
referenced by a live frame, or while it is being refreshed. A commit whose
swap would reuse a bank still referenced stays pending until a later frame
start.

=================  =======  ============================================================
Table              Entries  Word format
=================  =======  ============================================================
RANGE_WINDOW       512      15:0 coefficient w, Q1.15, index = sample number n
DOPPLER_WINDOW     256      15:0 coefficient w, Q1.15, index = loop l
CALIBRATION        12       15:0 real part, 31:16 imaginary part, Q2.14, index = channel v
=================  =======  ============================================================
