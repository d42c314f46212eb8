The ego estimator turns the CAN speed and yaw rate into the velocity of the
sensor once a frame. Pass 2 then maps every cell of the cell map to an
azimuth, splats its power into the polar image, lists moving targets and
hands every cell to the grid, which places it in a world-aligned map. The
notation of section 7 applies. All other arithmetic is on exact integers, and
every width stated here is wide enough that no other overflow can occur.

9.1 Frames, angles and constants
--------------------------------

The vehicle frame has x forward, y to the left and z up, with its origin at
the vehicle reference point. The sensor sits at ``MOUNT_POS`` (m_x, m_y) in
the vehicle frame, and its boresight points at angle γ = ``MOUNT_YAW``,
counted counter-clockwise from the vehicle x axis. The sensor frame has x
along the boresight and y to the left. The azimuth θ of a point is counted
counter-clockwise from the sensor x axis, so a point on the left has θ > 0.
The virtual array of section 8.6 lies along the sensor y axis with channel
v at y = v·λ/2, so the beam sine σ of section 8.6 is sin θ.

The world frame is fixed to the ground. It coincides with the vehicle frame
at the grid start (section 9.13), and its unit of length in the grid is the
grid cell of 0.2 m.

Angles are binary angles. A 16-bit angle has 65,536 units a turn (``MOUNT_YAW``,
``EGO_HEADING``, azimuths, ``DBS_TOL.ATOL``), and a 24-bit angle has 2^24 units
a turn. Angle sums wrap modulo a turn. ``wrap16(a)`` is the representative of
a in [−32,768, 32,767], and a 16-bit angle a is used in 24-bit arithmetic as
a·256.

v_r is positive for a receding point. A stationary point at azimuth θ seen
from a sensor moving with speed v_s in direction ψ_v (sensor frame) has

   v_r = −v_s·cos(θ − ψ_v) = −(v_x·cos θ + v_y·sin θ)

The Doppler velocity span ``VEL_SPAN`` (λ / (2·T_loop)) and the range bin
size ``RANGE_BIN`` are staged registers (section 4.3). The Doppler bin
velocity is VEL_SPAN / N_d. It does not depend on N_l, because the Doppler
FFT is zero-padded to N_d.

9.2 CORDIC
----------

Every CORDIC in this section uses the angle table

   ATAN24[i] = round(2^24·atan(2^−i) / (2π)),  i = 0 to 23

with round half away from zero (ATAN24[0] = 2,097,152, ATAN24[1] = 1,238,021,
ATAN24[22] = 1). An iteration with direction d = ±1 is

   x' = x − d·(y >>> i),  y' = y + d·(x >>> i),  z' = z − d·ATAN24[i]

where both updates use the old x and y.

Rotation ROT(x, y, z, N) turns (x, y) by the 24-bit angle z. If bits 23 and 22
of z differ (z outside [−90°, 90°)), x and y are negated and 2^23 is added
to z. Then N iterations i = 0 to N − 1 follow with d = +1 when z ≥ 0 (z read
as a signed 24-bit value) and d = −1 otherwise.

Vectoring VEC(x, y, N) finds the angle of (x, y). If x < 0, x and y are
negated and z starts at 2^23, otherwise at 0. Then N iterations i = 0 to N − 1
follow with d = +1 when y < 0 and d = −1 otherwise. The result angle is z
modulo 2^24.

After N iterations the magnitude carries the gain K_N = Π sqrt(1 + 2^−2i).
It is removed by a constant product:

   comp_s(v) = rnd_s(v · 159188),  159188 = round(2^18 / K_20) = round(2^18 / K_16)

with the shift s given where comp is used.

9.3 Ego first form: CAN velocity at the mount point
---------------------------------------------------

The ego stage starts after pass 1 with the frame's ``T_LAST`` as its time T.
It samples the visible CAN pairs (section 4.4) in its start cycle. The
inputs are reduced to 24 bits:

   v_c = sat_24(CAN_SPEED) (Q8.16 m/s),  ω = sat_24(CAN_YAW) (Q8.16 rad/s)

The velocity of the mount point in the vehicle frame adds the lever arm
ω × (m_x, m_y), with m_x and m_y the signed Q8.8 fields of ``MOUNT_POS``:

   u_x = sat_24(v_c − rnd_8(ω·m_y)),  u_y = sat_24(rnd_8(ω·m_x))

It is turned into the sensor frame by −γ with 4 guard bits:

   (x_R, y_R, z_R) = ROT(16·u_x, 16·u_y, −256·γ, 20)
   v_x = sat_24(comp_22(x_R)),  v_y = sat_24(comp_22(y_R))

Speed and heading follow by vectoring:

   (x_V, z_V) = VEC(16·v_x, 16·v_y, 20)
   SPEED = min(2^24 − 1, comp_22(x_V))          (unsigned Q8.16 m/s)
   HEADING = rnd_8(z_V) mod 2^16                 (16-bit angle ψ_v)

