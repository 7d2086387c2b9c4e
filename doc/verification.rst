Verification
============

The block is verified against one transaction-level reference model written
in C from the specification, linked into a SystemVerilog testbench over
DPI-C. The model and the testbench were written from the specification and
the top-level ports only, without reading the RTL. Where model and RTL
disagreed, the specification decided which was fixed.

Reference model
---------------

The model has three parts, all in ``dv/model``.

===================  ===========================================================================
Part                 Contents
===================  ===========================================================================
Channel              16QAM with pilots, raised-cosine pulse at 2 samples per symbol, transmit
                     laser phase noise, per-subcarrier skew, local-oscillator phase noise,
                     frequency offset and drift, polarization rotation, power tilt, AWGN,
                     10-bit quantization, fixed taps from the channel, and events scheduled at
                     a symbol or word (phase steps and quarter-turn slips on one subcarrier or
                     all, loss and return of valid, noise in place of the signal, a common
                     phase ramp or frequency step), start quadrants and pilot phases per
                     subcarrier, and the true channel phase of every symbol
Fixed-point chain    the bit-exact form of every unit and of the chain, stepped one clock at a
                     time with the exact feedback delays of the specification, with unit entry
                     points for mh_align with mh_wavg and for mh_slice
Double precision     the same algorithms and delays without quantization, for the accuracy
                     targets
===================  ===========================================================================

The fixed-point chain returns output word T - 28 when it takes input word T,
because mh_wavg in a clock depends on the adaptation state of that clock,
which depends on every commit up to it. The pilot sequence of the channel
pauses over gaps in valid, as the specification describes.

The model's own self-test (part of ``make test``) checks error-free
decisions without impairments at the register reset values, frequency lock
from every offset of the test plan, agreement of the fixed-point and
double-precision BER over a short run, and quarter and half-turn slips on
single subcarriers with three subcarriers starting in other quadrants. Each
slip must cost exactly the symbols up to the next pilot and count once, also
for two slips in one direction and for a slip and its reverse. It checks the
mh_align and mh_wavg entry point against the chain, and spot values of the
phasor table, the CORDIC, the phase-search window, the pilot sequence, the
pilot tracker under each quadrant hypothesis and on loss of sync, the
reciprocal unit and the normalized weight vector.

Accuracy run
------------

``make accuracy`` holds the accuracy and slip targets on the C model alone.
It takes about two and a half minutes, so it is not part of ``make test``.
The channel has 150 kHz linewidth per laser, a 40 MHz offset with a drift of
2 Hz per symbol, a fixed polarization rotation, a 3 dB tilt and a
transmit-laser skew of 3k symbols on subcarrier k, which skew registers of
21 - 3k cancel. Taps are fixed and every register is at its reset value. The
run searches for the Es/N0 at which the double-precision chain has a BER of
1e-2 (bisection to 0.01 dB over 16,384 words), then runs both chains over
2^20 words, which is 2^22 symbols per subcarrier and polarization, after
9,000 words of acquisition.

Slips are counted against the channel's true phase less the NCO phase. The
phase estimate slips when its error moves more than 67.5 degrees away from
the quadrant it held. A slip of the output is a run of symbols whose
derotation, pilot correction included, is off by more than 67.5 degrees. It
is corrected when the output error is back within 45 degrees, and
uncorrected when the run is still open at the end. Two slips that a pilot
falls between therefore count as two.

The table gives three runs, seed 21 at the Es/N0 that its search found and
seeds 22 and 23 at 14.59 dB (``make accuracy ACCURACY_ARGS="1048576 14.59 22"``
for seed 22). Slips are counted per subcarrier and polarization stream and
summed over the 16 streams.

=============================================  ======================  =============================================
Quantity                                       Target                  Measured (seeds 21, 22, 23)
=============================================  ======================  =============================================
Es/N0 for double-precision BER 1e-2            set by the search       14.58 dB (seed 21)
BER, fixed point against double precision      within 10 %             1.0075e-2 / 1.0045e-2, 1.0045e-2 /
                                                                       1.0006e-2, 1.0054e-2 / 1.0003e-2
                                                                       (+0.3 %, +0.4 %, +0.5 %)
