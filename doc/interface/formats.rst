All multi-byte values in memory are little-endian. A complex sample word is
32 bits with the real part (I) in bits 15:0 and the imaginary part (Q) in
bits 31:16, both two's complement.

6.1 Input beat
--------------

One beat carries the four RX samples of one sample instant. The table gives
the layout of ``tdata`` and ``tuser``.

===============  ==========  ================================================
Field            Bits        Meaning
===============  ==========  ================================================
tdata RX r       32r+31:32r  Complex sample of RX r (I in the low half)
tuser.START      0           First beat of a chirp (sample 0)
tuser.TX         2:1         TX index t, read on the START beat
tuser.LOOP       10:3        Loop index l, read on the START beat
tuser.CRC        11          Receiver CRC error, may be set on any beat
===============  ==========  ================================================

The receiver may deliver one beat a cycle in bursts, but no chirp start
less than 4·N_r + 16 cycles after the one before, where N_r is the range FFT
size (section 7.3). The range FFT takes 4·N_r cycles a chirp and a few more
at each chirp boundary, so a stream at exactly 4·N_r overflows the chirp store
after some chirps. A faster stream drops the frame with INPUT_OVERFLOW.

A frame boundary at which N_r falls or ``FFT_SCALE.RFFT`` changes needs a
longer gap at the ADC. The range FFT reads a chirp only once the next chirp
start has closed it (section 5.3), and it begins a transform of another size
or scaling only after every earlier transform has left. It can therefore
still be working on the earlier frame about 9·N_r cycles after that frame's
last chirp start, or 5·N_r cycles after the frame's end if that is later. The
table gives the earliest first chirp start of the later frame. The earlier
frame is the last frame that acquired before it, and N_r is the earlier
frame's range FFT size.

=====================================  =====================================================
Change at the frame boundary           Later frame's first chirp start
=====================================  =====================================================
N_r falls, or FFT_SCALE.RFFT changes   After the earlier frame has ended at its last
                                       position or by its ``CHIRP_GAP`` time-out
                                       (section 5.1), at least 9·N_r cycles after the
                                       earlier frame's last chirp start and at least 5·N_r
                                       cycles after its end
Any other                              At the rate above, with the earlier frame's N_r
=====================================  =====================================================

At 512 samples a chirp, for example, a frame of 128 samples may begin 4,608
cycles after the last chirp start of the frame before. A shorter gap, or a
first chirp start that itself ends the earlier frame, can overflow the chirp
store, and the later frame is then dropped with INPUT_OVERFLOW.

6.2 Cube
--------

The cube holds the range spectra of one frame. A cube beat is the four RX
samples of one (range bin r, loop l, TX t), RX r in bits 32r+31:32r. The
loops are paired, and a burst is the 16 beats of one TX, one loop pair and
eight range bins, beat 8·(l mod 2) + (r mod 8). Eight bursts of consecutive
loop pairs form a 2 KB tile, and the tiles of one eight-bin range column are
contiguous. With G = ceil(N_l / 16) loop groups, the byte address of a beat is

   addr(r, l, t) = CUBE_BASE + ((((r div 8)·G + (l div 16))·N_tx + t)·8 + ((l div 2) mod 8))·256 + (8·(l mod 2) + (r mod 8))·16

and the buffer spans (N_r / 8)·G·N_tx·2048 bytes (6,291,456 at full size).

A pair is written only when at least one of its two chirps was received. The
other chirp of a half-received pair, and the padding loop N_l of an odd N_l,
are written as zeros. Pairs with no received chirp are not written and read
as zeros, and loops at or above N_l are never read. Bursts not written hold
whatever the buffer held before; the block never reads them.

6.3 Cell map
------------

The cell map holds one 32-bit word per (range bin, Doppler bin), rows in
range order and words in natural Doppler order, at
``CMAP_BASE + (r·N_d + d)·4``. The table gives the cell word.

