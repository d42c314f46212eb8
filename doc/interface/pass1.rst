The Doppler FFT size N_d is the smallest power of two not below N_l
(32 to 256). Virtual channel v = 4·t + rx (0 to 4·N_tx − 1) is RX rx of
TX t. The signed Doppler bin of natural bin d is d_s = d for d < N_d/2 and
d − N_d otherwise.

8.1 Cube read order
-------------------

Pass 1 reads the cube one eight-bin range column c at a time, in two lanes:
lane 0 carries range bins 8c to 8c+3 and lane 1 bins 8c+4 to 8c+7. Within a
column, samples are ordered by loop l (0 to N_d − 1), then range offset j
(0 to 3), then channel v. Loops at or above N_l, padding loops and pairs that
were never written are zero.

8.2 Doppler FFT
---------------

Each (range bin, channel) sequence x[l], l < N_d, is transformed like the
range FFT (section 7.3) with these changes: the window is
``DOPPLER_WINDOW[l]`` of the frame's bank, applied to every l < N_d (x is
zero above N_l), the size is N_d, and the scale bits are ``FFT_SCALE.DFFT``.
The output sample of bin d is ``sat_16(rnd_2(.))`` of the final element.
DFFT_SAT counts as RFFT_SAT does. Outputs leave in bit-reversed Doppler
order, and within one Doppler bin by range offset, then channel.

The stage order of section 7.3 applies with n = log2 N_d, so a lone stage
comes first at 32 and 128 points. The table gives the stages of each size by
their blocks M_s.

======  ============  ======================================================
N_d     Lone stage    Pairs (M_s of the first and second stage)
======  ============  ======================================================
32      M = 32        (16, 8), (4, 2)
64      none          (64, 32), (16, 8), (4, 2)
128     M = 128       (64, 32), (16, 8), (4, 2)
256     none          (256, 128), (64, 32), (16, 8), (4, 2)
======  ============  ======================================================

The Doppler FFT holds the twiddle values as one table of W_256 (entry
i = e·256/M, entries 0 to 191), which gives the same C and S as section 7.3.

The Doppler FFT has eight single-path delay feedback stages in two lanes. The
S = 16·N_tx sequences of a column are interleaved, so every delay holds S words
per position. Stage s of the transform runs in hardware stage 8 − n + s, and
the stages in front of it are bypassed. Each hardware stage has one rotator,
listed in the table below. As in section 7.3, the structure is informative.

=====  =====  ==============================================================
Stage  Delay  Rotation
=====  =====  ==============================================================
0      128·S  trivial rotation, bypassed below 256 points
1      64·S   pair twiddle, lone rotation at 128 points, bypassed below 128
2      32·S   trivial rotation, bypassed at 32 points
3      16·S   pair twiddle, lone rotation at 32 points
4      8·S    trivial rotation
5      4·S    pair twiddle
6      2·S    trivial rotation
7      S      none
=====  =====  ==============================================================

8.3 Non-coherent integration and log2
-------------------------------------

For every cell (r, d) the NCI power is the exact sum over the 4·N_tx
channels of I² + Q² of the Doppler FFT outputs (at most 35 bits).

The log2 function used everywhere maps an unsigned integer X to unsigned
Q8.8. For X = 0 it is 0. Otherwise, with e the index of the leading one of X
and m the 8 bits below it (zero-filled on the right when e < 8),

   log2q(X) = 256·e + LOG_LUT[m],  LOG_LUT[m] = floor(256·log2(1 + m/256) + 0.5)

The cell's POWER is L(r, d) = log2q(NCI(r, d)).

8.4 CFAR
--------

Ordered statistic along Doppler: with g = ``CFAR_CTRL.GUARD``, the reference
set of (r, d) is the 24 cells (r, (d ± i) mod N_d) for i = g+1 to g+12. The
OS threshold T_os is the k-th smallest of their L values, k =
``CFAR_CTRL.RANK`` (1 is the smallest; duplicates count separately).

Cell averaging along range: T_ca = (Σ L(clamp(r + i), d)) >>> 3 over
i = −4, −3, −2, −1, 1, 2, 3, 4, where clamp limits the range bin to
[0, N_r − 1].

A cell is detected when

   L > T_os + ALPHA.OS  and  L > T_ca + ALPHA.CA

computed without overflow. Cells are decided in range order, then natural
Doppler order. The first 1,024 detected cells keep DET = 1. Later detections
get DET = 0, are counted (saturating at 65,535), and set quality bit
DET_CAPPED. DET_COUNT is the
number of kept detections.