Slips of the phase estimate                    none given              32, 32, 60
Output slips corrected                                                 33, 32, 47
Uncorrected slips per subcarrier               at most 1 per 2^22      0 in every run
Longest correction                             64 symbols              62, 55, 63 symbols
=============================================  ======================  =============================================

The slips of the estimate came in equal numbers on every subcarrier (2 per
stream on seeds 21 and 22, 4 on seed 23 except 2 on subcarrier 0), which
point to slips of the common phase, and the pilots of every subcarrier undid them.

Testbench
---------

``dv/tb`` holds plain SystemVerilog classes: an APB driver with the register
map of the interface document, a stimulus source that takes words from the
channel model, a model stepper and a scoreboard. One Verilator build serves
every test, and the test is chosen at run time with ``+TEST``. The build uses
random initial state (``--x-initial unique``, ``+verilator+rand+reset+2``) and
runs with assertions on, including the checker modules bound to every unit.

The scoreboard compares, in every clock, ``out_valid`` of every lane and, for
valid lanes, ``out_pilot``, ``out_i``, ``out_q`` and ``out_hard`` of every
subcarrier, polarization and lane against the model's output word for that
clock. A test that compares fewer symbols than it sent fails, and a cycle
watchdog fails a test that stops producing output. The testbench computes the
commit clocks from the rules of the interface document and mirrors every
completed register write into the model.

The skew registers exist to cancel the walk-off of the transmit laser's phase
noise, so a skew that does not match the channel is a misconfigured link and
makes the subcarriers' phases disagree. In t_commit_skew, t_skew_reference and
t_random the channel follows the committed skews. The channel delays the laser
phase of subcarrier k by 63 - d_k symbols, where d_k is its committed skew,
and the new channel skew takes effect with the input word that carries the
commit marker. The local oscillator's phase noise is added after the skew, so
a skew change still moves the subcarrier's phase by the oscillator's walk over
the skew difference (about 114 LSB rms for 58 symbols at 150 kHz).

Tests
-----

Each test runs 2^16 symbols per subcarrier unless the table says otherwise.
Tests marked with a minimum of 2 fail at once when built with fewer
subcarriers.

=====================  ===========================================================================
Test                   Stimulus and checks
=====================  ===========================================================================
t_smoke                noise only, identity taps, bit exact
t_channel              every channel impairment with matching skews and fixed taps, bit exact
t_random               random enables, skews, soft scales and gains from the seed, valid gaps,
                       a second random configuration committed mid-traffic, channel skews
                       matching the committed ones, loop gains within a factor of two of
                       their reset values
t_valid_gaps           random valid gaps with a skew that is not a multiple of 4, lane valids exact
t_latency              latency at skews 0, 1, 2, 3, 17 and 63 measured on the outputs
t_commit_skew          skew increases and decreases committed mid-traffic, also on subcarrier 0,
                       with the channel skew changed at the marker word, pilot sync drops and
                       returns on each changed subcarrier, no slip counted
t_coef_load            an unrelated commit keeps the taps, a commit with one load bit reloads one
t_fo_lock              lock from -100, -50, 0, 50 and 100 MHz within 9,000 clocks, status bit exact
t_fo_delay             probe of the frequency loop delay on the applied NCO phase
t_reacquire            all subcarriers invalid for 2,000 clocks, offset moved by 30 MHz, relock
t_resets               each reset alone in mid-traffic, an access in the first clock after each,
                       datapath reset pulses of one and two clocks in mid-traffic
t_apb                  every register, reset values, strobes, error responses, held writes,
                       two ORed load requests with taps near the channel's inverse
t_quadrant_start       start-up at 50 MHz residual offset, the quadrant of every output word
                       judged against the transmitted symbols from 300 words after lock
t_quadrant_disagree    every subcarrier but the reference starts one to three quarter turns off
                       (minimum 2), no slip counted
t_phase_wrap           300 kHz offset with the slowest loop gains, the common phase crosses plus
                       or minus pi at least twice
t_slip_one             one slip, two slips in one direction, a slip and its reverse on one
                       subcarrier, the growth of SC_SLIPS after acquisition equals the slips
                       injected on every subcarrier
t_max_skew_tilt        skew 63 on every subcarrier with a 6 dB power tilt, the weakest
                       subcarrier has the smallest weight
