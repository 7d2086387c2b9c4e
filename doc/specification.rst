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
A word with ``valid`` low is replaced by zero samples at the input register,
and its pilot strobe is kept. Every unit processes one word per clock whether
it is valid or not, so every delay is fixed.

Words are numbered from the end of datapath reset. Word n is at the input
ports in the n-th clock after ``rst_n`` is released (the first such clock is
word 0). Its tag is n mod 16, which travels with every symbol of the word
through the data and the phase paths so that bound checkers can match a phase
with its data.

The datapath reset clears the valid, pilot, tag and marker pipes, the
counters, state machines and loop integrators, every running sum together with
the terms it will later subtract, and the input sample registers of mh_eq, so
samples before word 0 are zero. A register that only carries data beside a
valid bit is not necessarily cleared, and data on an invalid lane, including
the lanes of the first clocks after a reset, can hold any value. RAM contents
are not cleared either, and every RAM read is qualified by a valid bit. Output
data on an invalid lane carries no symbol and its value is not specified.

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
mh_wavg phase                29               average, quadrant unwrap and offset
mh_align data                29 + delay       21 clocks plus the skew delay
mh_slice decisions           35 + delay       6 clocks, pilot check in the fourth
Output ports                 40 + delay       output balance of 5 clocks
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
Each complex product of a sample a + jb and a coefficient c + jd is formed
from three real products, k1 = c(a + b), k2 = a(d - c) and k3 = b(c + d), as
(k1 - k3) + j(k1 + k2). The sample sum a + b is registered beside each sample
at the input, and mh_eq_adapt registers c + d and d - c beside each
coefficient. The three products (23-bit results) are registered before any
addition. Each output sums 28 complex products per component in a 27-bit
accumulator, which cannot overflow.

The coefficients come from mh_eq_adapt. A coefficient set that changes at a
clock edge is used for the first time by the word whose products are computed
in the next clock. A load that applies to word M therefore changes the
coefficients at the end of the clock in which word M is in the input register.

mh_eq_adapt
-----------

mh_eq_adapt holds the coefficient state h of every subcarrier, 28 complex
taps with 8 extra fraction bits (20 bits per component, 1.0 = 2^18). The
coefficients driven to mh_eq are the upper 12 bits, ``c = h >>> 8``, and the
sums ``c.re + c.im`` and ``c.im - c.re`` for the equalizer's three-multiply
product are registered with them from the same next state. ``sat_20`` below
clamps to the 20-bit signed range. The reset state is the identity (center
taps of rows XX and YY at 2^18, every other tap zero).

Clocks in this section are absolute. Clock t is the t-th clock after
``rst_n`` is released, so word n is at the input ports in clock n. An update
"at clock t" takes effect at the edge that ends clock t, and mh_eq multiplies
with the new coefficients from clock t + 1.

Modes
~~~~~

Each subcarrier has a configured mode (ADAPT_MODE): frozen, CMA, DD-LMS or
automatic. The mode in use is the configured mode, except in automatic mode,
where it is CMA or DD-LMS as the state machine below decides.

==============  ===========  =============  ==========================================
Mode in use     SC_STATE     ``acquiring``  Adaptation
==============  ===========  =============  ==========================================
Frozen          MODE 0       0              none, the coefficients hold
CMA             MODE 1,      1              CMA error, step MU_CMA
                ACQUIRING
DD-LMS          MODE 2,      0              decision-directed error, step MU_DD,
                TRACKING                    only while the frequency loop is locked
==============  ===========  =============  ==========================================

The parameters come from the active configuration, which a commit on word M
changes from clock M + 1. Each is read in one fixed clock for word n.

==================================  ===============================================
Parameter                           Clock in which it is read
==================================  ===============================================
ADAPT_MODE (mode in use), MU_CMA,   n + 21
MU_DD, LEAK_SHIFT
CMA_RADIUS for the CMA error        n + 19
CMA_RADIUS for the dispersion       n + 10
CMA_THRESHOLD, CMA_INTERVALS        the boundary clock
DEGEN_THRESHOLD                     the clock in which the subcarrier is checked
==================================  ===============================================

A commit on word M that changes ADAPT_MODE changes the mode in use in clock
M + 1. ``acquiring``, ``tracking`` and the mode on the status bus are decoded
from the active configuration and the registered CMA or DD-LMS phase without
a further register, so they also change in clock M + 1, and a status read
shows the new mode from clock M + 2. ``acquiring`` to mh_wavg is decoded in
the same way and is also raised after a re-seed (see `Adaptation state`_). A
testbench must sample these signals after the inputs of the clock are
applied.

Update
~~~~~~

Word n of subcarrier k updates the coefficients at clock n + 23 when its
input word was valid and the mode in use in clock n + 21 is CMA, or is
DD-LMS while the lock flag of mh_fo in clock n + 21 is set. As for the good
intervals below, the lock flag in clock t is the one after the loop filter
update of word t - 18, here word n + 3. Clock n + 21 also selects the error
and the step shift mu (MU_CMA or MU_DD) and reads LEAK_SHIFT. Every tap of
every row is then updated:

.. code-block:: text

    x  = x_Q[8n + 3 - i]                  input sample of tap i of row PQ (zero before word 0)
    g.re = round(e_P.re x.re + e_P.im x.im, mu)       24 bits, round(v, 0) = v
    g.im = round(e_P.im x.re - e_P.re x.im, mu)
    h.re <- sat_20(h.re + g.re - L.re)
    h.im <- sat_20(h.im + g.im - L.im)

with the leak L, per component and with s = LEAK_SHIFT + 4,

.. code-block:: text

    L = h >>> s                           h >= 0
    L = -((-h) >>> s)                     h < 0
    L = 0                                 LEAK_SHIFT = 0

The two products of a component are summed before the one rounding shift, so
the gradient carries no bias from the shift. The leak shifts the magnitude
and keeps the sign, so taps of either sign leak alike. A tap moves towards
zero and never across it, and a tap whose magnitude is below 2^s does not
leak, whatever its sign. Rounding the magnitude up instead would pull every
small tap by one LSB per update, which biases the converged taps more than
the gradient noise does. The leak shift is offset by 4 so that the field
covers both a leak that outweighs the DD-LMS step (h >>> 14 at MU_DD 9 brings
the gain of converged taps down to about 0.7) and one that barely acts.

DD-LMS does not adapt while the frequency loop is unlocked, because the phase
search cannot follow a residual of tens of MHz and the decisions it derotates
are then random. The taps keep their values until lock, so DD-LMS from a load
starts from the loaded taps once the loop has locked. Only the update is held,
and the mode in use, ``acquiring`` and the status do not change with the lock
flag.

x_Q is the input sample stream of polarization Q as in `mh_eq`_, with invalid
words replaced by zero, so the gradient uses samples 5 to 7 of word n - 1 and
samples 0 to 3 of word n. These 14 samples per polarization are held in a
32-word delay behind the RAM wrapper until the error is ready.

Rows YX and YY skip the update while they are held for row alignment, and a
re-seed or a load replaces the update as described below.

Errors
~~~~~~

Both errors are formed on lane 0 of word n, for both output polarizations P,
and are 13-bit signed values. y_P is the lane-0 output of mh_eq and z_P the
lane-0 output of mh_fo for that word.

The CMA error, with ``R2 = 64 CMA_RADIUS``, is

.. code-block:: text

    d_P = (R2 - y_P.re^2 - y_P.im^2) >>> 8                         17 bits
    e_P = sat_13(round(y_P d_P, 6))                                per component

The decision-directed error takes b, the index that mh_bps gives for block n
of the subcarrier, and p, the phase ``phi[n][0]`` that mh_fo applied to the
lane-0 symbol. With ``theta = ((b - 8) x 64) mod 4096``, ``(C, S) = P(theta)``
and ``(C', S') = P((theta + p) mod 4096)`` from the phasor table:

.. code-block:: text

    r_P  = z_P conj(P(theta))      re = round(z.re C + z.im S, 10), im = round(z.im C - z.re S, 10)
    A, B = level of r_P.re, r_P.im: -3 below -128, -1 below 0, 1 below 128, 3 otherwise
    e_P.re = ((A C' - B S' + 8) >>> 4) - y_P.re
    e_P.im = ((A S' + B C' + 8) >>> 4) - y_P.im

The decision 64 (A + jB) is rotated back by theta + p and rounded, and y is
subtracted from it. This equals the error of the derotated symbol rotated back
into the equalizer's output domain, and rotating the decision instead of the
error keeps one multiply out of the loop.

Loop delay
~~~~~~~~~~

The adaptation loop delay, from the clock in which the lane-0 center sample
of word n is at the input ports to the edge that loads the coefficients used
by mh_eq, is exactly 24 clocks.

=======  ==============================================================
Clock    Step for word n
=======  ==============================================================
n + 6    y of word n at the output of mh_eq
n + 8    z of word n and its phase p at the output of mh_fo
n + 19   index b at the output of mh_bps, products of z and P(theta),
         lookup of P(theta + p)
n + 20   sums and decisions
n + 21   error selected by the mode in use
n + 22   gradient products with the delayed samples
n + 23   coefficient update, used by mh_eq from clock n + 24
=======  ==============================================================

Intervals and statistics
~~~~~~~~~~~~~~~~~~~~~~~~

mh_eq_adapt keeps its own interval counter, t mod 16. Interval j holds clocks
16j to 16j + 15, and its boundary is clock 16j + 15. Word n belongs to the
interval that holds clock n + 12. For every valid word the subcarrier
accumulates the dispersion D over both polarizations of its lane-0 y, the
count N of valid words, and the cross sum X of the fourth powers of the
symbols z of all four lanes:

.. code-block:: text

    D   = sum of | y.re^2 + y.im^2 - R2 |      lane 0, both polarizations
    X   = sum of W_Y conj(W_X)                 33 bits per component
    W_P = sum over the four lanes of v         14 bits, per polarization P
       q = clamp(round(z, 2), -127, 127)       per component
       u = round(q^2, 3)                       complex square (re^2 - im^2, 2 re im), 13 bits
       v = sat_12(round(u^2, 10))              per component

with ``W_Y conj(W_X) = (W_Y.re W_X.re + W_Y.im W_X.im, W_Y.im W_X.re - W_Y.re W_X.im)``.
The product is formed word by word and then summed. The common phase of the
two polarizations (laser phase noise and the frequency residual that the NCO
leaves) barely moves within one word and cancels in the product. Sums over a
whole interval, multiplied only at its end, lose most of their magnitude to a
residual of a few MHz, which the loop keeps for thousands of words after
lock, and their angle is then mostly noise. The fourth powers are taken on z
rather than y, so that a frequency offset does not smear W_P.

The interval is good when, in its boundary clock, the frequency loop is
locked, N is 16 and ``D >>> 11`` (the mean over 32 terms in units of 64) is
below CMA_THRESHOLD. The lock flag in clock B is the one after the loop filter
update of word B - 18 (see `mh_fo`_), and the failed flag that the automatic
mode reads in clock B is the one that mh_wavg presents in clock B.

Automatic mode
~~~~~~~~~~~~~~

In automatic mode a subcarrier is either in its CMA phase or in its DD-LMS
phase, and it counts good intervals. At every boundary:

* In the CMA phase, a good interval increments the count and any other
  interval clears it. When the count reaches CMA_INTERVALS (a value of 0
  acts as 1), the subcarrier changes to the DD-LMS phase, clears the count and
  starts a row alignment at this boundary, except shortly after a re-seed or
  a derotation as `Row alignment`_ describes.
* In the DD-LMS phase, the subcarrier returns to the CMA phase when mh_wavg
  reports it failed in the boundary clock.

While the configured mode is not automatic, the subcarrier is held in the
CMA phase with a count of zero, so automatic mode always starts in CMA. A
configured change between CMA and DD-LMS takes effect without row alignment.

Row alignment
~~~~~~~~~~~~~

An alignment starts at a boundary, either at the automatic change to DD-LMS
or at the end of the wait that follows a re-seed (see `Degenerate
solution`_). An automatic change to DD-LMS starts no alignment of its own in
these cases:

* at the boundary of a re-seed or while an alignment waits, because the two
  intervals that it would measure still hold words of the degenerate rows.
  The alignment then starts at the end of the wait, whatever CMA_INTERVALS
  is.
* at boundary D + 16 or D + 32 after a derotation at the end of boundary
  clock D, because the rows were just aligned and the interval that ends at
  D + 16 still holds 10 words equalized with the rows from before the
  derotation. Measuring it would apply the old angle a second time. This
  also holds when the subcarrier fell back to the CMA phase in between. A
  load after the derotation ends this rule, and a change at D + 48 or later
  starts its alignment as usual.

A start that falls while an alignment runs is dropped, and the running one
completes. With j the interval that ends at the boundary, the angle comes
from the cross sums of interval j and of interval j - 1:

