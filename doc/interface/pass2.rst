The ego estimator fits the velocity of the sensor to the frame's detections
and fuses it with the CAN speed and yaw rate once a frame. Pass 2 then maps every cell of the cell map to an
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

When CAN_YAW is stale (YAW_FRESH = 0 of section 9.4) ω is replaced by the
yaw rate ω^P of the kept result when that result is usable for prediction
(P = 1 of section 9.5.1), and by 0 otherwise. A stale yaw rate would add a
lever-arm error of up to |ω|·|m| to the CAN velocity, which is used for the
unwrap prediction and the grid pose whenever the CAN speed is fresh, so it
is never used.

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

The CORDIC registers are 30 bits wide.

9.4 Ego health
--------------

A CAN value is fresh when its timestamp TS lies within ``CAN_MAX_AGE`` of T
on either side:

   d = T − TS when TS ≤ T, otherwise TS − T     (64-bit unsigned, ns)
   fresh when d ≤ ``CAN_MAX_AGE``

A value received after the frame end and written before the ego start
must count as fresh, because pass 1 takes a few milliseconds and the
network processor keeps writing CAN meanwhile. Its error is bounded by the
acceleration over the time between TS and T, as for an older value, so the
same bound applies on both sides. GOOD is decided with the radar fit
(section 9.5.6). The result is in range when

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
4      SRC_CAN       The result uses the CAN velocity (the radar fit is not valid)
5      SRC_RADAR     The result uses the radar fit
6      YAW_HELD      CAN_YAW is stale and there is no radar yaw rate, so the yaw
                     rate of the result is 0
7      YAW_RADAR     CAN_YAW is stale and the yaw rate of the result is the radar
                     yaw rate (section 9.5.7)
15:8   FIT           Radar-fit status (section 9.5.6)
=====  ============  ==============================================================

The record's quality bits follow from the health word: EGO_NOT_GOOD is NOT
GOOD, SPEED_RANGE is NOT IN_RANGE, and CAN_STALE is set when SPEED_FRESH or
YAW_FRESH is 0. ``EGO_SPEED`` and ``EGO_HEADING`` are SPEED and HEADING.

The ego result passed to pass 2 and the grid holds v_x, v_y (signed Q8.16),
SPEED, HEADING, the health word, GOOD, IN_RANGE and the yaw rate (signed
Q8.16 rad/s). The yaw rate is taken from one of three sources:

* ω of section 9.3 when YAW_FRESH = 1,
* the radar yaw rate ω^F of section 9.5.7 when YAW_FRESH = 0 and ω^F exists
  (YAW_RADAR = 1),
* 0 otherwise (YAW_HELD = 1).

A stale CAN yaw rate never turns the grid pose. YAW_RADAR and YAW_HELD are
never both set, and both are 0 when YAW_FRESH = 1.

The result also carries the pose velocity that moves the grid pose
(section 9.13), with its source ``POSE_SRC``. A frame that is not good still
moves the pose by the best velocity available, so the grid stays aligned
with the world. The table gives the sources in order of preference.

========  ======  ===========================  =================================================
POSE_SRC  Name    Condition                    Pose speed, heading and yaw rate
========  ======  ===========================  =================================================
0         RESULT  GOOD = 1                     SPEED, HEADING and the yaw rate of the result
1         CAN     GOOD = 0, SPEED_FRESH = 1    SPEED and HEADING of the CAN velocity (v_x, v_y)
                                               of section 9.3, by the vectoring of that
                                               section, and ω of section 9.3
2         KEPT    GOOD = 0, SPEED_FRESH = 0,   SPEED^P and HEADING^P of the kept result
                  P = 1                        (section 9.5.1), and ω of section 9.3
3         NONE    Otherwise                    0, 0 and 0. The grid restarts on this frame
                                               (section 9.13)
========  ======  ===========================  =================================================

The radar yaw rate of a frame that is not good never moves the pose,
because its fit has failed a gate or has nothing to be checked against. ω of
section 9.3 is the CAN yaw rate whenever it is fresh, and ω^P or 0
otherwise.

9.5 Radar fit
-------------