=====  =====  =================================================================
Bits   Field  Meaning
=====  =====  =================================================================
15:0   POWER  log2 of the NCI power, unsigned Q8.8 (section 8.3)
27:16  SINE   Coarse angle as sine, Q1.10 (two's complement, 12 bits)
29:28  ALIAS  Alias index k: 00 = 0, 01 = +1, 11 = −1
30     CONF   The winning hypothesis beat the next by more than ALIAS_MARGIN
31     DET    CFAR detection, kept within the cap of 1,024
=====  =====  =================================================================

6.4 Image
---------

The image has N_r rows, row r at ``IMAGE_ADDR + 1280·r``. Pixel j (0 to 599)
of a row is a 16-bit unsigned Q8.8 log2 power at byte 2·j; pixel j covers
azimuths from −75° + 0.25°·j to −75° + 0.25°·(j+1). Bytes 1,200 to 1,279 of
each row are written as zero. Each row is written as five 16-beat bursts.

6.5 Grid
--------

The grid has 256 rows of 256 cells, row y at ``GRID_ADDR + 512·y`` and cell x
at byte 2·x, each a 16-bit unsigned Q8.8 log2 intensity. Row y and column x
are world-aligned as section 9 defines. Each row is written as two 16-beat
bursts.

6.6 Target list
---------------

Each entry is 16 bytes, written from ``LIST_ADDR`` in cell order (range
ascending, then Doppler ascending). At most ``LIST_CAP`` entries are written;
further targets are counted and set quality bit LIST_CAPPED. Entries are
written in 16-beat bursts, and a last partial burst is shorter.

======  =====  ==================================================================
Bytes   Size   Field
======  =====  ==================================================================
0-1     16     Range bin r
2-3     16     Doppler bin d (natural index, 0 to N_d − 1)
4-5     16     Unwrapped radial velocity v_r, Q8.8 m/s, saturated at ±128 m/s
6-7     16     Azimuth, binary angle (65,536 a turn), DBS or coarse (flag bit 3)
8-9     16     Power, unsigned Q8.8 log2
10-11   16     Coarse sine, Q1.10 sign-extended to 16 bits
12      8      Flags: 0 mover, 1 unclassified (ego not good), 2 alias confident,
               3 azimuth is the DBS azimuth, 4 alias k = +1, 5 alias k = −1
13      8      Reserved, 0
14-15   16     Frame sequence number, bits 15:0
======  =====  ==================================================================

6.7 Descriptor and record
-------------------------

A descriptor is 128 bytes. The host writes bytes 0 to 63; the block writes
the record into bytes 64 to 127 and then word 0. The table gives the layout.

======  =====  ==================================================================
Bytes   Size   Field
======  =====  ==================================================================
0-3     32     Bit 0 OWN (1: owned by hardware), bit 1 DONE, bit 2 DROPPED
8-15    64     IMAGE_ADDR (bits 39:0 used)
16-23   64     GRID_ADDR
24-31   64     LIST_ADDR
32-35   32     LIST_CAP, entries (bits 15:0)
64-67   32     SEQ, frame sequence number
68-71   32     STATUS: 3:0 drop reason, 5:4 stage of a WATCHDOG drop (0 acquisition,
               1 pass 1, 2 ego, 3 pass 2), 0 for other reasons, 6 DROPPED,
               7 START_KEPT (0 only on the counted records of section 5.6),
               31:16 quality word
72-79   64     T_START, ``i_time_ns`` in the cycle of the chirp-start beat that began
               the frame
80-87   64     T_LAST, ``i_time_ns`` in the cycle in which the frame ended: its last
               position's N_s-th beat, the (0, 0) chirp-start beat of the next frame,
               the cycle in which CHIRP_GAP expired, or the cycle of the drop that
               ended it (section 5.1)
88-91   32     15:0 LIST_COUNT, 26:16 DET_COUNT
92-95   32     EGO_SPEED, unsigned Q8.16 m/s in bits 23:0
96-99   32     15:0 EGO_HEADING (binary angle), 31:16 EGO_HEALTH
100-103 32     9:0 MISSING, 19:10 CRC, 29:20 SHORT_LONG
104-107 32     9:0 DUPLICATE, 19:10 SAT_RX
108-111 32     15:0 RFFT_SAT, 31:16 DFFT_SAT
112-115 32     15:0 ITFM_BURSTS, interference bursts mitigated (section 7.5)
116-127        Zero
======  =====  ==================================================================

Every count saturates at the largest value of its field. A drop record has
DROPPED set, the reason and the counts known when it was dropped, and zero in
the fields of stages that did not run. It carries the ITFM_BURSTS and RFFT_SAT
of the chirps closed before the drop. A frame dropped during acquisition
counts as missing only the positions passed over before the drop. Word 0 of a
record is written as DONE = 1, OWN = 0, DROPPED as in STATUS.