.. code-block:: text

    X2    = X[j] + X[j - 1]                    34 bits per component
    X'    = X2 >>> s                           s the smallest shift >= 0 that brings both
                                               components into the 20-bit signed range
    alpha = round(angle(X'), 6) mod 4096

The cross sum of the interval before the first one after a datapath reset is
zero. Loads and re-seeds do not clear the cross sums. Two intervals are used
because the angle of one interval at 18 dB is noisy enough to leave a
subcarrier now and then with its rows more than 20 degrees apart, which
DD-LMS does not undo.

angle(X') is the CORDIC angle in units of 2^-16 turn exactly as in `mh_fo`_,
so alpha is a quarter of it in phase units. With B the boundary clock, the
alignment runs in clocks B + 1 to B + 32. Rows YX and YY are held in those
clocks, neither updated nor leaked, and at the end of clock B + 32 every tap
of rows YX and YY is derotated from the value held, with
``(C, S) = P(alpha)``:

.. code-block:: text

    h.re <- sat_20(round(h.re C + h.im S, 10))
    h.im <- sat_20(round(h.im C - h.re S, 10))

Rows XX and XY adapt throughout. The derotation changes the phase of the
second output, so it raises ``restore`` (see `Adaptation state`_).

Degenerate solution
~~~~~~~~~~~~~~~~~~~

One shared unit checks subcarrier k in the clock of interval count k, every
interval. It reads the 12-bit coefficients c of that clock and forms

.. code-block:: text

    m_PQ  = (sum over i of c_PQ[i]) >>> 6          per component, 9 bits
    det   = m_XX m_YY - m_XY m_YX                  complex, 19 bits
    n_X   = |m_XX|^2 + |m_XY|^2,   n_Y = |m_YX|^2 + |m_YY|^2
    degenerate = |det|^2 2^24 < T^2 n_X n_Y,       T = DEGEN_THRESHOLD

all in exact integer arithmetic. A degenerate subcarrier is re-seeded at the
boundary of the same interval if its configured mode in that clock is CMA,
DD-LMS or automatic, no alignment is waiting or running in that clock, and the
subcarrier has had no load from the checked clock to the boundary. The
boundary at which a wait ends counts as waiting. The re-seed writes rows YX
and YY from the state of rows XY and XX in that clock,
``h_YX[i] = sat_20(-conj(h_XY[6 - i]))`` and
``h_YY[i] = sat_20(conj(h_XX[6 - i]))``, while rows XX and XY take their
ordinary update. A re-seed raises the subcarrier's re-seed pulse for one
clock after the boundary, and mh_csr counts it.

A degenerate solution is stable under CMA. Two identical rows give the same
output and error, take the same update and stay identical, so CMA never
leaves the solution by itself. A subcarrier is therefore checked and
re-seeded under CMA as under DD-LMS, whether CMA is its configured mode or
the CMA phase of automatic mode. The re-seed does not depend on the lock of
the frequency loop, but the alignment that follows it starts only in lock,
as described below. A frozen subcarrier keeps its taps as software froze
them. It is never re-seeded, and once the updates of the words before the
commit of frozen have taken effect, its taps change only by loads.

==================  ===========================  ==================================
Configured mode     Degenerate subcarrier        Waiting or running alignment
==================  ===========================  ==================================
Frozen              not re-seeded                cancelled at the end of the clock
CMA                 re-seeded, then aligned at   goes on
                    the end of the wait
DD-LMS              re-seeded, then aligned at   goes on
                    the end of the wait
Automatic           re-seeded in either phase,   goes on, whatever the phase
                    then aligned at the end of
                    the wait
==================  ===========================  ==================================

After a re-seed at boundary B an alignment waits. The wait ends at the
first boundary C at or after B + 48 at which the lock flag is set both in
clock C and in clock C - 16, and the alignment starts at C. The lock flag of
a boundary is the one read for the good intervals. The re-seeded rows are
used from word B - 1 on, so the interval that ends at B + 16 still holds 10
words of the degenerate rows, and every interval from the one that ends at
B + 32 holds only words of the re-seeded rows. The alignment measures the
intervals that end at C - 16 and C. Both are in lock, because the fourth
powers of a subcarrier that the frequency loop is still pulling in are
turned from one interval to the next by the residual, and an angle measured
then leaves the rows tens of degrees apart. The wait counts boundaries
whatever the mode in use. C does not change after a change of phase in
either direction at B or in the wait, or after a commit that changes the
configured mode between CMA, DD-LMS and automatic. Only a load or a
configured mode of frozen cancels the wait.

A wait has no time limit. While the lock flag stays clear, or is never set
at two boundaries in a row, the subcarrier keeps waiting, is not checked
for re-seeds, and stays acquiring towards mh_wavg (see `Adaptation state`_),
so mh_wavg keeps it RESTORING with weight zero. Its rows adapt as the mode
in use allows, so in CMA they go on adapting and in DD-LMS they hold until
lock. A subcarrier in automatic mode cannot change to DD-LMS without good
intervals, which need lock. A load or a commit of frozen ends the wait at
any time. The lock flag is read only at the boundaries, so a lock that drops
and returns between two boundaries is not seen, and a lock that drops after
C changes neither the running alignment nor its derotation.

In configured CMA this alignment is the only one that the second row gets,
because no change to DD-LMS follows to start another. It runs in clocks
C + 1 to C + 32 and derotates rows YX and YY at the end of clock C + 32 as
in automatic mode. CMA does not pull the phase of an output, so while the
channel's differential phase between the polarizations stays fixed the rows
keep the alignment as they adapt, and a later commit of DD-LMS, which starts
no alignment, finds them aligned as closely as the two measured intervals
allow. When that phase moves during CMA, the rows move apart with it and a
commit of DD-LMS does not bring them back. Automatic mode aligns at its
change to DD-LMS and is the mode to use on such a channel.

A datapath reset ends with a load of every subcarrier, so no re-seed, wait
or alignment survives it, and it clears the re-seed counters with the rest of
the status. A register port reset alone leaves the active configuration and
the adaptation running. The check, the re-seeds, the wait and the alignment
go on through ``presetn`` and after it, and the counters keep counting. The
next commit copies the shadow registers, where ADAPT_MODE resets to frozen.
That commit therefore freezes every subcarrier whose SC_CFG has not been
written again, which cancels its waiting or running alignment and stops its
re-seeds.

Loads and meeting points
~~~~~~~~~~~~~~~~~~~~~~~~

When the commit marker of word M reaches the input register (clock M + 1),
every subcarrier whose load bit is set in that commit takes
``h = c_load << 8`` from the configuration at clock M + 1. The end of a
datapath reset is a commit on word 0 with every load bit set. A load wins over
everything else in its clock and resets the subcarrier's adaptation control.

A waiting or running alignment is also cancelled at the end of every clock in
which the configured mode of the subcarrier is frozen, so a commit on word M
that configures frozen cancels it at the end of clock M + 1. The
coefficients are not replaced. Rows YX and YY are still held in clock M + 1
when the alignment runs, and from clock M + 2 they take the ordinary update
of the mode in use of clock n + 21. No alignment starts in clock M + 1, even
when it is the boundary that ends the wait, and no derotation is made in it,
even when it is the last clock of the running alignment, so no restore
follows. No re-seed can be made either, because the
configured mode of the boundary clock rules it out. A commit that configures
CMA, DD-LMS or automatic changes neither a waiting nor a running alignment.
When clock M + 1 is a boundary, the new mode decides the re-seed in it.

=======================================  ===============================================
Requests that meet                       Outcome
=======================================  ===============================================
Load and update                          The load wins and the update is discarded
Load and re-seed                         The load wins, the re-seed is not made and not
                                         counted
Load and a waiting or running alignment  The alignment is cancelled
Configured mode frozen and a waiting or  The alignment is cancelled at the end of the
running alignment                        clock without a start, a derotation or a
                                         restore in that clock
Commit of CMA, DD-LMS or automatic and   The alignment goes on and starts or ends in
a waiting or running alignment           the clock it would have without the commit
Commit and re-seed check at one          The configured mode of the boundary clock
boundary                                 decides, and frozen makes no re-seed
Load in automatic mode                   The subcarrier returns to the CMA phase with a
                                         count of zero
Automatic change to DD-LMS while an      The alignment goes on waiting and starts at
alignment waits                          the end of the wait
Automatic change to DD-LMS at boundary   The change is made and starts no alignment
D + 16 or D + 32 after a derotation at
the end of clock D, with no load since
Wait after a re-seed and a clear lock    The wait goes on to the next boundary
flag at a boundary or at the one before
Re-seed and automatic change to DD-LMS   Both are made, and the alignment waits as after
at one boundary                          every re-seed
Re-seed and update                       Rows YX and YY take the re-seed, rows XX and XY
                                         the update
Re-seed and failure at one boundary      The re-seed is made, then the subcarrier returns
                                         to the CMA phase
Alignment and re-seed check              No re-seed while an alignment waits or runs
=======================================  ===============================================

Adaptation state
~~~~~~~~~~~~~~~~

mh_eq_adapt tells mh_wavg through two signals per subcarrier. ``acquiring``
is high in every clock in which the mode in use is CMA. ``restore`` is high
in clock t + 1 when one of these took effect at the end of clock t:

* the automatic change from CMA to DD-LMS,
* a load, except the load at the end of a datapath reset,
* a re-seed,
* the derotation that ends a row alignment (t = C + 32 for an alignment that
  started at boundary C).

mh_eq equalizes word t - 1 and every later word with the changed
coefficients (see `mh_eq`_), and word t - 1 reaches the mh_wavg input in
clock t + 21, 20 clocks after the ``restore`` pulse. An alignment that
starts at boundary C restores in clock C + 33, so an automatic change to
DD-LMS that starts an alignment is followed by a second restore 32 clocks
after its own. A re-seed at boundary B is followed by the restore of its
alignment in clock C + 33, at the earliest B + 81, and later by 16 clocks
for every boundary that the lock flag holds back. A load or a configured
mode of frozen cancels the alignment, and then no restore of it follows.
mh_wavg treats a restored subcarrier as its own section describes (weight zero, offset re-initialized and refined, and
not a preferred reference until that is done).

After a re-seed at boundary B, ``acquiring`` is also high in clocks B + 1 to
C + 33, up to and including the clock of the restore pulse that ends the
alignment, however long the wait for lock is. A cancelled alignment ends
this at the end of the clock that cancels it (a load, or a configured mode
of frozen). The rows of a re-seeded subcarrier are not aligned until the end
of clock C + 32, and the words equalized before that carry a second
polarization whose phase the derotation will move. mh_wavg keeps the
subcarrier RESTORING and excluded in these clocks, so its offset is not
re-initialized from them, and the restore pulse in C + 33 starts the only
wait that counts. The decision clock of mh_wavg does not see a restore pulse
of its own clock as a pending request, which is why the level also covers
clock C + 33. ``acquiring`` on the status bus and the ACQUIRING field of SC_STATE show only the mode in use.

Status
~~~~~~

==============================  ==============================================================
Register field                  Value seen by a read that completes in clock t
==============================  ==============================================================
SC_STATE MODE, ACQUIRING,       the mode in use in clock t - 1
TRACKING
Adapted taps (0x800 region)     the coefficients c that mh_eq uses in clock t, that is after
                                the updates up to the end of clock t - 1
SC_RESEEDS                      the re-seeds made at boundaries up to clock t - 2
==============================  ==============================================================

mh_fo
-----

Derotation. Word n of every subcarrier is multiplied by the four lane phasors
of the one NCO. Lane l of word n uses ``phi[n][l] = ((A[n] + l f[n] + 2^11) mod 2^24) >> 12``
and ``z = y conj(P(phi))`` as in `Phasor table`_, saturated to 12 bits. The
accumulator advances by ``A[n+1] = (A[n] + 4 f[n]) mod 2^24``. The phase
``phi[n][l]`` is carried to mh_eq_adapt with the word.

Detector. For each enabled subcarrier, polarization and lane, the symbol is
quantized to ``q = sat8(round(z, 1))`` (clamped to -127..127) and q' is an
earlier symbol of the same subcarrier and polarization, L[n] symbols back.
L[n] is 1 while the lock flag after word n - 11 is clear, and for words 0 to
10 after the datapath reset. q' is then the previous symbol (lane l - 1, or
lane 3 of the previous word for lane 0). L[n] is 4 while that flag is set,
and q' is then lane l of the previous word.

.. code-block:: text

    d  = q conj(q')                       16 bits
    d1 = round(d, 6)                      10 bits, |d1| <= 504
    s  = d1^2,  s1 = round(s, 9)          s = (re^2 - im^2, 2 re im), |s1| <= 497
    t  = s1^2,  t1 = round(t, 5)          14 bits, |t1| <= 7720
    S[n] = sum of t1 over every included term     20 bits

Every shift of the detector rounds, because a floor at these levels biases the
fourth power enough to leave a residual offset of several MHz.

A term is included when the subcarrier is enabled, its word is valid, the
word of q' is valid, and the subcarrier is not failed while the loop is
locked. Because the sum is formed before the loop filter has seen the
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
8192, 4836, 2555, 1297, 651, 326, 163, 81. The residual per symbol in units
of 2^-18 turn is ``e[n] = theta`` when L[n] is 1 (the angle divided by 4) and
``e[n] = theta >>> 2`` when L[n] is 4 (the angle divided by 16).

The four-symbol difference in lock lowers the detector noise in frequency
terms by a factor of four. Its range of plus or minus 1/32 turn per symbol
(about 56 MHz) lies well outside the lock band, and acquisition keeps the
range of plus or minus 1/8 turn of the one-symbol difference. L follows the
lock flag 11 words late, because the difference is formed in the first
detector clock. A frequency step of more than about 56 MHz while locked is
not tracked until the lock flag clears.

Loop filter. For every word n with c[n] true, using the shifts kp and ki in
use for the word (see `Gear shift`_ below):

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
``|M| <= LOCK_BAND << 6``. Every other word, including a word with c[n]
false, is out of band. An in-band count and an out-of-band count saturate at
``LOCK_COUNT``, and a ``LOCK_COUNT`` of zero acts as one. Both reset to zero
with the lock flag, and after every word they change as follows:

1. A word in band increments the in-band count and clears the out-of-band
   count. The lock flag sets when the in-band count is ``LOCK_COUNT`` after
   the word.
2. A word out of band increments the out-of-band count. When the out-of-band
   count is ``LOCK_COUNT`` after the word, the lock flag clears and the
   in-band count is cleared. Otherwise the in-band count is cleared when
   c[n] is true and left unchanged when c[n] is false.

A word without any included term, such as one with a gap on every contributing
subcarrier, therefore does not restart the lock count. A loop that has lost
all its inputs still drops lock after ``LOCK_COUNT`` words and readmits every
enabled subcarrier with the acquisition gains. The lock flag is reported as
frequency lock and selects the gains from the next word on.

Integral reset. In the word whose update sets the lock flag, R is cleared
after the loop filter update (F keeps its update). R then holds the integral
of the pull-in error of acquisition rather than a drift, and would pull F
away from the offset for thousands of words at the tracking gains.

.. _Gear shift:

Gear shift. While the lock flag before word n is clear, word n uses
``kp = ACQ_KP`` and ``ki = ACQ_KI``. While it is set, word n uses
``kp = min(g, TRK_KP)`` and ``ki = TRK_KI``, where g is the gear (0 to 15)
with its word count G (0 to 32767). After the update of every word n,
whether or not c[n] is true:

1. If the lock flag before the word is clear, g becomes ACQ_KP and G zero.
2. Otherwise, if c[n] is true and g is below TRK_KP, G increments, and when
   it reaches ``2^g`` g increments and G becomes zero.

The first word after the one that sets the lock flag uses g = ACQ_KP, even
when lock sets on word 0. The proportional gain then halves after every 2^g
included words at gear g, about one time constant of the loop at that gain,
until it reaches the tracking gain. With the reset gains this takes 8,064
included words after lock. The gear shift is needed because the detector
noise at the accuracy channel is about 90 MHz rms per word with the
one-symbol difference, so the smoothed residual cannot tell a loop that is
14 MHz off from one that is on frequency, and a direct switch to the
tracking gain would leave the error of that moment to decay with the
tracking time constant. ACQ_KP and TRK_KP are those of word n's
configuration, and with ACQ_KP at or above TRK_KP the tracking gains apply
from the first locked word. The datapath reset clears g and G, and their
values before the first locked word have no effect.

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

The phases t and -t (indices b and 16 - b for b = 9 to 15) are rotated
together. The phasor table is sampled half a step off zero, so P(-t) is not
the conjugate of P(t). With P(t) = (C, S) and P(-t) = (C', -S'), C' - C is 0
or 1 and S' - S is -1 or -2 (for b = 9, (C, S) = (1018, 101) and
(C', S') = (1018, 99)). The products of each symbol component with C and S are
formed once in carry-save form for both phases, and the small differences are
added as shifted copies of the component, so every r_b is exact. Indices 0
and 8 have no partner and are rotated alone.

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
after this step is per lane. The data path adds 21 clocks so that the data of
a block meets the phase of the same block at mh_slice. A symbol-granular
skew needs two consecutive source words in one clock, so the data delay is
two RAM banks of 32 words behind the RAM wrapper, one for even and one for
odd words, each with one read and one write port. A word is read at most 35
clocks after it is written.

Skew change. A commit whose marker is on word M and that changes a
subcarrier's skew from d_old to d_new restarts that subcarrier's delay line.
Output position p carries symbol p - d_old while p < 4M + d_old and symbol
p - d_new from then on. A lane is valid only when its symbol was valid at the
input and, after the switch, belongs to word M or later. A larger skew leaves
a gap of d_new - d_old invalid lanes. A smaller skew drops the first
d_old - d_new symbols of word M onward. No symbol is delivered twice and no
output lane holds two symbols. Each data lane carries the pilot strobe of its
symbol whether the lane is valid or not, except that a lane whose symbol this
rule does not allow (a gap lane of a larger skew, or a symbol before word 0)
carries no strobe, so no strobe is delivered twice. The strobes of dropped
symbols are lost. The restart flag is raised on output word
M + floor(d_old / 4), the word that holds position 4M + d_old, whenever a
commit changes the skew, whether or not the subcarrier is enabled. The commit
at the end of a datapath reset raises no restart. The subcarrier's pilot sync
restarts and it re-enters the average as a restored subcarrier, except for
the reference in a mass skew change (see `Restore requests`_).

Offset. The phase sent to mh_wavg is ``v = (u - c_k) mod 4096`` per lane,
where c_k is the subcarrier's offset as mh_wavg holds it in the clock in which
v is registered (clock n + 21 for word n). Each lane also carries the pilot
strobe of its own symbol, delayed with the phase, and the restart flag of the
word. Word n is at the mh_wavg input in clock n + 22.

mh_wavg
-------

mh_wavg averages the resolved phases of all subcarriers into one common phase
per lane, and once per pilot interval it judges every subcarrier, chooses the
reference, moves the offsets and computes a new weight vector. It is a fixed
pipeline. A value formed in clock t is registered at the end of t, and a
register read "in clock t" holds what was registered at the end of t - 1.
Clock 0 is the first clock after ``rst_n`` is released, so word n is at the
input ports in clock n.

==========================================  ===============================
Step for word n                             Clock
==========================================  ===============================
Input from mh_align, anchor, deviation      n + 22
Outlier test, weighted products             n + 23
Sum of the products                         n + 24 to n + 26
Common phase (quadrant unwrap)              n + 27
Phase to mh_slice formed                    n + 28
Interval stage                              n + 28
Phase at the mh_slice input                 n + 29
==========================================  ===============================

Averaging
~~~~~~~~~

For lane L of word n, every deviation is resolved against an anchor a_L. A
lane is usable when it is valid and its subcarrier is enabled. It is ok when
it is usable, its block quality is at most OUTLIER_QUALITY and its
subcarrier is not excluded. A subcarrier is excluded in clock n + 22 while it
is acquiring, is RESTORING or has a restore request pending (see
`Restore requests`_), because its equalizer or its skew has just changed and
its phase may have stepped. A subcarrier is also excluded in clocks B + 4
to B + 6 after a decision clock B + 3 that re-initializes or refines its
offset (see `Offsets`_), because the new offset reaches the mh_wavg input
only in clock B + 7. A decision that holds the offset of a fresh subcarrier
(see `Health`_) does not exclude it. An
excluded subcarrier never enters the average and anchors only by rules 3
and 5 below, which ask only that it carries signal. Its interval statistics
go on. Outside those clocks a fresh subcarrier is not excluded, but its
offset is not yet final, so it never enters the average and anchors only by
rules 1, 3, 4 and 5 below.

A noisy block of a subcarrier is a usable lane of word n whose block quality
is above VAR_THRESHOLD, seen in clock n + 22. The subcarrier is noisy from the
end of a clock that has a noisy block until the end of a decision clock B + 3
in which its interval is not high and none of clocks B - 5 to B + 3 has a
noisy block of it. Clocks B - 5 to B + 3 hold the words that came after the
interval's last word, so noise that starts after the window is not cleared by
a decision on that window. The flag resets to zero.

The high flag of a subcarrier is updated at the end of every decision clock.
It is cleared when the failure count is zero after the decision. Otherwise it
is set when the decision incremented the failure count and the interval is
high, and kept in every other case. It resets to zero. A low interval alone,
as from the invalid lanes of a skew change, never sets it.

A subcarrier can anchor lane L of word n when its lane is ok, the block
quality of that lane is at most VAR_THRESHOLD, it is not noisy, it is live
and its high flag is clear. A subcarrier carries signal in lane L when its
lane is usable, the block quality of that lane is at most VAR_THRESHOLD and
it is not noisy, whatever its state, exclusion, settle count and high flag.
A subcarrier could contribute to lane L when it carries signal in the lane,
its lane is ok, it is not fresh and its weight in use is not zero. The anchor
is the first of:

#. v_r, the reference's own phase in that lane, if the reference can anchor
   the lane and its weight in use W_r is not zero,
#. v_b, where b is the lowest-numbered subcarrier other than the reference
   that can anchor the lane, is not fresh and whose weight in use W_b is not
   zero,
#. v_r, if the reference can anchor the lane, or carries signal in it while
   no subcarrier could contribute to the lane,
#. v_h, where h is the lowest-numbered subcarrier other than the reference
   that can anchor the lane,
#. v_e, where e is the lowest-numbered subcarrier that carries signal in the
   lane, while no subcarrier could contribute to the lane,
#. Psi, the common phase of lane 3 of word n - 6.

The reference number, the noisy, live, high and fresh flags and the weights
in use are read in clock n + 22, and OUTLIER_QUALITY and VAR_THRESHOLD are the
fields that word n uses at the input stage (the noisy flag is cleared with
the VAR_THRESHOLD of the per-interval steps). The reference number is read
whether or not the reference is live. A subcarrier anchor follows a residual frequency without the lag of Psi. A
reference whose blocks turn to noise stops anchoring with its first block
above VAR_THRESHOLD and stays out until an interval that is not high, and
one whose interval was high anchors again only after a good interval. A
reference that lost valid lanes to its own skew change keeps anchoring on the
lanes that remain. A reference that has no weight yet yields to the weighted
subcarriers until its weight is applied. Rule 4 lets a restored subcarrier
carry the common phase as soon as its re-initialized offset is in use
whenever neither the reference nor a weighted settled subcarrier can, as when
the only settled subcarrier dies while the others are fresh.

Rules 3 and 5 keep the common phase with the signal while every subcarrier
that carries it is restarting, acquiring or failed. A subcarrier keeps its
offset until it is re-initialized, so the common phase goes on following the
anchor's phase, and the subcarriers are re-initialized against it (see
`Restore requests`_). The reference comes first, ahead of a fresh
subcarrier by rule 4, because the common phase was last carried by it and a
fresh offset still has the error of its re-initialization. Both rules give
way wherever a subcarrier that carries signal could contribute, because a
subcarrier that has just restarted can carry a phase that its new taps have
turned, and as an anchor it would take the weight of every subcarrier that
does not contribute. Psi therefore anchors a lane only when no subcarrier
carries signal in it, as when every input is lost, or when those that do and
could contribute are failed or have their high flag set, and these then
enter the average against Psi. The phase outlier test is made against every
subcarrier anchor:

.. code-block:: text

    delta_k = ((v_k - a_L + 512) mod 1024) - 512                      10 bits
    keep_k  = ok_k and not fresh_k and |delta_k| <= 4 OUTLIER_PHASE   anchor v_r, v_b, v_h or v_e
    keep_k  = ok_k and not fresh_k                                    anchor Psi
    d_k     = keep_k ? delta_k : 0

The weights in use W_k (21 bits, 1.0 = 2^20) and fresh_k, the fresh flag of
subcarrier k, are read again in clock n + 23 for the products. keep_k takes
fresh_k as read in clock n + 23. A fresh
subcarrier can still hold weight in use from a vector computed before its
restore, which would otherwise enter the average with an offset that is not
final.

.. code-block:: text

    P     = sum over k of W_k d_k                      31 bits signed
    A     = (a_L + ((P + 2^19) >>> 20)) mod 4096

Subcarrier k contributes to the lane when keep_k is true and W_k is not zero.
The anchor's own deviation is zero, so the weight of every subcarrier that
does not contribute acts as weight on the anchor. The common phase Phi_L is
then unwrapped against Phi'_3, lane 3 of word n - 1, so all lanes share one
quadrant state:

.. code-block:: text

    Phi_L = (Phi'_3 + (((A - Phi'_3 + 512) mod 1024) - 512)) mod 4096    anchor v_r, v_b, v_h or v_e, or some subcarrier contributes
    Phi_L = Phi'_3                                                       anchor Psi and no subcarrier contributes