t_sc_dies              a subcarrier loses valid for 3,000 words, another turns to noise for
                       3,000 words (minimum 2), both fail and restore, the others' symbol error
                       rate at most doubles
t_reference_dies       the reference loses valid for 4,000 words (minimum 2), the reference is
                       handed over and returns to the preferred subcarrier
t_handover             PREF_REF moved to a subcarrier with another pilot phase and back
                       (minimum 2)
t_all_fail             every subcarrier loses valid for 1,000 words, later turns to noise for
                       1,000 words, PHASE_VALID clears, every subcarrier restores within the
                       frequency lock time and four intervals
t_restore              a subcarrier fails and restores, then restores after a true phase step of
                       45 degrees plus or minus 2 (minimum 2), its new offset within pi/32 of
                       the truth modulo a quarter turn
t_skew_reference       four skew changes on the reference, with the channel skew changed at the
                       marker word, pilot sync restarts, no slip counted
model_selftest         the model's own checks, run as one more result of ``make test``
=====================  ===========================================================================

Checks in every test
--------------------

Besides the scoreboard, every test checks the following in every clock, on
probes of mh_wavg and mh_slice.

=============================  ===========================================================================
Check                          Rule
=============================  ===========================================================================
Latency                        output lane valids and pilot flags predicted from the input stream and the
                               committed skews and enables, across every commit
Weight sum                     the weights in use sum to exactly 2^20, or are all zero together with the
                               all-zero flag
Zero weights                   a failed or disabled subcarrier has weight zero within 81 clocks, which covers the
                               longest interval, the decision and the ramp
Model state                    weights, reference, PHASE_VALID, common phase of every lane, failed flags,
                               offsets, quadrant corrections and pilot sync equal the model's
Common phase step              after a weight leaves or returns to zero, a failure, a restore or a
                               handover, the mean deviation of the common phase from the channel's phase
                               over 16 words moves by at most 64 LSB (pi/32) for 64 words
Quadrant                       from 400 words after frequency lock and no earlier than word 3,000, no
                               polarization's decisions sit in another quadrant than the transmitted
                               symbols for more than 17 words, one pilot interval
Status reads                   every field of STATUS and the subcarrier registers that the model predicts
=============================  ===========================================================================

The common phase is compared with the channel phase of subcarrier 0 at the
first symbol of each word, less the NCO phase applied to that word, modulo a
quarter turn. t_skew_reference and t_commit_skew (from NUM_SC = 3) compare it
with subcarrier 1 instead, because they change the skew of subcarrier 0, and
the oscillator phase carried by a subcarrier jumps with its own skew while the
common phase should not.

Skew and slip results
---------------------

The table gives seed 1 of the tests that change skews or count slips, with
the channel following the committed skews. The largest common-phase step is
the one that the common phase step check measures.

=================  ==========================================  =========================================
Test               NUM_SC = 2                                  NUM_SC = 8
=================  ==========================================  =========================================
t_commit_skew      fails, both subcarriers change skew in      passes, largest step 46 LSB
                   every commit, steps of 113 to 486 LSB and
                   9 quadrant runs, no slip counted
t_skew_reference   passes, largest step 44 LSB                 passes, largest step 9 LSB
t_random           passes, largest step 14 LSB (seed 2         fails, step of 393 LSB after the second
                   passes, seed 3 fails with 501 LSB after     configuration (seed 2 passes, seed 3
                   the second configuration)                   fails with 127 LSB)
t_apb              fails on the register map's reset value     fails only on the register map's reset
                   of ADAPT_STEP and a step of 135 LSB at      value of ADAPT_STEP, largest step 1 LSB
                   the tap load (seeds 2 to 4: 17 LSB at
                   most)
t_slip_one         fails, 4 slips counted on each subcarrier   passes, also on seeds 2, 3 and 4
                   beyond the injected ones (seeds 2 and 4:
                   6 and 3, seeds 3 and 5 pass)
=================  ==========================================  =========================================

In t_slip_one at NUM_SC = 2 the extra slips come in equal numbers on both
subcarriers in every failing seed, so they are quarter-turn steps of the
common phase, which is averaged over only two subcarriers there. t_random
changes the skew of every subcarrier in one commit, so every subcarrier
restarts at once and none holds the common phase. With the loop gains drawn
over their whole range (tracking loop up to 32 times faster than at reset),
seed 2 also failed before the second configuration, with a step of 420 LSB.