The CORDIC registers are 30 bits wide. The yaw rate of the result is ω.

9.4 Ego health
--------------

A CAN value is fresh when its timestamp TS satisfies TS ≤ T and
T − TS ≤ ``CAN_MAX_AGE`` (64-bit unsigned arithmetic). In the first form the
result is good when both CAN values are fresh, and in range when

   98,304 ≤ SPEED ≤ 2,621,440  (1.5 m/s to 40 m/s)

The result is computed whether or not it is good. The table gives the health
word (``EGO_HEALTH`` of the record).

=====  ============  ==============================================================
Bit    Name          Meaning
=====  ============  ==============================================================
0      GOOD          The result may be used for DBS and mover classification
1      IN_RANGE      SPEED within 1.5 to 40 m/s
2      SPEED_FRESH   CAN_SPEED fresh
3      YAW_FRESH     CAN_YAW fresh
4      SRC_CAN       The result uses the CAN velocity (1 in the first form)
5      SRC_RADAR     The result uses the radar fit (0 in the first form)
7:6    reserved      0
15:8   FIT           Radar-fit status, section 9.5 (0 in the first form)
=====  ============  ==============================================================

The record's quality bits follow from the health word: EGO_NOT_GOOD is NOT
GOOD, SPEED_RANGE is NOT IN_RANGE, and CAN_STALE is set when SPEED_FRESH or
YAW_FRESH is 0. ``EGO_SPEED`` and ``EGO_HEADING`` are SPEED and HEADING.

The ego result passed to pass 2 and the grid holds v_x, v_y (signed Q8.16),
SPEED, HEADING, the health word, GOOD, IN_RANGE and the yaw rate ω.

9.5 Radar fit
-------------

The radar fit estimates (v_x, v_y) from the frame's stationary detections
with 64 RANSAC hypotheses drawn from pairs of detections and a least-squares
refit on the inliers, fuses it with the CAN velocity, and gates the result
for staleness, jumps between frames and disagreement with CAN beyond
``EGO_GATE``. Its detections are unwrapped by section 9.7 with v_pred from
fresh CAN data, or else from the previous frame's good result, and with the
stored alias index alone when neither exists. Its status occupies bits 15:8
of the health word and SRC_RADAR.

The radar fit is not yet specified. The first form takes the CAN velocity
alone as in sections 9.3 and 9.4, and the detections of each frame (at most
1,024) are stored for it.

9.6 Pass-2 frame constants
--------------------------

Pass 2 uses the ego result of its frame. With n_d = log2 N_d, S = SPEED and
G = GOOD, the following are fixed once a frame:

   RECIP = floor(2^40 / S)      (Q0.24 of 1/v_s, by an iterative divider)
   vx10 = rnd_6(v_x),  vy10 = rnd_6(v_y)      (Q8.10 m/s)

RECIP is used only when IN_RANGE is 1, which bounds it below 2^24.

The cells are processed in cell-map order: range bin r from 0 to N_r − 1 and
natural Doppler bin d from 0 to N_d − 1. For each cell, with the fields of
section 6.3, d_s is the signed Doppler bin (section 8), k_s the stored alias
index (00 = 0, 01 = +1, 11 = −1, code 10 is read as 0) and SINE the stored
coarse sine.

9.7 Unwrap
----------

The candidate radial velocities are

   v_0 = rnd_{n_d}(d_s·VEL_SPAN),  v_k = v_0 + k·VEL_SPAN  (k = −1, 0, +1, Q8.16 m/s)

When G = 0, k = k_s. When G = 1, k is chosen among a candidate set by the
predicted velocity v_p0 at the stored coarse sine (section 9.8 with
σ = wrap11(SINE)):

* CONF = 1 and N_tx = 3: the set is {k_s};
* CONF = 1 and N_tx = 2: {0} when k_s = 0, otherwise {−1, +1};
* otherwise (CONF = 0, or N_tx = 1): {−1, 0, +1}.

k is the member with the smallest |v_k − v_p0|, ties going to 0, then +1,
then −1. The cell's radial velocity is v_r = v_k.

A chosen k other than k_s means that the beamformer corrected the TX phase
for the wrong hypothesis, which moves the beam by the TX-group phase step.
The coarse sine is shifted back before any angle is used:

   h = ((k − k_s + 4) mod 3) − 1 for N_tx = 3,  (k − k_s) mod 2 for N_tx = 2,
       0 for N_tx = 1
   σ' = wrap11(SINE − h·OFF),  OFF = 171 (N_tx = 3), 256 (N_tx = 2)

where wrap11(a) = ((a + 1024) mod 2048) − 1024. σ' is the cell's coarse sine
(Q1.10) for the rest of this section, in ego and pass 2 alike.

