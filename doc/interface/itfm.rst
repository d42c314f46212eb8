7.5 Interference mitigation
--------------------------

Bursts from other radars are found as the chirp store is written and removed
as it is read. Each RX has its own running median of the sample magnitude.
A sample whose magnitude exceeds a multiple of that median is flagged, and
the flag is stored as bit 32 of the sample's store word. When the chirp is
closed and read (section 7.2), every flagged sample and its neighbours are
zeroed and the samples next to the zeroed run are weighted by a raised-cosine
taper of 8 samples. An RX whose chirp is mostly flagged is zeroed whole. The
bursts are counted per chirp and the frame's total is reported to ctl. All
values below are integers, and ``ITFM_CTRL`` is taken from the frame's
context.

Magnitude
~~~~~~~~~

The magnitude of a sample with parts I and Q is

   a = max(|I|, |Q|) + (min(|I|, |Q|) >> 1)

an unsigned integer from 0 to 49,152, with |−32,768| = 32,768.

Median tracker
~~~~~~~~~~~~~~

The tracker of RX r holds an estimate m, unsigned 20 bits in Q16.4. Its
samples are the RX r samples of every DATA beat on the ingest stream, in
stream order, including beats of chirps that are later zeroed. A restart sets
m = 0xFFFFF and the sample count k = 0. A restart happens

* at hardware reset and at soft reset, for every RX;
* after every FRAME_END token, for every RX;
* after a CHIRP_END token whose chirp meets the whole-chirp rule on RX r, for
  RX r alone.

Let m(j) be the estimate after j samples since the restart, so m(0) =
0xFFFFF, and let F = ``ITFM_CTRL.FACTOR`` (unsigned Q4.4). Sample k with
magnitude a moves the estimate only when k < 2 or 512·a ≤ F · m(k − 2), that
is, when it is at most half the threshold (below). Such a sample moves it by
one step:

   s = (m(k) >> 4) + 1

   m(k+1) = min(m(k) + s, 0xFFFFF)   if 16·a > m(k)

   m(k+1) = m(k) − s                  if 16·a < m(k)

and m(k+1) = m(k) otherwise. The estimate falls by a factor of about 16/15 a
sample, so from its restart value it reaches a median of a few hundred within
about 90 samples. Because samples above half the threshold do not move it, a
burst cannot raise its own threshold. For Gaussian noise the estimate is on
average within a few percent of the median and wanders about 15 % RMS with
the step of 1/16.

Burst flag
~~~~~~~~~~

Sample k is flagged when

   ENABLE = 1,  k ≥ 2  and  256·a > F · m(k − 2)

The threshold lags the estimate by two samples. The first two samples after
a restart are never flagged. With ENABLE = 0 no sample is flagged and the
store word's bit 32 is 0.

Whole-chirp rule
~~~~~~~~~~~~~~~~

C_r counts the flagged RX r samples among the DATA beats since the previous
CHIRP_END or FRAME_END token. At a CHIRP_END, with W = ``ITFM_CTRL.WHOLE``
and N_s from the chirp's context, RX r meets the whole-chirp rule when

   ENABLE = 1  and  16·C_r > W · N_s

The rule is decided for every CHIRP_END, zeroed chirps included, and a chirp
that meets it restarts the RX r tracker before the next DATA beat. An
interference burst that fills a whole chirp on one RX therefore zeroes that
RX's chirp, and the tracker starts again from 0xFFFFF on the next chirp.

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
0x0008_6020. Mitigation resets off. A factor of 6.0 suits noise, which
exceeds it with a probability below 10^−9, but the beat signal of several
strong targets has a higher crest factor and can exceed it, so the host
enables mitigation for its scene. The table lists its fields. Every value is
legal.

==================  ======  =====  =====================================================
Field               Bits    Reset  Meaning
==================  ======  =====  =====================================================
ITFM_CTRL.ENABLE    0       0      Flag, zero and count bursts; 0 passes samples unchanged
ITFM_CTRL.DILATE    5:4     2      Samples zeroed on each side of a flagged sample, D
ITFM_CTRL.FACTOR    15:8    0x60   Threshold over the median, unsigned Q4.4
ITFM_CTRL.WHOLE     19:16   8      Flagged fraction of a chirp, in sixteenths of N_s,
                                   above which an RX is zeroed whole
==================  ======  =====  =====================================================