Unit testbenches
----------------

Two units have testbenches of their own in ``dv/unit``. Each drives the unit
through its interfaces, compares every output in every clock with the model's
unit entry point and runs in ``make test`` at its own size.

=================  =======  ====================================================================
Testbench          NUM_SC   Stimulus and checks
=================  =======  ====================================================================
unit_slice         2        symbols under each of the four quadrant hypotheses, one slip, two
                            slips in one direction, a slip and its reverse, corrupted pilots
                            until sync is lost, a restart; outputs, k_c, sync and slip pulses
                            bit exact, slip pulses equal the slips injected, none before word
                            1,000
unit_align_wavg    3        mh_align and mh_wavg together with skews 5, 0 and 13, a silent and
                            a noisy subcarrier, 400 words unlocked, a restore pulse, a handover
                            commit, a subcarrier disabled and enabled; phases, pilots, weights,
                            failures, offsets, SNR and reference bit exact, delayed data exact
=================  =======  ====================================================================

Adaptation tests
----------------

The adaptation model steps mh_eq_adapt one clock at a time, with the update,
interval, alignment, re-seed and load rules of the specification, and is
called by the fixed-point chain for the taps of every word. The adaptation
tests add two checks to the scoreboard. A probe module bound into the
testbench compares the 20-bit coefficient state of every tap of every
subcarrier with the model in every clock. Every read of SC_STATE, SC_RESEEDS
and the adapted taps is compared with the model's value for the clock in which
it completes. The register tests reach the registers through a DPI view of the
register header, so every address and field macro of the header is used.
The testbench's register mirror takes its reset values from the header through
the same view. t_regs compares them with the model's register reset, which is
written from the interface document, so a reset value changed in the header
alone is caught.

Convergence is judged against the channel. The adapted taps, summed per row,
are multiplied by the channel's Jones matrix, and the crosstalk is the power
off the better of the two diagonals divided by the power on it. The BER is
counted against the transmitted symbols with the polarizations taken in either
order, because blind equalization may exchange them. The tests run with the
reset value of ADAPT_STEP unless the table says otherwise.

=================  ===============================================================================
Test               Stimulus and checks
=================  ===============================================================================
t_regs             header against the register map and the model's reset values, reset values
                   during ``rst_n``, each field alone, reserved bits, byte strobes, errors on
                   every unmapped and misaligned address, COMMIT request and load mask,
                   COUNT_CLEAR
t_cma              CMA from identity taps at 30 MHz under a rotation drawn from the seed,
                   crosstalk below 0.1
t_auto_switch      automatic mode from identity taps with a 45 degree X/Y phase difference, a
                   rotation from the seed at -20 MHz and 1.2 rad at 25 MHz, DD-LMS reached, BER
                   below 1e-2 and crosstalk below 0.05
t_dd_offset        DD-LMS from the channel taps with a turning polarization, at 50 and 90 MHz from
                   the reset and at 90 MHz switched on after lock, BER below 1e-2
t_degenerate       degenerate taps loaded in automatic mode, re-seed counted in SC_RESEEDS,
                   recovery, COUNT_CLEAR, a degenerate load on one subcarrier mid-traffic
t_leakage          taps shrink under LEAK_SHIFT 6 against MU_DD 15, then DD-LMS from the
                   programmed taps with the reset steps, BER below 1e-2
t_coef_load_adapt  DD-LMS converged after lock, an unrelated commit moves the taps by at most
                   8 LSB per tap and keeps the BER, a commit with one load bit reloads only that
                   subcarrier
t_resets_adapt     each reset alone with automatic mode running, a tap read completing in the
                   first clock after ``rst_n``, a read held over ``presetn``, re-convergence
t_adapt_delay      one valid word after silence, loop delay on the update probe exactly 24 clocks
t_reference_late   the preferred reference acquires from identity taps while the others run
                   DD-LMS, then a load on it while it is the reference, both restored before it
                   anchors the phase again
unit_eq_adapt      mh_eq_adapt alone at NUM_SC = 2 (``dv/unit/eq_adapt``), random words on every
                   input at the clock the schedule of the specification gives for them, commits
                   with random modes, steps, thresholds, loads and degenerate taps, a lock drop
                   and a failure, every coefficient, ``acquiring``, ``restore`` and the status
                   mode, ``acquiring`` and ``tracking`` compared in every clock after its inputs
                   are applied
