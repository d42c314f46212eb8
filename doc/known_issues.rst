=========================
Talavera-DBS Known Issues
=========================

1. Status
=========

Every unit has RTL and its own testbench, and the units run together in the
top-level testbench. The block is not yet a release: four of the six
units below 60,000 cells are laid out whole, tdbs_cube misses setup and
its detailed route does not fit in 24 GB, and 32 of the 41 sub-unit
designs of the six larger units are laid out. The whole block is
synthesized and timed before placement on the RTL before the latest
repairs. This document
lists the measured results with the make target that measured them, and every
open failure, missed or unmeasured target and weakness, one line and one
reason each.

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
     - 0.0205 m/s, 0.121° RMS
     - ``make test`` (ego unit testbench)
   * - Ego speed and heading error, 200 frames, CAN stale (radar fit
       alone)
     - 0.1 m/s, 0.5° RMS
     - 0.0275 m/s, 0.146° RMS of the fit; these frames are not reported
       good (section 3, ego after a reset with CAN never fresh)
     - ``make test`` (ego unit testbench)
   * - Ego beside a traffic jam, 60 % movers, CAN fresh, 40 frames
     - 0.1 m/s, 0.5° RMS, health good
     - 0.030 m/s, 0.159° RMS, 40 of 40 good
     - ``make test`` (ego unit testbench)
   * - Ego beside a jam 8 m/s away, 60 % movers, CAN stale, 20 frames
     - no frame good beyond the gate
     - 20 of 20 good, none beyond the gate, none more than 1 m/s off
     - ``make test`` (ego unit testbench)
   * - Ego beside a queue with CAN speed fresh, CAN yaw stale and no kept
       result, 24 stationary and 36 queue detections, 12 frames
     - no frame good beyond 0.5°
     - 12 of 12 good, 0.412° worst on the ego unit testbench; −0.165°
       worst over 4 frames through the whole block
     - ``make test`` (ego unit testbench, ``test_ego_queue_yaw_stale``)
   * - Ego at N_tx 1, 25 m/s, CAN speed fresh and CAN yaw stale from reset
     - every frame after the first good, 0.1 m/s
     - every frame good from the first; 0.0205 m/s RMS over 30 frames on
       the ego unit testbench, 0.017 m/s worst through the whole block
     - ``make test`` (ego unit testbench, ``test_pose_fast_yaw_stale``)
   * - Grid alignment with CAN fresh and three frames not good
     - object within two cells (interface specification, section 9.13)
     - 1.41 cells worst over six frames; the same frames with the pose
       held reach 8 cells
     - ``make test`` (``test_pose_grid_aligned``)
   * - Ego heading beside a 2 m/s jam, 60 % movers, 40 frames
     - 0.5° RMS
     - 0.286° RMS (0.034 m/s), 40 of 40 good
     - ``make test`` (ego unit testbench)
   * - Ego fit bias beside a slow jam (movers about 1 m/s from the
       stationary band)
     - none set
     - −0.084 m/s
     - ``make test`` (ego unit testbench)
   * - Grid heading error in a 70 m turn at 14 m/s with CAN yaw stale
       (radar yaw rate)
     - 0.5° (interface specification, section 9.5.7)
     - 0.120° worst on the ego unit testbench, 0.137° worst through the
       whole block
     - ``make test`` (ego unit testbench, top-level turn case)
   * - Ego cycles at 1,024 detections
     - 40,000
     - 35,636
     - ``make test`` (ego unit testbench)
   * - Mapper azimuth error, 256 loops, 20 dB, 10 m/s, ±45° of broadside,
       248 points, N_tx 1 and 3, scene seeds 100 to 107 and 300 to 307
     - 0.25° RMS
     - 0.031° RMS at ATOL 0x0300 (worst 0.095°) and 0.055° RMS at the
       reset ATOL of 0x0100 (worst 0.359°) on seeds 100 to 107; 0.031° RMS
       at ATOL 0x0300 (worst 0.090°) on seeds 300 to 307
     - ``make test`` (dbsm unit testbench)
   * - Mapper azimuth error through the whole block, one frame, 31 points,
       with the block's own ego result
     - 0.25° RMS
     - 0.259° RMS (worst 0.482°), which misses the target. The ego speed
       of the frame is 9.891 m/s against a true 10 m/s (section 3).
     - ``make test-long`` (top-level azimuth case)
   * - CORDIC arcsine error, abs(x) ≤ 0.99
     - 0.01°
     - 0.000603°
     - ``make test`` (dbsm unit testbench)
   * - Noise-floor rise after mitigation, one 20 dB burst per chirp
     - 3 dB
     - −3.2 to −0.1 dB on the model scenes, −1.4 and −1.3 dB on road
       scenes
     - ``make test`` (itfm target test)
   * - Noise-floor rise with a 20 dB burst over 40 or 45 % of every chirp
       on all four RX
     - 3 dB
     - −6.8 to −4.9 dB (−5.7 and −4.4 dB at 18.4 dB); 17.6 to 20.5 dB
       unmitigated
     - ``make test`` (itfm target test)
   * - Noise-only full-size frames with a flagged sample, reset ITFM_CTRL
     - under 1 %
     - 0 of 150 at 3.6 LSB RMS and 0 of 150 at 206 LSB RMS; noise under
       about 3 LSB RMS is flagged (section 3)
     - ``make test`` (itfm target test)
   * - Road scenes (guardrails, parked cars, vehicles) with mitigation on
     - no chirp lost
     - 0 bursts flagged; top-level road cases bit exact
     - ``make test`` (itfm target test, top-level road cases)
   * - Range FFT against NumPy, every scale bit set, 128 to 512 points
     - 3 LSB
     - within 3 LSB at every size
     - ``make test`` (rfft unit testbench)
   * - End-of-frame latency, 128 × 64 × 12, 200-cycle latency, 30 % stalls
     - 287,626 cycles
     - 96,977 cycles
     - ``make latency``
   * - Watchdog stage times at 512 × 256 × 12 (acquisition, pass 1, pass
       2)
     - reset limits at least 4 times the need
     - 5,871, 802,310 and 282,362 cycles against 65,536, 4,194,304 and
       2,097,152; ego 35,636 cycles at 1,024 detections on its unit
       testbench against 262,144
     - ``make test-long`` (full-size acquisition case)
   * - RAM macros at full size
     - none set
     - 110 macros, 161,107 µm²
     - Yosys elaboration of ``rtl/tdbs_syn.f`` (architecture, section 7)
   * - Mutants killed
     - 30, at most two waived
     - 29 killed, 1 waived with its reason (M31), 0 open
     - ``make mutants``
   * - Formal proofs
     - every property proved
     - ring, staged set and cube slots unbounded by k-induction; record
       liveness bounded at depth 70 (``make formal``) and at depth 78 over
       the first wrap of a one-descriptor ring (``make test-long``); cube
       data order bounded at depth 18, its unbounded form undecided
       (section 3)
     - ``make formal``, ``make test-long``
   * - Line and branch coverage, per unit, on its unit testbenches
     - 90 %
     - every unit at least 98.5 % of lines and 97.7 % of branches after
       exclusions (section 2.2)
     - ``make coverage-ci``
   * - Functional coverage bins
     - every bin hit or a listed reason
     - 92 of 92 bins hit by the top-level cases of ``make test``
     - ``make coverage-ci``
   * - Whole-block timing at the slow corner before placement, 333 MHz
     - 3.0 ns
     - worst slack +1,276.0 ps, no failing endpoint, 1,105,543 cells, on
       the RTL before the latest repairs (section 2.1)
     - ``make synth sta``
   * - CI run time on a clean clone
     - 90 minutes
     - 25 minutes on 8 cores in all, beside a detailed route for its last
       few minutes, with 124 core-minutes of user and system time as the
       run printed it per step: coverage-ci 11.6 minutes (83.6
       core-minutes), the mutants 8.9 minutes (31.0), ``make formal`` 4.4
       minutes (8.6), venv, lint and elab 0.5 minutes (0.8). On two cores
       that is at least 62 minutes. A later clean-clone run on a host about
       half as fast (``make formal`` alone took 8.9 minutes and 17.3
       core-minutes there) took 56 minutes, the first 27 beside a gate-level
       run, with 264 core-minutes: coverage-ci 26.0 minutes (175.0
       core-minutes), the mutants 19.6 minutes (69.8), ``make formal`` 8.6
       minutes (17.0), venv, lint and elab 1.8 minutes (2.5). On two cores
       of that host that is at least 132 minutes, over the 90-minute goal
       and the 120-minute limit (section 3)
     - ``bash .ci/run``