While every weight in use is zero, as after ``rst_n``, the common phase
therefore follows the reference whenever it carries signal, otherwise the
lowest-numbered subcarrier that can anchor, otherwise the lowest-numbered
subcarrier that carries signal, and holds when none does. An anchor by rule
3 or 5 that follows a hold goes through the same unwrap, so the common phase moves to the nearest quarter turn of the
anchor's phase, as a re-initialized offset does.

The common phase of every lane before word 0 is zero. The phase sent to
mh_slice for subcarrier k is ``(Phi_L + c_k) mod 4096`` with c_k read in
clock n + 28. The lane valid, tag, pilot strobe and restart flag of the word,
its pilot qualifier (see `mh_slice`_) and the commit marker leave mh_wavg
with the phase. The quality field of the output is zero. Neither mh_align
nor mh_wavg clears a lane valid for a disabled subcarrier, because mh_slice
applies the enable.

Intervals
~~~~~~~~~

The per-interval work is driven by the interval stage, which holds word n in
clock n + 28 together with its common phase. Every word at this stage has a
position e from 0 to 15. Word 0 has position 0, and for later words

.. code-block:: text

    e(n) = 0                          rephase(n)
    e(n) = (e(n - 1) + 1) mod 16      otherwise

A word with position 15 ends the interval, and its clock at the interval
stage is the boundary clock B. rephase(n) is true when lane valid and pilot
strobe are both set on some lane of the reference's word n, the reference is
live, ``(e(n - 1) + 1) mod 16`` is not zero, and no word since the last
boundary has rephased. The reference and its live flag are read in clock
n + 28. A rephase therefore stretches the interval until 15 words after
the pilot and never shortens it, so an interval holds between 16 and 31
words, and with regular pilots every later interval starts at the
reference's pilot word. Before word 0 reaches the interval stage no position
is counted and there is no boundary.

