Notation: ``x >>> k`` is an arithmetic right shift (floor division by 2^k),
``sat_w(x)`` clamps x to the w-bit two's complement range and counts a
saturation when it changes x, and ``rnd_k(x) = (x + 2^(k−1)) >>> k``. Complex
operations apply to the real and imaginary parts separately unless written as
a product.

7.1 DC removal
--------------

Each RX has a DC estimator for I and one for Q, built on a 32-bit signed
accumulator ``acc``. K is the ``DC_CTRL.SHIFT`` of the set that the frame
takes at its start (section 5.2). With K > 0, every stored beat (the first
N_s beats of an accepted chirp) updates each estimator with the raw sample x:

   est = acc >>> K;  y = sat_16(x − est);  acc ← acc + x − est

With K = 0 the output is y = x and acc is not updated. Saturations here are
not counted. Clipping (section 5.3) is judged on the raw sample x.

The estimate is kept from frame to frame, because an offset drifts slowly
and a restart would leave its settling transient in the first chirps of
every frame. acc is cleared at a hardware reset, at a soft reset (section
3.2), and at a frame start whose K differs from the K in use. The K in use
is the K of the previous frame start, and 0 after a hardware or soft reset.
At a frame start with the same K, acc carries over from the previous frame
unchanged. A change of K to or from 0 is a change of K and clears acc.

A frame start here is every frame start of section 5.1, that is every chirp
start that begins a frame and yields a record. This includes a frame that
is dropped at its start (BAD_CONFIG, NO_DESCRIPTOR, BUSY) and a frame that is
dropped later for any reason. A frame dropped at its start stores no beat,
but it clears acc when its K differs from the K in use, and its K becomes
the K in use. After a kept frame with K = 4 and a frame dropped at its start
with K = 2, a kept frame with K = 2 therefore starts from a cleared acc. The
beats that a frame stored before it was dropped have updated acc. A chirp
start that begins no frame under section 5.1 changes neither acc nor the K
in use.

7.2 Chirp store
---------------

An accepted chirp's first N_s beats are stored. When the chirp is closed, its
samples are read RX by RX (RX 0 samples 0 to N_s − 1, then RX 1, and so on).
A zeroed chirp reads as zeros. An RX over the clipping threshold reads as

   y = sat_16(rnd_15(x · WEIGHT))

with WEIGHT the unsigned ``SAT_CTRL.WEIGHT``. A missing position reads as
zeros throughout.

7.3 Range FFT
-------------

The range FFT size N_r is the smallest power of two not below N_s
(128, 256 or 512), n = log2 N_r. Each RX of each chirp is transformed
separately.

Window: for sample index i < N_s, with w = ``RANGE_WINDOW[i]`` (signed
16 bits) from the frame's bank,

   a_0[i] = sat_18(rnd_13(x[i] · w))

and a_0[i] = 0 for N_s ≤ i < N_r. The datapath is 18 bits.

Butterfly stages: the transform is a decimation-in-frequency FFT in n radix-2
stages s = 0 to n−1. Stage s works on blocks of M_s = N_r / 2^s consecutive
elements. In each block, for j < M_s/2,

   u = a[j], v = a[j + M_s/2];  a'[j] = u + v;  a'[j + M_s/2] = u − v

After every butterfly output, if bit s of the scale field is set, the value is
replaced by ``(x + 1) >>> 1``. Then it is saturated with ``sat_18``.

Stage order: with r = n mod 2, a lone radix-2 stage comes first when n is odd
(stage 0), and the remaining stages form radix-2² pairs (s = r + 2m,
r + 2m + 1). Every stage is followed by exactly one of the rotations below,
applied to the saturated butterfly outputs, or by none. The table gives the
stages of each size by their blocks M_s.

======  ============  ======================================================
N_r     Lone stage    Pairs (M_s of the first and second stage)
======  ============  ======================================================
128     M = 128       (64, 32), (16, 8), (4, 2)
256     none          (256, 128), (64, 32), (16, 8), (4, 2)
512     M = 512       (256, 128), (64, 32), (16, 8), (4, 2)
======  ============  ======================================================

Lone rotation: after the lone stage (n odd, s = 0), the element at offset j
with N_r/2 ≤ j < N_r is multiplied by W_{N_r}^e with e = j − N_r/2. The
elements below N_r/2 pass unchanged.

Trivial rotation: after the first stage of a pair (s = r + 2m), each element
at block offset j with 3·M_s/4 ≤ j < M_s is multiplied by −j, that is
(re, im) ← (im, −re), with ``sat_18`` on the negation.

Pair twiddle: after the second stage of a pair (s = r + 2m + 1), consider
blocks of M = M_{r+2m} elements. The element at block offset j = q·M/4 + k
(q = 0 to 3, k < M/4) is multiplied by W_M^e with e = k·β(q) and
β(0, 1, 2, 3) = (0, 2, 1, 3). The twiddle after the final pair (M = 4)
always has e = 0.

Twiddle multiply: a multiplication by W_M^e with e = 0 leaves the element
unchanged. Otherwise, with C = clamp(round(32768·cos(2πe/M))) and
S = clamp(round(−32768·sin(2πe/M))) clamped to [−32,768, 32,767] (round half
away from zero),

   re' = sat_18(rnd_15(re·C − im·S)),  im' = sat_18(rnd_15(re·S + im·C))

The range FFT holds these values as one table of W_512 (entry i = e·512/M,
entries 0 to 383), which gives the same C and S for every e and M used.

Hardware stages: the range FFT has nine single-path delay feedback stages.
Stage s of the transform runs in hardware stage 9 − n + s, and the stages in
front of it are bypassed. Each hardware stage has one rotator, listed in the
table below. The structure is informative, because only the arithmetic above
is visible at the output.

=====  =====  ==============================================================
Stage  Delay  Rotation
=====  =====  ==============================================================
0      256    lone rotation at 512 points, bypassed at 128 and 256 points
1      128    trivial rotation, bypassed at 128 points
2      64     pair twiddle, lone rotation at 128 points
3      32     trivial rotation
4      16     pair twiddle
5      8      trivial rotation
6      4      pair twiddle
7      2      trivial rotation
8      1      none
=====  =====  ==============================================================

Output: after the last stage, element a[p] holds bin k = bitrev_n(p). The
cube sample of bin k is ``sat_16(rnd_2(a[p]))``. The range FFT emits the bins
of an RX in order of p.

The range saturation count (RFFT_SAT) adds one for every ``sat_18`` and
``sat_16`` in this section that changes a value, and saturates at 65,535.

Equivalence: without scaling, rounding and saturation, the transform equals
``numpy.fft.fft`` of the windowed input. The reference model's own test holds
the bit-accurate result, with every scale bit set and uniform random input in
[−16,384, 16,383], within 3 LSB per part of ``numpy.fft.fft(a_0) / (4·N_r)`` at
every size.

7.4 Cube writer
---------------

The range bins of a chirp are written as cube beats (section 6.2) once both
chirps of the TX's loop pair are known (received or missing). A pair whose
two chirps are both missing is not written and is read as zeros. The cube is
complete when every B response of its writes has returned; pass 1 reads it
only then. Pairs are written in the order they become known. An even-loop
chirp whose partner is neither received nor reported missing by FRAME_END is
written as a half-received pair. A FRAME_END with drop set is handled like any
other: every pair known before it is written and cube_done follows the last
B. A frame's cube buffer, kept or dropped, is not given to another frame
before its cube_done. A kept frame's buffer is free once every cube read of
its pass 1 has returned. A frame start up to 64 cycles after the last R beat
may still see it held.
