7.5 Interference mitigation
--------------------------

Bursts from other radars are found in each chirp against that chirp's own
level and removed as the chirp is read. While a chirp is written, itfm counts
the level codes of its samples per RX. At the chirp's CHIRP_END the median
level of each RX is taken from the counts, and a sample is flagged as it is
read when its magnitude exceeds a multiple of its RX's median. Every flagged
sample and its neighbours are zeroed and the samples next to the zeroed run
are weighted by a raised-cosine taper of 8 samples. An RX whose median stands
far above the quietest RX of the same chirp, or far above its own running
level from the earlier chirps of the frame, is zeroed whole. The bursts are
counted per chirp and the frame's total is reported to ctl. All values below
are integers, and ``ITFM_CTRL`` is taken from the frame's context.

The flag threshold depends only on the chirp's own samples and the frame's
``ITFM_CTRL``. The beat signal of a road scene changes its level by up to a
factor of 4 from chirp to chirp and from RX to RX, while its peaks stay below
5 times the median of the same chirp and RX, so a level carried from earlier
chirps would flag the strong chirps of a road scene. A burst of up to half a
chirp does not move the median much. The running level of each RX is carried
from chirp to chirp within a frame and serves the whole-chirp rule only.

Magnitude and level code
~~~~~~~~~~~~~~~~~~~~~~~~

The magnitude of a sample with parts I and Q is

   a = max(|I|, |Q|) + (min(|I|, |Q|) >> 1)

an unsigned integer from 0 to 49,152, with |−32,768| = 32,768. Its level
code is a quarter-octave logarithm from 0 to 63:

   c(a) = 4·e + f,  e = floor(log2 a),  f = floor(4·a / 2^e) − 4   for a ≥ 2

   c(a) = 0                                                          for a ≤ 1

The code of a sample lies in the bin from (4 + f)·2^e / 4 up to, but not
including, (5 + f)·2^e / 4.

Chirp median
~~~~~~~~~~~~

For every CHIRP_END token, h_r(c) counts the DATA beats whose RX r magnitude
has code c, among the DATA beats with ``index`` below N_s on the ingest
stream since the previous CHIRP_END or FRAME_END token, and N is the number
of those beats. Zeroed chirps are counted in the same way. The median code of RX r is the smallest
code M_r for which

   2 · (h_r(0) + h_r(1) + ... + h_r(M_r)) ≥ N

and M_r = 0 when N = 0. With M_r = 4·e_r + f_r and F = ``ITFM_CTRL.FACTOR``
(unsigned Q4.4), the flag threshold of RX r is

   T_r = F · (9 + 2·f_r) · 2^e_r

which is F / 16 times the middle of the median's bin, scaled by 128.

Burst flag
~~~~~~~~~~

Sample i of RX r is flagged when the magnitude a of its stored value x (before
the clipping weight) satisfies

   ENABLE = 1  and  128·a > T_r

Every sample of the chirp is judged, the first ones after a frame start
included. With ENABLE = 0 no sample is flagged.

Running level
~~~~~~~~~~~~~

Each RX r has a running level L_r, an unsigned integer from 0 to 252 in
units of a quarter of a level code, and a flag V_r that says whether L_r is
set. A hardware reset, a soft reset and every FRAME_END token clear V_r, so
every frame starts without a running level. The running level is used and
updated at the CHIRP_END tokens whose ``zero`` is 0. A CHIRP_END with
``zero`` set, a MISSING token and DATA beats leave it unchanged.

At such a CHIRP_END the whole-chirp rule below is judged with the running
level from before the chirp. Then, for each RX r that the rule does not zero,

   L_r = 4·M_r and V_r = 1                  when V_r = 0

   L_r = L_r + ((4·M_r − L_r) >> 2)         when V_r = 1

where >> is an arithmetic shift of the signed difference, so the level moves
a quarter of the way to the chirp's median, rounded toward minus infinity.
An RX that the rule zeroes keeps its L_r and V_r, so a burst does not raise
the level against which the next chirp is judged. The running level is kept
and updated whatever the value of ``ITFM_CTRL.ENABLE``.

Whole-chirp rule
~~~~~~~~~~~~~~~~

With G = ``ITFM_CTRL.WHOLE``, RX r of a chirp meets the whole-chirp rule when
ENABLE = 1 and either of the following holds:

* M_r > min(M_0, M_1, M_2, M_3) + G, so its median is more than 2^(G/4) times
  that of the quietest RX of the chirp.