The statistics of an interval are taken over its window, the 16 words from
the last word with position 0 up to the boundary word. Words of the interval
before a rephase are not used. Only lane 0 of each word is used. For every
subcarrier k:

* n_k counts the words of the window whose lane 0 is usable,
* Q_k sums the quality of lane 0 over those words (21 bits),
* D_k sums the deviation of lane 0 from the common phase over those words
  (16 bits signed), with raw = (v_k - Phi_0) mod 4096, where v_k is the phase
  of lane 0 as it entered mh_wavg and Phi_0 is the common phase of lane 0 of
  the same word. The first usable word of the window sets the base
  ``f_k = raw mod 1024`` (10 bits), and every usable word, the first
  included, adds ``((raw - f_k + 512) mod 1024) - 512``.

Every deviation is thus taken relative to the first one of the window and
wrapped by whole quarter turns, and the base is added back to the mean
below. Blocks that noise resolves into the next quarter turn, as when the
deviation lies near plus or minus 45 degrees, then land next to the others
instead of splitting the sum.

Variance and mean deviation
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The counts are normalized by a constant table of 16 entries,
``RC[j] = floor(65536 / j + 1/2)`` for j = 1 to 16 (65536, 32768, 21845,
16384, 13107, 10923, 9362, 8192, 7282, 6554, 5958, 5461, 5041, 4681, 4369,
4096). The products are formed in clock B + 1 and the results in B + 2.

.. code-block:: text

    V_k = min(max((Q_k RC[n_k] + 2^15) >> 16, 16), 131071)       n_k >= 1
    M_k = (D_k RC[n_k] + 2^15) >>> 16                            n_k >= 1
    m_k = ((f_k + M_k + 512) mod 1024) - 512                     n_k >= 1
    V_k = 131071,  m_k = 0                                       n_k = 0

m_k is the mean deviation modulo a quarter turn (10 bits signed).

An interval of subcarrier k is low when ``n_k < max(MIN_VALID, 1)`` and high
when ``V_k > VAR_THRESHOLD``, both evaluated in the decision clock B + 3.
With ``lock`` the lock flag of mh_fo as it stands in clock B + 3, which is
the flag after word B - 15, the interval is bad when it is low, or high while
``lock`` is set, and good when ``lock`` is set and it is neither low nor
high. While the loop is unlocked an interval that is not low
is neither good nor bad, so variance decides nothing.

Health
~~~~~~

Each subcarrier is TRACKING, RESTORING or FAILED, with a 4-bit failure count
and a 4-bit restore count. The decision is made in clock B + 3 from the
results of B + 2, the enable of the configuration copy, the ``acquiring``
level from mh_eq_adapt in clock B + 3 and the restore request pending in
clock B + 3. The first rule that applies is taken:

#. A disabled or acquiring subcarrier becomes RESTORING and both counts
   clear.
#. A subcarrier that is not FAILED and has a restore request pending becomes
   RESTORING and both counts clear, whether or not the request's wait has
   ended. A FAILED subcarrier ignores the request.
#. TRACKING. A bad interval increments the failure count, and when the count
   reaches ``max(FAIL_COUNT, 1)`` the subcarrier becomes FAILED and both
   counts clear. A good interval clears the failure count. Otherwise the
   count holds.
#. RESTORING. A bad interval counts as for TRACKING and can make the
   subcarrier FAILED. Otherwise it becomes TRACKING, the failure count clears
   and its offset is re-initialized (see `Offsets`_).
#. FAILED. A good interval increments the restore count, and when the count
   reaches ``max(RESTORE_COUNT, 1)`` the subcarrier becomes RESTORING and
   both counts clear. A bad interval clears the restore count. Otherwise it
   holds.

A decision that does not judge the subcarrier, after a quiet restart (see
`Restore requests`_), applies rules 1 and 2 only. Otherwise its state, both
counts and its high flag hold, whatever the interval was. Its settle count,
refinement and offset tracker step as at a judged decision.

After ``rst_n`` every subcarrier is RESTORING with both counts zero.

The offset of a subcarrier that becomes TRACKING from RESTORING is
re-initialized at that boundary, but the interval that ends at the next
boundary still holds 12 words or more that carry the old offset, because
the new one reaches the mh_wavg input only in clock B + 7. The offset is
therefore refined once more from the second interval after the
re-initialization, the first that is free of them (see `Offsets`_). Until
then the subcarrier is fresh. Each subcarrier has a settle count s_k (0 to
2), updated in the decision clock after the rules above. The first case that
applies is taken:

* s_k becomes 2 when the subcarrier becomes TRACKING from RESTORING,
* s_k holds at 1 when the subcarrier is TRACKING before and after the
  decision, s_k is 1, it is not the reference in the decision clock and its
  interval is bad,
* s_k decrements when the subcarrier is TRACKING before and after the
  decision and s_k is not zero,
* s_k clears when the subcarrier is not TRACKING after the decision,
* otherwise s_k holds.

The settle count resets to zero. A subcarrier is fresh while s_k is not
zero. That is from the end of the decision clock that re-initializes its
offset to the end of the decision clock that refines it, or of the first
decision clock with s_k at 1 in which it is the reference, which is not
refined. Like the re-initialization, the refinement needs an interval that
is not bad, so a subcarrier that meets noise or a gap on that window stays
fresh, with no weight, until an interval that is not bad refines it.

A subcarrier is live when it is enabled, not acquiring and not FAILED. It is
healthy when it is enabled, not acquiring and TRACKING, and settled when it
is healthy and not fresh. It is active when it is settled and its interval
was not low. Enable and acquiring are those of the decision clock, and
fresh is the state after it. A restored subcarrier therefore has zero
weight in the vectors of the boundary that re-initializes its offset and of
the next one.

Restore requests
~~~~~~~~~~~~~~~~

A restore pulse from mh_eq_adapt in clock t, or a restart flag at the
mh_wavg input in clock t, sets the subcarrier's restore request at the end of
t. Each request has a load L:

.. code-block:: text

    L = 31 + ceil(d / 4)        restore pulse in clock t (with or without a restart flag)
    L = 31                      restart flag alone

where d (0 to 63) is the subcarrier's skew in the active configuration in
clock t. The wait counts down by one at the end of every clock until it is
zero, and a request in clock t raises it at the end of t to L when the
counted-down value is below L, so a new request never shortens the wait.
A decision clock clears a pending request when the request's wait is zero in
that clock and leaves it pending otherwise. A request in a decision clock
survives that clock's clear, so the request is pending and its wait is at
least L at the end of the clock. This is the
case at an automatic change to DD-LMS when a decision falls on the restore
pulse that ends the alignment, so the offset is re-initialized from words
after the rotation. Requests and waits reset to zero.

The wait keeps words from before the change out of the interval that
re-initializes the offset. The interval statistics use lane 0 of each output
word of mh_align, which with skew d carries the block of input word
n - ceil(d / 4). The first word equalized after a load, re-seed, alignment
or mode change therefore reaches the interval stage 26 + ceil(d / 4) clocks
after the pulse, and its blocks are free of older symbols from four words
on, while the request is cleared only at a decision clock D at least
32 + ceil(d / 4) clocks after the pulse. A restart flag is raised on the
output word that holds the skew change, which is already in output-word
time, so its load has no skew term. The subcarrier is RESTORING after D, and
the interval that ends at the next boundary, from which its offset is
re-initialized, holds only words after that. A change that comes while the
subcarrier is RESTORING keeps it RESTORING at the next decision, so an offset is never re-initialized from an
interval that holds a change.

A commit can change the skew of every subcarrier that holds the common phase
at once. When the marker of a commit on word M is at the mh_wavg input, in
clock M + 22, the commit is a mass skew change if the reference's live flag
is set, the reference's skew changes, and every other subcarrier that
could carry the common phase in that clock and that the commit leaves
enabled changes its skew as well. A subcarrier could carry the common phase
when it is live, not noisy, not excluded and not fresh, its high flag is
clear and its weight in use is not zero. A failed subcarrier whose weight
is still ramping out, or a noisy one, therefore does not prevent a mass
skew change. The skews are compared between the configuration and mh_wavg's own
copy. In a mass skew change the restart flags of the subcarrier that is the
reference in clock M + 22 set no request when they reach the mh_wavg input
from that clock until the next commit marker.
The reference keeps its offset and goes on anchoring, so the common phase
follows the reference's phase through its skew change instead of holding
while every subcarrier restores, and the other subcarriers restore against
it. In any other commit the reference restarts like the others, and the
common phase stays with the subcarriers that keep their skew.

The skew change leaves up to 63 invalid lanes in the reference's own
output, which can make its interval low. A restart flag that sets no
request is therefore a quiet restart, and it travels with its word to the
interval stage (clock n + 28). The decisions on the window that holds that
word and on the next window do not judge the subcarrier (see `Health`_).
This is a count of windows, set to 2 when a quiet restart is at the
interval stage and decremented in every boundary clock that finds it above
zero, where the word of the boundary clock itself counts.

The cases where several subcarriers change together therefore resolve as
follows.

==========================================  ==========================================================
Case                                        Common phase, anchor and offsets
==========================================  ==========================================================
A subset changes, and some weighted         The subcarriers that did not change carry the common
subcarrier keeps its skew and equalizer     phase, one of them anchors while the reference cannot,
                                            and every changed subcarrier is re-initialized against
                                            the common phase
Every weighted subcarrier changes skew in   The reference keeps its offset and goes on anchoring, the
one commit (mass skew change)               common phase follows its phase, and the others are
                                            re-initialized against it as their decisions come. A
                                            lane that the change leaves invalid in the reference is
                                            anchored by rule 5 when another subcarrier carries signal
                                            in it and none that carries signal could contribute
No subcarrier can anchor or could           The reference anchors by rule 3, or where it carries no
contribute, and some carry signal (loads    signal the lowest-numbered subcarrier that does by rule
on all, acquiring, nothing healthy,         5, and the common phase follows its phase. Every
NUM_SC = 1 or the others disabled or        subcarrier is re-initialized against that common phase,
failed)                                     so the anchor's own offset moves only by its deviation on
                                            the words in which it did not set the common phase
                                            alone, and by nothing when it set all of them. A live
                                            reference stays the reference through its own restore
                                            (see `Reference`_), so a subcarrier that a shorter wait
                                            lets re-initialize first does not take over while the
                                            reference carries signal, and the common phase does not
                                            step when the reference's own offset comes into use. A
                                            subcarrier that settles one boundary before the reference
                                            still becomes the reference and takes the whole weight
                                            with an offset refined against the reference alone, so
                                            the common phase then moves by the error of that
                                            refinement
No subcarrier carries signal (every input   The anchor is Psi and nothing contributes, so the common
lost)                                       phase holds. When the signal returns, rule 3 anchors on
                                            the reference, or rule 5 on the lowest-numbered
                                            subcarrier that carries signal, once its noisy flag has
                                            cleared, whether or not it has been restored, and the
                                            common phase moves to its phase through the quadrant
                                            unwrap
A load of every subcarrier whose taps turn  The common phase follows the anchor's turn, so against the
the phase of the anchor                     channel it steps by that turn and the step stays. Every
                                            other subcarrier is off by the difference of the turns
                                            until its own re-initialized offset is in use
Subcarriers come back one after another     Each is re-initialized and refined against the common
                                            phase carried by those already back
==========================================  ==========================================================

A load whose taps turn the phase of the subcarrier that anchors by rule 3 or
5 turns the common phase with it. Against the channel the common phase then
steps by that turn, taken to the nearest quarter turn, and the anchor is
re-initialized against itself, so the step stays. Every other subcarrier is
off by the difference of the turns until its own re-initialized offset is in
use at mh_slice, which at zero skew leaves words M to D - 10 off, where D is
the first decision clock at or after M + 34 (25 to 40 words). The same holds
for the phase that CMA gives the anchor after a load in automatic mode and
for the derotation at the end of its row alignment. The pi/32 limit is
therefore met at a load of every subcarrier only when the taps loaded into
the anchor keep its phase.

Reference
~~~~~~~~~

In clock B + 4 the reference is chosen from the states decided in B + 3. It
is the first that exists of:

#. PREF_REF if it is settled,
#. the lowest-numbered settled subcarrier,
#. the reference, if it is live and its live flag as the reference is set,
#. PREF_REF if it is healthy,
#. the lowest-numbered healthy subcarrier,
#. PREF_REF if it is live,
#. the lowest-numbered live subcarrier.

PREF_REF at or above NUM_SC is never chosen. A fresh subcarrier is therefore
chosen only when no subcarrier is settled, a RESTORING one only when none is
healthy or it is the live reference already, and a handover to a restored PREF_REF waits for the boundary that
settles it. The reference is
live when one was found. When none is found the reference number holds and
it is not live. The reference number and its live flag are registers, so
every other step reads them from clock B + 5 on. After ``rst_n`` the
reference is subcarrier 0 and not live, and no subcarrier is live before the
first decision, so until then the common phase follows subcarrier 0 by rule
3 wherever it carries signal, and otherwise the lowest-numbered subcarrier
that does by rule 5. A handover
changes nothing but the reference number, and the new reference keeps its
current offset, so the common phase does not step.

Offsets
~~~~~~~