The radar fit estimates the sensor velocity from the frame's detections with
64 hypotheses, each solved from a pair of detections, and two least-squares
refits, the first on the inliers of the best hypothesis and the second on a
narrower band around the first refit. The consensus is held to a reference
velocity, which is the CAN velocity when CAN is fresh and the last good
result when it is stale. With only the CAN speed fresh and no result kept, it
is the CAN velocity for straight-line motion. A group of movers travelling
together (a traffic jam) therefore cannot outvote the stationary world. The
fit is fused with the CAN velocity of section 9.3 and gated before the
vectoring, and it also gives a yaw rate for use while CAN yaw is stale. The
table lists the constants of the fit.

============  =========  ============================================================
Constant      Value      Meaning
============  =========  ============================================================
SINE_LIM      896        Largest |σ'| of a fit entry (about 61°)
DET_MIN       4,194,304  Smallest |D| of a hypothesis pair, 2^22 (|sin Δθ| of 1/8)
TOL           96         Inlier tolerance at standstill, Q.8 m/s (0.375 m/s)
TOL_SHIFT     6          Growth of the tolerance, 2^−6 of |u_x| + |u_y|
MIN_INLIERS   16         Smallest refit inlier count of a valid fit
NARROW        1          Tolerance shift of the second refit (half the first tolerance)
JUMP_GATE     131,072    Change from the previous good result allowed at age 0, Q8.16 (2 m/s)
ACC_STEP      825        Growth of the jump gate, Q8.16 per 2^20 ns (about 12 m/s²)
AGE_SHIFT     20         Age unit of the jump gate, 2^20 ns (about 1.05 ms)
AGE_MAX       65,535     Largest age in units of 2^AGE_SHIFT ns
MOUNT_X_MIN   256        Smallest |m_x| for a radar yaw rate, Q8.8 m (1 m)
YAW_MAX       128        Largest yaw rate allowed for in the gate of a CAN reference
                         while CAN yaw is stale, Q8.8 rad/s (0.5 rad/s)
============  =========  ============================================================

9.5.1 Prediction
~~~~~~~~~~~~~~~~

The unit keeps the last result it delivered with GOOD = 1: its v_x^P and
v_y^P, its SPEED^P, HEADING^P and yaw rate ω^P (section 9.4), and the time
T^P of that frame. A hardware or soft reset clears it, and
a flushed frame leaves it unchanged. H = 1 when a result is kept. CAN is
fresh (C = 1) when SPEED_FRESH and YAW_FRESH are both 1.

The age of the kept result, its count of age units and its jump gate are

   a = T − T^P when T^P ≤ T, otherwise 0     (64-bit unsigned, ns)
   n = min(a >> AGE_SHIFT, AGE_MAX)
   J = JUMP_GATE + ACC_STEP·n     (Q8.16 m/s)

J bounds the change of the velocity since the kept result at the
acceleration limit. J is below 2^26. The kept result is usable for
prediction (P = 1) when

   H = 1  and  4·J < ``VEL_SPAN``

so the prediction lasts as long as the change it allows stays within a
quarter of the velocity span. The fit-list band of section 9.5.2 is not
widened, because the stationary detections of a vehicle within the
acceleration limit lie within J of the prediction, which is inside the
band.

The predicted velocity is (v_x, v_y) of section 9.3 when SPEED_FRESH = 1,
otherwise (v_x^P, v_y^P) when P = 1. Neither gives no prediction. With a
fresh CAN speed and a stale CAN yaw rate, the prediction is the motion of
the mount point with the yaw rate of section 9.3 (ω^P, or 0 for straight-line
motion), so one TX above 16.2 m/s still unwraps from the first frame after a
reset. With a prediction,
vx10 and vy10 are rnd_6 of its two components.

The consensus is held to a reference velocity (v_x^R, v_y^R) (Q8.16 m/s)
within a gate G_R (Q8.8 m/s). The table gives both. A reference exists (R = 1)
when C = 1, H = 1 or SPEED_FRESH = 1.