2.1 Synthesis and timing
------------------------

``make synth`` synthesizes the twelve units in parallel, each with the stock
ASAP7 flow as its own design, and the top with its units as black boxes. The
netlists are then joined under tdbs_top, and ``make sta`` times the whole
block at the slow corner before placement with ``syn/constraint.sdc``, which
applies the whole-block budget (600 ps of each port's cycle outside the
block, data pins only) when the design is tdbs_top and the unit budget
otherwise.

Each unit netlist, the glue netlist of the top and the joined netlist are
make targets whose prerequisites are the files that slang reads for them,
together with the synthesis file list, ``syn/config.mk`` and the constraint
file. The glue depends on the units' port headers and not on their bodies. A
``make synth`` after an RTL change therefore synthesizes only the units whose
files changed, and then joins the netlists again. The synthesis outputs of a
unit are removed before it runs, because the stock flow judges its own
intermediates by the whole file list. tdbs_ctl alone takes about 1 minute 20
seconds on one core this way (45,166 cells).

``make synth sta`` was run to the end in a clean clone of the RTL with the
frame-start edge fixes and the dbsm velocity rounding fix, with every unit
and the glue synthesized afresh (34 minutes, 4.5 GB peak, beside a CI run
for its last 25 minutes and no layout). The tdbs_itfm chirp-end fix
(design review, RR-40), the repairs of RR-41 to RR-44, the single-token
MISSING runs (R2-2) and the registered cube write outputs came after it,
and the whole block has not been synthesized with them. The units that
were laid out again with them (tdbs_ingest, tdbs_dma, tdbs_ctl) are timed in
section 2.4, and tdbs_cube was synthesized and timed alone (+499.4 ps, no
failing endpoint, 49,501 cells). The table gives the whole-block figures at the
slow corner before placement.

======================  ===========
Figure                  Value
======================  ===========
Worst slack             +1,276.0 ps
TNS                     0
Failing endpoints       0
Flop-to-flop slack      +1,276.0 ps
Cells                   1,105,543
Flops                   115,231
Area                    298,232 µm²
Macros                  110
======================  ===========

The worst path runs inside Doppler stage 5, from a delay-RAM read port to
the saturation flags, and the next worst inside tdbs_ingest, from its event
register to the expanded beat (+1,301.0 ps). Every port path meets the
whole-block budget with more slack. The unit cell counts of this run are
close to the table below. tdbs_dbf has 363,537 cells here, because its beam
stages were split into modules after its last synthesis alone, tdbs_dbsm
has 119,873 and tdbs_ingest 24,474. The earlier whole-block figures
(+1,245.4 ps, 1,103,468 cells) came from the RTL before the frame-start
edge fixes and the dbsm velocity rounding fix.

The units changed in the last releases were also synthesized alone with the
unit budget (``make synth sta DESIGN_NAME=<unit>``). The table gives their
figures. Worst slack is over every path with the unit budget, and no endpoint
fails in the after column.

=============  ===========  ===========  ==========  ============  ===========
Unit           Cells        Cells        Area (µm²)  Worst slack   Flop-to-flop
               before       after                    (ps)          slack (ps)
=============  ===========  ===========  ==========  ============  ===========
tdbs_ingest         23,762       24,035       3,108         +172        +1,245
tdbs_itfm           78,330       66,753      14,237         +640        +1,448
tdbs_rfft          135,866      102,544      14,973         +496        +1,399
tdbs_cube           48,010       48,651      29,654         +510        +1,871
tdbs_dfft          124,732      125,653      76,376         +439        +1,276
tdbs_grid           53,313       53,111      50,437         +726        +1,417
tdbs_dbsm          111,157      119,189      21,437         +201        +1,329
tdbs_ego            79,430       79,458      15,837         +546        +1,562
tdbs_dbf           331,899      326,683      46,235         +509        +1,193
tdbs_ctl            45,166       45,719       6,651         +319        +1,566
tdbs_dma            40,132       39,976       6,577         +453        +1,920
tdbs_cfar           35,886       35,889       8,728         +342        +1,410
=============  ===========  ===========  ==========  ============  ===========