=================  ===============================================================================

The adaptation tests at NUM_SC = 2 and seed 1 are bit exact to the model on
every output symbol, on the coefficient state in every clock and on every
status read, also at NUM_SC = 8. Their outcome is given below, with the
result and run time of each at NUM_SC = 8. At NUM_SC = 8, t_auto_switch ends
with BER 7.6e-2 to 1.3e-1 on four subcarriers, t_dd_offset with 1.01e-2 and
1.11e-2 at 90 MHz from the reset, t_degenerate with BER 9.3e-2 to 1.5e-1 on
four subcarriers after the second degenerate load, and t_resets_adapt leaves
subcarrier 6 at crosstalk 0.997 after ``presetn``. The other failures there are
common-phase steps.

=================  ============================================================  =============
Test               Result at NUM_SC = 2                                          NUM_SC = 8
=================  ============================================================  =============
t_regs             passes                                                        passes, 7 s
t_cma              passes, crosstalk 0.002 on both subcarriers after 14,000      passes, 6 s
                   words
t_auto_switch      fails, DD-LMS reached with BER 2.4e-3 and 1.6e-3 on the       fails, 7 s
                   first channel, but 8.7e-2 and 1.2e-1 on the second channel
                   (1.2 rad at 25 MHz), crosstalk at most 0.005
t_dd_offset        fails, BER 7.9e-4 and 5.3e-4 at 50 MHz, 3.1e-1 and 3.0e-1 at  fails, 7 s
                   90 MHz from the reset, 9.0e-3 and 8.3e-3 at 90 MHz after
                   lock
t_degenerate       fails, one re-seed per subcarrier counted and recovered, but  fails, 7 s
                   BER 1.25e-1 on subcarrier 1 after the second degenerate load,
                   and a common-phase step of 157 LSB
t_leakage          fails only on the common-phase step check while the taps      fails, 11 s
                   decay (4 steps, 212 to 501 LSB), BER 1.1e-3 and 1.2e-3 with
                   the reset steps
t_coef_load_adapt  passes, an unrelated commit moves the taps by 26 and 24 LSB   passes, 7 s
                   in all, a load leaves them 3 LSB at most from the programmed
                   taps
t_resets_adapt     passes, crosstalk 0.012 and 0.008 after ``presetn``           fails, 8 s
t_adapt_delay      passes, loop delay 24 clocks on both subcarriers              passes, 7 s
t_reference_late   fails only on the common-phase step check (133 LSB across     passes, 7 s
                   the second restore of the reference)
unit_eq_adapt      passes, 671,888 tap comparisons over 12,000 clocks, 128       at 2 only
                   restore pulses
=================  ============================================================  =============

The accuracy run was repeated with adaptation. ``make accuracy`` with the
register overrides of identity taps and automatic mode on every subcarrier
(Es/N0 14.59 dB, seed 21, 2^22 symbols per subcarrier) gives the
fixed-point BER below. The double-precision chain does not adapt, so the ratio
that the run prints does not apply, and the reference is the 1e-2 that the
double-precision model reaches with the channel's fixed taps at that Es/N0.
The slip figures of the run do not apply either, because the slips are counted
against the channel's phase and each adapted row keeps a phase of its own.

=============================  =================
ADAPT_STEP                     Fixed-point BER
=============================  =================
0xB97 (LEAK_SHIFT 11)          4.46e-2
0xE97 (reset, LEAK_SHIFT 14)   5.81e-3
=============================  =================

The unit test ``unit_eq_adapt`` runs at NUM_SC = 2 only and takes under one
second.

Run time
--------

``make test`` builds one top-level testbench for every test and one binary
per unit testbench, then runs the tests two at a time with ``JOBS=2``. The
generated C++ is compiled at ``-O1``. The figures below were taken at
NUM_SC = 8 on two cores of a shared machine, so they vary with its load.

