=================================
Talavera-DBS Microarchitecture
=================================

1. Design
=========

The block runs on one 333 MHz clock with one synchronous active-low reset.
A frame is processed in two stages that overlap across frames. The
acquisition stage range-compresses each chirp as it arrives and leaves the
cube in DRAM. The processing stage reads the cube back after the last chirp
and runs pass 1 (Doppler FFT, CFAR, beamforming, cell map), the ego estimator
and pass 2 (azimuth mapping, image, grid, target list), and then writes the
frame record.

.. code-block:: text

    s_axis -> ingest -> itfm -> rfft -> cube writer --+
                                                      |
    cube reader -> dfft -+-> cfar --+                 +--> dma <==> AXI4 master
                         +-> dbf  <-+-> cell map -----+
                             detections -> ego        |
    cell-map reader -> dbsm -+-> row splat -> image --+
                             +-> grid ------> grid ---+
                             +-> movers ----> list ---+
    s_axil -> ctl (registers, contexts, sequencer, watchdogs, records) -> o_irq

Two cube buffers alternate between frames, so one frame can acquire while
the previous one is processed. At most one frame acquires and one is
processed, and one acquired frame can wait, so three frames can be live.

2. Frame context
================

ctl keeps four context entries indexed by a 2-bit frame tag. The tag is
stamped on every chirp by ingest and travels with the frame's samples,
tokens and stage events. Each entry holds the configuration snapshot taken at
the frame start, the table banks, the cube buffer, the sequence number and the
start time. Units read sizes, addresses and banks from ``ctx[tag]``, never
from a global register, so a new configuration can reach acquisition while
older frames are still in the range FFT, the cube staging or processing. An
entry is freed when its record has been written.

The tables (range window, Doppler window, calibration) are double-banked in
the units that use them. A swap happens at the frame start of the commit
that follows a table write; the old bank is refreshed from the new active
bank only when no live context refers to it, using cycles in which the
active bank is read anyway or idle.

3. Units
========

The table summarises the units, their rates at the maximum configuration and
their main storage.

===========  ==============================================  =========================  =================================
Unit         Function                                        Rate                       Main storage
===========  ==============================================  =========================  =================================
tdbs_ingest  tuser decode, frame delimiting, sequence        1 beat/cycle in bursts     none
             check, DC removal, clipping counts, tokens
tdbs_itfm    double-buffered chirp store, level histograms,  1 beat/cycle in,           2 × 2,048 × 32 b, histograms
             running levels, burst flags, zeroing and        1 sample/cycle out         4 × 72 × 10 b
             weighting on read
tdbs_rfft    range window, 512-point SDF FFT, lone           1 sample/cycle             window 2 × 512 × 16 b, delays
             radix-2 stage first, then radix-2² pairs,
             sizes 128 to 512 by stage bypass
tdbs_cube    writer: eight chirp slots, pair write-out;      1 beat/cycle write,        staging 8 × 2,048 × 32 b,
             reader: 16 bursts in flight, reorder buffer     2 samples/cycle read       ROB 256 × 128 b
tdbs_dfft    Doppler window, two SDF FFTs over               2 samples/cycle            delays 2 × 255·S words
             S = 16·N_tx interleaved streams, stage
             order as in the range FFT
tdbs_cfar    NCI, log2 Q8.8, OS-CFAR along Doppler,          1 cell/cycle decisions     NCI rows for three blocks
             CA along range, detection cap
tdbs_dbf     calibration, motion correction, beam            2 cells per 4·N_tx cycles  cell words for three blocks
             transform, alias hypotheses, peak, cell map
tdbs_ego     detection list, CAN at the mount point,         ≤ 40,000 cycles            1,024 detections
             RANSAC held to a reference velocity, gates,
             radar yaw rate, CORDIC vectoring, health
tdbs_dbsm    unwrap, 1/v_s, arcsine CORDIC, mover test,      1 cell/cycle               row buffer 2 × 600 in 8 banks
             splat, image rows, target list
tdbs_grid    pose, polar-to-world rotation, scrolling        1 cell per 2 cycles        4,096 × 256 b
             256 × 256 grid, decay, write-out
tdbs_dma     AXI4 master, 16 + 16 credits, W order FIFO,     1 beat/cycle each way      small FIFOs
             image, grid and list writers, ring
tdbs_ctl     AXI4-Lite registers, staged set, contexts,      n/a                        context registers
             sequencer, watchdogs, records, interrupt
===========  ==============================================  =========================  =================================

4. Pass 1 in two lanes
======================

The Doppler FFT is zero-padded to a power of two, so at loop counts just
above a power of two a single lane would take nearly two cycles per cube
sample. Pass 1 therefore runs two lanes. The cube reader emits each eight-bin
range column as two streams, bins 0 to 3 in lane 0 and bins 4 to 7 in lane
1, each at one sample a cycle. Each lane has its own SDF FFT over the
interleaved sequences of its four range bins and 4·N_tx channels.

CFAR and dbf share one block schedule. A block is the eight range rows of a
column, and all eight rows complete together because Doppler leaves the SDF
in bit-reversed order. Rows 0 to 3 of block c are decided at the end of
block c, and rows 4 to 7 at the end of block c+1, from stored NCI rows. Cell
words and NCI rows are therefore held for three blocks.

The beamformer produces the 32-bin spectra of all three alias hypotheses
per cell. Each channel sample is rotated by the seven non-trivial constants
W32^1 to W32^7, and the bin accumulators of each TX group add signed or
swapped copies. The three hypotheses then come from a 3-point combination
across the TX groups.

5. DRAM traffic
===============

