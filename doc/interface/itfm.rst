7.5 Interference mitigation
--------------------------

Bursts from other radars are found in each chirp against that chirp's own
level and removed as the chirp is read. While a chirp is written, itfm counts
the level codes of its samples per RX. At the chirp's CHIRP_END the first
quartile and the median level of each RX are taken from the counts, and a
sample is flagged as it is read when its magnitude exceeds a multiple of
either. Every flagged sample and its neighbours are zeroed and the samples
next to the zeroed run are weighted by a raised-cosine taper of 8 samples.
An RX whose median stands far above its running level, an average of the
first quartiles of its earlier chirps, is zeroed whole. The bursts are
counted per chirp and the frame's total is reported to ctl. All values below
are integers, and ``ITFM_CTRL`` is taken from the frame's context.

The flag threshold depends only on the chirp's own samples and the frame's
``ITFM_CTRL``. The beat signal of a road scene changes its level by up to a
factor of 4 from chirp to chirp and from RX to RX, so a level carried from
earlier chirps would flag the strong chirps of a road scene. A burst that
covers a fraction p of a chirp puts the chirp's first quartile at the
quantile 1/(4·(1 − p)) of the rest of the chirp, so a burst over up to half
of a chirp raises the first quartile at most to the median of the scene. In
a scene of nearly constant magnitude the first quartile lies close to the
peaks, and the median threshold is the lower one. A burst over more than
half of a chirp puts the median into the burst, and the whole-chirp rule
compares that median with the running level.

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

Chirp quartile and median
~~~~~~~~~~~~~~~~~~~~~~~~~

For every CHIRP_END token, h_r(c) counts the DATA beats whose RX r magnitude
has code c, among the DATA beats with ``index`` below N_s on the ingest
stream since the previous CHIRP_END or FRAME_END token, and N is the number
of those beats. Zeroed chirps are counted in the same way. The quartile code
Q_r and the median code M_r of RX r are the smallest codes for which

   4 · (h_r(0) + h_r(1) + ... + h_r(Q_r)) ≥ N

   2 · (h_r(0) + h_r(1) + ... + h_r(M_r)) ≥ N

and Q_r = M_r = 0 when N = 0. For a code C = 4·e + f the bin middle is
B(C) = (9 + 2·f) · 2^e, which is 8 times the middle of the code's bin. With
F = ``ITFM_CTRL.FACTOR`` (unsigned Q4.4), the flag threshold of RX r is

   T_r = min(2 · F · B(M_r), 3 · F · B(Q_r))

which is 256 times the lesser of F / 16 times the middle of the median's bin
and 1.5 · F / 16 times the middle of the quartile's bin.

Burst flag
~~~~~~~~~~

Sample i of RX r is flagged when the magnitude a of its stored value x (before
the clipping weight) satisfies

   ENABLE = 1  and  256·a > T_r

Every sample of the chirp is judged, the first ones after a frame start
included. With ENABLE = 0 no sample is flagged.

Running level
~~~~~~~~~~~~~

Each RX r has a running level L_r, an unsigned integer from 0 to 252 in
units of a quarter of a level code, and a flag V_r that says whether L_r is
set. A hardware reset and a soft reset clear L_r and V_r. FRAME_END tokens
leave them unchanged, so the running level is carried from frame to frame
and a burst that is present from the first chirp of a frame is judged
against the chirps before it. The running level is used and updated at the
CHIRP_END tokens whose ``zero`` is 0. A CHIRP_END with ``zero`` set, a
MISSING token and DATA beats leave it unchanged.

At such a CHIRP_END the whole-chirp rule below is judged with the running
level from before the chirp. Then, for each RX r that the rule does not zero,

   L_r = 4·Q_r and V_r = 1                  when V_r = 0

   L_r = L_r + ((4·Q_r − L_r) >> 2)         when V_r = 1

where >> is an arithmetic shift of the signed difference, so the level moves
a quarter of the way to the chirp's quartile code, rounded toward minus
infinity. For each RX r that the rule zeroes,

   L_r = L_r + 1                            when L_r + G < 4·Q_r

with G = ``ITFM_CTRL.WHOLE``, and L_r is unchanged otherwise. A zeroed chirp
raises the level by a quarter of a code at most, so a burst barely moves the
level against which the next chirp is judged. A lasting rise of the scene
level, in which the median stays within 3·G/4 quarter-octaves of the
quartile, is taken up after 4 zeroed chirps per quarter-octave by which the
median exceeds the level plus G. A burst over more than half and less than
about 70 % of a noise-like chirp keeps the median more than 3·G/4 above the
quartile, and the RX stays zeroed. A burst over more than about 75 % of
every chirp moves the quartile with it and is taken as the scene level in
the same way. The running level is kept and updated whatever the value of
``ITFM_CTRL.ENABLE``.

Whole-chirp rule
~~~~~~~~~~~~~~~~

With G = ``ITFM_CTRL.WHOLE``, RX r of a chirp meets the whole-chirp rule when

   ENABLE = 1  and  V_r = 1  and  4·M_r > L_r + 4·G

that is, when its median is more than 2^(G/4) times its running level. The
rule catches a burst over more than half of a chirp on any number of RX,
which hides the burst from the flag. A burst that no rule finds is one in
the first counted chirp after a reset, where no running level is set, and
one over more than about 65 % of every chirp on all four RX from that first
chirp on, which sets the running level from its quartile. An RX driven
into the ADC rails is weighted by the clipping rule of section 7.2 instead.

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
0x000B_7021, so mitigation is on after reset. With a factor of 7.0 Gaussian
noise of 3 LSB RMS or more is flagged in fewer than 1 % of full-size frames
(N_s = 512, 768 chirps, 1,572,864 samples), and the beat signal of the road
scenes of the scene generator is never flagged. A burst 20 dB over a
noise-like scene stands about 19 times over the scene's first quartile and
still about 13 times over the quartile of a chirp that it covers by 45 %.
Below about 3 LSB RMS the quartile falls into the wide codes 0 to 6, and
noise is flagged. A rise of 11 quarter-octaves (a factor of 6.7) is above
the largest rise of a road-scene median over its running level
(7 quarter-octaves) and below the rise of the median under a 20 dB burst
over more than half of a chirp (15 to 17 quarter-octaves). The table lists
the fields. Every value is legal.

==================  ======  =====  =====================================================
Field               Bits    Reset  Meaning
==================  ======  =====  =====================================================
ITFM_CTRL.ENABLE    0       1      Flag, zero and count bursts; 0 passes samples unchanged
ITFM_CTRL.DILATE    5:4     2      Samples zeroed on each side of a flagged sample, D
ITFM_CTRL.FACTOR    15:8    0x70   Flag threshold over the chirp median, unsigned Q4.4,
                                   and 1.5 times it over the chirp quartile
ITFM_CTRL.WHOLE     19:16   11     Rise of the median over the running level, in
                                   quarter-octaves, above which an RX is zeroed whole
==================  ======  =====  =====================================================