In clock B + 5 every offset moves by the mean deviation of its subcarrier,
with the reference of clock B + 4 and s_k as it was before the decision in
B + 3. The first rule that applies is taken:

.. code-block:: text

    c_k = (c_k + m_k) mod 4096      became TRACKING from RESTORING in B + 3      re-initialization
    c_k = c_k                       TRACKING before and after B + 3, s_k = 2
    c_k = (c_k + m_k) mod 4096      TRACKING before and after B + 3, s_k = 1,    refinement
                                    not the reference of clock B + 3,
                                    interval not bad
    c_k = (c_k + t_k) mod 4096      TRACKING before and after B + 3, s_k = 0, not the reference
    c_k = c_k                       otherwise

    t_k = m_k                                              TRACK_SHIFT = 0
    t_k = (m_k + 2^(TRACK_SHIFT - 1)) >>> TRACK_SHIFT      TRACK_SHIFT > 0

The re-initialization applies to the reference as well, and so does the
refinement of a subcarrier that becomes the reference in the clock B + 4
that follows it. A subcarrier that was already the reference while fresh
was chosen when no subcarrier was settled, and it has carried the common
phase with its re-initialized offset since then, so it is not refined. The
interval between the two full means mixes the old and the new offset, so
it moves no offset. Every other offset holds, which freezes the offset of a settled
reference. Offsets reset to zero.

Weights
~~~~~~~

The new weight vector is computed by one reciprocal unit shared by all
subcarriers. For an input X of 32 bits that is not zero, it returns y and z
from a leading-zero count, a 32-entry table and one Newton step:

.. code-block:: text

    z  = number of leading zeros of X                 0 to 31
    m  = ((X << z) >> 15) mod 2^17                    2^16 <= m < 2^17
    T[i] = floor(2^22 / (2 i + 65) + 1/2)             i = 0 to 31 (64528, 62602, ..., 33026)
    y0 = T[(m >> 11) mod 32]
    e  = (2^33 - m y0) >> 16
    y  = (y0 e) >> 16                                  y <= 2^32 / m

The unit accepts one input per clock. X enters in clock c, and y and z are
registered at the end of c + 4. The table T is generated into a constant
package. The work of one boundary runs in fixed slots that do not depend on
NUM_SC, and slot k of a subcarrier at or above NUM_SC carries zero.

.. code-block:: text

    clock B + 3 + k     V_k enters the unit (k = 0 to 7)
    clock B + 8 + k     r_k = y << (z - 15)                        raw weight, about 2^32 / V_k
                        R_k = active_k ? r_k : 0
    clock B + 9 + k     S = S + R_k  (S = R_0 in slot 0)
    clock B + 17        S enters the unit, giving yS and zS at the end of B + 21
    clock B + 22 + k    a_k = ((R_k << zS) >> 15) mod 2^17
    clock B + 23 + k    w_k = (a_k yS) >> 16
    clock B + 32        the residue 65536 - (w_0 + ... + w_7) is added to w_j

j is the reference when it is active, and otherwise the lowest-numbered
active subcarrier, taken in clock B + 17. Because every a_k is cut from the
same shift as S, the w_k sum to at most 65536 and the residue is never
negative. The new vector w sums to exactly 65536. When no subcarrier is
active, S is zero, every a_k and w_k is zero whatever the unit returns for
S, and no residue is added.

The new vector is applied from clock B + 33. The weights in use W_k keep 4
fraction bits below the 16 of w. If the weights in use are all zero or the
new vector is all zero, every W_k becomes 16 w_k at the end of B + 33.
Otherwise the step ``s_k = w_k - W_k / 16`` is taken in clock B + 33 and W_k
grows by s_k at the end of each of the 16 clocks B + 33 to B + 48. The
previous ramp has ended by then, because boundaries are at least 16 clocks
apart, so W_k / 16 is exact. The weights in use therefore sum to exactly 2^20
at every clock, or are all zero.

A subcarrier that is not active at a boundary has zero weight in that
boundary's vector, so its weight in use is zero from clock B + 49 on until a
later vector gives it weight.

The datapath reset sets every weight in use to zero, ends a ramp that is
running and drops the slots of every boundary whose work has not finished, so
no vector computed before the reset is applied after it. The weights in use
are all zero while ``rst_n`` is low and until the first boundary's vector is
applied in clock B + 33, which takes it whole. The sum rule therefore holds
across a reset at any clock of a ramp.

The SNR estimate of subcarrier k is set in clock B + 8 + k to
``min(r_k >> 8, 65535)`` when n_k is at least 1, and to zero otherwise, even
when the subcarrier is not active.

Configuration
~~~~~~~~~~~~~

mh_wavg keeps its own copy of the enables, the skews, PREF_REF,
OUTLIER_PHASE, OUTLIER_QUALITY, MIN_VALID, TRACK_SHIFT, VAR_THRESHOLD,
FAIL_COUNT and RESTORE_COUNT, loaded when the commit marker is at its input
and reset to zero. Word M, which
carries the marker, and every later word use the new fields at the input
stage, and every per-interval step from clock M + 23 on uses them. The
usable flags of lane 0 reach the interval stage from the input stage with
their word.

Outputs and status
~~~~~~~~~~~~~~~~~~

=================  ==========================================================================
Output             Value
=================  ==========================================================================
failed (mh_fo)     the subcarrier is FAILED, changing at the end of a decision clock
qualified          the pilot qualifier for mh_slice, settled and locked in clock n + 28
offset (mh_align)  c_k
PHASE_VALID        some weight in use is not zero
REFERENCE          the reference number
SC_STATE.FAILED    the subcarrier is FAILED
SC_SNR             the SNR estimate of the latest interval
SC_WEIGHT          floor(W_k / 16), 1.0 = 65536
SC_OFFSET          c_k
=================  ==========================================================================

The register port reads these values through one status register, so a read
that completes in clock t returns the values mh_wavg held in clock t - 1.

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
word arrives, and the balance delay of `Schedule`_ brings them to the output
ports at clock 40 plus the skew delay. A commit with marker on word M applies a new
soft scale or enable to output words M onward, counted in output clocks.

Pilot positions. The input pilot strobe marks every pilot position of the
source's own schedule, whether the symbol is valid or not (Moorhen-CPR
interface, Streams). The pilot lane of a word is its lowest-numbered lane with
the pilot flag set, and a word without a flag has no pilot. Further flags in
the same word are ignored. The pilot is checked when the pilot lane leaves the
block with its output valid set, and otherwise it is skipped, which is the
case for a symbol that was invalid at the input and for every pilot of a
disabled subcarrier. Both polarizations are checked on the pilot lane. Every
pilot, checked or skipped, steps the pilot sequence by one pilot, so the block
keeps one sequence state per polarization and does not count words between
pilots. The pilot of a word is taken with the state left by the previous
word, so pilots in consecutive words are each taken in order.

Pilot qualifier. mh_wavg sends a qualifier with every word of each
subcarrier. It is set when the lock flag of mh_fo is set and the subcarrier
is settled (see `Health`_), both as they stand in clock n + 28 for word n,
and it reaches mh_slice with the word's phase. A pilot of an unqualified
word that finds the polarization out of sync, after any restart of its own
word, is dropped instead of being checked or skipped. A dropped pilot clears
F and every N_h and is not collected, so acquisition makes no progress and
no sync is declared until the first pilot of a qualified word. k_c is kept
and no slip is counted. A polarization in sync checks and skips its pilots
whatever the qualifier.

The qualifier is low while the frequency loop is unlocked, when the pilots
turn with the residual offset, while the subcarrier is FAILED, disabled or
acquiring, and from the decision that takes a restore request until its
re-initialized offset has been refined. Pilots of such words can decode at
random, and a hypothesis would then be ready alone by chance. The noisy flag
of mh_wavg is left out, because blocks of a healthy subcarrier at the low
end of the channel cross VAR_THRESHOLD often enough to keep acquisition from
ever collecting 8 + SYNC_COUNT pilots in a row. Tracking ignores the
qualifier, so a slip, or a quarter turn that a restore brings, is corrected
at its own pilot, and a sync carried through noise or a gap steps s at every
pilot and corrects k_c at the first pilot after it.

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
``p = (s[14] xor s[13], s[13] xor s[12])``, whose quadrant is q(s). Advancing
s by a pilot with bits (b_I, b_Q) gives ``{s[12:0], b_I, b_Q}``, which is two
steps of the LFSR when the bits are the prediction. Advancing s by its own
prediction is called a step of s. A state that has taken in 8 pilots holds the
last 15 of their 16 bits and predicts the ninth pilot.

Acquisition. A polarization that is not in sync keeps a fill count F (0 to 8)
and, for each hypothesis h, a history H_h (15 bits) and a hit count N_h
(0 to 15). At each checked pilot, for every h in parallel:

1. d_h is the decode of the pilot under h.
2. If F is 8, d_h is compared with the prediction from H_h. A match
   increments N_h, saturating at 15, and a mismatch clears N_h. If F is below
   8, N_h is cleared.
3. F increments if it is below 8, and H_h is advanced by d_h.

At a skipped pilot, if F is 8, every H_h takes one step and the hit counts
are kept. If F is below 8, F is cleared, because a partly filled history
cannot be carried over a pilot that was not received.

Hypothesis h is ready at a checked pilot where F was 8, d_h matched and
``N_h + 1 >= max(SYNC_COUNT, 1)``, with N_h taken before the pilot. Sync is
declared at a checked pilot where exactly one hypothesis is ready. That h
becomes k_c, the sequence state s becomes the new H_h, and the polarization
is in sync from this pilot on.

When two or more hypotheses are ready at one pilot, none is taken and their
counts go on, because a hypothesis a quarter turn off matches about one pilot
in four and would otherwise often win a tie with the true one. A failed
prediction restarts only that hypothesis's count. Its history keeps shifting,
so it is reloaded from the 8 most recent pilots. The earliest sync is
therefore at checked pilot ``8 + max(SYNC_COUNT, 1)`` after a restart, a loss
of sync, a dropped pilot or a skipped pilot that cleared F. Acquisition
changes k_c only at the sync pilot and counts no slip. F restarts from zero when sync ends, so the
values of F and every H_h in sync do not matter.

Tracking. In sync, a polarization holds the sequence state s, the
correction k_c, the failure count E (0 to 15), the failure flag D, the
recovery flag R and the confirmation count C (0 to 8). At a skipped pilot,
s takes one step, D and R are cleared and nothing else changes. At each
checked pilot, with the residual ``r = (g - k_c - q(s)) mod 4``, E, D, R and
C taken before the pilot:

1. s takes one step, whatever was received.
2. If r is not zero, the check fails. k_c becomes ``(g - q(s)) mod 4``, with
   q taken before step 1, so the residual is absorbed, and E increments,
   saturating. Otherwise E is cleared.
3. D is set when the check fails and cleared when it passes. R is set when
   the check passes and D was set, and cleared otherwise. R is therefore set
   exactly when the previous pilot was checked and failed and this one
   passed.
4. C holds at 8. Below 8 it increments when the check passes and clears when
   it fails. The sync is confirmed while C is 8.
5. The polarization leaves sync at this pilot when the check fails and
   either E reaches ``max(LOSS_COUNT, 1)``, or R was set and C was below 8.
   F, every N_h, E, D, R and C are cleared, k_c keeps the value from step 2,
   and acquisition starts with the next pilot.

A sync declared at an acquisition pilot starts with E, D, R and C cleared.
The polarization reports sync, and its failed checks count as slips, only
while the sync is confirmed. A young sync corrects k_c at every failed check
like a confirmed one, but it is not reported and counts no slip, so a
sequence that was never real, which is ended long before it can be
confirmed, is never seen in SYNC_X, SYNC_Y or SC_SLIPS.

Step 2 gives the new k_c that is in force from the pilot's own lane. Because
every residual is absorbed into k_c, r also equals the quadrant step from the
previous checked pilot to this one minus the predicted step, which a constant
quarter-turn rotation of the symbols cannot change. This is the
quadrant-invariant check of loss of sync. A single slip fails it once, so it
is corrected without loss of sync when LOSS_COUNT is at least 2, and two slips
at consecutive pilots are both undone.

A sequence that was never real fails about three checks in four at random,
with passes in between, so failures in a row alone would end it only after
about ``4 ((4/3)^LOSS_COUNT - 1)`` pilots. Until it is confirmed, the
recovery flag ends it at the first failure that follows a single pass after
a failure. A false sequence passes 8 checks in a row with a probability of
4^-8, so it is ended long before it can be confirmed. A real sync passes
every check but those of slips, and once confirmed it leaves sync only after
LOSS_COUNT failures in a row. Before that, R ends it only when two slips come
exactly two checked pilots apart within its first checks. The second slip is
still corrected at its own pilot by step 2, and sync is acquired again with
k_c kept.

The cases of a gap in valid resolve as follows.

==============================================  ==================================================
Case                                            Outcome
==============================================  ==================================================
Gap that covers no strobe                       No effect, whether the source lost symbols or
                                                paused
Gap over which the source lost symbols          The strobes of the gap are skipped pilots. In sync
                                                s steps over them, so the first pilot after the
                                                gap is checked against its own bits and no slip
                                                is counted
Gap over which the source paused                No strobe arrives, s stays, and the first pilot
                                                after the gap is the next one of the sequence
Gap with skipped pilots while acquiring         With F of 8 the histories step and the counts go
                                                on. With F below 8 the fill restarts