=====================================  ==================
Step                                   Wall time
=====================================  ==================
``make lint``                          49 to 156 s
Top-level testbench build              about 4 to 5 min
Both unit testbench builds             about 1.5 min
t_fo_lock                              19 s
t_latency                              0.5 s
Every other top-level test             5 to 9 s
``make test``, builds included         503 to 533 s
``make elab``                          107 to 159 s
=====================================  ==================

Planned tests
-------------

The following tests wait for the adaptation. The rules they check are
already in the specification.

=====================  ==========================================================================
Test                   Stimulus and checks
=====================  ==========================================================================
=====================  ==========================================================================

Bound checkers
--------------

Every unit has a checker module with concurrent assertions, bound in its own
file. The checkers cover the valid and marker rules of every interface, the
APB protocol and the held writes, the commit timing, and the tag check in
mh_slice that a phase meets the data of its own block.

Mutants
-------

``make mutants`` applies one-line faults to a copy of the RTL and runs the
named test against each. The faults are deliberate test bugs listed in
``dv/mutants/mutants.tsv`` with the old text, the new text, the test that
must catch them and the subcarrier count at which that test is built. The
lines were drawn with ``shuf`` by ``scripts/mutants.py`` and each fault taken
from its fixed operator list, half of them in control logic. A mutant is
killed when its test fails, the testbench's cycle watchdog included. A build
error or a wall-clock time-out is no kill. In a mutant run the testbench stops
at its first mismatch (``+STOP_ON_ERROR``).

A row that names a module in the equivalence column is settled by a proof:
the original and the mutated module either elaborate to the same netlist or
eqy proves them equivalent, and the simulation runs only when the proof
fails. At most two survivors are waived, each with its reason in the table.

Each mutant is built at the smallest subcarrier count its test needs, with
unoptimized C++ and a compiler cache shared by all builds of the run, two at
a time. Every test named in the table must first pass on the unmutated copy
at the same count, and the copies of the different counts are built side by
side. A row left the table only when its line was gone. Four rows left in
this way: one on an equalizer sum line that the three-multiply product
rewrote, one on a reset value of the alignment delay that the reset rule
removed, one on a restart clear of the pilot hit counts, and one on the line
that read the cleared counts. The restart-clear mutant survived because the
restart also clears the fill count, so no hypothesis can match before the
counts are cleared again, and the redundant clear was then removed. Each row
was replaced by a new draw.

Formal
------

Five properties are proved with SymbiYosys on single units. A harness in
``dv/formal`` instantiates the unit, resets it in the first clock and
constrains its inputs only as the rest of the block drives them. The helper
registers and the rules sit in a bound checker (mh_csr_formal,
mh_wavg_weights_formal) that is compiled into every top-level test as well,
where each rule runs as concurrent SVA. For the proof, the same rule is a
clocked assertion of one expression over the same helper registers.
``make formal`` runs the properties in turn, prints one line per property
and fails when one fails, stays undecided or runs longer than 10 minutes.
The whole run takes 160 s. The bounded proofs use smtbmc with yices.

==================  ==================  ============================================================  ==================  ======
Property            Unit, NUM_SC        Rule                                                          Proof               Time
==================  ==================  ============================================================  ==================  ======
csr.idle            mh_csr, 1           ``pready`` is low in every clock in which ``presetn`` is low  unbounded, abc pdr  1 s
csr.wait            mh_csr, 1           with ``presetn`` high an access phase completes at once,      unbounded, abc pdr  2 s
                                        except a write while ``rst_n`` is high and the superframe
                                        counter is 0 or 1, which waits until counter value 2
csr.marker          mh_csr, 1           while ``rst_n`` is high the marker is high exactly at         unbounded, abc pdr  8 s
                                        counter value 0 in the first clock after reset or with a
                                        request pending from a completed write of 1 to COMMIT.REQ
wavg_weights.sum    mh_wavg_weights, 2  the weights in use sum to exactly 2^20 with the all-zero      bounded, 52 clocks  100 s
                                        flag low, or are all zero with the flag high
wavg_weights.zero   mh_wavg_weights, 2  a subcarrier whose active flag is low in each of the first    bounded, 52 clocks  49 s
                                        16 clocks after a boundary has weight zero from clock
                                        B + 49 until the next vector is applied
==================  ==================  ============================================================  ==================  ======