8.5 Calibration and motion correction
-------------------------------------

For each cell and channel v, with the Doppler FFT output x_v and the
calibration word c_v = (cr, ci) of the frame's bank (Q2.14),

   y_v = (sat_16(rnd_14(xr·cr − xi·ci)), sat_16(rnd_14(xr·ci + xi·cr)))

The motion correction for TX t removes the Doppler phase accumulated between
TX slots for alias k = 0. With K = 1536 / (N_d·N_tx) and
e = (t·d_s·K) mod 1536, channel v of TX t is multiplied by W_1536^e, where
W_L^e has C = round(32768·cos(2πe/L)) and S = round(−32768·sin(2πe/L)), each
clamped to [−32,768, 32,767] with round half away from zero:

   z_v = (sat_16(rnd_15(yr·C − yi·S)), sat_16(rnd_15(yr·S + yi·C)))

For e = 0, z_v = y_v.

8.6 Beam transform and alias hypotheses
---------------------------------------

Virtual channel v sits at v·λ/2 along the array, and a target at sine
σ = sin θ arrives with phase +π·v·σ. The partial spectrum of TX group t is,
for b = 0 to 31,

   S_t[b] = Σ_{rx=0..3} rot(z_{4t+rx}, ((4t+rx)·b) mod 32)

rot(z, m) with m = 8q + m0 (m0 < 8): u = z for m0 = 0, otherwise
u = (rnd_15(zr·C − zi·S), rnd_15(zr·S + zi·C)) with (C, S) of W_32^m0 as
above and no saturation; then u is multiplied by (−j)^q exactly, each −j
being (re, im) ← (im, −re). Sums are exact.

The hypotheses apply the remaining TX phase e^(−j2πtk/N_tx):

* N_tx = 1: B_0 = S_0.
* N_tx = 2: B_0 = S_0 + S_1 and B_+1 = S_0 − S_1 (k odd).
* N_tx = 3: with A = S_1 + S_2, D = S_1 − S_2, h(x) = x >>> 1 and
  s3(x) = rnd_15(x·28378) per part,

  - B_0 = S_0 + A
  - B_+1 = (S0r − h(Ar) + s3(Di), S0i − h(Ai) − s3(Dr))
  - B_−1 = (S0r − h(Ar) − s3(Di), S0i − h(Ai) + s3(Dr))

All values are exact integers. P_k[b] = Re(B_k[b])² + Im(B_k[b])².

8.7 Hypothesis choice and interpolated peak
-------------------------------------------

For each hypothesis, b_k is the smallest b with the largest P_k[b]. The
winner is the hypothesis with the largest P_k[b_k], ties going to k = 0, then
+1, then −1. CONF is set when N_tx > 1 and
log2q(P_win) − log2q(P_next) > ``ALIAS_MARGIN``, P_next being the largest
peak of the other hypotheses. With N_tx = 1, ALIAS = 0 and CONF = 0.

On the winner's spectrum, with a = log2q(P[b−1]), c = log2q(P[b]) and
e = log2q(P[b+1]) (indices mod 32), num = e − a and den = 2·(2c − a − e):
δ = 0 when den = 0, otherwise δ = sign(num)·min(32, floor(64·|num| / den)).
With b_s = b for b < 16 and b − 32 otherwise, SINE = 64·b_s + δ (Q1.10, so
σ = SINE / 1024).

8.8 Cell map and detections
---------------------------

Every cell's word (section 6.3) is written to the cell map, in address order
from CMAP_BASE in 16-beat bursts of 256 bytes, cell word d mod 4 in bits
32·(d mod 4)+31 to 32·(d mod 4) of a beat. N_r·N_d·4 is a multiple of 256, so
every burst is full, and a burst holds two rows when N_d = 32. Every cell with
DET = 1 is also passed to the ego estimator as a detection (r, d, cell word),
in decision order.

8.9 Model bounds
----------------

The reference model's own tests hold the Doppler FFT to NumPy as in
section 7.3 at every size from 32 to 256 points, and the beamformer, for N_tx = 1 to 3 and a single target at
random σ from −0.9 to 0.9 and random d_s with unit calibration, to SINE within
24 LSB (0.023 in sine) of 1024·σ and to the correct alias k, at a per-channel
SNR of 20 dB or more with N_tx = 2 or 3 and 26 dB or more with N_tx = 1. A
peak at abs(σ) near 1 wraps to the other end of the sine range.