Slip at the first pilot after a gap             An ordinary slip, corrected at that pilot and
                                                counted once
Subcarrier disabled and enabled again           Its pilots are skipped while it is disabled, so s
                                                steps on and the first pilot after re-enabling is
                                                checked against its own bits. A polarization that
                                                is not in sync drops them until the subcarrier is
                                                settled again
==============================================  ==================================================

Slip count. The subcarrier's slip pulse is high for one clock for each
checked pilot at which at least one polarization is in a confirmed sync (C
at 8 before the pilot) and its check fails. A slip that hits both polarizations therefore counts once. SC_SLIPS
counts the pulses and saturates at 65535.

Restart. The restart flag that mh_align raises on the word of a skew change
reaches mh_slice with that word's phase. It takes both polarizations of the
subcarrier out of sync and clears F, every N_h, E, D, R and C before the
pilot of that word is taken, so that pilot is the first one collected if its
word is qualified. k_c is kept, and
a restart counts no slip. A restart that sets a restore request makes the
subcarrier RESTORING at the next decision, and its pilots are dropped from
then until the offset is refined, so only the quiet restart of a mass skew
change acquires again at once.

Configuration. SYNC_COUNT and LOSS_COUNT apply to the pilots taken in output
word M onward when a commit has its marker on word M, as for the soft scale.

Status and timing. SYNC_X and SYNC_Y are set while the two polarizations
are in a confirmed sync. A pilot is checked or skipped in the fourth clock after its
word enters mh_slice. With T the clock in which that word is at the
output ports and B the balance delay (``LAT_BALANCE``, 5 in `Schedule`_), the
pilot is taken in clock T - B - 3, and the state after it, the sync flags and
the slip pulse are new in clock T - B - 2. Through the status register of
mh_csr, a read that completes in clock t returns SYNC_X, SYNC_Y and SC_SLIPS
as they stand after the pilots of output words up to t - 34 (output word o is
at the output ports in clock o + 40). The datapath reset takes every
polarization out of sync and clears k_c, s, every H_h, F, every N_h, E, D,
R, C and the slip pulse.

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
Common-phase feedback             the quadrant unwrap of word n uses lane 3 of word n - 1, and Psi,
                                  the anchor without a subcarrier, is lane 3 of word n - 6
Subcarrier health                 decided in B + 3 for the boundary clock B at the interval stage,
                                  failed flags change at the end of B + 3
Reference handover                chosen in B + 4, read by the average from clock B + 5
Offset trackers                   c_k changes at the end of B + 5, so mh_align subtracts it from word
                                  B - 15 and mh_wavg adds it from word B - 22
Weight update and ramp            new vector complete at the end of B + 32, weights in use step at
                                  the end of B + 33 to B + 48, read for word n in clock n + 23
Quadrant correction               a pilot's check uses the state after the previous word, and the
                                  new k_c is in force from the pilot's own lane
Pilot qualifier                   formed for word n in clock n + 28 with its phase, taken with the
                                  word's pilot in mh_slice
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

Configuration ranges
--------------------

Every configuration field is accepted at every value. At every value the
latency stays fixed, the weights in use sum to 2^20 or are all zero, a
disabled subcarrier has zero weight, and no unit can stall. The legal ranges
below are those over which the figures of this specification hold at NUM_SC
8 and at the lowest Es/N0 of the channel, 12.78 dB, where the
double-precision model reaches a BER of 1e-2 with adaptation (14.58 dB with
fixed taps). Outside a range the table gives what stops working.

Frequency detector noise
~~~~~~~~~~~~~~~~~~~~~~~~

Every term of the detector in `mh_fo`_ is ``t = a conj(a')``, where
``a = r^4`` is the fourth power of a received symbol r = s + n and a' that of
the symbol L[n] symbols earlier. With the 16QAM levels at plus or minus 1 and
3 (Es = 10), the mean of a is E[s^4] = -68 at every Es/N0, because the noise
moments it involves vanish for circular noise. The mean of t is therefore
4,624 along the residual angle. Its spread comes mostly from the product of
the fluctuations w = a - E[a] of the two fourth powers. At 12.78 dB,
Var(Re w) = 31,700 and E[(Im w)^2] = 14,300, so one term spreads several
times its mean. The sum S of a word over N included subcarriers holds 8N
terms, so its mean grows as 8N and its spread as sqrt(8N). At N = 8 and
12.78 dB the mean of S is 296,000 and its components have standard
deviations of 330,000 (along the mean) and 245,000 (across it). The angle
of S is then far from its small-noise regime, so its rms and its slope G
(the mean of e for a small residual, divided by the residual) are evaluated
from the distribution of S. One LSB of e is 2^-18 turn per symbol, or 6.87
kHz.

======  ========  ===========================  ======  ===========================  ======
N       Es/N0     sigma_e acquiring (L = 1)    G       sigma_e in lock (L = 4)      G
======  ========  ===========================  ======  ===========================  ======
8       12.78 dB  12,020 LSB (82.5 MHz)        0.73    2,917 LSB (20.0 MHz)         0.79
2       12.78 dB  16,189 LSB (111.2 MHz)       0.33    3,970 LSB (27.3 MHz)         0.42
1       12.78 dB  17,424 LSB (119.6 MHz)       0.21    4,292 LSB (29.5 MHz)         0.31
8       14.58 dB  11,051 LSB (75.9 MHz)        0.77    2,661 LSB (18.3 MHz)         0.84
2       14.58 dB  15,857 LSB (108.9 MHz)       0.40    3,867 LSB (26.6 MHz)         0.46
1       14.58 dB  17,233 LSB (118.3 MHz)       0.26    4,243 LSB (29.1 MHz)         0.37
======  ========  ===========================  ======  ===========================  ======

The noise is white from word to word (consecutive words correlate by less
than 0.03). It falls as 1/sqrt(N) only while the mean of S exceeds its
spread. As N falls it approaches the rms of an angle spread evenly over the
detector range (18,900 LSB acquiring, 4,730 LSB in lock), and G falls
towards zero. The fixed-point model, measured at zero offset with the loop
held at its weakest gains, gives 12,280, 16,120 and 17,350 LSB acquiring
and 3,040, 3,940 and 4,260 LSB in lock at N = 8, 2 and 1 and 12.78 dB. These
include the lasers' frequency noise, 2 pi 300 kHz T rad^2 per symbol, which
amounts to sigma_L = 4.6 MHz (670 LSB) per word.

Loop gains
~~~~~~~~~~

With the slope G, the loop filter of `mh_fo`_ has the gains
``Kp = G 2^-kp`` and ``Ki = G 2^-(ki + 12)`` per word. For the bandwidths
below, the continuous second-order approximation holds:

.. code-block:: text

    wn      = sqrt(Ki)                                     rad per word
    zeta    = Kp / (2 wn) = sqrt(G) 2^((ki - 2 kp + 10) / 2)
    2 BL    = wn (zeta + 1 / (4 zeta))                     cycles per word, two-sided
    sigma_F = sqrt((sigma_e / G)^2 + sigma_L^2) sqrt(2 BL) frequency wander, rms

Acquisition. The loop delay of 14 words makes the proportional loop unstable
at kp 3 and below and leaves a phase margin of 42, 66, 78 and 84 degrees at
kp 4, 5, 6 and 7. The jitter of the acquisition loop, about
``sigma_e sqrt(2^-kp / (2 G))``, is 8.5, 6.0, 4.3 and 3.0 MHz at kp 6 to 9
(N = 8, 12.78 dB), and the pull-in from 100 MHz, about
``2^kp / G ln(100 MHz G / 14 MHz) + 78`` words with 78 words for the
smoother and the loop delay, takes 222, 367, 656 and 1,233 words. ACQ_KP is
legal from 7, the smallest value whose jitter fits the largest lock band
(see `Lock detector bounds`_), to 9, which leaves 7,500 words of the
9,000-clock target for the lock count. ACQ_KI from ``2 ACQ_KP - 10`` gives
zeta of at least sqrt(G), 0.85 at N = 8, so the pull-in does not overshoot.
The integral is cleared when lock sets, so a weak integral costs nothing.

Tracking. The frequency error of the NCO turns the phase over one 32-symbol
window of the phase search by 2 pi Delta_f 32 T. Kept below a tenth of the
lasers' own phase variance over the window (2 pi 300 kHz 32 T = 0.034
rad^2), it limits the wander to 0.52 MHz rms. At N = 8 and 12.78 dB
(sigma_e / G = 25.3 MHz) the formulas give:

======  =========================================================================
TRK_KP  sigma_F in MHz rms and zeta, by TRK_KI
======  =========================================================================
10      0.65 and 0.63 (9), 0.53 and 1.78 (12), 0.51 and 5.0 (15)
11      0.54 and 0.44 (10), 0.46 and 0.63 (11), 0.41 and 0.89 (12), 0.36 and 2.5 (15)
12      0.38 and 0.44 (12), 0.32 and 0.63 (13), 0.29 and 0.89 (14), 0.27 and 1.26 (15)
13      0.27 and 0.44 (14), 0.23 and 0.63 (15)
14      0.24 and 0.31 (15)
======  =========================================================================

TRK_KP is legal from 11 to 13 and TRK_KI from ``2 TRK_KP - 11`` to 15, which
keeps zeta at 0.63 or more and sigma_F at 0.46 MHz or less. At TRK_KP 10
the wander is within 3% of the limit at best, and at TRK_KP 14 zeta stays
below 0.5. The gear shift reaches TRK_KP ``2^TRK_KP - 2^ACQ_KP`` included words
after lock, and the wander figures hold from then on.

Lock detector bounds
~~~~~~~~~~~~~~~~~~~~

M / 64 is the residual smoothed with a coefficient of 1/64. For white e its
standard deviation is ``sigma_M = sigma_e / sqrt(127)`` and it correlates by
63/64 from one word to the next. Lock sets with the first run of LOCK_COUNT
consecutive words with ``|M / 64| <= LOCK_BAND``. For a Gaussian process of
this correlation, the wait for a run of C words within plus or minus
k sigma_M exceeds 7,500 words with a probability below 1% when k is at least
the value below. The 7,500 words are the 9,000-clock target less the
pull-in at ACQ_KP 9.

==================  ======
LOCK_COUNT C        k
==================  ======
up to 128           1.0
129 to 256          1.5
257 to 512          2.0
513 to 1,024        2.5
1,025 to 2,048      3.0
==================  ======

sigma_M at 12.78 dB with N included subcarriers, in LSB of LOCK_BAND:

========  =====  =====  =====  =====  =====  =====  =====  =====
N         1      2      3      4      5      6      7      8
========  =====  =====  =====  =====  =====  =====  =====  =====
sigma_M   1,543  1,435  1,350  1,277  1,215  1,158  1,111  1,063
========  =====  =====  =====  =====  =====  =====  =====  =====

The lower bound of LOCK_BAND is ``k(LOCK_COUNT) sigma_M(N)``. With all eight
subcarriers included it is 1,595 up to a LOCK_COUNT of 256, then 2,126,
2,658 and 3,189 up to 512, 1,024 and 2,048. With fewer included
subcarriers it grows by sigma_M(N) / sigma_M(8), which is 1.35 at N = 2 and
1.45 at N = 1, much less than sqrt(8 / N), because the detector is near its
noise limit. The reset values (LOCK_BAND 2,048, LOCK_COUNT 256) meet the
bound for N of 3 or more. Closing the loop at the acquisition gains lowers
sigma_M by less than 10% (986 against 1,088 LSB measured at N = 8), so the
bound holds for the closed loop.

The lower bound of LOCK_COUNT comes from the start of the smoother. M is
zero after a datapath reset and rises towards G times the error with a time
constant of 64 words, so the first LOCK_COUNT words can be in band whatever
the offset. Lock on such a run is safe only when the pull-in has brought
every offset up to 100 MHz inside the range of the four-symbol detector by
then, with three standard deviations of the acquisition jitter sigma_Fa to
spare:

.. code-block:: text

    LOCK_COUNT >= 14 + 2^ACQ_KP ln(100 MHz / (56.25 MHz - 3 sigma_Fa)) / G

With G = 0.68, the slope between 50 and 100 MHz at N = 8 and 12.78 dB, this
is 195, 329 and 579 words at ACQ_KP 7, 8 and 9. With a shorter count, lock
can set on the rising M of an offset beyond 56 MHz, and the loop then
settles on an alias 112.5 MHz off with lock set. The upper bound of 2,048 is
the largest count for which a band within the limits below meets the
target. At N of 2 or less, k sigma_M exceeds the upper band limit above a
LOCK_COUNT of 1,024.

LOCK_BAND has an upper bound of 4,096. A word in band allows a loop error of
up to LOCK_BAND / G, to which the acquisition loop adds its jitter (874 LSB
rms at ACQ_KP 7, N = 8 and 12.78 dB). From lock on, the four-symbol detector
covers plus or minus 8,192 LSB (56.25 MHz) and aliases beyond that by 16,384
LSB (112.5 MHz). At 4,096 an error at the band edge still lies about three
standard deviations of the jitter inside that range (4,096 / 0.73 + 3 x 874
is about 8,200). At N = 2 the slope of 0.33 moves this limit below the lower
bound, and no band meets both.

Phase averaging and health
~~~~~~~~~~~~~~~~~~~~~~~~~~