* V_r = 1 and 4·M_r > L_r + 4·G, so its median is more than 2^(G/4) times its
  running level.

The first condition catches a burst that fills most of a chirp on some of
the RX, which raises their medians and hides the burst from the flag. The
second catches a burst that fills more than half of a chirp on all four RX.
A burst of that kind in the first counted chirp of a frame, where no running
level is set yet, is not found. An RX driven into the ADC rails is weighted
by the clipping rule of section 7.2 instead.

Zeroing and taper
~~~~~~~~~~~~~~~~~

The read order is that of section 7.2. For a chirp that is zeroed (section
5.3) every sample reads as zero and nothing is counted. Otherwise each RX r
of the chirp is treated alone, with no flags taken from other RX or chirps:

* When RX r meets the whole-chirp rule, x' = 0 for all its samples.
* Otherwise, for sample i, e_i is the distance |i − j| to the nearest flagged
  sample j of the same RX and chirp (0 ≤ j < N_s), and e_i is infinite when
  none is flagged. With D = ``ITFM_CTRL.DILATE``, the sample weight g_i is 0
  for e_i ≤ D, T[e_i − D] for D < e_i ≤ D + 8, and 1 for e_i > D + 8.

Each part is weighted on its own:

   x' = 0 for g_i = 0,  x' = x for g_i = 1,  x' = rnd_15(x · T[d]) otherwise

No saturation is needed because every T[d] is below 32,768. The clipping
weight of section 7.2 is then applied to x' in place of x, so an RX over the
clipping threshold reads as y = sat_16(rnd_15(x' · WEIGHT)). The taper table
T holds round(32768 · sin²(π·d/18)).

The table lists the taper coefficients.

=====  ======  ======
d      T[d]    Weight
=====  ======  ======
1      988     0.030
2      3,833   0.117
3      8,192   0.250
4      13,539  0.413
5      19,229  0.587
6      24,576  0.750
7      28,935  0.883
8      31,780  0.970
=====  ======  ======

The taper needs the flags of up to D + 8 samples after the one being read.
The chirp is closed when it is read, so every flag is known, and the read
rate of one sample a cycle is unchanged.

Burst count
~~~~~~~~~~~

A burst is a run of consecutive samples with g_i = 0 in one RX of a chirp
that is not zeroed, and an RX zeroed by the whole-chirp rule counts as one
burst. The chirp's burst count is the sum over its four RX. The frame count
is the sum of the burst counts of the frame's chirps, saturating at 65,535.
The frame count leaves itfm on the frame's FRAME_END token, in bits 15:0 of
its ``sample`` field (bits 31:16 are 0), whether or not the frame is
dropped. The FRAME_END token is otherwise unchanged, and MISSING tokens still
carry a zero sample. ctl takes the count where the FRAME_END token passes from
itfm to rfft and sets quality bit INTERFERENCE (section 5.7) for a frame
whose count is not zero.

Register
~~~~~~~~

``ITFM_CTRL`` is a staged register at offset 0x0A8 with reset value
0x000B_7021, so mitigation is on after reset. A factor of 7.0 over the chirp
median flags a sample of Gaussian noise of 2 LSB RMS or more in fewer than
1 % of full-size frames (N_s = 512, 768 chirps, 1,572,864 samples), and never
a sample of the beat signal of the road scenes of the scene generator, while a
burst 20 dB over the scene stands about 10 times over the median. Below about
2 LSB RMS the median falls into the wide codes 0 to 6, and noise is flagged. A
gap of 11 quarter-octaves (a factor of 6.7) is above the largest spread of
the RX medians of a road scene (8 quarter-octaves) and above the largest rise
of a road-scene median over its running level (5 quarter-octaves). The table lists its
fields. Every value is legal.

==================  ======  =====  =====================================================
Field               Bits    Reset  Meaning
==================  ======  =====  =====================================================
ITFM_CTRL.ENABLE    0       1      Flag, zero and count bursts; 0 passes samples unchanged
ITFM_CTRL.DILATE    5:4     2      Samples zeroed on each side of a flagged sample, D
ITFM_CTRL.FACTOR    15:8    0x70   Flag threshold over the chirp median, unsigned Q4.4
ITFM_CTRL.WHOLE     19:16   11     Median gap to the quietest RX or rise over the running
                                   level, in quarter-octaves, above which an RX is zeroed
                                   whole
==================  ======  =====  =====================================================
