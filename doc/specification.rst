Moorhen-CPR specification
=========================

Moorhen-CPR equalizes and carrier-recovers eight dual-polarization 16QAM
subcarriers at 1.8 GBd each. It runs on one 450 MHz clock and processes one
word per subcarrier per clock. A word holds 4 symbols per polarization. All
arithmetic below is exact two's complement integer arithmetic. ``>>>`` is an
arithmetic right shift (floor division by a power of two), ``round(v, s)`` is
``(v + 2^(s-1)) >>> s``, ``sat_N`` clamps to the N-bit signed range and
``mod`` returns a non-negative remainder. The fixed-point reference model
implements these formulas and the delays in `Schedule`_ and `Feedback paths`_.

Block structure
---------------

.. code-block:: text

    samples  +-------+  y   +-------+  z   +--------+ index,  +----------+ v, data +---------+ phase  +----------+
    -------->| mh_eq |----->| mh_fo |----->| mh_bps |-------->| mh_align |-------->| mh_wavg |------->| mh_slice |--> symbols
             +-------+      +-------+      +--------+ quality +----------+<--------+---------+        +----------+
                 ^ coef        | nco phase     | index            |  z delayed by the phase path and skew    ^
             +-------------+   |               |                  +------------------------------------------+
             | mh_eq_adapt |<--+---------------+
             +-------------+
     APB4 <-> mh_csr: active configuration to every unit, status and counters from every unit

The subcarrier count is the top-level parameter ``NUM_SC`` (8 in the
product). Every per-subcarrier datapath is an instance of a per-subcarrier
module. mh_fo and mh_wavg hold the state shared by all subcarriers.

Number formats
--------------

======================  ======  ==========================================================
Quantity                Width   Format
======================  ======  ==========================================================
Input sample            10+10   signed I and Q
Coefficient             12+12   signed, 1.0 = 1024
Equalized symbol y, z   12+12   signed, 16QAM levels at -192, -64, 64, 192
Rotated symbol          13+13   signed, same scale as z
Phase                   12      unsigned fraction of a turn, 4096 per turn
Phasor                  12+12   signed, amplitude 1023
NCO phase accumulator   24      unsigned fraction of a turn
Frequency word f        24      signed, 2^-24 turn per symbol
Loop frequency F        32      signed, 2^-32 turn per symbol
Loop drift R            32      signed, 2^-40 turn per symbol
Detector residual e     17      signed, 2^-18 turn per symbol
BPS index               4       test phase (index - 8) x 64
BPS quality             17      unsigned window sum of distances
Weight                  17      unsigned fraction, 1.0 = 65536
Soft output             8       signed, symmetric range -127 to 127
Hard decision           4       Gray code, bits 3:2 for I and 1:0 for Q
======================  ======  ==========================================================

Streams
-------

The input word of subcarrier k in a clock holds 8 samples per polarization.
Samples 2l and 2l+1 belong to symbol lane l (0 to 3), and sample 2l is the
symbol's center sample. Symbol 4n + l of a subcarrier is lane l of its word n.
A word with ``valid`` low is replaced by zero samples and a zero pilot strobe
at the input register. Every unit processes one word per clock whether it is
valid or not, so every delay is fixed.

Words are numbered from the end of datapath reset. Word n is at the input
ports in the n-th clock after ``rst_n`` is released (the first such clock is
word 0). Its tag is n mod 16, which travels with every symbol of the word
through the data and the phase paths so that bound checkers can match a phase
with its data.

Registers that hold samples, symbols or per-word state are cleared by the
datapath reset, so samples before word 0 are zero. RAM contents are not
cleared, and every RAM read is qualified by a valid bit that is. Output data on
an invalid lane carries no symbol and its value is not specified.

Lane validity is carried per symbol. Before mh_align all lanes of a word share
the word's valid. After the skew delay a word can hold symbols of two input
words, and each output lane is valid exactly when its symbol was valid at the
input and the subcarrier is enabled.