The phase of a block carries the quantization of the test phases, which are
64 LSB apart (18.5 LSB rms), and the estimation noise of its 64 symbols. At
12.78 dB that noise is about ``1 / sqrt(2 x 64 Es/N0)`` = 0.020 rad (13 LSB),
and decision errors raise it to about 20 LSB. The deviation of one
subcarrier's block from another's is then about 38 LSB rms. The fixed-point
model gives 45 LSB, with 0.12% of the deviations beyond 192 LSB and 0.03%
beyond 256 LSB. The mean deviation m_k of an interval averages 16 blocks
whose windows overlap (92 symbols in all) against the common phase, and
spreads by about 16 LSB (23 LSB in the fixed-point model).

The quality of a block sums the squared distances of 32 symbols over four
components and divides by 16. At 12.78 dB the noise per component is 1,080
in the scale of `Number formats`_, which decision errors shorten to 956 on
average, so a healthy block has a quality of about 7,650. The fixed-point
model gives 8,100, because the residual phase error adds to it, with a
spread of 940 per block and 560 for the mean of an interval. A subcarrier
that carries noise only, at the power of the signal, gives 16,700 for one
test phase and about 15,600 after the minimum over the 16 phases, with a
spread of 1,260 for the mean of an interval. With a power tilt these
figures follow the Es/N0 of each subcarrier, and the limits below apply to
the weakest subcarrier's.

* OUTLIER_PHASE from 48 to 112. The band of 4 x 48 = 192 LSB is five
  standard deviations of the derived deviation (four of the measured one),
  so about one healthy block in a thousand fails the test. The band of
  4 x 112 = 448 LSB ends one test-phase step before the quarter-turn
  boundary at 512 LSB, beyond which a block can be resolved into the
  neighbouring quarter turn.
* OUTLIER_QUALITY from 11,900, four standard deviations above the quality of
  a healthy block (8,100 + 4 x 940). 131,071 switches the test off.
* VAR_THRESHOLD from 11,900 to 13,000. The lower limit is the same as for
  OUTLIER_QUALITY, so a healthy block seldom makes its subcarrier noisy, and
  a healthy interval lies 6.8 standard deviations below it. The upper limit
  is two standard deviations below the interval mean of a subcarrier that
  carries noise only (15,600 - 2 x 1,260), whose intervals are then high
  with a probability of 0.98 or more. Such a subcarrier anchors by rule 3
  or 5 only after its noisy flag clears, which needs an interval that is not
  high and nine clocks without a block above the threshold, and its next
  block above the threshold stops it again.
* MIN_VALID from 1 to 16. An interval holds 16 words, so 16 marks any gap,
  and a variance taken from a single valid word still spreads by only 12%.
* TRACK_SHIFT from 2 to 5. The tracker moves c_k by 2^-TRACK_SHIFT of m_k
  per interval, a first-order loop whose offset jitter is
  ``sigma_m sqrt(2^-s / (2 - 2^-s))`` (16, 6.0 and 2.9 LSB at s = 0, 2 and 4,
  and 23, 6.3 and 3.1 LSB in the fixed-point model) and whose rounding leaves
  a dead zone of 2^(s - 1) LSB. From 2 the jitter is below a tenth of a
  test-phase step, and up to 5 the dead zone is at most a quarter of one.
* FAIL_COUNT from 1 to 15. At the lower limit of VAR_THRESHOLD a healthy
  interval is high with a probability far below 1e-9, so one bad interval is
  a real one. A dead subcarrier keeps its weight for FAIL_COUNT intervals
  plus 49 clocks.
* RESTORE_COUNT from 3 to 15. At the upper limit of VAR_THRESHOLD an interval
  of a noise-only subcarrier is good with a probability of up to 0.02, and
  three good intervals in a row keep a false restore below 1e-5 per
  interval.

Pilot check and soft output
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A pilot at the corner amplitude of 192 is decoded wrongly with a probability
of about Q(192 / 33) = 3e-9 per component at 12.78 dB, so the true hypothesis
is ready at every qualified pilot once the history is full. A hypothesis a
quarter turn off matches about one pilot in four and delays sync only
through a tie, with a probability of about ``2 (1/4)^SYNC_COUNT`` per pilot.
Sync is declared 8 + SYNC_COUNT checked pilots after a restart or after the
first qualified pilot (16 words each), and reported 8 checked pilots later. Every subcarrier acquires its own k_c, so
subcarriers that start in different quadrants from the reference each sync
on their own quadrant.

On qualified pilots a wrong hypothesis can be ready alone only after the
true one has failed, which at 12.78 dB takes a slip during acquisition. A
slip leaves bits of the old quarter turn in every H_h, and until they have
shifted out, 8 pilots later, every hypothesis matches about one pilot in
four. The accuracy runs of the fixed-point model see up to 48 slips of the
phase estimate over 16 streams of 2^22 symbols at 12.78 dB, about 4.6e-5 per
pilot of one polarization, so a slip falls into the 8 + SYNC_COUNT pilots of
an acquisition with a probability of ``4.6e-5 (8 + SYNC_COUNT)``. Running
the acquisition rules over the pilot sequence with one quarter-turn slip at
a uniformly drawn pilot of that window gives the chance that the sync is
false.

==========  =====================  ==========================
SYNC_COUNT  False sync after a     False sync per acquisition
            slip in the window     at 12.78 dB
==========  =====================  ==========================
1           0.73                   3.0e-4
2           0.42                   1.9e-4
3 (reset)   0.20                   1.0e-4
4           0.085                  4.7e-5
6           0.013                  8.4e-6
8           8e-4                   6e-7
10 to 15    below 2e-4             below 2e-7
==========  =====================  ==========================

Acquisitions follow a datapath reset, a restart, a restore and every loss
of sync, so in steady traffic they are rare. A subcarrier that dies stays
TRACKING, and its pilots qualified, until FAIL_COUNT bad intervals have made
it FAILED. A polarization that is acquiring then collects about FAIL_COUNT
pilots of noise before they are dropped. Fewer than 8 + SYNC_COUNT of them
cannot fill a history and reach a sync, but a history that was already full
can let a wrong hypothesis be ready alone, with the chances of the table
above, and that false sync ends as below. Acquisition rarely meets the death
of its own subcarrier, because it lasts 8 + SYNC_COUNT pilots.

A sequence that was never real fails three checks in four at random, and
each failure turns k_c. With the recovery flag it leaves
sync after a mean of 2.8, 4.9, 7.2 and 8.3 checked pilots at LOSS_COUNT 2,
4, 8 and 15, and in 99% of cases within 7, 13, 21 and 27, counting 2.1 to
6.2 failed checks on average. It is not reported and counts no slip, because
it passes 8 checks in a row with a probability of only 4^-8. Its k_c is then
random, so decisions can stay a quarter or half turn off until the next
sync, 8 + SYNC_COUNT pilots later.
Every value of SYNC_COUNT from 1 to 15 is legal.

A single slip fails one check, so it is corrected in sync only when
LOSS_COUNT is at least 2. A confirmed sync leaves only after LOSS_COUNT
failures in a row. A confirmed sync that meets noise, as when its
subcarrier dies, counts its failed checks as slips until then. Its s steps
on at every pilot, so if the sync outlasts the noise, the first checked
pilot after the signal returns corrects k_c, and if it does not, no new
sync is declared before the subcarrier is settled again. LOSS_COUNT is
legal from 2 to 15.

The soft output is ``v SOFT_SCALE / 128``. At 12.78 dB the outer level plus
three standard deviations of noise reaches 192 + 3 x 33 = 291, which stays
inside plus or minus 127 for SOFT_SCALE up to 55. At 16 the inner level maps
to 8 and the noise to 4 LSB rms, the least that keeps the rounding of the
soft value below the noise. SOFT_SCALE is legal from 16 to 55.

Adaptation
~~~~~~~~~~

An update of `Update`_ moves the taps, taken with 1.0 = 1, by
``2^-(mu + 18) e conj(x)``. At the nominal input level (16QAM levels at 64,
E|x|^2 = 40,960 at either sample phase) a tap sees the power
lambda = 40,960 / 2^18 = 0.156. The largest eigenvalue of the 14 taps that
feed one output is about twice that, because a T/2-spaced signal with a
roll-off of 0.1 fills half the band.

* MU_DD from 7 to 10. With the loop delay of 24 updates the update is stable
  for ``2^-mu 2 lambda < pi / (2 x 24 + 1)`` = 0.064, that is from mu = 3. Its
  excess error, ``2^-mu 14 lambda / 2`` = 1.09 x 2^-mu of the error power, is
  1% or less from mu = 7, which costs about 0.04 dB. Its time constant
  ``2^mu / lambda`` = 6.4 x 2^mu words fits the 8,064 words of the gear
  shift up to mu = 10.
* MU_CMA from 6 to 12. The CMA error ``y (R2 - |y|^2) / 2^14`` restores a gain
  error ``2 E|y|^4 / (2^14 E|y|^2)`` = 6.6 times as strongly as the
  decision-directed error, so the stability limit and the time limit move
  by 2.7 shifts. CMA's own excess error does not enter the accuracy figures,
  which are held in DD-LMS.
* LEAK_SHIFT 0, or from MU_DD + 5 to 15. The leak pulls a converged tap by
  2^-(LEAK_SHIFT + 4) per update, which the DD-LMS gradient balances at a gain
  loss of ``2^(MU_DD - LEAK_SHIFT - 4) / lambda``. From MU_DD + 5 the loss is
  1.25% or less, which moves the outer level by 2.4 LSB, a fourteenth of the
  noise at 12.78 dB.
* CMA_RADIUS from 811 to 879. The value 845 is ``E|s|^4 / E|s|^2 / 64`` =
  1.32 x 40,960 / 64 for 16QAM at the nominal level. A radius off by x
  scales the output of CMA by sqrt(1 + x), so within 4% the outer level
  moves by at most 4 LSB, an eighth of the noise at 12.78 dB.
* DEGEN_THRESHOLD from 768 to 2,048. The check compares
  ``|det| / sqrt(n_X n_Y)`` with DEGEN_THRESHOLD / 4096. Parallel rows show up
  to 0.13 after the row sums are cut to 1/16 of unity, and converged rows of
  the unitary channel show 1. The lower limit, 3/16, lies one step of 1/16
  above the parallel rows, and the upper limit is half the converged ratio.

With converged rows the dispersion of an interval, ``D >>> 11``, has a mean
of 375.5 at 12.78 dB and spreads by 44.6 (32 terms of 252 rms each). With the
rows still rotated by the channel's 0.6 rad it has a mean of 485.4 and spreads
by 52.9. The fixed-point model gives 375.7 and 43.7, and 483.6 and 55.6. The
automatic change to DD-LMS must come within the gear shift with a
probability of 99%, which allows an expected wait of 110 intervals for
CMA_INTERVALS good intervals in a row, and rotated rows must pass
CMA_INTERVALS intervals in a row with a probability below 1e-6. CMA_THRESHOLD
is legal between the limits below. For a count between two rows the lower
limit of the higher row and the upper limit of the lower row apply.

==============  =====================
CMA_INTERVALS   CMA_THRESHOLD
==============  =====================
4               358 to 387
6               378 to 417
8               390 to 436
12              407 to 460
16              419 to 474
24              434 to 493
32              444 to 505
64              472 to 531
==============  =====================

CMA_INTERVALS is legal from 4 to 64. Below 4 no threshold meets both
conditions, and above 64 the run itself outlasts the wait.

Legal ranges
~~~~~~~~~~~~

N is the number of included subcarriers, k(C) and sigma_M(N) are those of
`Lock detector bounds`_.

================  ========================  ==============================  ==========================================
Field             Legal range               Reason                          Outside the range
================  ========================  ==============================  ==========================================
SC_ENABLE         at least one subcarrier   N enters the lock band bound    With no subcarrier enabled the loop has no
                  below NUM_SC                                              input and drops lock after LOCK_COUNT
                                                                            words, every output lane is invalid and
                                                                            every weight is zero
PREF_REF          0 to NUM_SC - 1           reference choice                Never chosen, and the lowest-numbered
                                                                            eligible subcarrier is the reference
ACQ_KP            7 to 9                    stability with the 14-word      Below 4 the loop oscillates and never
                                            delay, jitter at lock, pull-in  locks. At 4 to 6 lock can hand the
                                            time                            four-symbol detector an error outside its
                                                                            range. Above 9 lock from 100 MHz can take
                                                                            longer than 9,000 clocks
ACQ_KI            2 ACQ_KP - 10 to 15       damping of the pull-in          The pull-in overshoots and lock comes
                                                                            later. With ACQ_KP 9 and ACQ_KI 0 the loop
                                                                            is unstable and never locks
TRK_KP            11 to 13, and not below   wander of 0.52 MHz, damping     Below 11 the wander can exceed 0.52 MHz
                  ACQ_KP                                                    and the accuracy figures are not
                                                                            guaranteed. Above 13 the tracking loop is
                                                                            underdamped and settles slowly
TRK_KI            2 TRK_KP - 11 to 15       damping of the tracking loop    The loop rings after lock and the wander
                                                                            grows
LOCK_BAND         k(LOCK_COUNT) sigma_M(N)  lock within 9,000 clocks at     Below, lock sets late or never. The loop
                  to 4,096                  12.78 dB, error at lock inside  then keeps the acquisition gains and the
                                            the four-symbol range           one-symbol detector, DD-LMS does not adapt
                                                                            and no interval is good or bad. Above,
                                                                            lock can set on an error outside the
                                                                            four-symbol range, and the loop can settle
                                                                            112.5 MHz off with lock set