The superframe counter of the register port rules is kept in the checker. It
restarts at zero in the first clock after ``rst_n`` rises. A pending request
is set by a completed write of 1 to COMMIT.REQ with byte 0 strobed, and is
dropped by ``presetn`` or taken by a commit. The marker is not checked while
``rst_n`` is low, because the datapath ignores it then, nor in a boundary
clock with ``presetn`` low, because the interface document does not say
whether that boundary commits. The register port harness is an APB master
that obeys the protocol (a setup phase before every access phase, address,
direction, data and strobes held until ``pready``) and is not reset by
``presetn``.

The weights harness raises boundaries at least 16 clocks apart and drives
``since_boundary`` from them, bit i high in clock B + i. It keeps the
reference below NUM_SC and holds the active flags from clock B + 8 to
B + 33 of every boundary. The variances are pinned to 12,345 and 54,321
because the solver does not finish the reciprocal arithmetic with free
variances in ten minutes. Boundaries, active flags, the reference and
``has_blocks`` stay free. The depth of 52 clocks covers the first vector
after reset, which is applied in clock 35 at the earliest, and the first
ramp step of a second boundary 16 clocks later. Longer ramps, later
boundaries and the real variances are covered by the concurrent form of the
same rules in every top-level test.

Every proof was seen to fail once on a scratch copy of the RTL in which the
unit was renamed and wrapped in a faulty shell with the same ports.

==================  =====================================================  ======================
Property            Planted fault                                          Result
==================  =====================================================  ======================
csr.idle            ``pready`` forced high in an access phase while        fails in clock 2
                    ``presetn`` is low
csr.wait            every access phase completes at once                   fails in clock 2
csr.marker          the marker delayed by one clock                        fails in clock 3
wavg_weights.sum    ``since_boundary`` bit 32 cleared, so the residue is   fails in clock 36
                    never added
wavg_weights.zero   subcarrier 0 always seen as active                     fails in clock 51
==================  =====================================================  ======================

Coverage
--------

``make coverage`` builds the testbench a second time with Verilator's line
and user coverage (``--coverage-line --coverage-user``, C++ at -O1 and -O0
without inlining), runs every top-level test at NUM_SC = 2 into its own
coverage file and merges the files with ``verilator_coverage`` into an lcov
record. The figure counts the files in ``rtl/`` and leaves out the bound
checkers in ``rtl/checkers``, which are verification code bound into the
design. Branches are the coverage points that Verilator reports for each arm
of an ``if`` or ``case``. The target fails when lines or branches are below
90 %. The test plan has no covergroups, and the cover properties of the
bound checkers are not part of the figure.

======================  ==================  ==========================
Measure                 Covered             Figure
======================  ==================  ==========================
Lines                   1,949 of 2,022      96.4 %
Branches                1,271 of 1,719      73.9 %
Wall time               build and 33 tests  525 s on 2 build jobs
======================  ==================  ==========================

The branch figure is below the limit, so the target fails. Of the 448
branches never taken, 417 are in mh_bps_rotate. Without that file the
branches reach 839 of 870 (96.4 %). No exclusion is applied, because an
exclusion needs a written reason from the designer of the unit. The figures
were taken while 17 of the 33 tests failed on their own checks (none of them
on a formal checker), so these tests stopped early and covered less than they
will once they pass.

Layout
------

``make pnr`` takes every unit through the stock OpenROAD flow on ASAP7, from
synthesis to the routed and extracted database. The whole block is far
above the 30,000 cells that route in about an hour on these machines, so
each unit is synthesized as its own top with its own parameters and laid
out at a reduced size. Every unit shares ``syn/config.mk`` and
``syn/constraint.sdc``. A unit with interface ports gets a thin wrapper in
``syn/units`` that instantiates its interfaces at its own NUM_SC and brings
every signal out to a flat port, because the top of a layout cannot carry an
interface port and an interface at the top would keep its default width.

====================  ======  ========  =============================================
Top                   NUM_SC  Cells     Contents
====================  ======  ========  =============================================
mh_csr_layout         1       6,777     mh_csr whole
mh_eq_mult                    2,866     one complex multiply of the equalizer
mh_eq_sum                     7,367     the tap sum of one butterfly output
mh_bps_lane                   5,413     the window sum of one test phase
mh_fo_loop                    4,722     the loop filter and NCO of mh_fo
mh_fo_angle                   5,133     the angle of the summed detector output
mh_eq_adapt_sc                          one subcarrier of the adaptation
mh_fo_derotator               35,063    the derotation of one subcarrier
mh_wavg_layout        2       35,755    mh_wavg whole, the smallest size with a
                                        reference handover