Schedule
--------

The schedule gives the clock, counted from the clock in which a word is at the
input ports, in which the unit's result for that word is at the unit's output.

===========================  ===============  ===========================================
Point                        Clock            Notes
===========================  ===============  ===========================================
mh_eq output y               6                input register, look-ahead, 4 stages
mh_fo output z               8                products, sum and rounding
mh_bps index and quality     19               4 of the 11 clocks wait for the window
mh_align phase v             22               unwrap, skew, offset
mh_wavg common phase         25               average and quadrant unwrap
mh_align data                25 + delay       17 clocks plus the skew delay
mh_slice decisions           31 + delay       6 clocks, pilot check in the fourth
Output ports                 40 + delay       output balance of 9 clocks
===========================  ===============  ===========================================

The skew delay of d symbols moves symbol 4n + l to output position
4n + l + d, which is lane (l + d) mod 4 of the output word
n + floor((l + d) / 4). The latency is therefore exactly 40 clocks at zero
skew plus one clock per 4 symbols of skew.

Phasor table
------------

A phase p maps to the phasor P(p) through a quarter-wave table
``C[r] = floor(1023 cos(2 pi (r + 0.5) / 4096) + 0.5)`` for r = 0 to 1023.
The half-step offset makes the sine the mirrored cosine, ``S[r] = C[1023 - r]``,
at the cost of a constant 0.044 degree rotation. With q = p[11:10] and
r = p[9:0], P(p) is (C, S), (-S, C), (-C, -S) or (S, -C) for q = 0, 1, 2 or 3.
The table is generated into a constant package. A lookup is registered, so a
phasor is ready one clock after its phase.

A symbol z is derotated by phase p as ``z conj(P(p))``, that is
``re = round(z.re C' + z.im S', 10)`` and ``im = round(z.im C' - z.re S', 10)``
with (C', S') = P(p).

mh_eq
-----

Each subcarrier has a 2x2 butterfly of 7-tap T/2-spaced FIRs. With x_X and
x_Y the sample streams of the two polarizations and j the sample index, the
outputs for symbol 4n + l, centered on sample j = 8n + 2l, are