LOCK_COUNT        195, 329 or 579 (ACQ_KP   pull-in inside the four-symbol  Below, lock can set on the rising M after
                  7, 8 or 9) to 2,048       range before a run can end,     a reset while the error is beyond 56 MHz,
                                            lock target                     and the loop settles 112.5 MHz off with
                                                                            lock set. Above 2,048 no legal band meets
                                                                            the target, and a loss of lock is reported
                                                                            only after LOCK_COUNT words. 0 acts as 1
OUTLIER_PHASE     48 to 112                 deviation noise at 12.78 dB,    Below, healthy blocks leave the average
                                            quarter-turn boundary           and their weight falls on the anchor.
                                                                            Above, blocks near the quarter-turn
                                                                            boundary enter the average. From 128 the
                                                                            test passes every block
MIN_VALID         1 to 16                   16 words per interval           0 acts as 1. Above 16 every interval is
                                                                            low, every enabled subcarrier fails and
                                                                            none restores, the weights are zero and
                                                                            the common phase holds. The failed
                                                                            subcarriers leave the detector while
                                                                            locked, so lock drops after LOCK_COUNT
                                                                            words, returns, and drops again
TRACK_SHIFT       2 to 5                    offset jitter, dead zone        Below 2 the offset jitter adds phase
                                                                            noise. Above 5 an offset error of up to
                                                                            2^(TRACK_SHIFT - 1) LSB stays, and from 11
                                                                            the offsets no longer move after their
                                                                            refinement
OUTLIER_QUALITY   11,900 to 131,071         healthy block quality at 12.78  Below, healthy blocks leave the average
                                            dB
VAR_THRESHOLD     11,900 to 13,000          healthy and noise-only quality  Below, healthy subcarriers turn noisy and
                                            at 12.78 dB                     stop anchoring, and below about 10,300
                                                                            their intervals turn high and they fail.
                                                                            Above, a dead subcarrier fails late or
                                                                            never and its phase stays in the average
FAIL_COUNT        1 to 15                   a bad interval is a real one    0 acts as 1
RESTORE_COUNT     3 to 15                   false restore of a noise-only   0 acts as 1. Below 3 a dead subcarrier is
                                            subcarrier                      restored now and then
SYNC_COUNT        1 to 15                   ties of quarter-turn            0 acts as 1
                                            hypotheses, false sync after a
                                            slip during acquisition
LOSS_COUNT        2 to 15                   a single slip keeps sync        0 acts as 1. At 1 every slip leaves sync,
                                                                            and the subcarrier is corrected only after
                                                                            8 + SYNC_COUNT pilots, later than 64
                                                                            symbols
MU_CMA            6 to 12                   stability with the 24-update    Below, the taps can diverge to saturation
                                            delay, convergence time         and the data are lost until a load. Above,
                                                                            CMA converges slowly
MU_DD             7 to 10                   stability, excess error,        Below 7 the BER rises with the excess
                                            convergence time                error, and below 3 the taps can diverge.
                                                                            Above 10 DD-LMS reconverges slowly
LEAK_SHIFT        0, or MU_DD + 5 to 15     gain loss of converged taps     The gain of converged taps drops and the
                                                                            outer decisions lose margin
CMA_RADIUS        811 to 879                output gain of CMA              CMA converges to a scaled constellation,
                                                                            and the dispersion test of the automatic
                                                                            mode is off its scale
CMA_THRESHOLD     by CMA_INTERVALS, see     dispersion of converged and     Below, the change to DD-LMS comes late or
                  the table above           rotated rows at 12.78 dB        never. Above, rows that CMA has not
                                                                            separated can change to DD-LMS
CMA_INTERVALS     4 to 64                   as CMA_THRESHOLD                0 acts as 1, otherwise as CMA_THRESHOLD
DEGEN_THRESHOLD   768 to 2,048              ratio of parallel and           Below, a degenerate pair can stay
                                            converged rows                  undetected. Above, healthy subcarriers are
                                                                            re-seeded and restore again and again
SKEW              0 to 63                   the whole field                 none
SOFT_SCALE        16 to 55                  noise and clipping of the soft  Above, the outer points clip. Below, the
                                            output at 12.78 dB              soft values lose resolution, and 0 gives
                                                                            zero soft values. Hard decisions do not
                                                                            change
ADAPT_MODE        0 to 3                    the whole field                 none
================  ========================  ==============================  ==========================================

Small sizes
-----------

The product has NUM_SC 8, and NUM_SC 1 and 2 are test sizes. Every rule of
this specification applies at every size, but some invariants and figures
rest on several subcarriers carrying the common phase or on the detector
averaging over them. The table states which hold at NUM_SC 2 and 1, and the
reasons follow it.

=============================  ======================================  ======================================
Invariant or figure            NUM_SC 2                                NUM_SC 1
=============================  ======================================  ======================================
Fixed latency                  holds                                   holds
Weights sum to 2^20 or are     holds                                   holds, the weight in use is 2^20 or
all zero, disabled weights                                             zero
zero
Common phase step of at most   holds while some subcarrier carries     holds at a restore while the
pi/32 at a drop or restore     signal, also when both restore at       subcarrier carries signal. A drop
                               once, unless the taps loaded into the   leaves no signal, and the common
                               reference turn its phase                phase holds. A load whose taps turn
                                                                       the phase steps it by that turn
Common phase step of at most   holds                                   no handover exists
pi/32 at a handover
Lock within 9,000 clocks from  holds with LOCK_BAND at least           holds with LOCK_BAND at least
plus or minus 100 MHz          k(LOCK_COUNT) x 1,435. With the         k(LOCK_COUNT) x 1,543. With the
                               reset values about 0.15% of runs at     reset values about 2% of runs at
                               12.78 dB miss the target                12.78 dB miss the target
Frequency wander after lock    0.44 MHz rms at 14.58 dB and 0.49 MHz   0.57 MHz rms at 14.58 dB and 0.67 MHz
at the reset gains             at 12.78 dB, within 0.52 MHz            at 12.78 dB, above 0.52 MHz
Frequency wander over words    1.0 MHz rms over runs, 90% of runs      2.1 MHz rms over runs, 90% of runs
4,000 to 16,384 at 14.58 dB    below 1.6 MHz (NUM_SC 8: 0.27 MHz,      below 3.3 MHz
                               90% below 0.40 MHz)
Slip corrected within 64       holds                                   holds
symbols
Uncorrected slips and BER      not claimed                             not claimed
Mass skew change               holds                                   holds, every skew change of the live
                                                                       reference is one
Weight ramp after a datapath   the weights in use first change at the  no ramp, a new vector is applied whole
reset                          end of clock 124 to 139 after the
                               reset ends
=============================  ======================================  ======================================

Latency and weights. The schedule and the weight ramp have no term in
NUM_SC, and the slots of the reciprocal unit for subcarriers at or above
NUM_SC carry zero, so both invariants hold at every size. At NUM_SC 1 the
one active subcarrier takes the whole residue, so its new weight is 65,536
whenever it is active.

Drop and restore with a carrier. When subcarrier k leaves or enters the
average while another subcarrier carries the common phase, the mean of the
common phase moves by W_k times the error of k's offset. At NUM_SC 2, W_k is
about one half. The offset error of a settled subcarrier is its tracker
jitter (6 LSB at TRACK_SHIFT 2) and, after a restore, the spread of the
refining mean m_k (16 LSB, 23 LSB in the fixed-point model), so the step is
8 to 12 LSB rms and stays below 64 LSB by more than five standard
deviations. Until a dying subcarrier fails, those of its blocks that pass
the outlier test still enter the average at a random phase. They move
single lanes of the common phase by up to ``W_k 4 OUTLIER_PHASE`` LSB (128 LSB
at NUM_SC 2 and the reset OUTLIER_PHASE, 32 LSB at NUM_SC 8), with a mean of
zero.

Restore of every subcarrier. At NUM_SC 1, and at NUM_SC 2 when both
subcarriers restore at once (a commit that loads both, for example), no
subcarrier can anchor by rules 1 to 4 from the clock in which the request is
set until the first re-initialized offset is in use. The reference anchors
by rule 3 through its restart while it carries signal. At NUM_SC 1 the
common phase is its phase before, during and after the restore, so it does
not step. At NUM_SC 2 the common phase leaves the average for the
reference's phase, which moves it by the other subcarrier's weight times the
error of its offset, as in a drop with a carrier (8 to 12 LSB rms), and the
other subcarrier is re-initialized against the reference. When a shorter
wait lets the other subcarrier settle one boundary before the reference, it
takes the reference and the whole weight, and the common phase moves by the
full error of its offset, which was refined against the reference alone. When the taps
loaded into the reference turn its phase, the common phase steps by that
turn at both sizes, as at NUM_SC 8. Only where no
subcarrier carries signal, as when every input is lost, does the common phase
hold, and it then falls behind the channel by the phase walk of the
channel until an anchor returns.

Handover. A handover changes only the reference number, and the new
reference keeps its offset, so at NUM_SC 2 the common phase moves only by the
difference of the two anchors' offset errors. At NUM_SC 1 there is one
candidate and no handover.

Lock. The bound of `Lock detector bounds`_ with sigma_M(2) = 1,435 and
sigma_M(1) = 1,543 asks for a LOCK_BAND of 2,153 and 2,315 at LOCK_COUNT 256.
The reset band of 2,048 is then k = 1.43 and 1.33 standard deviations wide,
and the wait for 256 in-band words exceeds the 8,400 words left after the
pull-in in about 0.15% and 2% of runs at 12.78 dB. The acquiring slope of
0.33 and 0.21 also asks for a LOCK_COUNT of about 680 words at ACQ_KP 7 (N = 2)
before a run can no longer end on the rising M after a reset, so at the
reset values a lock on the alias 112.5 MHz off is not excluded at NUM_SC 1
and 2.

Wander. The wander follows from `Loop gains`_ with the detector figures of
`Frequency detector noise`_ for two subcarriers. At 14.58 dB the referred
noise sigma_e / G is 57.6 MHz (26.6 MHz over a slope of 0.46), 2.65 times the
21.7 MHz of NUM_SC 8 where 1/sqrt(N) scaling alone would give 2, because 16
terms per word leave the detector further outside its small-noise regime.
The lower slope also narrows the loop (2 BL = 5.9e-5 against 8.2e-5 cycles per
word) and lowers zeta from 0.65 to 0.48. At the reset gains sigma_F is
0.44 MHz at NUM_SC 2 against 0.20 MHz at NUM_SC 8, and 0.49 against 0.23 MHz at
12.78 dB. The fixed-point model, run for 600,000 words at 14.58 dB, gives
0.43 and 0.18 MHz. At NUM_SC 1 sigma_F is 0.57 MHz (0.67 MHz at 12.78 dB),
above the limit of 0.52 MHz.

A window that starts a few thousand words after lock also holds the decay
of the error at lock. That error has the jitter of the acquisition loop,
5.4 MHz rms at NUM_SC 8 and 10.8 MHz at NUM_SC 2 (14.58 dB), and each gear of
the gear shift reduces it by about e^-G. At NUM_SC 2 the decay, with zeta of
0.48 at the last gear, outlasts a window of 12,000 words. The linear loop
with the detector figures above, locked at word 700 (NUM_SC 8) and 1,800
(NUM_SC 2), gives an rms over words 4,000 to 16,384 of 0.27 MHz at NUM_SC 8
(median over runs 0.22 MHz, 90% of runs below 0.40 MHz, 3% above 0.5 MHz)
and 1.0 MHz at NUM_SC 2 (median 0.72 MHz, 90% below 1.6 MHz, 99% below
2.4 MHz). At NUM_SC 1, locked at word 2,500, it gives 2.1 MHz (median
1.4 MHz, 90% below 3.3 MHz).

Slips. A slip is corrected at the next checked pilot of its own subcarrier,
at most 64 symbols later, at every size. Sync is acquired only on qualified
pilots, so at NUM_SC 1 and 2 it waits for the later lock of those sizes. The
rate of slips, and with it the count of uncorrected slips and the BER, rests
on the common phase averaged over eight subcarriers. Its block noise falls
as 1/sqrt(N), from about 27 LSB for one subcarrier at 12.78 dB to 9.5 LSB
over eight, so these figures are held at NUM_SC 8 and not claimed at 1 and
2.

Mass skew change. At NUM_SC 2 the rule applies as at NUM_SC 8. At NUM_SC 1 no
other subcarrier can carry the common phase, so every skew change of the
live reference is a mass skew change. The reference keeps its offset and
goes on anchoring, and the common phase follows it through the change. It
holds only on the lanes that the change leaves invalid.

Weight ramp. After a datapath reset, word 0 reaches the interval stage in
clock 28, and without a rephase the boundaries fall in clocks 43, 59, 75 and
91. A subcarrier that is enabled, not acquiring and not low becomes TRACKING
at the first decision and is settled after the third. The vector of clock 75
is the first with weight and is applied whole at clock 108, and the vector of
clock 91 starts a ramp, so the weights in use first change at the end of
clock 124. A rephase by the reference's first pilot stretches one interval
by up to 15 words, so they change at the end of clock 139 at the latest. At
NUM_SC 2 this ramp is seen whenever both subcarriers are active and their
variance estimates differ between the two boundaries, which noise makes
certain (two variances held at the floor of 16, as without noise, give
equal vectors and no ramp). At NUM_SC 1 the vector is 65,536 or zero, a
change between them is applied whole, and no ramp is seen.