Acquisition traffic has priority on both address channels because the cube
staging is the only buffer between the ADC and DRAM. Every client raises AW
only with the whole burst in its buffer, so W never waits on a client, and
read clients raise AR only with room for every beat, so R is always
accepted. The cube reader's reorder buffer places each beat by ID and beat
count and releases each loop pair's TX bursts in request order.

6. Budgets
==========

The end-of-frame latency target is 1.4 cycles per cube sample plus 150,000
cycles from the last ADC beat to the interrupt, at 128 × 64 × 12 with
200-cycle memory latency and 30 % stalls (287,626 cycles). The planned split
is below; it is a plan, not a measurement.

==================================================  ==========
Step                                                Cycles
==================================================  ==========
last chirp through itfm, rfft and pair write-out    2,000
pass 1 at two samples a cycle, SDF fill, last       60,000
blocks
ego at 1,024 detections                             40,000
grid decay pass                                     8,192
pass 2, 128 rows                                    16,000
grid write-out, list, record                        13,000
total                                               about 140,000
==================================================  ==========

On-chip storage at full size is about 3.3 Mbit: the grid (1 Mbit), the
Doppler SDF delays (0.9 Mbit), the cube staging (0.5 Mbit) and the CFAR and
dbf block buffers (0.3 Mbit) are most of it. Every array above 4,096 bits
sits behind the RAM wrappers, which map to the ASAP7 fakeram and fakeregfile
macros.

7. Storage and RAM macros
=========================

Every array above 4,096 bits sits behind one of two wrappers. A one-port
array (``tdbs_ram_sp``) is tiled from the fakeram macros, which have one
port and no write mask. A 1R1W array (``tdbs_ram_1r1w``) is tiled from the
fakeregfile macros. Each wrapper picks the macro whose tiling costs least,
the cost being the footprint with a 2 µm halo on every side plus 300 µm² per
macro for its straps and pin access. A store uses a register file only where
a read and a write must happen in the same cycle, because a register file
holds at most 8 Kbit and so multiplies the macro count of a large store.

The itfm chirp store has one RAM per buffer, and each word holds one sample
index of all four RX. The buffer being filled is never the one being read.
The level histogram is not doubled with the store. In the CHIRP_END cycle
each RX's quartile and median groups of eight codes are found from the group
counts, their eight code counts are copied out and the histogram is cleared,
so the next chirp is counted from its first beat while the two codes are
found from the copies.

The range window has one RAM per bank. A bank is written only while it is
neither the window in use nor the refresh source.

The cube staging holds eight chirp slots of 4 × 512 samples. The rfft
delivers each RX's bins in bit-reversed order, so eight consecutive bins
(b, b + N_r/8, ..., b + 7·N_r/8) fill one 256-bit word, which is written
whole in the cycle after its last sample. A pair write-out beat reads the
same bin of all four RX, so each RX has its own RAM, split into two groups
of four slots. The slot being staged never belongs to a queued job, and a
read waits one cycle when the word write falls in its group, so the
write-out keeps at least seven beats in eight against the quarter beat a
cycle that acquisition needs.

Each Doppler SDF delay line is a one-port RAM of two-entry words. An odd
advance reads the word of the next two entries, and an even advance writes
the pair completed by the two advances before it. The line length
16·N_tx·2^(7−k) of stage k is always even.

The CFAR NCI rows and the dbf result store hold three blocks in one RAM per
block slot. A block is read only after it has been written, and its slot is
written again only after its last decision, so no slot is read and written
in the same cycle. Results of one Doppler bin reach the dbf store for range
offsets 0 to 3 back to back, so one 128-bit word per bin is written with the
fourth offset.

The grid is a one-port RAM of 4,096 words of sixteen cells. A merge reads
its word and writes it back in the next cycle, so the grid takes one cell
every other cycle. The decay pass reads and writes every word in 8,192
cycles. A merge rate of one cell a cycle would need a read and a
write in every cycle, at an arbitrary word, and so 128 register files
instead of 16 RAMs. The lower rate costs little. At 128 × 64 × 12 a pass-2
row takes max(2·N_d, 115) cycles instead of max(N_d, 115), which adds about
1,850 cycles to the end-of-frame latency measured by ``make latency`` (known
issues, section 2). At full size the 131,072 cells take 262,144 cycles
instead of 131,072, while the end-of-frame target allows about 2.35 million
cycles, of which pass 1 uses about 0.8 million.

The cube reorder buffer writes R beats as they arrive while it releases
others, so it keeps its register files.

The table lists the macros of each unit at full size, as counted from a
Yosys elaboration of the synthesis file list. Area is the macro area of the
liberty view, without the halo.

===========  ==========================================  =====  ===========
Unit         Macros                                      Count  Area (µm²)
===========  ==========================================  =====  ===========
tdbs_itfm    fakeram7_256x256                                4       11,008
tdbs_rfft    fakeram7_256x32 (window),                       7        2,202
             fakeregfile_128x64 (delays)
tdbs_cube    fakeram7_256x256 (staging),                    12       23,116
             fakeregfile_128x64 (reorder buffer)
tdbs_dfft    fakeram7_2048x39, fakeram7_256x256,            26       60,408
             fakeram7_128x64, fakeram7_64x256,
             fakeregfile_128x64 (window)
tdbs_cfar    fakeram_256x128                                 3        4,128
tdbs_dbf     fakeram_256x128                                 3        4,128
tdbs_ego     fakeram_256x64, fakeram_256x128                 6        5,504
tdbs_dbsm    fakeregfile_128x64, fakeregfile_64x64          21        5,595
tdbs_grid    fakeram7_256x256                               16       44,030
tdbs_dma     fakeregfile_32x46                              12          989
total                                                      110      161,107
===========  ==========================================  =====  ===========