=====  ===========  =====  ==============  =====================================================
C      SPEED_FRESH  H      (v_x^R, v_y^R)  G_R
=====  ===========  =====  ==============  =====================================================
1      1            any    (v_x^C, v_y^C)  ``EGO_GATE``
0      any          1      (v_x^P, v_y^P)  min(65,535, ``EGO_GATE`` + ((ACC_STEP·n) >> 8))
0      1            0      (v_x^C, v_y^C)  min(65,535, ``EGO_GATE`` + ((YAW_MAX·(|m_x| + |m_y|)) >> 8))
0      0            0      none            none
=====  ===========  =====  ==============  =====================================================

With a fresh CAN speed, a stale CAN yaw rate and no kept result, the CAN
velocity is taken at the mount point for straight-line motion (section 9.3),
and its gate grows by the lever arm of a yaw rate up to YAW_MAX. Without
this reference a group of movers could win the consensus with a forward
speed at the reference point equal to the CAN speed and pass DIS_S with a
wrong heading.

(v_x^C, v_y^C) is the CAN velocity of section 9.3. The kept result serves as
the reference at any age, because its gate grows at the acceleration limit.
The reference enters the consensus as (Q8.8 m/s)

   r_x = clamp(rnd_8(v_x^R), −32,767, 32,767),  r_y = clamp(rnd_8(v_y^R), −32,767, 32,767)

9.5.2 Fit list
~~~~~~~~~~~~~~

The stored detections are taken in arrival order, i = 0 to N − 1. Each is
unwrapped by sections 9.7 and 9.8 with G read as "a prediction exists", with
vx10 and vy10 of the prediction, and with N_d, N_tx and ``VEL_SPAN`` of the
frame. This gives v_k, v_p0 and σ'. The detection enters the fit list when

   DET = 1,  |σ'| ≤ SINE_LIM  and, with a prediction, 4·|v_k − v_p0| ≤ VEL_SPAN