The range FFT lost a general twiddle multiplier in every other stage when the
lone radix-2 stage moved to the front, so the radix-2² pairing no longer
shifts with the transform size. tdbs_itfm keeps one level histogram instead of
two, with the quartile and median scans of each RX. The ingest, cube and grid
figures include the registers that cut their flush and soft-reset paths from
input to output. The tdbs_dfft row is the RTL
before and after its datapath enable moved into a register of each stage.
Before it, the enable of the eight stages and their delay-line macros was
formed from ``i_col_valid``, ``o_col_ready`` and ``i_flush`` in the same cycle,
and the worst path ran from ``i_flush`` to the write enables of the last delay
line (+80 ps). After it the worst path runs from ``i_dop_ready`` to the output
queue's drain counters. The tdbs_ego row is the RTL before and after
its kinematics took fixed CORDIC and multiplier operands while idle. Before
it, a soft reset or flush reached the CORDIC's operand negation through the
start decision and failed the unit budget by 194.5 ps at 12 endpoints. The
tdbs_dbsm row is the RTL before and after its alias candidates and v_r
widened to 26 bits and its cell-map read was kept raised through a flush
(+379 ps, from ``i_flush`` to the reader's FIFO count), and before and after
its mover test took the stationary band, which adds an unwrap stage with
three multiplies. Its worst path now runs from ``i_p2_start_tag`` to the
reader's burst count under the unit budget. The tdbs_cube row is before the
writer's soft-reset and frame-end fixes (design review, RR-14 to RR-16) and
after them and the context look-up a cycle ahead of the base add (RR-33);
its worst path now runs from ``i_rd_r`` to the reorder buffer's arrival
counters. The tdbs_dbf row
is the RTL before the shared √3/2 products of the beam stage and after them;
the beam module has since been split into stage modules without a change of
logic and the detection queue is emptied by the held flush, and tdbs_dbf was
not synthesized whole again, and a coarse Yosys count of the dbf beam stage
alone fell from 6,693 to 6,600 cells. The tdbs_ingest, tdbs_grid, tdbs_ctl,
tdbs_dma and tdbs_cfar rows were synthesized again on the current RTL. Their
before column is the earlier synthesis (tdbs_ctl without timing, tdbs_dma and
tdbs_cfar from the README's layout table). tdbs_ingest now keeps its DC
estimate across frames, and its worst path runs from ``i_discard_all`` to the
frame-end statistics. tdbs_ctl has the pose-source change and the grid-start
copy. Its start decision is now made for both values of the frame start and
the other late inputs, which select last (design review, RR-29). The worst
path went from +70 ps (``i_frame_start`` to the start reason) to +319 ps
(``i_rec_done_valid`` to the start reason). Each module is mapped without
the port delays, and slack on these paths moved by about 50 ps between runs
of nearly the same RTL, so the late selects are kept nets. The whole-block
figures above are of the ctl RTL before this change. tdbs_dma has the descriptor
ring changes of design review RR-19 and RR-20. tdbs_grid has its write-out
read issued whatever the abort and its pose inputs registered at the start
(RR-31 and RR-32), and its worst path runs from ``i_soft_reset`` to the
write-out queue. The whole-block figures above are of the cube and grid RTL
before these changes.

2.2 Code coverage
-----------------

The table gives line and branch coverage per unit, raw and after the
exclusions of ``dv/coverage/exclusions.txt`` (each with its reason), on the
current RTL. It was measured by ``make coverage-ci`` in a clean-clone run of
``bash .ci/run``: every unit and model test on line and branch coverage
builds, and the top-level cases of ``make test`` on the plain build with
their functional bins. Each unit is therefore judged on its own testbenches
alone, and the top-level cases add no code coverage. Every test passed,
and 92 of 92 functional bins were hit. The report fails on any unit below
90 % of its lines or branches after exclusions, on a missing data file, a
unit without data or a stale exclusion. Files that hold only instances and
continuous assignments (the RAM tiles, tdbs_cube and tdbs_dbsm_asin) have no
line or branch point in any build and are not judged. The whole
``make coverage``, with the top-level cases on coverage builds too, was last
run on the RTL before this release's changes to eleven units.

========  ===========  ===========  ==============  ==============  ==========
Unit      Lines (%)    Lines net    Branches (%)    Branches net    Excluded
========  ===========  ===========  ==============  ==============  ==========
ingest    99.8         100.0        98.1            100.0           2
itfm      99.6         100.0        98.7            100.0           1
rfft      100.0        100.0        98.8            98.8            0
cube      98.5         98.5         98.9            98.9            0
dfft      99.7         99.7         99.5            99.5            0
cfar      100.0        100.0        99.1            100.0           1
dbf       99.7         99.8         99.6            99.7            1
ego       98.5         98.5         98.0            98.0            0
dbsm      100.0        100.0        99.9            99.9            0
grid      100.0        100.0        100.0           100.0           0
dma       99.7         99.7         97.3            97.7            1
ctl       99.4         99.4         96.8            98.1            2
common    97.3         100.0        98.2            100.0           6
========  ===========  ===========  ==============  ==============  ==========

Verilator 5.052 never counts an arm of a function that ends in a
``return``. The grid pose shift clamp showed no hits for that reason; its
function now sets a result instead, and the grid testbench reaches both
clamp arms. The same pattern remains, uncounted, in tdbs_rfft,
tdbs_rfft_stage, tdbs_dfft_stage, tdbs_dbf_front, tdbs_ego, tdbs_ego_pkg and
tdbs_dbsm_asin_stage.

2.3 Stage watchdogs
-------------------

The reset limits of the stage watchdogs were set from the stage times of the
full-size acquisition case (interface specification, section 5.8), and each
stage's ±64-cycle boundary is tested at ±(64 + 16) cycles on a small frame
(test plan, section 3).

2.4 Layout
----------

``make pnr`` takes one design at a time through the stock flow with
``syn/config.mk`` and ``syn/constraint.sdc``. A unit gets 1,800 ps of each
3,000 ps cycle outside it on every port, and a minimum input delay of 165 ps
that counts the driving unit's clock insertion (about 170 ps at BC) and its
clock-to-output, less 40 ps of skew between the trees of two units. Unit
inputs that are pins of the whole block keep the block's minimum input
delay of 60 ps instead, because no unit clock tree launches them: the reset
pin in every design, the ADC stream and time inputs of tdbs_ingest, the
AXI4 response and ready inputs of tdbs_dma, and the AXI4-Lite inputs and
the chirp start of tdbs_ctl, which the top makes from the ADC stream's
valid, ready and start bit in one gate (``syn/block_pins.tcl``, checked
against the elaborated top by ``make elab``). ``make pnr-report`` reads the
routed timing of ``syn/final_timing.tcl``, the flow's final reports and both
routed databases, and gives the paths from these inputs, timed at 60 ps, as
a class of their own (pin hold in the first table). The chirp start's path
has +89.2 ps of hold at BC in the routed tdbs_ctl. The first table gives
the figures it printed for the four whole units that finished at full size.
tdbs_ingest, tdbs_dma and tdbs_ctl were laid out on their current RTL and
constraints. tdbs_cfar has not changed since
its layout, which gave its reset pin the unit minimum input delay, so its
hold from that pin at 60 ps has not been checked.

=====================  ===============  ===============  ===============  ===============
Figure                 tdbs_ingest      tdbs_cfar        tdbs_dma         tdbs_ctl
=====================  ===============  ===============  ===============  ===============
Worst setup, WC (ps)   +313.9           +209.8           +138.3           +182.5
Worst setup, BC (ps)   +819.4           +679.3           +664.4           +706.5
TNS, WC and BC         0                0                0                0
Worst hold, BC (ps)    +26.6            +9.1             +4.0             +40.1
Worst hold, WC (ps)    +51.7            +58.1            +74.5            +73.1
Pin hold, BC (ps)      +45.4            not checked      +75.3            +79.6
Pin hold, WC (ps)      +82.5            not checked      +170.8           +162.5
Area (µm²)             3,366            8,996            8,031            7,345
Utilization            43 %             41 %             46 %             44 %
Macros                 0                3                12               0
Router DRC             0                0                0                0
Flow time              20 minutes       97 minutes       60 minutes       94 minutes
Flow peak memory       9.2 GB           13.7 GB          16.9 GB          18.1 GB
=====================  ===============  ===============  ===============  ===============

The worst setup path of tdbs_ingest runs from an input port, of tdbs_ctl
from the reset pin, and of tdbs_cfar and tdbs_dma to an output port, each
under the unit budget. Register-to-register setup slack is +720 ps
(tdbs_ingest), +1,318 ps (tdbs_cfar), +1,320 ps (tdbs_dma) and +1,329 ps
(tdbs_ctl) at WC. Flow times are the flow's own elapsed times summed over
its steps, on a machine shared with other layouts and tests. tdbs_ingest
ran with eight threads beside the early steps of another layout, tdbs_ctl
with eight threads and no other layout beside it, and tdbs_dma took eight
threads for detailed routing with no other route beside it. The AXI4
ready and response pins of tdbs_dma reach about 4,000 flops, up to 292 ps
short of hold at BC behind the unit's clock tree before repair. The resizer's default allowance of 20 % of the design ran out
after 8,725 hold buffers at clock tree synthesis (worst −171.9 ps left),
so ``syn/config.mk`` gives tdbs_dma an allowance of 45 %. Its repair then
inserted 10,605 hold buffers (10.7 % of the area) and met hold. Every
other design laid out before the block-pin delays gave its reset pin the
unit minimum of 165 ps, and its hold from that pin at 60 ps has not been
checked.

The second table gives the 32 sub-unit layouts that finished clean, each a
module of its unit's RTL with the parameters of its instance (README, Physical
design), taken by ``make pnr DESIGN_NAME=<module> DESIGN_NICKNAME=<design>``
and read by ``make pnr-report DESIGN_NAME=<design>``. Every net is routed with
no router DRC violation, and no path fails setup or hold at either corner.
Each ran with two threads beside three or four other layouts, except
tdbs_rfft_stage_2, tdbs_dbsm_rowbuf, tdbs_dbsm_unwrap and tdbs_dbsm_classify,
which ran with three threads beside one or two others. tdbs_dbsm_unwrap and
tdbs_dbsm_classify were laid out again after the velocity rounding fix
(design review, RR-37). tdbs_itfm_read was laid out again on the RTL that
issues a MISSING run as one token (design review, R2-2), with six threads
for its detailed route and the block-pin delay on its reset pin (hold from
it +113.0 ps at BC). Its worst setup path at WC is a feed-through from an
input to an output port, held to the sub-unit's 600 ps. Area includes the
RAM macros.

====================  ==========  ==========  =========  =========  =======  ======  ========  ========  ========
Design                Setup WC    Setup BC    Hold BC    Hold WC    Area     Util    Macros    Time      Memory
                      (ps)        (ps)        (ps)       (ps)       (µm²)    (%)               (min)     (GB)
====================  ==========  ==========  =========  =========  =======  ======  ========  ========  ========
tdbs_rfft_stage_0     +280.5      +800.5      +0.9       +59.3      2,134    40      2         80        7.3
tdbs_rfft_stage_1     +540.7      +888.4      +17.3      +90.0      542      26      1         30        1.8
tdbs_rfft_stage_2     +263.5      +808.3      +50.2      +56.7      3,804    40      0         69        9.0
tdbs_rfft_stage_3     +580.6      +916.9      +50.8      +89.4      1,353    41      0         64        3.7
tdbs_rfft_stage_4     +375.4      +838.6      +49.6      +60.0      2,003    40      0         86        5.1
tdbs_rfft_stage_5     +618.5      +924.8      +50.6      +86.4      515      41      0         18        1.9
tdbs_rfft_stage_6     +359.9      +827.9      +50.6      +93.4      1,640    40      0         78        4.3
tdbs_rfft_stage_7     +616.5      +949.2      +50.1      +80.2      306      42      0         26        2.5
tdbs_rfft_stage_8     +687.2      +976.8      +50.3      +103.2     200      42      0         29        3.5
tdbs_dfft_stage_0     +448.8      +876.1      +19.1      +73.5      28,019   40      8         44        7.1
tdbs_dfft_stage_2     +512.3      +919.3      +3.9       +86.5      9,278    41      3         33        6.6
tdbs_dfft_stage_4     +672.0      +941.2      +48.2      +69.3      3,520    41      1         23        3.2
tdbs_dfft_stage_6     +610.7      +939.7      +10.4      +49.6      2,201    41      1         17        4.9
tdbs_dfft_stage_7     +316.2      +796.0      +49.8      +58.0      3,194    41      0         34        7.3
tdbs_dfft_out         +208.5      +424.6      +51.4      +92.4      334      43      0         23        1.6
tdbs_dbf_cal          +81.1       +342.2      +52.0      +45.5      635      41      0         38        3.7
tdbs_dbf_pick         +622.8      +950.1      +30.2      +39.2      993      45      0         14        2.6
tdbs_dbf_beam_rotate  +176.5      +715.6      +52.2      +36.7      2,659    42      0         44        6.5
tdbs_dbf_beam_log     +916.5      +1,050.7    +48.1      +36.6      860      41      0         39        2.7
tdbs_dbf_beam_peak    +611.2      +939.5      +42.5      +36.7      899      44      0         17        2.5
tdbs_ego_pair         +776.8      +1,015.5    +48.2      +78.2      1,374    41      0         32        3.7
tdbs_ego_sums         +711.8      +992.1      +16.3      +39.8      2,944    41      0         39        6.6
tdbs_ego_solve        +203.0      +729.5      +48.8      +80.9      1,229    42      0         31        3.3
tdbs_ego_prep         +634.8      +928.1      +24.8      +36.6      1,544    40      0         51        4.5
tdbs_ego_kinematics   +207.0      +423.5      +45.5      +91.7      909      41      0         19        2.8
tdbs_dbsm_unwrap      +779.6      +1,011.9    +18.1      +54.9      3,881    41      0         45        9.8
tdbs_dbsm_rowbuf      +261.7      +718.0      +28.0      +61.3      8,141    42      16        49        11.5
tdbs_dbsm_reader      +443.9      +528.2      +23.4      +38.2      995      43      2         9         2.2
tdbs_dbsm_splat       +410.6      +848.9      +30.0      +43.6      352      42      0         9         1.7
tdbs_dbsm_classify    +544.7      +911.9      +30.1      +31.8      275      45      0         9         1.7
tdbs_dbsm_asin_stage  +486.9      +873.7      +49.6      +70.1      344      45      0         7         2.8
tdbs_itfm_read        +16.0       +332.6      +27.5      +60.4      8,860    41      4         33        11.2
====================  ==========  ==========  =========  =========  =======  ======  ========  ========  ========

Detailed routing left the data and address pins of RAM macros short of hold
at BC, which only the final timing checks, although the flow's hold repair
after global routing had met them. Doppler stage 6 failed by 8.3 ps with no
margin and Doppler stage 2 by 16.8 ps with a margin of 20 ps, and the dbsm
reader's register-file address pins by 6.3 ps with no margin. A margin of
60 ps made stage 2 run out of hold buffers at clock tree synthesis. The rows
above of Doppler stages 0 and 2 and the dbsm reader are their second runs
from clock tree synthesis, with the margins now in ``syn/config.mk`` (60, 40
and 30 ps), and their times count that run alone, as the time of Doppler stage 7
counts its second detailed route. The first run of Doppler
stage 0 was stopped in detailed routing for memory. The arcsine stage was
first laid out at a side width of 92 bits, while its instances have 94, and
was laid out again at 94. Range FFT stage 7 was laid out again for its
gate-level run and gave the same figures as before.

The kernel stopped the detailed routing of Doppler stage 7 for memory beside
three other routes, and its row is the second run of detailed routing alone.
The detailed routing of Doppler stage 1 reached 12 GB with three threads and
was stopped beside a second route, and Doppler stage 3 was stopped in its
first minutes of detailed routing for the same reason. The detailed routing
of tdbs_dbf_merge was killed by the OOM killer beside two other routes. Not
laid out: Doppler stages 1, 3 and 5, tdbs_dbf_front, tdbs_dbf_merge, both
beam accumulators and tdbs_dbf_beam_power, tdbs_itfm_track, and the whole
units tdbs_cube and tdbs_grid on their current RTL (section 3, layouts not
finished).

The gate-level runs of ``make gls`` start each routed netlist from X in
Icarus and run the unit's own cocotb test against its RTL run. On their
current layouts, tdbs_ingest passes all 20 cases of its bench, tdbs_ctl all
19 cases of its bench and tdbs_dma all five cases of its main bench
(test_dma), each on its routed netlist, tdbs_ctl with six jobs beside a CI
run and the others with three jobs or fewer beside other layouts. The dma flush, held-flush, soft-reset and response benches
were not run on the netlist. The ctl bench requires only the control
outputs and the context in use to be known, because the netlist holds
unwritten data registers unknown. tdbs_cfar passes its two short cases
(test_detection_cap and test_flush, with ``GLS_TESTCASE``) on its earlier
layout; its two long cases (about 300,000 cycles) were not run, because
Icarus simulates the netlist at about 6 cycles a second.

A sub-unit design runs inside its unit's bench with the rest of the unit
written out by Yosys. That rest starts its registers and memories at random
values, and Yosys's unused-branch x constants in it are written as 0,
outside the macro models. The netlist under test starts from X. The table
lists the cases run on each sub-unit netlist, with the current harness
except where noted. The other cases of each bench were not run, for time:
the unit benches run slowly in Icarus (one ego sums case took 39 minutes).

=======================================  ==========================================  ======
Design                                   Cases run                                   Result
=======================================  ==========================================  ======
tdbs_dfft_stage_0, tdbs_dfft_stage_2     test_window_saturation,                     pass
                                         test_flush_and_refresh,
                                         test_saturation_and_cap,
                                         test_back_to_back_full_rate
tdbs_dfft_stage_0                        test_sizes_random_stalls                    pass
tdbs_dfft_stage_4, tdbs_dfft_stage_7     test_window_saturation,                     pass
                                         test_flush_and_refresh,
                                         test_saturation_and_cap,
                                         test_back_to_back_full_rate
tdbs_rfft_stage_7                        all seven cases of its bench                pass
tdbs_itfm_read                           test_chirp_end_without_beats,               pass
                                         test_read_rate,
                                         test_store_and_tokens
tdbs_dbsm_reader                         test_velocity_direction,                    pass
                                         test_flush_and_soft_reset
tdbs_dbsm_unwrap (before RR-37)          test_unwrap_across_span,                    pass
                                         test_velocity_direction
tdbs_dbf_beam_rotate                     test_full_rate                              pass
tdbs_ego_kinematics                      test_large_span, test_ego_flush,            pass
                                         test_cycle_budget, test_ego_against_model,
                                         test_fit_bit_exact, test_alias_crossing,
                                         test_stale_can_radar_good,
                                         test_traffic_jam,
                                         test_ego_short_clear_first_cycle
tdbs_ego_pair                            test_ego_against_model,                     pass
                                         test_fit_bit_exact, test_alias_crossing,
                                         test_traffic_jam
tdbs_ego_solve, tdbs_ego_prep            test_stale_can_radar_good,                  pass
                                         test_alias_crossing, test_traffic_jam
tdbs_ego_sums                            test_fit_bit_exact                          pass
=======================================  ==========================================  ======

Before the current harness, these cases passed: range FFT stage 7, all seven
cases (with its delay-word flops held at a random value); the ego pair, prep
and solve, test_stale_yaw_no_kept, test_can_after_frame_end,
test_pose_sources, test_large_span, test_ego_flush and test_cycle_budget;
the ego kinematics the first three of those; the ego sums the first two;
the dbsm classify and splat, test_velocity_direction and
test_flush_and_soft_reset; the arcsine stage, test_velocity_direction; the
dbf pick and beam peak, test_full_rate. The X that failed Doppler stage 0
came from Yosys's x constants in Doppler stage 4's RTL, selected by a
position word that the netlist had not yet written, and not from the
netlist. ``test_sizes_random_stalls`` (about 300,000 cycles) has run on
Doppler stage 0 alone (69 minutes). The row of tdbs_dbsm_unwrap is of its
netlist before the velocity rounding fix, and its new netlist has not been
run. Runs of the ego sums, prep, solve and pair and the dbf pick and beam peak
beside detailed routes were killed by the OOM killer and have no verdict. The netlists of the earlier sub-unit layouts
(range FFT stages 0, 1, 3 to 6 and 8, the Doppler output stage and stage 6,
the dbf calibration and log2 stages) passed every case run on them with an
earlier form of this harness, some only their short cases. Those netlists
are not kept, so they have not been run with ``make gls``.

3. Open items
=============

The table lists the open failures, missed or unmeasured targets, features not
built and weaknesses found by tests, probes or reasoning.

.. list-table:: Open items
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Layouts not finished
     - tdbs_ingest, tdbs_dma and tdbs_ctl are laid out clean at full size on
       their current RTL and constraints, tdbs_cfar on an earlier
       constraint, and 32 sub-unit designs (section 2.4). tdbs_grid is not
       laid out on its current RTL, because a whole-unit detailed route
       takes 8 to 18 GB and runs alone, and other layouts had the machine
       instead. Its wide outputs are not registered. tdbs_cube missed
       setup at WC after clock tree synthesis in both attempts on its
       current RTL. In the first the write data output ``o_wr_w``, driven
       through the read multiplexer of the write FIFO behind 587 ps of clock
       insertion, was short by 113.0 ps on 213 endpoints. With the AW and W
       outputs driven from flops, the second attempt was short by 109.8 ps
       on 48 endpoints after clock tree synthesis, all on the column output
       ``o_col``, which comes the same way through the read multiplexer of
       the reader's pair FIFO, with a hold violation of −125.1 ps at BC left
       on the reader's error flag. The repair after global routing brought
       it to −26.3 ps at WC (TNS −156.7 ps, still on ``o_col``) with hold
       met (+5.7 ps at BC), which is its best figure. Its detailed route
       was then killed by the kernel for memory at 24.3 GB with three
       threads and nothing else running, so tdbs_cube does not route on a
       24 GB machine as it is floorplanned. Registering ``o_col`` and a
       smaller die are the next steps. Sub-unit designs
       with RAM macros need a hold margin in the flow (section 2.4). The
       minimum input delay counts only the BC clock insertion, while the WC
       insertion is larger, so the flow still pads some short input paths
       at WC.
   * - Gate-level runs of the sub-unit layouts
     - ``make gls DESIGN_NAME=<design>`` runs a sub-unit netlist inside its
       unit's testbench, with the rest of the unit written out by Yosys.
       Most sub-unit designs ran only some of their cases (section 2.4),
       because the unit benches run slowly in Icarus, and
       ``test_sizes_random_stalls`` has run on Doppler stage 0 alone. The
       rest of the unit starts at random values there, with Yosys's x
       constants written as 0, so a real X from the netlist still shows.
   * - Six units too large to lay out whole
     - tdbs_ego (about 79,000 cells), tdbs_itfm (67,000), tdbs_dbsm
       (119,000), tdbs_rfft (103,000), tdbs_dfft (126,000) and tdbs_dbf
       (327,000) are beyond what a 24 GB machine lays out. ``make pnr``
       takes them by sub-unit, each sub-unit a module of the unit's RTL of
       at most 41,000 cells, except tdbs_dbf_front (51,000), with the part
       of each unit that its sub-units leave out listed in the README. 30
       sub-unit designs are laid out (section 2.4), and the others are not.
       The tdbs_dbf beam stages were split
       into modules for this and their cells do not add up to the unit's
       earlier total (README). The sub-unit cell counts of tdbs_dbsm and
       tdbs_dfft in the README were taken before their later changes, and the
       arcsine stage's at a side width of 92 bits instead of 94. The
       mover band grew tdbs_dbsm by about 8,000 cells, most of them in
       tdbs_dbsm_unwrap, and tdbs_dfft moved by under 1 %.
   * - Whole-block gate-level runs
     - ``make gls-top`` starts the joined whole-block netlist from X in
       Icarus and checks every control output known after reset
       (``test_top_reset_from_x``). It passed on the netlist of section
       2.1, of the current RTL, in 4 minutes, with Icarus's compiler at
       11.2 GB. Its second case, the smallest frame on the netlist in
       Verilator, has not been run. A Verilator build of about 1.1 million
       cells needs more memory than the machine had beside its layouts.
   * - Reset feed-through paths
     - No unit passes a data or handshake input to an output without a
       register. Three reset paths remain by design: dma holds
       ``o_m_axi_bready`` and ``o_m_axi_rready`` low with ``i_rst_n``, ctl
       its AXI4-Lite readies, and the top ``o_s_axis_tready`` through one
       gate. The synchronous reset is held for at least two cycles, so the
       constraint file gives the dma and ctl paths a maximum delay
       exception rather than one cycle.
   * - Doppler delay address fanout
     - The write and read pointers of each Doppler delay line drive the
       address pins of its macros. They meet in the unit synthesis before
       placement. Stage 6 is laid out with its delay line and meets timing
       (section 2.4), but the longer delay lines of stages 0 to 5 and 7 are
       not laid out, so their wire delay is not known.
   * - Late cell-map reads after an expired drain
     - A soft reset that ends on ``FATAL_TIMEOUT`` with cell-map reads still
       missing lets their late R beats enter the dbsm reader's FIFO, because
       the reader drops them only while its flush is high. No request or
       output follows from them, and after such a soft reset only a hardware
       reset brings the block back to a known state.
   * - Frame start after ENABLE falls
     - ingest decides a frame start a cycle before its registered pulse,
       so ctl can see a start one cycle after ``acq_enable`` falls. ctl
       accepts the enable of the cycle before the pulse.
   * - Review findings in tdbs_dbf not acted on
     - A reading of the dbf RTL found register names with stage-letter
       suffixes, a local type in tdbs_dbf_beam.sv and bare widths in
       tdbs_dbf_cal, none changed. The path from the decimation input through
       the log2 lookup into the merged count and readies of tdbs_dbf_merge is
       a likely timing risk, not yet laid out. The cell-map writer treats an
       EXOKAY response as an error, which the master port never returns.
   * - Model verdicts on RING_SETUP and COMMIT
     - Once a frame has started since the last reset, the top-level model
       gives no verdict on a RING_SETUP and does not apply it unless the
       test declares the block quiet, so a top-level case checks a
       RING_SETUP response only soon after a reset. The model does not
       refuse RING_SETUP for a soft-reset drain, HARD_RESET_REQUIRED or
       RING_ERROR, and it takes a pending COMMIT at the next frame start
       even where the block holds it back because the swap would reuse a
       referenced bank (interface specification, sections 4.5 and 5.2).
       It takes a held staged write's effect from the BVALID seen and does
       not check the two-cycle limit of the hold.
   * - Code coverage
     - CI judges each unit on its own testbenches (section 2.2); the
       top-level cases run on the plain build and add functional bins only.
       The whole ``make coverage`` was not run on the current RTL. Branches
       still uncovered include the rfft saturation count holding past
       65,535, the negative output saturation of dfft and the ego speed
       saturation, and the uncovered lines of every unit are listed by the
       report, not yet sorted into tests or exclusions for this RTL.
       Functions that run only while the model is built (in tdbs_dfft and
       tdbs_ego) are not excluded. Toggle coverage has no goal and is not
       built. Coverage builds compile Verilator's fast files at -O1,
       because gcc at -Os took over 30 minutes on the input function of the
       pass-1 coverage model.
   * - Functional bin definitions
     - Reorder buffer full means 16 cube reads in flight, which every
       frame reaches at 200-cycle latency. Alias +1 and the unwrap
       override are hit by the two- and three-TX road frames, not by a
       directed case. The stage of an AXI_ERROR drop is inferred from the
       error's time.
   * - AXI error case outside CI
     - The top-level SLVERR and DECERR case on every frame-data client
       takes about 40 minutes and runs under ``make test-long``. Shorter
       CI cases give both responses on every client, record writes and
       descriptor reads included. The model does not predict AXI_ERROR
       drops, so those records are checked against the specification only.
   * - Top-level cases outside CI
     - The full-size acquisition case (512 × 256 × 12, about 17 to 20
       minutes), the whole-block azimuth frame, the second seed of every
       lost-response case and the low-threshold field case
       (``field_low_alpha_256x128x1``) run only under ``make test-long``.
   * - Bounded proofs
     - The record-liveness proof of ``make formal`` covers the first two
       frames after ring setup, on a ring of four descriptors with units
       that answer within one cycle (depth 70). A second proof, run by
       ``make test-long``, covers the first wrap of a one-descriptor ring
       to depth 78. abc pdr did not decide the unbounded form in 25
       minutes. A wrap of the four-descriptor ring is covered by
       simulation only.
   * - Cube data order bounded
     - The data-order proof of ``make formal`` covers the first eight lane
       transfers (depth 18), because a wrap of the 16-slot reorder buffer
       takes at least 512 lane transfers. Its unbounded form is split into
       two induction proofs run by ``make test-long``; neither decided in
       30 to 56 minutes. Simulation covers the rest.
   * - CI on two cores
     - The two-core CI time is derived, not measured on a two-core
       machine: 124 core-minutes in the 8-core run, so at least 62 minutes,
       within the 90-minute goal. On a host about half as fast per core the
       same tests took 264 core-minutes, so on two cores of such a host CI
       would take at least 132 minutes, over the 120-minute limit. The run
       has not been shortened for that case.
       An earlier simulation of the test scheduling from measured test
       times gave about 13 minutes above the bound. The unit and top-level sessions
       of the coverage step now run side by side, so each session's slowest
       test no longer leaves cores idle at its end, and benches that build
       the same Verilator model share one build.
   * - Proof time limits
     - The proof and proof-simulation limits are wall-clock. On a machine
       loaded with about 22 other jobs the Verilator builds of the ctl
       proof simulations ran past their 300 s limit, and the ctl shadow
       proof ran past its limit once at a load near 35. A busy CI host can
       fail a proof that passes alone.
   * - Parallel unit-test builds
     - One run of the dma and cube benches with two workers ended with a
       missing precompiled header and then a link error from objects left
       in its build folder. Deleting the folder fixed it. It happened again
       on a fresh clone with 17 GB free (a missing precompiled header on
       the first build of the cube and dma bench), so memory was not the
       cause, and the cause was not found.
   * - Datapath registers that keep a reset
     - The ego result (``ego_r``) and the frame-context payload keep their
       reset because dbsm, grid and the units that read a context by tag
       read them without a valid bit.
   * - Ego after a reset with CAN never fresh
     - A result is good only with a fresh CAN speed or a kept good result
       (AR-1 of the design review). From a reset with CAN stale from the
       start, no result is ever good, so there are no DBS azimuths even
       with a good radar fit, until the CAN speed is fresh once. The
       stale-CAN run of the 200-frame ego target therefore measures fits
       that are not reported good.
   * - Ego beside a jam with CAN yaw stale and no kept result
     - The consensus is held to the CAN velocity for straight-line motion,
       with a gate widened by the lever arm of 0.5 rad/s (YAW_MAX). A
       queue whose velocity lies inside that gate can still win the fit
       in a turn, where the reference itself is off by the lever arm.
   * - Grid restarts without a pose velocity
     - With the CAN speed stale and no usable kept result, every frame
       that is not good restarts the grid (``POSE_SRC`` = NONE), so after
       a reset with CAN stale the grid holds one frame at a time until a
       result is good.
   * - Per-frame ego heading beside a queue
     - The 0.5° bound of the queue case holds on its scene, but with
       another seed the model reports a good frame at −0.81°, and at 32
       loops frames that follow the specification reach 2.6°. The ego
       target is an RMS over 200 frames, not a per-frame bound.
   * - Ego reference gate after a long stale gap
     - The kept result's gate grows by about 12 m/s² times its age. Once
       it exceeds a jam's offset and the vehicle's speed has also moved, a
       jam can win inside the gate and be reported good. The gate is the
       only bound on the reference while CAN is stale.
   * - Ego beside a dense jam with fresh CAN
     - When the jam is more than about three quarters of the fit list,
       fewer than a quarter of the detections lie near the CAN velocity,
       the overall best hypothesis is refitted and health drops on
       disagreement.
   * - Radar yaw rate
     - With CAN yaw stale the yaw rate comes from the radar fit assuming
       no side slip at the vehicle reference point. Its noise grows as
       1/m_x, below |m_x| = 1 m it is held at 0 (YAW_HELD), and real side
       slip biases it by the slip speed over m_x.
   * - CAN speed error inside the gate
     - A CAN speed wrong by less than EGO_GATE is followed by the
       consensus.
   * - DC estimate after a descriptor error in the model
     - The model stores no beat of a frame refused for its descriptor
       (DESC_ERROR), while the block updates the DC estimate with the beats
       it took before the drop. The next frame with the same
       ``DC_CTRL.SHIFT`` > 0 is therefore not predicted bit for bit. No
       current case has that combination.
   * - Model limits found by the port cases
     - The model predicts a BUSY drop for want of a cube buffer only when
       the record shows it, because it does not model when a cube buffer is
       released. A frame start within 64 cycles after a record's word-0 B
       response follows the block's own record, and that bound is not
       tested at its edge. When a test trims its logs and only one frame was
       dropped, cube bursts are still assigned to frames by order.
   * - Interference detector limits
     - Noise under about 3 LSB RMS is flagged in most full-size frames at
       the reset factor, because the quartile falls into the wide codes 0
       to 6. The first counted chirp after a reset has no running level,
       so a burst there, and a burst over more than about 65 % of every
       chirp on all RX from that chirp on, is not found. A burst over more
       than about 75 % of every chirp is taken as the scene level after 20
       to 40 chirps, and one over every whole chirp on all RX cannot be
       told from a level rise. At 18.4 dB a burst over about 47 to 51 % of
       every chirp passes, and a 20 dB burst over about 45 % can be only
       partly flagged when its quartile code lands one code high (53 % of
       its samples on one RX in a model self-test). A lasting level rise
       of more than 6.7 times is zeroed for 4 chirps per quarter-octave of
       excess. With DC removal on, the estimate is kept from frame to
       frame and restarts only after a reset, a soft reset or a change of
       ``DC_CTRL.SHIFT``, so an RX with a large offset can be zeroed for the
       first chirps of the first frame after such a restart.
   * - Small arrays in flops
     - The RAM wrapper keeps arrays up to 4,096 bits in flops at about
       five cells a bit. The Doppler window and the pass-2 point FIFO now
       use register files. The largest flop arrays left are the last
       Doppler delay line (about 17,300 cells of tdbs_dfft) and the dbsm
       image FIFO (about 6,000 cells).
   * - Signed multiplies in synthesis
     - The stock flow maps signed multiplies without Booth recoding, so
       each costs about twice the cells of its unsigned core.
   * - dma size
     - The skid buffers on every client request and output stream grew
       tdbs_dma from about 22,500 to 39,200 cells.
   * - Azimuth measurement conditions
     - The mapper bench skips ingest (DC removal and mitigation off) and
       uses unity calibration. SNR is defined at the cell centre, so
       points between Doppler bins sit up to 1.4 dB lower. The read-out
       rule assumes one point per range row. The whole-block frame maps
       with the ego result that the block estimates from the same frame,
       and it asserts bit exactness, good health and the 0.25° RMS target.
       It misses the target because its ego speed is 1.1 % low, which
       moves a point 45° from broadside by about 0.6°. The mapper bench
       uses the true sensor velocity and is not affected. The speed error
       comes from the scene, not the arithmetic. All of its points lie on
       one side within 61° of azimuth, within 45° of broadside to the
       velocity, where v_r depends little on speed and much on angle, and
       at N_tx 1 and 20 dB the coarse sine has a spread of about 0.011. On
       600 seeds of this scene the model's speed error is 0.094 m/s RMS
       and −0.017 m/s mean, and the chosen seed is a draw about 1.2 σ out.
       Given true sines and true v_r, the model's fit is within
       0.0023 m/s RMS, and at N_tx 3 the same scene gives 0.023 m/s RMS.
       The small negative mean is the shrinkage of a least-squares fit on
       a noisy angle and would need an SNR-dependent angle variance, which
       the detection word does not carry.
   * - Slow movers near broadside
     - A cell is a mover only when its v_r lies outside the stationary
       band, VTOL widened by the change of the stationary prediction over
       the angle tolerance (interface specification, section 9.10). At
       10 m/s and the reset tolerances the band is ±1.26 m/s at broadside
       for N_tx 1 and ±0.75 m/s for N_tx 3, so slower movers there are
       mapped as stationary and not listed. In a model study of 60 movers
       at 0.3 to 6 m/s, 55 were listed at N_tx 1 and 60 at N_tx 3 (48 and
       56 at ATOL 0x0300), and no stationary row was listed.
   * - Grid merge rate
     - The grid takes one cell every other cycle so that it fits one-port
       RAMs. This adds about 1,850 cycles to the 128 × 64 × 12 latency and
       131,072 cycles to pass 2 at full size.
   * - Register files left
     - The dbsm row buffer (16 register files, partly used) and the dma
       FIFOs (12) still use register files.
   * - CFAR fill per row
     - CFAR spends 2·g + 24 cycles filling its window per row, so at N_d =
       32, N_tx = 1 and g = 3 it uses 496 of its 512 cycles per block.
   * - Receiver margin
     - The range FFT needs 4·N_r cycles per chirp and a few cycles at each
       chirp boundary, so every chirp start must come at least 4·N_r + 16
       cycles after the one before, and two chirps closer than that can
       overflow the chirp store even when the average rate is kept.
       Where N_r falls or the range FFT scaling changes between frames, the
       later frame must start about 9·N_r cycles after the earlier frame's
       last chirp (interface specification, section 6.1), because the
       chirp store cannot hold the short chirps while the long transforms
       drain. A first chirp that itself ends the earlier frame overflows
       at any gap there.
   * - Processing is serial across frames
     - One cell-map buffer, so a frame's pass 1 starts only after the
       previous frame's output is complete.
   * - Pass-2 flush release
     - A pass-2 flush waits for the whole AXI master to be idle, including
       cube writes of the acquiring frame.
   * - FATAL_TIMEOUT of zero
     - A zero limit also removes the soft-reset drain bound.
   * - NO_RING_COUNT
     - Counts only chirp starts that arrive while ENABLE is 1.
   * - Watchdog tests
     - The ±64-cycle boundary is tested at ±(64 + 16) cycles on a 128 × 32
       × 1 frame, because the stage events are timed from the ports, which
       trail the internal events by a few cycles. The full-size ego time
       is scaled from a 653-detection frame; no frame reached the
       1,024-detection cap.
   * - Lost-response tests
     - Every read and write client is covered on two seeds with
       FATAL_TIMEOUT at 4,000 and the watchdogs at their reset values, so
       only the acquisition-drop case combines a watchdog drop with a lost
       response. The specification does not say whether a pass-1, ego or
       pass-2 watchdog drop record waits for a drain blocked by a lost
       response.
   * - Mutant rows found by moved lines
     - Every row now names the line that holds its text. The ctl and cfar
       rows M01, M03 and M05 moved with the file splits of this release.
   * - File length
     - tdbs_ego (778 lines), tdbs_ctl_seq (763), tdbs_ingest (736),
       tdbs_cfar (697), tdbs_ctl_regs (656) and tdbs_top (908) are above
       the guide of about 600 lines, counting declarations and
       assertions. tdbs_ego grew with the pose velocity and the CAN
       reference while CAN yaw is stale; its logic is one stage machine
       whose states share the result registers, and a split would pass
       those registers between two files. Most of tdbs_ingest is one next-state block of about 320
       lines for the frame and chirp state, whose assignments are shared
       across the start, chirp and end decisions. The ctl and cfar splits
       of this release (stage machine, staged set, ordered-statistic
       window) pass the unit testbenches and the ctl proofs, but their
       equivalence checks against the RTL before the split (eqy, Yosys
       equiv_induct) did not finish on the shared machine, and the
       remaining files were not split further. tdbs_top is almost all port
       declarations and instance connections, followed by about 150 lines
       of port and handshake assertions.