9.8 Coarse angle and predicted velocity
---------------------------------------

Two tables of 1,025 entries are indexed by s = |σ| (0 to 1,024):

   ASIN_T[s] = round(32768·asin(s/1024) / π)
   COS_T[s] = min(32767, round(32768·sqrt(1 − (s/1024)²)))

with round half away from zero. The coarse angle is the 16-bit angle
θ_c = sign(σ')·ASIN_T[|σ'|]. The predicted stationary velocity at sine σ is

   v_p(σ) = −rnd_9(vx10·COS_T[|σ|] + vy10·32·σ)  (Q8.16 m/s)

v_p0 = v_p(wrap11(SINE)) chooses k, and v_pred = v_p(σ') is used by the
tests of section 9.10.

9.9 Arcsine
-----------

When IN_RANGE = 1 the normalized velocity is

   x = sat_25(rnd_18(−v_r·RECIP))  (Q2.22)

and the arcsine input is x_c = clamp(x, −2^22, 2^22). The arcsine is a
double-rotation CORDIC of 22 iterations on signed 27-bit registers with 24
fractional bits. It starts with X = 2^24, Y = 0, T = 4·x_c, E = −T, Z = 0.
Iteration i = 1 to 22 takes its direction from the sign bits of the
registers:

* X ≥ 0: d = +1 when E < 0, d = −1 otherwise;
* X < 0: d = −1 when Y ≥ 0, d = +1 otherwise;

and updates

   X' = X − (X >>> 2i) − d·(Y >>> (i−1))
   Y' = Y − (Y >>> 2i) + d·(X >>> (i−1))
   T' = T + (T >>> 2i)
   E' = E + d·(X >>> (i−1)) − (Y >>> 2i) − (T >>> 2i)
   Z' = Z + 2·d·ATAN24[i]

E' equals Y' − T' exactly, so E tracks the error of the scaled target T. Each
iteration turns (X, Y) twice by atan(2^−i) and scales both it and T by
1 + 2^−2i. The result A = Z after iteration 22 is asin(x_c) as a 24-bit angle,
and A16 = rnd_8(A).

9.10 DBS azimuth and classification
-----------------------------------

The two DBS solutions are the 16-bit angles

   θ+ = ψ_v + (16384 − A16),  θ− = ψ_v − (16384 − A16)

with ψ_v = HEADING. With δ± = |wrap16(θ± − θ_c)|, the cell's DBS azimuth θ_d
is θ+ when δ+ ≤ δ−, else θ−, and δ is the smaller distance. The tests are

   MOVER  = |v_r − v_pred| > 256·VTOL
   X_OK   = |x| ≤ 2^22 + 128·XTOL
   A_OK   = δ ≤ ATOL

with VTOL = ``DBS_TOL.VTOL``, ATOL = ``DBS_TOL.ATOL`` and XTOL = ``DBS_XTOL``.
A cell takes its DBS azimuth when

   DBS = G ∧ IN_RANGE ∧ ¬MOVER ∧ X_OK ∧ A_OK

and its coarse angle otherwise: θ_out = θ_d when DBS = 1, θ_c when DBS = 0.
MOVER is defined only when G = 1 and holds at any speed, standstill included
(v_pred is then close to 0). x, A16 and θ_d are not defined when IN_RANGE = 0,
and DBS is 0.

9.11 Image
----------

Every cell of a range row is splatted into the row's 600 pixels. With θ_out
read as a signed 16-bit angle, the pixel coordinate relative to pixel
centres in Q16 is

   U = 1440·θ_out + 300·2^16 − 2^15
   j0 = U >>> 16,  f = (U >>> 8) mod 256

Pixel j0 receives weight w = 256 − f and pixel j0 + 1 weight w = f, each only
when the pixel index is 0 to 599. The linear contribution of POWER P with
weight w is

   c(P, w) = ((EXP_T[P mod 256]·w) << (P >> 8)) >> 16
   EXP_T[m] = round(256·2^(m/256)),  m = 0 to 255 (256 to 511)

so a cell at full weight adds about 2^(P/256). Each pixel has a 44-bit
unsigned accumulator, zero at the start of the row, and the contributions of
the row's N_d cells are added to it exactly. A row's pixels cannot exceed
2^43, so the accumulator never wraps. Pixel j of image row r is
log2q(acc[j]) (section 8.3).

Image beats leave in row order, 75 beats a row, beat i holding pixels 8i to
8i + 7 with pixel 8i + k in bits 16k + 15 to 16k. The row buffer holds two
rows in eight banks by pixel index mod 8, so the two pixels of a splat are
in different banks and a row drains in 75 cycles while the next is splatted.

9.12 Target list
----------------

A cell with DET = 1 produces a list entry (section 6.6) when G = 1 and MOVER
= 1, or when G = 0. Entries follow cell order. The table gives the entry
fields.

=============  ============================================================
Field          Value
=============  ============================================================
Range bin      r
Doppler bin    d (natural)
v_r            rnd_8(v_r), Q8.8 m/s
Azimuth        θ_out, which for every listed cell is θ_c
Power          POWER
Coarse sine    σ' sign-extended to 16 bits
Flags          bit 0 = G ∧ MOVER, bit 1 = ¬G, bit 2 = CONF, bit 3 = DBS (0),
               bit 4 = (k = +1), bit 5 = (k = −1), bits 7:6 = 0
Sequence       Frame sequence number, bits 15:0
=============  ============================================================

The list stream of a frame ends with one terminator beat (``entry`` = 0,
``last`` = 1, data 0). ``LIST_COUNT`` is limited by ``LIST_CAP`` as section 6.6
states. The pass-2 statistics carry the number of entries produced and the
number of cells with DBS = 1, both saturating at 65,535.

Every cell is also sent to the grid as (r, θ_out, POWER), in cell order.

9.13 Grid pose
--------------

The grid is a window of 256 × 256 cells of 0.2 m around the sensor in the
world frame. The sensor pose is a position (P_x, P_y) in grid cells, signed
Q.16, and a heading φ (24-bit angle of the sensor x axis in the world frame).
Positions are unbounded in this definition and hardware may keep them modulo
2^24 (256 cells), because only differences and cell indices modulo 256 are
used.

The grid starts after a hardware or soft reset and at every grid restart
(section 5.4). Its first frame has

   P_x = 1280·m_x,  P_y = 1280·m_y,  φ = 256·γ,  Δt = 0

Each later frame advances the pose once, before its decay pass, with
Δt = min(T − T_prev, 2^30 − 1) ns, where T is the frame's ``T_LAST`` and
T_prev that of the previous frame whose grid pass began (T_prev > T gives
Δt = 0):

   τ = rnd_30(Δt · 18014399)             (Q0.24 s)
   D = rnd_24(5·SPEED·τ)                  (Q.16 cells)
   Δφ = rnd_24(rnd_16(ω·τ) · 2670177)     (24-bit angle)

with D = 0 and Δφ = 0 when GOOD = 0. The position moves along the velocity
direction at the old heading, then the heading turns:

   (X, Y, ·) = ROT(D, 0, φ + 256·ψ_v, 16)
   P_x ← P_x + comp_18(X),  P_y ← P_y + comp_18(Y),  φ ← φ + Δφ

9.14 Grid cells
---------------

The window's origin is W_x = (P_x >>> 16) − 128, W_y = (P_y >>> 16) − 128.
World cell (i, j) with W_x ≤ i ≤ W_x + 255 and W_y ≤ j ≤ W_y + 255 is stored
in storage cell (i mod 256, j mod 256). A storage cell holds a 16-bit value,
log2 power in Q8.8.

Decay pass: after the pose update, every storage cell is replaced as follows.
With W the origin before the update and W' after it, storage column a holds
world column W_x + ((a − W_x) mod 256) before and W'_x + ((a − W'_x) mod 256)
after, and likewise for rows. A cell whose world column or world row changes
has left the window and is cleared to 0. Every other cell becomes
max(value − ``GRID_DECAY``, 0). On the first frame of a grid start every cell
is cleared to 0, and that frame's record sets GRID_RESTART when the start was
a restart after a drop.