The last test leaves out detections far from the predicted stationary band,
which are movers or lie near the edge of the unambiguous span. The M entries
e_0 to e_{M−1} keep the detection order, and each holds

   c = COS_T[|σ'|] (Q1.15),  s = σ' (Q1.10),  w = sat_16(rnd_8(v_k)) (Q8.8 m/s)

9.5.3 Hypotheses
~~~~~~~~~~~~~~~~

A 32-bit Galois LFSR L draws the pairs. At the start of each frame
L = 65,536·q + (65,535 − q), with q the frame's ``SEQ`` mod 2^16. One step is
L ← (L >> 1) XOR 0x8020_0003 when L is odd and L ← L >> 1 otherwise. A draw
makes 16 steps and returns R = L mod 2^16. Hypothesis j (0 to 63) makes draws
2j and 2j + 1, R_1 and R_2, and takes the entries

   a = (R_1·M) >> 16
   b = a + 1 + ((R_2·(M − 1)) >> 16), less M when this is M or more

so a and b differ. With M < 2 no hypothesis is made. The pair is solved for
the velocity u that fits both entries:

   D = c_a·s_b − s_a·c_b
   N_x = 32·(w_b·s_a − w_a·s_b),  N_y = w_a·c_b − w_b·c_a
   |u_x| = floor(1024·|N_x| / |D|),  |u_y| = floor(1024·|N_y| / |D|)   (Q8.8 m/s)

u_x is negative when N_x and D have opposite signs, and u_y likewise. The
hypothesis is rejected when |D| < DET_MIN or when |u_x| or |u_y| is 32,767
or more.

With a reference and M ≥ 2, hypothesis 0 is the reference itself,
u = (r_x, r_y), and is never rejected. Its two draws are still made, so
every other hypothesis keeps its pair. The reference keeps one hypothesis on
the stationary band even when no drawn pair lies on it. A hypothesis that is
not rejected is near (N_j = 1) when j = 0 or

   |u_x − r_x| + |u_y − r_y| ≤ G_R       (Q8.8 m/s)

Without a reference every hypothesis that is not rejected is near.

9.5.4 Consensus
~~~~~~~~~~~~~~~

An entry is an inlier of u when its residual (Q.23 m/s) satisfies

   |32,768·w + u_x·c + 32·u_y·s| ≤ 32,768·τ,  τ = TOL + ((|u_x| + |u_y|) >> TOL_SHIFT)

The tolerance grows with speed because the error of the coarse sine moves
v_r in proportion to v_s. The count n_j is the number of inliers of
hypothesis j among all M entries, and 0 when the hypothesis is rejected or
was not made.

j_A is the smallest j with the largest n_j over all 64 hypotheses, and j_G
the smallest j with the largest n_j among the near hypotheses (j_G is
undefined when no hypothesis is near). A count n is enough when
n ≥ MIN_INLIERS and 4·n ≥ M. The best hypothesis is

   j* = 0    when R = 1 and n_0 is enough
   j* = j_G  otherwise, when j_G is defined and n_{j_G} is enough
   j* = j_A  otherwise

There is no best hypothesis when every n_j is 0. The reference itself is
refitted whenever it holds enough inliers, because the drawn hypotheses
that score highest beside a jam are those tilted to take in the movers
whose radial velocity crosses the stationary band, and their refit turns
the heading. A traffic jam that outnumbers the stationary detections is
passed over in this way. When neither the reference nor any near hypothesis
holds enough inliers, the reference itself is in doubt, and the refit of
j_A lets the disagreement gate of section 9.5.6 report it. Without a
reference j* = j_A.

9.5.5 Refit
~~~~~~~~~~~

The refit runs twice. The first pass takes the inliers of u_{j*}, by the
test of section 9.5.4. Each pass gives the exact sums over its inliers

   K = number of inliers,  S_cc = Σ c²,  S_ss = Σ s²,  S_cs = Σ c·s,
   S_wc = Σ w·c,  S_ws = Σ w·s

which are brought to a common scale of 2^14:

   A = S_cc >> 16,  B = S_ss >> 6,  E = S_cs >>> 11,  U = S_wc >>> 9,  V = S_ws >>> 4

The normal equations are solved by Cramer's rule:

   Δ = A·B − E²,  X = U·B − V·E,  Y = V·A − U·E
   |v_x^F| = floor(65,536·|X| / Δ),  |v_y^F| = floor(65,536·|Y| / Δ)   (Q8.16 m/s)

v_x^F is negative when X is positive and v_y^F is negative when Y is
positive. A pass is solvable when

   K ≥ MIN_INLIERS,  Δ > 0,  16·Δ ≥ A·B

and both magnitudes are below 2^23 − 1. The test on Δ rejects inlier sets
whose azimuths lie too close together to separate v_x from v_y.

The first pass runs when a best hypothesis exists. It is valid when it is
solvable and 4·K ≥ M. Its result (v_x^1, v_y^1) gives the centre and the
tolerance of the second pass:

   u'_x = clamp(rnd_8(v_x^1), −32,767, 32,767),  u'_y = clamp(rnd_8(v_y^1), −32,767, 32,767)
   τ' = (TOL + ((|u'_x| + |u'_y|) >> TOL_SHIFT)) >> NARROW

An entry is an inlier of the second pass when

   |32,768·w + u'_x·c + 32·u'_y·s| ≤ 32,768·τ'

The second pass runs only when the first is valid, and it is valid when it is
solvable. Its count need not reach M/4, because the narrow band drops part of
the stationary entries. The fit is valid (F = 1) when both passes are valid,
and (v_x^F, v_y^F) is the result of the second pass. The narrow band leaves
out movers about 1 m/s from the stationary band, which the first tolerance
admits at speed.

K_F, reported in the health word, is K of the second pass when it runs, K of
the first pass when only the first runs, and 0 when there is no best
hypothesis. With N ≤ 1,024 the values of either pass stay within these
bounds: |D| < 2^26, |N_x| and |N_y| < 2^31, A and B < 2^24, |E| < 2^24,
|U| and |V| < 2^31, Δ < 2^48, |X| and |Y| < 2^56.

9.5.6 Fusion and gates
~~~~~~~~~~~~~~~~~~~~~~

With (v_x^C, v_y^C) the CAN velocity of section 9.3, the result velocity and
the gates are

   (v_x, v_y) = (v_x^F, v_y^F) when F = 1, otherwise (v_x^C, v_y^C)
   DIS_R = R ∧ (|v_x^F − v_x^R| + |v_y^F − v_y^R| > 256·G_R)
   DIS_S = SPEED_FRESH ∧ (|f^F − v_c| > 256·``EGO_GATE``)
   DISAGREE = F ∧ (DIS_R ∨ DIS_S)
   JUMP = ¬C ∧ H ∧ (|v_x − v_x^P| + |v_y − v_y^P| > J)
   GOOD = (F ∨ C) ∧ (SPEED_FRESH ∨ H) ∧ ¬DISAGREE ∧ ¬JUMP

with the reference, G_R and J of section 9.5.1, v_c of section 9.3 and the
forward speed f^F of the fit at the vehicle reference point of section
9.5.7. A fresh CAN speed gates the fit whatever YAW_FRESH is, and without a
kept result the CAN velocity is also the reference, so a jam that wins the
consensus while CAN yaw is stale is never reported good. With a stale CAN speed a result is
good only when the fit lies within G_R of the last good result and within J
of it. With neither a fresh CAN speed nor a kept result there is nothing to
check the fit against, and the result is not good. A result is therefore
kept only after it has passed a gate, or when it is the CAN velocity itself.
J never lapses, and it bounds the change when ``EGO_GATE`` exceeds JUMP_GATE.
With fresh CAN the jump gate does not apply, because the disagreement gate
already holds the result to CAN.

The sum of the component differences is never below the difference of the
two speeds, so with fresh CAN GOOD is 0 whenever both sources are valid and
their speeds differ by more than ``EGO_GATE``. With a fresh CAN speed alone,
GOOD is 0 whenever the fit's forward speed at the reference point differs
from v_c by more than ``EGO_GATE``. SPEED and HEADING follow from (v_x, v_y)
by the vectoring of section 9.3, IN_RANGE is defined in section 9.4, and the
yaw rate is given in section 9.4. A result with GOOD = 1 becomes the kept
previous result, with T^P = T.

The table gives the FIT field, bits 15:8 of the health word.

=====  ==========  ===============================================================
Bit    Name        Meaning
=====  ==========  ===============================================================
8      FIT_VALID   F, the radar fit is valid
9      DISAGREE    The fit differs from the reference beyond G_R, or from a
                   fresh CAN speed beyond ``EGO_GATE`` (DIS_R ∨ DIS_S)
10     JUMP        The result differs from the previous good result beyond J
11     PRED_CAN    The unwrap was predicted from CAN (SPEED_FRESH)
12     PRED_PREV   The unwrap was predicted from the previous good result
                   (¬SPEED_FRESH ∧ P)
15:13  INLIERS     min(7, K_F >> 4)
=====  ==========  ===============================================================

9.5.7 Radar yaw rate
~~~~~~~~~~~~~~~~~~~~

The vehicle reference point is taken to move along the vehicle x axis (no
side slip), so the lateral velocity of the mount point in the vehicle frame
is ω·m_x (section 9.3). When F = 1 the fit velocity is turned into the
vehicle frame by γ with 4 guard bits, and its lateral component gives the
yaw rate:

   (x_Y, y_Y, z_Y) = ROT(16·v_x^F, 16·v_y^F, 256·γ, 20)
   u_x^F = sat_24(comp_22(x_Y)),  u_y^F = sat_24(comp_22(y_Y))   (Q8.16 m/s)
   |ω^F| = min(2^23 − 1, floor(256·|u_y^F| / |m_x|))         (Q8.16 rad/s)

ω^F is negative when u_y^F and m_x have opposite signs (m_x is the signed
Q8.8 field of ``MOUNT_POS``). The radar yaw rate exists when F = 1 and
|m_x| ≥ MOUNT_X_MIN, and it is computed whether or not it is used. The
CORDIC registers are 30 bits wide.

The forward speed of the fit at the vehicle reference point removes the
lever arm of section 9.3 with the yaw rate ω_R of the result (section 9.4),
which is ω, ω^F or 0:

   f^F = u_x^F + rnd_8(ω_R·m_y)     (Q8.16 m/s, exact)

It is compared with v_c by the gate DIS_S of section 9.5.6 and is computed
when F = 1.

The grid heading is bounded on the ego unit testbench in a turn of constant
radius, 14 m/s at 0.2 rad/s (70 m), with the mount of 3.6 m, 0.8 m and 45°,
60 stationary detections a frame with 30 % movers and 5 % outliers, and
frames 50 ms apart. After three frames with fresh CAN, CAN_YAW is stale for
20 frames while CAN_SPEED stays fresh. The heading φ of section 9.13,
advanced from the result's yaw rate over each stale frame, must stay within
0.5° of the true turn at every frame.

9.5.8 Schedule
~~~~~~~~~~~~~~

The result is delivered at most 40,000 cycles after the ego start with 1,024
detections, the radar yaw rate, f^F and the pose velocity included. The fit
list is built at one detection a cycle. Each hypothesis is solved by
iterative division and then tested against two fit entries a cycle, so the
consensus at M = 1,024 takes 64 × 512 = 32,768 cycles plus about 40 a
hypothesis. Each refit pass reads two entries a cycle, and its
normal equations are solved by iterative multiplication and division.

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
then −1. The cell's radial velocity is v_r = v_k. The candidates are exact
over the whole register range of ``VEL_SPAN``, so |v_k| reaches 1.5 times
the span (384 m/s at the largest span), and a candidate beyond ±128 m/s is
compared at its full value.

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

   MOVER  = |v_r − v_pred| > BAND
   X_OK   = |x| ≤ 2^22 + 128·XTOL
   A_OK   = δ ≤ ATOL'

with VTOL = ``DBS_TOL.VTOL``, ATOL = ``DBS_TOL.ATOL`` and XTOL = ``DBS_XTOL``.
The angle tolerance is widened for the smaller arrays, whose coarse angle is
less precise:

   ATOL' = 3·ATOL (N_tx = 1),  ATOL + (ATOL >> 1) (N_tx = 2),  ATOL (N_tx = 3)

At the reset ATOL of 0x0100 (1.4°) a 4-channel array otherwise fails the test
on many cells of a stationary point away from its Doppler peak, which then
keep their coarse angle and pull the point's image off its azimuth.

BAND is the half-width of the stationary band of the cell's beam. The
predicted velocity changes with the angle at the rate
v_t = v_x·sin θ − v_y·cos θ = v_s·sin(θ − ψ_v), so a stationary point within
Δ of the coarse angle, with Δ = ATOL' in radians, predicts a velocity within
Δ·(|v_t| + v_s·Δ/2) of v_pred. A cell is a mover only when no such point
explains its velocity to within VTOL. Without the band, a cell whose coarse
angle is a few degrees off near broadside, where v_p changes fastest, fails
the test, keeps its coarse angle and is drawn away from its point. With
S = SPEED the frame constants are

   R = rnd_13(51,472·min(ATOL', 16,384))      (Δ, unsigned Q1.16 rad)
   H = rnd_17(⌊S / 256⌋·R)                     (v_s·Δ/2, Q8.8 m/s)

where 51,472 = round(2π·2^13), so a tolerance above 90° counts as 90° here.
For each cell

   T = rnd_17(|vx10·32·σ' − vy10·COS_T[|σ'|]|)  (|v_t|, Q8.8 m/s)
   BAND = 256·VTOL + rnd_8((T + H)·R)           (Q8.16 m/s)

At a standstill BAND is 256·VTOL. A mover whose own radial velocity lies
inside the band cannot be told from a stationary point by its coarse angle
and is mapped as one. At 10 m/s and the reset tolerances the band is
±1.26 m/s (N_tx = 1) and ±0.75 m/s (N_tx = 3) at broadside, and close to
±VTOL along the velocity.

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
v_r            sat_16(rnd_8(v_r)), Q8.8 m/s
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

The grid starts after a hardware or soft reset, at every grid restart
after a drop (section 5.4), and on every frame whose ego result has
``POSE_SRC`` = NONE, because no velocity is then known to move the pose.
Its first frame has

   P_x = 1280·m_x,  P_y = 1280·m_y,  φ = 256·γ,  Δt = 0

After a reset or a drop, the first frame is the first one whose grid pass
begins, and frames dropped before their ego result are passed over. The pose
does not advance on the first frame, so its record has POSE_CAN and
POSE_KEPT at 0 (section 5.7).

Each later frame advances the pose once, before its decay pass, with
Δt = min(T − T_prev, 2^30 − 1) ns, where T is the frame's ``T_LAST`` and
T_prev that of the previous frame whose grid pass began (T_prev > T gives
Δt = 0):

   τ = rnd_30(Δt · 18014399)             (Q0.24 s)
   D = rnd_24(5·SPEED·τ)                  (Q.16 cells)
   Δφ = rnd_24(rnd_16(ω·τ) · 2670177)     (24-bit angle)

with SPEED, ψ_v and ω the pose speed, heading and yaw rate of the ego
result (section 9.4). The position moves along the velocity direction at
the old heading, then the heading turns:

   (X, Y, ·) = ROT(D, 0, φ + 256·ψ_v, 16)
   P_x ← P_x + comp_18(X),  P_y ← P_y + comp_18(Y),  φ ← φ + Δφ

The alignment is bounded at the top level with CAN fresh throughout and
three consecutive frames that are not good (the fit disagreeing with CAN
beyond the gate) in the middle of a sequence. The pose (P_x, P_y) must stay
within one cell (0.2 m) of the true sensor position on every frame, and
the grid cell of the strongest return of a fixed stationary object within
15 m of the sensor must stay within two cells (0.4 m) of the cell that the
scene's true pose gives it. The range is limited because cells of a frame
that is not good keep their coarse angle (section 9.10).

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
a restart after a drop or on ``POSE_SRC`` = NONE.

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

9.16 Azimuth accuracy
---------------------

The azimuth target is measured on the mapper's own testbench with cell maps
that the reference model computes from the scene generator's ADC samples.
The range FFT, the cube read order and pass 1 (section 8) are the model's,
and DC removal and interference mitigation are off. Each frame holds
isolated stationary points, one at the centre of every fourth range bin from
bin 6, each within 45° of broadside to the sensor velocity and within 70° of
boresight. The ego input of pass 2 is the true sensor velocity, rounded to
the formats of section 9.4, with GOOD and IN_RANGE set. The table gives the
conditions.

================  ==========================================================
Item              Value
================  ==========================================================
Frame size        N_s = 128, N_l = 256, N_tx = 1 and 3
Windows           Hann in range and Doppler, calibration at unity
FFT scaling       Range stages 0 and 1, Doppler stages 0 to 3
Sensor speed      10 m/s over ground
Mounts            Yaw 90°, 45°, −60° and 135° at (3.7 m, 0.9 m), yaw rate
                  0 or ±0.3 rad/s
Noise             Gaussian, 16 LSB RMS in each of I and Q at the ADC
SNR               20 dB
DBS_TOL           VTOL 0x80 and ATOL 0x0300, and again with the reset ATOL
                  of 0x0100, DBS_XTOL 0x148
Scene seeds       100 to 107, one a frame, and 300 to 307 as a second set
                  at ATOL 0x0300
Points            31 a frame, 248 over eight frames
================  ==========================================================

The SNR of a point is the ratio of its power to the mean noise power in one
virtual channel's range-Doppler cell, with the point at the centre of that
cell and the coherent and noise gains of both windows included:

   SNR = A² · (Σ w_r)² · (Σ w_d)² / (2σ² · Σ w_r² · Σ w_d²)

with A the point's amplitude at the ADC, σ the noise RMS of one part and w_r
and w_d the range and Doppler windows. Points fall between Doppler bins, so
the cell at the peak is up to 1.4 dB (Hann) below this figure. Non-coherent
integration over the channels keeps the same ratio of means.

The measured azimuth of a point is the centroid, weighted by linear power
2^(p/256), of the pixels of its range row within ±1.5° (6 pixels) of the
row's highest pixel. Pixel j is centred on (j − 299.5) · 0.25°. The
neighbouring Doppler cells of a point map to neighbouring azimuths, so the
centroid interpolates between Doppler bins. The error is the measured
azimuth less the true azimuth. The target is an RMS error of
0.25° over all points of each set of eight frames.