.. code-block:: text

    acc_P = sum over n' = 0..6 of  h_PX[n'] x_X[j + 3 - n'] + h_PY[n'] x_Y[j + 3 - n']
    y_P   = sat_12(round(acc_P, 10))      for P = X (rows XX, XY) and Y (rows YX, YY)

so tap 3 is the center tap. The taps of lane 3 reach samples 8 and 9 of the
next word, which costs one clock of look-ahead. Samples before word 0 are zero.
The four real products of every complex multiply (10 by 12 bits, 22-bit
results) are registered before any addition. Each output sums 28 products per
component in a 27-bit accumulator, which cannot overflow.

The coefficients come from mh_eq_adapt. A coefficient set that changes at a
clock edge is used for the first time by the word whose products are computed
in the next clock. A load that applies to word M therefore changes the
coefficients at the end of the clock in which word M is in the input register.

mh_eq_adapt
-----------

mh_eq_adapt holds 28 complex coefficients per subcarrier with 8 extra fraction
bits (20 bits per component) and drives the rounded 12-bit values to mh_eq,
``round(h, 8)`` saturated to 12 bits. The reset value is the identity: center
taps of rows XX and YY at 1.0 and every other tap at zero.

Loads. When the commit marker of word M reaches the equalizer's input
register, every subcarrier whose load bit is set in that commit takes its 28
coefficients from the configuration (shifted left by 8). The end of a datapath
reset is a commit with every load bit set, so a datapath reset restarts the
equalizer with the programmed taps. A load wins over an adaptation update and
over a re-seed in the same clock.

Modes. Each subcarrier has a mode: frozen, CMA, DD-LMS or automatic. Frozen
holds the coefficients. The adaptive modes use lane 0 of both polarizations.

* CMA error for output P: ``e_P = y_P (R2 - |y_P|^2)``, with R2 the
  configured radius (``CMA_RADIUS`` times 64).
* DD-LMS error: the FO-corrected lane-0 symbol z is derotated by the
  subcarrier's own BPS phase theta, the error is the rotated symbol minus its
  16QAM decision, and it is rotated back by theta + p, where p is the NCO
  phase that mh_fo applied to that symbol. mh_bps already forms the rotation
  and decision of every test phase, so it delays the lane-0 errors of all 16
  rotations to its block output, and mh_eq_adapt selects the one of the
  chosen index in the clock after.
* Gradient and update for tap n of row PQ:
  ``h_PQ[n] <- h_PQ[n] + (e_P conj(x_Q[j + 3 - n]) >>> mu) - (h_PQ[n] >>> leak)``,
  with mu the CMA or DD step shift and leak the leakage shift (0 turns leakage
  off). The input samples of lane 0 are held in a delay line behind the RAM
  wrapper until the error is ready.
* Automatic mode starts in CMA and moves to DD-LMS once the frequency loop is
  locked and the subcarrier's CMA dispersion, the interval mean of
  ``| |y|^2 - R2 |``, has stayed below ``CMA_THRESHOLD`` for ``CMA_INTERVALS``
  pilot intervals. It returns to CMA when the subcarrier fails.

The adaptation loop delay, from the clock in which the lane-0 center sample is
at the input to the clock edge that loads the coefficients used by mh_eq, is
24 clocks: theta is ready at clock 19, the error is selected at 20, rotated
back at 21 and 22, multiplied by the conjugated samples at 23 and accumulated
into the coefficient registers at the edge ending clock 23, which mh_eq uses
from clock 24.

Row alignment. CMA leaves the two output rows at unrelated phases. At the
switch to DD-LMS and after every re-seed the second row (YX, YY) is rotated by
minus the angle of ``sum y_Y^4 conj(y_X^4)`` over one pilot interval, divided
by 4, so both rows share one phase modulo a quarter turn.

Degenerate solution. Once per pilot interval, time-multiplexed over the
subcarriers, mh_eq_adapt forms the summed matrix ``M_PQ = sum_n h_PQ[n]`` and
compares ``|det M|`` with ``DEGEN_THRESHOLD / 4096`` times
``(|M_XX|^2 + |M_XY|^2)^(1/2) (|M_YX|^2 + |M_YY|^2)^(1/2)``, evaluated on
squares. Below the threshold it re-seeds the second row from the first,
``h_YX[n] = -conj(h_XY[6 - n])`` and ``h_YY[n] = conj(h_XX[6 - n])``, counts a
re-seed and realigns the rows. After CMA, a load or a re-seed the subcarrier is
treated as restored by mh_wavg (weight zero, offset re-initialized, not
eligible as reference until that is done).

The adapted coefficients, rounded to 12 bits as mh_eq uses them, are readable
as status.

mh_fo
-----

Derotation. Word n of every subcarrier is multiplied by the four lane phasors
of the one NCO. Lane l of word n uses ``phi[n][l] = ((A[n] + l f[n] + 2^11) mod 2^24) >> 12``
and ``z = y conj(P(phi))`` as in `Phasor table`_, saturated to 12 bits. The
accumulator advances by ``A[n+1] = (A[n] + 4 f[n]) mod 2^24``. The phase
``phi[n][l]`` is carried to mh_eq_adapt with the word.

Detector. For each enabled subcarrier, polarization and lane, with the symbol
quantized to ``q = sat8(round(z, 1))`` (clamped to -127..127) and q' the
previous symbol of the same subcarrier and polarization (lane l - 1, or lane 3
of the previous word for lane 0):

.. code-block:: text

    d  = q conj(q')                       16 bits
    d1 = round(d, 6)                      10 bits, |d1| <= 504
    s  = d1^2,  s1 = round(s, 9)          s = (re^2 - im^2, 2 re im), |s1| <= 497
    t  = s1^2,  t1 = round(t, 5)          14 bits, |t1| <= 7720
    S[n] = sum of t1 over every included term     20 bits

Every shift of the detector rounds, because a floor at these levels biases the
fourth power enough to leave a residual offset of several MHz.

A term is included when the subcarrier is enabled, its word is valid, the
previous symbol's word is valid, and the subcarrier is not failed while the
loop is locked. Because the sum is formed before the loop filter has seen the
words just ahead of it, the lock flag used here is the one after word n - 6,
and the failed flags are those that mh_wavg presents in clock n + 12. c[n] is
true when at least one term is included.

Angle. theta = angle(S[n]) in units of 2^-16 turn, by CORDIC vectoring with
X = S.re and Y = S.im. If X < 0 the vector is first turned by a quarter turn
towards the positive real axis: (X, Y) becomes (Y, -X) with theta0 = 16384 when
Y >= 0, and (-Y, X) with theta0 = -16384 otherwise; else theta0 = 0. Then for
i = 0 to 7: when Y >= 0, ``(X, Y) <- (X + (Y >>> i), Y - (X >>> i))`` and
theta0 grows by ATAN[i], otherwise ``(X, Y) <- (X - (Y >>> i), Y + (X >>> i))``
and theta0 shrinks by ATAN[i], with
``ATAN[i] = floor(65536 atan(2^-i) / (2 pi) + 0.5)`` =
8192, 4836, 2555, 1297, 651, 326, 163, 81. The residual per symbol is
e[n] = theta, read in units of 2^-18 turn (the angle divided by 4).

Loop filter. For every word n with c[n] true, using the gains selected by the
lock state before the word (acquisition kp, ki while unlocked, tracking while
locked):

.. code-block:: text

    R <- sat_32(R + ((e[n] << 10) >>> ki))
    F <- sat_32(F + ((e[n] << 14) >>> kp) + (R >>> 8))       with the new R

The proportional gain is 2^-kp and the integral gain 2^-(ki + 12) per word.
Words with c[n] false leave F and R unchanged. The frequency word seen by the
NCO is ``f[m] = F >>> 8`` with F after the updates of words up to m - 14, so
the frequency loop delay is exactly 14 clocks: derotation 2, detector 3, sum 2,
angle 4, loop filter 1, NCO 1 and phasor table 1. A, F and R reset to zero.

Lock. A smoothed residual ``M <- M + (((e[n] << 6) - M) >>> 6)`` is updated on
words with c[n] true. A word is in band when c[n] is true and
``|M| <= LOCK_BAND << 6``. Two counters count consecutive words in band and
out of band, and the lock flag sets when the in-band count reaches
``LOCK_COUNT`` and clears when the out-of-band count does. A word without any
included term counts as out of band, so a loop that has lost all its inputs
drops lock and readmits every enabled subcarrier with the acquisition gains.
The lock counters saturate at ``LOCK_COUNT``, and a count of zero acts as one.
The lock flag is reported as frequency lock and selects the gains from the next
word on.

Status timing. The loop filter of word j updates F, R and the lock flag at the
end of clock j + 17 (word j entered the block in clock j). The lock flag and
``F >>> 8`` are reported in STATUS.FO_LOCK and FO_FREQ through one status
register, so a read that completes in clock t returns the values after word
t - 19.

mh_bps
------

For block n (word n of one subcarrier), each of the 16 test phases
``phi_b = ((b - 8) x 64) mod 4096`` rotates every symbol of both polarizations,
``r_b = z conj(P(phi_b))`` without saturation (13 bits). For each component v
of r_b the 16QAM level is -192 for v < -128, -64 for v < 0, 64 for v < 128 and
192 otherwise. The error magnitude is clamped, ``a = min(|v - level|, 127)``,
and the symbol distance sums both polarizations:

.. code-block:: text

    D_b(symbol) = (a_Xre^2 + a_Xim^2 + a_Yre^2 + a_Yim^2) >>> 4       12 bits, 0 for invalid words

Half block h of block n is lanes 2h and 2h + 1. The window of block n is the
32 symbols from the last two of block n - 4 to the first two of block n + 4,
that is half blocks 2n - 7 to 2n + 8 counted in units of two symbols. Its sum
W_b(n) (17 bits) is formed from half-block sums. The block's index is the b
with the smallest W_b(n), the lowest b on a tie, and its quality is that
minimum. Blocks before word 0 count as zero. The block output carries the
block's own valid and tag, and is ready 11 clocks after the word entered
mh_bps.

mh_align
--------

Unwrap. Each subcarrier keeps u, reset to zero. For a valid block with test
phase t = (index - 8) x 64, ``u <- (u + (((t - u + 512) mod 1024) - 512)) mod 4096``,
the quarter-turn rule. An invalid block leaves u unchanged. Each block carries
the u after its own update.

Skew. The data word from mh_fo and the block's u are delayed together by the
subcarrier's skew d (0 to 63 symbols), so output position p takes symbol
p - d. The four output lanes can carry phases of two blocks, and everything
after this step is per lane. The data path adds 17 clocks so that the data of
a block meets the phase of the same block at mh_slice. A symbol-granular
skew needs two consecutive source words in one clock, so the data delay is
two RAM banks of 16 words behind the RAM wrapper, one for even and one for
odd words, each with one read and one write port. A word is read at most 31
clocks after it is written.

Skew change. A commit whose marker is on word M and that changes a
subcarrier's skew from d_old to d_new restarts that subcarrier's delay line.
Output position p carries symbol p - d_old while p < 4M + d_old and symbol
p - d_new from then on. A lane is valid only when its symbol was valid at the
input and, after the switch, belongs to word M or later. A larger skew leaves
a gap of d_new - d_old invalid lanes. A smaller skew drops the first
d_old - d_new symbols of word M onward. No symbol is delivered twice and no
output lane holds two symbols. The restart flag is raised on output word
M + floor(d_old / 4), the word that holds position 4M + d_old, and only when
the skew of a running subcarrier changes. The commit at the end of a datapath
reset raises no restart. The subcarrier's pilot sync restarts and it
re-enters the average as a restored subcarrier.

Offset. The phase sent to mh_wavg is ``v = (u - c) mod 4096`` per lane, where
c is the subcarrier's offset. The offset trackers run in mh_wavg, which returns
c for each subcarrier. Until the averaging is built, c is zero.

mh_wavg
-------

Averaging. For output lane L of a word, with Psi the common phase of lane 3
of the word that left mh_wavg 3 clocks earlier (or, while no common phase is
valid, the reference's own v), each subcarrier's deviation is
``delta_k = ((v_k - Psi + 512) mod 1024) - 512``, which resolves v_k to the
quarter turn nearest Psi. delta_k is forced to zero when the lane is invalid,
when ``|delta_k|`` exceeds ``OUTLIER_PHASE x 4`` or when the lane's block
quality exceeds ``OUTLIER_QUALITY``. The averaged phase is
``Phi~ = (Psi + round(sum_k w_k delta_k, 16)) mod 4096``. The common phase is
then unwrapped against lane 3 of the previous word, ``Phi_L = (Phi3' +
(((Phi~_L - Phi3' + 512) mod 1024) - 512)) mod 4096``, a one-clock recurrence
that keeps a single quadrant state for all lanes and words. The phase sent to
mh_slice for subcarrier k is ``(Phi_L + c_k) mod 4096``. Phase arithmetic is
modulo one turn, so the common phase wraps through plus or minus pi without a
special case.

Intervals. A free-running counter divides the stream into pilot intervals of
16 clocks. When a healthy reference's pilot arrives at mh_wavg at another
count than 0, the current interval is stretched until the pilot, never
shortened. Every per-interval action happens at the interval boundary.

Variance and weights. Per subcarrier, the qualities of valid blocks are summed
over an interval and divided by the number of valid blocks (by a reciprocal
table of 16 entries), floored at 16, giving the variance estimate V_k. A
subcarrier with fewer valid blocks than ``MIN_VALID`` gets weight zero in the
next vector at once. Otherwise its raw weight is 1/V_k, computed by a
normalizer, a 32-entry constant reciprocal table and one Newton step, one
subcarrier per clock. The raw weights of active subcarriers are normalized by
the reciprocal of their sum to 16-bit fractions, and the residue that makes
them sum to exactly 65536 goes to the reference. A weight change of delta is
ramped in 16 equal steps held with 4 extra fraction bits, so the weights sum
to exactly 65536 at every clock. Disabled, failed, acquiring and restoring
subcarriers have weight zero. The SNR estimate reported to software is
``floor(2^24 / V_k)`` saturated to 16 bits.

Failure and restore. A subcarrier fails after ``FAIL_COUNT`` consecutive
intervals with V_k above ``VAR_THRESHOLD`` or with fewer than ``MIN_VALID``
valid blocks, and is restored after ``RESTORE_COUNT`` consecutive good
intervals. Variance-based decisions are suspended while the frequency loop is
unlocked. A restored subcarrier keeps weight zero for one interval while its
offset is re-initialized, then ramps in.

Offsets. Once per interval each non-reference, non-restoring subcarrier moves
c_k by ``mean_dev >>> TRACK_SHIFT``, where mean_dev is the mean over the
interval of v_k - Phi accumulated on the unwrapped u_k with the quarter turn
chosen at the interval's first block and reduced modulo a quarter turn only at
the end. A restoring subcarrier sets c_k to its full mean deviation. The
reference's c_k is frozen, which anchors the common phase.

Reference. The reference is the preferred subcarrier while it is healthy and
not restoring, and otherwise the lowest-numbered such subcarrier. Handover
happens at an interval boundary and only freezes the new reference's current
c_k, so the common phase does not step. With no healthy subcarrier the common
phase holds and the common-phase valid status clears.

mh_slice
--------

Derotation. For each lane, the phase from mh_wavg, ``(Phi_L + c_k) mod 4096``
of the lane's own block, is looked up in the phasor table and the symbol of
both polarizations is derotated as in `Phasor table`_, giving w (13 bits).

Quadrant correction. Each subcarrier and polarization holds a correction k_c
(0 to 3). The corrected symbol is ``w (-j)^k``, with k the correction in force
for the lane, so (re, im) becomes (im, -re), (-re, -im) or (-im, re) for k = 1,
2 or 3. k_c changes only at a checked pilot. The new value is in force from
the pilot's own lane on, for the later lanes of that word and for every later
word, and the lanes before the pilot keep the old value. Invalid lanes are
corrected like valid ones.

Decisions and soft output. Each component v of the corrected symbol gets its
level index (0 for v < -128, 1 for v < 0, 2 for v < 128, 3 otherwise) and its
Gray code (00, 01, 11, 10 for index 0 to 3). The hard decision is the I code
in bits 3:2 and the Q code in bits 1:0. The soft output is
``clamp(round(v x SOFT_SCALE, 7), -127, 127)``. The pilot flag is the input
pilot strobe of the symbol. The results leave mh_slice 6 clocks after the
word arrives, and a balance delay of 9 clocks brings them to the output ports
at clock 40 plus the skew delay. A commit with marker on word M applies a new
soft scale or enable to output words M onward, counted in output clocks.

Pilot check. A lane is checked as a pilot when it leaves the block with both
its output valid and its pilot flag set. If several such lanes are in one
word, only the lowest-numbered one is checked. Both polarizations are checked
on that lane. A strobe on an invalid lane is ignored, and invalid lanes leave
every pilot state unchanged, so a gap in valid data is a pause in the pilot
sequence. Pilots lost in a gap make the following checks fail, which counts
slips until LOSS_COUNT failures end the sync. A disabled subcarrier has no
valid lanes and keeps its state. The
check of a word uses the state left by the previous word, so pilots in
consecutive words are each checked in order.

Quadrants. A pilot is reduced to the quadrant g of the signs of its derotated
symbol w, before any correction. The bit pair of a quadrant is its pair of
sign bits, with 1 for a negative component, which is the pilot bit mapping of
`Pilot sequence`_.

========  ==========  ==========  ============
Quadrant  w.re        w.im        Bits (I, Q)
========  ==========  ==========  ============
0         >= 0        >= 0        00
1         < 0         >= 0        10
2         < 0         < 0         11
3         >= 0        < 0         01
========  ==========  ==========  ============

A rotation by ``(-j)^h`` takes quadrant g to ``(g - h) mod 4``. The decode of a
pilot under hypothesis h (0 to 3) is the bit pair of quadrant
``(g - h) mod 4``. Note that this is quadrant arithmetic on the signs of w,
which differs from the signs of the corrected symbol when a component of w is
zero.

Prediction. A 15-bit sequence state s predicts the next pilot's bits
``p = (s[14] xor s[13], s[13] xor s[12])``, whose quadrant is q_p. Advancing s
by a pilot with bits (b_I, b_Q) gives ``{s[12:0], b_I, b_Q}``, which is two
steps of the LFSR when the bits are the prediction. A state that has taken in
8 pilots therefore holds the last 15 of their 16 bits and predicts the ninth
pilot.

Acquisition. A polarization that is not in sync keeps a fill count F (0 to 8)
and, for each hypothesis h, a history H_h (15 bits) and a hit count N_h
(0 to 15). At each checked pilot, for every h in parallel:

1. d_h is the decode of the pilot under h.
2. If F is 8, d_h is compared with the prediction from H_h. A match
   increments N_h, saturating at 15, and a mismatch clears N_h. If F is below
   8, F increments and N_h stays zero.
3. H_h is advanced by d_h.

Sync is declared at a pilot where F was 8 and at least one hypothesis matched
with ``N_h + 1 >= max(SYNC_COUNT, 1)``, N_h taken before the pilot. The
lowest-numbered such h becomes k_c, s is set to the new H_h, and the
polarization is in sync from this pilot on. A failed prediction restarts only
that hypothesis's count. Its history keeps shifting, so it is reloaded from
the 8 most recent pilots. The earliest sync is therefore at pilot
``8 + max(SYNC_COUNT, 1)`` after a restart. Acquisition changes k_c only at
the sync pilot and counts no slip. The histories and hit counts play no part
in sync, and F restarts from zero when sync ends, so their values in sync do
not matter.

Tracking. In sync, each checked pilot is compared with the prediction from s
after the held correction. The residual is ``r = (g - k_c - q_p) mod 4``, and
then:

1. s is advanced by the predicted bits, whatever was received.
2. k_c becomes ``(k_c + r) mod 4``, which equals ``(g - q_p) mod 4``.
3. A residual other than zero increments the failure count E (0 to 15,
   saturating), and a residual of zero clears E.
4. When E reaches ``max(LOSS_COUNT, 1)`` the polarization leaves sync at this
   pilot: F, every N_h and E are cleared, k_c keeps the value from step 2, and
   acquisition starts with the next pilot.

Because every residual is absorbed into k_c, r also equals the quadrant step
from the previous pilot to this one minus the predicted step, which a constant
quarter-turn rotation of the symbols cannot change. This is the
quadrant-invariant check of loss of sync. A single slip fails it once, so it
is corrected without loss of sync when LOSS_COUNT is at least 2, and two slips
at consecutive pilots are both undone.

Slip count. The subcarrier's slip pulse is high for one clock for each
checked pilot at which at least one polarization is in sync and has a
residual other than zero. A slip that hits both polarizations therefore counts
once. SC_SLIPS counts the pulses and saturates at 65535.

Restart. The restart flag that mh_align raises on the word of a skew change
reaches mh_slice with that word's phase. It takes both polarizations of the
subcarrier out of sync and clears F, every N_h and E before the pilot of that
word is checked, so that pilot is the first one collected. k_c is kept, and
a restart counts no slip.

Configuration. SYNC_COUNT and LOSS_COUNT apply to the pilots checked in output
word M onward when a commit has its marker on word M, as for the soft scale.

Status and timing. SYNC_X and SYNC_Y show the sync state of the two
polarizations. With T the clock in which the word that holds a pilot is at
the output ports, the pilot is checked in clock T - 12, and the state after
it, the sync flags and the slip pulse are new in clock T - 11. The datapath
reset takes every polarization out of sync and clears k_c, s, every H_h, F,
every N_h, E and the slip pulse.

Pilot sequence
--------------

Every subcarrier and polarization carries a QPSK pilot every 64 symbols at
the 16QAM corner amplitude (plus or minus 192 on each component in the z
scale). Its two bits come from a 15-bit LFSR with polynomial x^15 + x^14 + 1.
Each step computes ``b = s[14] xor s[13]``, shifts s left by one and inserts b
at bit 0, and b is the step's output. A pilot takes two steps: the first
output is the I bit and the second the Q bit, and a bit of 0 maps to +192 and
1 to -192. The all-zero state is never used. The starting state of each
subcarrier and polarization is free and is not signalled.

Feedback paths
--------------

================================  ==================================================================
Path                              Exact delay
================================  ==================================================================
Frequency loop                    14 clocks from the multiply of a word to the first phasor that
                                  includes its correction
Adaptation loop                   24 clocks from the input of the lane-0 center sample to the edge
                                  that loads the coefficients
Common-phase feedback             Psi is lane 3 of the common phase output 3 clocks before, and the
                                  quadrant unwrap uses the previous word (1 clock)
Offset trackers                   c_k changes at an interval boundary and applies to the next word
                                  entering the averaging
Weight update and ramp            new vector computed within the interval after the boundary, ramp
                                  over the next 16 clocks
Reference handover                at an interval boundary, effective for the next word
Quadrant correction               a pilot's check uses the state after the previous word, and the
                                  new k_c is in force from the pilot's own lane
Commit                            the marker enters with the input word of the boundary clock, and
                                  every unit switches on the word that carries it
================================  ==================================================================

Channel model
-------------

The testbench's channel model generates per subcarrier a 16QAM symbol stream
with the pilots above, shapes it with a raised-cosine pulse (roll-off 0.1,
31 symbols) at 2 samples per symbol, so the center samples are free of
intersymbol interference, and applies in this order: transmit-laser Wiener
phase noise, the per-subcarrier skew in whole symbols, local-oscillator Wiener
phase noise, frequency offset with linear drift, a unitary polarization
rotation (fixed or slowly varying), per-subcarrier power tilt spread evenly in
dB between the two edge subcarriers and centered on the nominal level, and
complex AWGN. It then scales to a nominal 16QAM level of 64 at the input
(corners at 192) and quantizes to 10 bits with rounding and saturation.
Fixed taps are the inverse of the polarization rotation and the tilt gain on
the center tap.

=====================================  =============================================
Parameter                              Default
=====================================  =============================================
Linewidth per laser                    150 kHz (1.8 GBd, so 2 pi 8.3e-5 per symbol)
Frequency offset                       0, swept to plus and minus 100 MHz
Drift                                  0 Hz per symbol, programmable
Power tilt                             0 dB, 6 dB in the tilt corner case
SNR                                    the value that gives BER 1e-2 in the double-precision model
=====================================  =============================================