Mapping: every cell (r, θ_out, POWER) sent by pass 2 is placed with

   ρ = rnd_8(5·r·RANGE_BIN)                       (Q.8 cells)
   (X, Y, ·) = ROT(ρ, 0, φ + 256·θ_out, 16)
   Q_x = (P_x >>> 8) + comp_18(X),  Q_y = (P_y >>> 8) + comp_18(Y)   (Q.8 cells)
   i = Q_x >>> 8,  j = Q_y >>> 8

A cell inside the window sets its storage cell to max(value, POWER). Cells
outside the window are discarded.

Write-out: after the frame's last cell, grid row y (0 to 255) column x
(0 to 255) of section 6.5 holds world cell (W_x + x, W_y + y), that is
storage cell ((W_x + x) mod 256, (W_y + y) mod 256). Row y is 32 beats,
beat b holding columns 8b to 8b + 7 with column 8b + k in bits 16k + 15 to 16k.
World x grows along a row and world y from row to row.

9.15 Model bounds
-----------------

The reference model's own tests hold the arcsine of section 9.9, for every
|x_c| ≤ 0.99·2^22, within 0.01° of the double-precision asin(x_c / 2^22)
before the rounding to A16, and within 0.06° for 0.99 < |x_c / 2^22| ≤ 1,
where the slope of asin grows without bound. They hold the ego CORDICs of section 9.3 within
0.001 m/s and 0.01° of double precision for speeds up to 64 m/s.