mh_slice_sc                             one subcarrier of the slicer
mh_align_sc                             one subcarrier of the alignment
====================  ======  ========  =============================================

Cells are counted after synthesis. The equalizer, the phase search and the
frequency loop are laid out as their parts. One butterfly output of mh_eq_sc
is 14 complex multiplies and their sum, and one subcarrier of mh_bps_sc is
16 window sums with 64 rotators and the arg-min. mh_fo at NUM_SC = 1 is
102,420 cells, of which the fourth-power detector of one subcarrier alone
is 48,495, so the detector is not laid out.

The constraints hold for every unit. The clock ``clk`` has a period of
2,222 ps (450 MHz). Every input except the clock has an input delay of at
most 555 ps and at least 50 ps, and every output an output delay of at most
555 ps and at least 0 ps. Inputs are driven by ``BUFx2_ASAP7_75t_R`` and
outputs load 4 fF. The resets are not buffered before placement, so their
paths are excluded until the floorplan is written and are timed like data
from placement on. Timing is checked at the slow corner (``WC``) and the fast
corner (``BC``) on the extracted parasitics of the routed design.

A unit passes when every net with two or more pins is routed, the detailed
router reports no violation, the worst setup and hold slack at both corners
is zero or more, and its gate-level check passes. ``syn/signoff.tcl`` writes
these figures for each unit, and ``syn/pnr_summary.py`` reads them into one
table and fails on a missing report, a line it cannot parse or a failing
unit.

Gate-level check
~~~~~~~~~~~~~~~~

Each routed netlist is simulated in Icarus Verilog with the ASAP7 RVT cell
models against its own RTL, which Yosys reads, flattens and writes out under
another name. Both start from x. The testbench holds the resets low for
16 clocks with random inputs, then drives random inputs for 2,000 clocks and
compares every output of the netlist with the RTL after every clock. An
output bit that is x, or that differs from the RTL, fails the check.

A copy of the synthesized mh_csr netlist in which one ``AND2x2`` cell was
replaced by an ``OR2x2`` failed the check at four of six positions tried.
The other two were not reached by random APB traffic within 2,000 clocks,
because random addresses seldom decode to a register.

Results
~~~~~~~

Slack is in ps after detailed routing on the extracted parasitics. TNS is
the worse of the two corners. Cells count every placed instance except
fillers, and utilization is their area over the core area.

=================  ========  =======  ========  =======  =========  ========  ========  =====  ======  ===  ==========
Unit               Setup WC  Hold WC  Setup BC  Hold BC  Setup TNS  Hold TNS  Area um2  Util   Cells   DRC  Gate check
=================  ========  =======  ========  =======  =========  ========  ========  =====  ======  ===  ==========
mh_csr_layout      391.8     31.8     793.2     27.5     0.0        0.0       1,139     47.6   9,039   0    pass
mh_eq_mult         665.3     51.3     1,215.1   45.2     0.0        0.0       358       41.8   3,176   0    pass
mh_eq_sum          671.8     30.6     1,220.3   29.9     0.0        0.0       1,119     44.5   8,905   0    pass
mh_bps_lane        1,073.2   26.3     1,435.7   32.0     0.0        0.0       747       43.1   6,172   0    pass
mh_fo_loop         500.5     19.2     1,147.9   27.5     0.0        0.0       570       40.9   4,795   0    pass
mh_fo_angle        310.0     37.2     1,054.5   40.0     0.0        0.0       583       40.4   5,073   0    pass
=================  ========  =======  ========  =======  =========  ========  ========  =====  ======  ===  ==========

Every net of these units is routed. The other units have no routed result
yet. mh_wavg_layout reached global routing with a worst setup slack of
+97.5 ps at the slow corner and no negative slack, and its detailed routing
was stopped before it finished. mh_eq_adapt_sc, mh_fo_derotator,
mh_slice_sc and mh_align_sc have not been laid out. Until mh_ram_1r1w maps
its arrays to the register-file macros, mh_align_sc is laid out with flops.
