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
                     phase ramp or frequency step), start quadrants, pilot phases, a source
                     that pauses over valid gaps or loses their symbols per subcarrier, and
                     the true channel phase of every symbol
Fixed-point chain    the bit-exact form of every unit and of the chain, stepped one clock at a
                     time with the exact feedback delays of the specification, with unit entry
                     points for mh_align with mh_wavg and for mh_slice
Double precision     the same algorithms and delays without quantization, for the accuracy
                     targets
===================  ===========================================================================

The fixed-point chain returns output word T - 28 when it takes input word T,
because mh_wavg in a clock depends on the adaptation state of that clock,
which depends on every commit up to it.

A source pauses over its gaps in valid unless the test lets it lose their
symbols. A paused source takes the words of the gap off its schedule, so it
sends no pilot strobe there and its later pilots come as many words later. A
source that loses symbols keeps its schedule and strobes the pilot positions
of the gap with valid low, which is what a transmitter that does not see the
gap would do. A subcarrier that the testbench silences has paused.

The model's own self-test (part of ``make test``) checks error-free
decisions without impairments at the register reset values, frequency lock
from every offset of the test plan, agreement of the fixed-point and
double-precision BER over a short run, and quarter and half-turn slips on
single subcarriers with three subcarriers starting in other quadrants. Each
slip must cost exactly the symbols up to the next pilot and count once, also
for two slips in one direction and for a slip and its reverse. Gaps over 1,
2, 3 and 25 pilots in sync and over 2 pilots with full and with partly
filled histories in acquisition, from a source that paused and from one
that lost the symbols, must fail no check and end in sync with the true
correction. Sync must come at the eleventh checked pilot, or eleven checked
pilots after skipped ones that cleared a partly filled history, and a slip at
the first pilot after a gap in sync must fail exactly one check. Two slips two
checked pilots apart must end a sync that is not yet confirmed, and neither
slips three apart, nor two apart after the confirmation, nor two failures with
a skipped pilot and a pass between them may end it. A false
sequence must stay in sync for the mean number of checked pilots that the
specification gives at LOSS_COUNT 2, 4, 8 and 15 (within 0.2) with at most 1%
beyond its 99% figure, a dropped pilot must clear a partly filled history, and
a subcarrier that dies into noise must declare no sync on it. It checks the
mh_align and mh_wavg entry point against the chain, and spot values of the
phasor table, the CORDIC, the phase-search window, the pilot sequence, the
pilot tracker under each quadrant hypothesis and on loss of sync, the
reciprocal unit and the normalized weight vector.

Accuracy run
------------

``make accuracy`` holds the accuracy and slip targets on the C model alone,
once with fixed taps and once with adaptation. It takes about 7 minutes of
processor time on one core (14 minutes on a loaded machine), so it is not
part of ``make test``. The channel has 150 kHz linewidth per laser, a 40 MHz
offset with a drift of 2 Hz per symbol, a fixed polarization rotation, a 3 dB
tilt and a transmit-laser skew of 3k symbols on subcarrier k, which skew
registers of 21 - 3k cancel. Every other register is at its reset value.

In the fixed-tap part the taps are the channel's. In the adaptation part both
chains start from identity taps with ADAPT_MODE automatic on every
subcarrier, so they acquire with CMA, switch to DD-LMS and adapt to the end of
the run. The double-precision chain adapts by the rules and in the clocks of
the fixed-point chain without rounding. Its errors, gradient, statistics,
alignment angle and degenerate check are exact, it keeps only the saturation
of the taps at plus and minus 2 and of the CMA error at plus and minus 4095,
and its leak is h 2^-(LEAK_SHIFT + 4).

Each part searches for the Es/N0 at which its own double-precision chain has
a BER of 1e-2 (bisection to 0.01 dB over 16,384 words), then runs both chains
over 2^20 words, which is 2^22 symbols per subcarrier and polarization. The
search window and the run start after 9,000 words of acquisition with fixed
taps and after 65,536 words with adaptation, because the adapted taps go on
converging for tens of thousands of words after the switch to DD-LMS. Blind
equalization may leave X and Y exchanged, which the pilots and the demapper
accept, so the errors of each subcarrier are counted in both orders and the
lower count is taken. No subcarrier was exchanged in the runs below.

Slips are counted against the channel's true phase less the NCO phase. With
adaptation the phase that the equalizer adds to each output belongs to it as
well. It is taken for every symbol from the row sums of the fixed-point taps
that equalized the symbol, multiplied by the channel's Jones matrix. The
phase estimate slips when its error moves more than 67.5 degrees away from
the quadrant it held. A slip of the output is a run of symbols whose
derotation, pilot correction included, is off by more than 67.5 degrees. It
is corrected when the output error is back within 45 degrees, and
uncorrected when the run is still open at the end. Two slips that a pilot
falls between therefore count as two. Slips are counted per subcarrier and
polarization stream and summed over the 16 streams.

``make accuracy`` runs both parts with seed 21 and the Es/N0 that each search
finds. Seeds 22 and 23 ran at the Es/N0 of seed 21, for example
``make accuracy ACCURACY_ARGS="1048576 14.58 22"`` for both parts of seed 22
and ``make accuracy ACCURACY_ARGS="1048576 12.78 22 0 2"`` for its adaptation
part at the Es/N0 of that part. The runs in the tables below were made on the
model with the pilot qualifier of mh_slice. The runs of the adaptation at
14.58 dB in the paragraph after them were made before it and not repeated.

=============================================  ======================  =============================================
Fixed taps                                     Target                  Measured (seeds 21, 22, 23)
=============================================  ======================  =============================================
Es/N0 for double-precision BER 1e-2            set by the search       14.58 dB (seed 21)
BER, fixed point against double precision      within 10 %             1.0087e-2 / 1.0060e-2, 1.0046e-2 /
                                                                       1.0018e-2, 1.0042e-2 / 1.0022e-2
                                                                       (+0.27 %, +0.28 %, +0.19 %)
Slips of the phase estimate                    none given              16, 32, 0
Output slips corrected                                                 16, 32, 0
Uncorrected slips per subcarrier               at most 1 per 2^22      0 in every run
Longest correction                             64 symbols              46, 57, 0 symbols
=============================================  ======================  =============================================

=============================================  ======================  =============================================
Adaptation from identity taps                  Target                  Measured (seeds 21, 22, 23)
=============================================  ======================  =============================================
Es/N0 for double-precision BER 1e-2            set by the search       12.78 dB (seed 21)
BER, fixed point against double precision      within 10 %             9.6660e-3 / 9.6896e-3, 9.6523e-3 /
                                                                       9.6796e-3, 9.6362e-3 / 9.6684e-3
                                                                       (-0.24 %, -0.28 %, -0.33 %)
Slips of the phase estimate                    none given              48, 32, 16
Output slips corrected                                                 41, 32, 20
Uncorrected slips per subcarrier               at most 1 per 2^22      0 in every run
Longest correction                             64 symbols              62, 63, 59 symbols
Crosstalk at the end, fixed and double         none given              at most 0.0002 (seed 21)
Re-seeds                                       none given              none (seed 21)
=============================================  ======================  =============================================

The adapted equalizer reaches a BER of 1e-2 at 1.8 dB less Es/N0 than the
channel's fixed taps, which are a single center tap per row. With the
adaptation at 14.58 dB, seeds 22 and 23 gave a fixed-point BER of 3.11e-3
against 3.12e-3 and 3.11e-3 in double precision, with no slip.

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

A test ends with one result line, ``PASSED`` or ``FAILED with N errors by
kind: step S, decisions D``, which counts the errors of every kind that
occurred. The common phase step check reports errors of kind step, and the
decision count of t_load_all reports kind decisions. Every other check
reports kind other. ``make test`` fails on every failed test, except that a
test is waived when the known-failing list of the testbench makefile
(KNOWN_FAILING) names it with a kind (``t_random:step``) and every one of its
errors is of a kind listed for it. Kind other is never listed. Any other
error of a listed test, a crash, a nonzero exit or a result line without the
counts fails the target. A listed test that passes is reported, so that the
list can be shortened. Each listed test stands in the README's known issues
with its figure.

The skew registers exist to cancel the walk-off of the transmit laser's phase
noise, so a skew that does not match the channel is a misconfigured link and
makes the subcarriers' phases disagree. In t_commit_skew, t_skew_reference and
t_random the channel follows the committed skews. The channel delays the laser
phase of subcarrier k by 63 - d_k symbols, where d_k is its committed skew,
and the new channel skew takes effect with the input word that carries the
commit marker. The local oscillator's phase noise is added after the skew, so
a skew change still moves the subcarrier's phase by the oscillator's walk over
the skew difference (about 114 LSB rms for 58 symbols at 150 kHz).

``+TRACE_FIRST=m +TRACE_LAST=n`` prints one line per aligned word from m to n
with the reference, the anchor of lane 0, the lock flag and frequency word,
and for every subcarrier its enable, weight in use, state, settle count, live
flag, skew, offset and derotation error (the phase sent to mh_slice against
its own channel phase), all from the model. The split of the t_random figures
below was read from such traces.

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
t_random               two configurations drawn from the seed, the second committed
                       mid-traffic, with every field that the taps do not use drawn from its
                       legal range in the specification (section Legal ranges), taps frozen,
                       valid gaps, channel skews matching the committed ones, and the common
                       phase step measured on the subcarriers in place (see `Common phase
                       step in t_random`_)
t_valid_gaps           random valid gaps with a skew that is not a multiple of 4, lane valids exact
t_latency              latency at skews 0, 1, 2, 3, 17 and 63 measured on the outputs
t_commit_skew          skew increases and decreases committed mid-traffic, also on subcarrier 0,
                       with the channel skew changed at the marker word, pilot sync drops and
                       returns on each changed subcarrier, no slip counted from NUM_SC = 3 (the
                       specification claims no slip rate at one or two subcarriers)
t_coef_load            an unrelated commit keeps the taps, a commit with one load bit reloads one
t_fo_lock              lock from -100, -50, 0, 50 and 100 MHz within 9,000 clocks, status bit exact
t_fo_lock_gaps         subcarriers 0 and 1 enabled alone, valid gap probability 0.2 on each (the
                       source of 0 loses its symbols, that of 1 pauses), 150 kHz per laser,
                       20 dB, +40 and -60 MHz, lock within 9,000 words and held to the end of
                       each 20,000-word phase, every FO_FREQ read from 8,500 words after lock
                       (the end of the gear shift) within the reset lock band (14.06 MHz) of
                       the offset
t_lock_band_low        LOCK_BAND 797, half its lower bound at the reset LOCK_COUNT with eight
                       subcarriers included, from the datapath reset at 12.78 dB, 150 kHz per
                       laser and 60 MHz. For 12,000 words FO_LOCK must stay clear in every
                       status read and in the model, with the outputs, weights and every read
                       bit exact as in every test. Then the reset LOCK_BAND is committed, and
                       lock must follow within 9,000 words of the commit word and hold to word
                       24,000
t_fo_delay             probe of the frequency loop delay on the applied NCO phase
t_reacquire            all subcarriers invalid for 2,000 clocks, offset moved by 30 MHz, relock
t_resets               each reset alone in mid-traffic, an access in the first clock after each,
                       datapath reset pulses of one and two clocks in mid-traffic, and one of one
                       clock five steps into a weight ramp, after which the sum rule holds. The
                       channel taps are programmed again after ``presetn``, which returned them to
                       the identity. At NUM_SC = 1, where the one weight is never ramped, the
                       reset comes while the weight in use is exactly 2^20, the weight is zero
                       after it and whole again within 160 clocks, with no value between
t_apb                  every register, reset values, strobes, error responses, held writes,
                       two ORed load requests with taps near the channel's inverse
t_quadrant_start       start-up at 50 MHz residual offset, the quadrant of every output word
                       judged against the transmitted symbols from 300 words after lock
                       (minimum 2)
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
                       handed over and returns to the preferred subcarrier, then it carries
                       full-power noise with its valid high for 2,500 words, the common phase
                       held against the channel from the word before the noise to 400 words
                       after it, no slip counted on the other subcarriers
t_handover             PREF_REF moved to a subcarrier with another pilot phase and back
                       (minimum 2)
t_all_fail             every subcarrier loses valid for 1,000 words, later turns to noise for
                       1,000 words, PHASE_VALID clears, every subcarrier restores within the
                       frequency lock time and four intervals
t_restore              a subcarrier fails and restores, then restores after a true phase step of
                       45 degrees plus or minus 2 (minimum 2), its new offset within pi/32 of
                       the truth modulo a quarter turn, then a coefficient load turns its taps
                       by 20 degrees and the first change of its offset after the load must
                       be the turn within pi/32 modulo a quarter turn
t_pilot_gap            gaps in valid of 10, 17, 40 and 400 words on two subcarriers, whose sources
                       pause over the gaps and lose their symbols (minimum 3), both in pilot sync
                       before each gap and at the end, no slip counted
t_fo_wander            at the Es/N0 of the accuracy target (14.6 dB) and 150 kHz per laser, with
                       offsets of 40 and -75 MHz, FO_FREQ read every few clocks from word 4,000
                       to the end of the run, the rms error of the frequency against the
                       channel's offset at most 0.5 MHz (1.6 MHz at NUM_SC = 2, 3.3 MHz at
                       NUM_SC = 1), and lock within 9,000 words
t_skew_reference       four skew changes on the reference, with the channel skew changed at the
                       marker word, pilot sync restarts, no slip counted
t_load_max_skew        a subcarrier at skew 63 beside others at smaller skews (minimum 2) loads
                       taps turned by 20 degrees and then the channel's taps again, and the first
                       change of its offset after each load must be the turn within pi/32 modulo
                       a quarter turn
t_mass_skew            one commit raises every skew from 0 to 63, the reference's included, and
                       a later one lowers them back to 0 (minimum 2), with the reference's
                       windows phased so that its gap makes one interval low; the common phase
                       within pi/32 of the reference's channel phase in every word for 1,500
                       words, the reference never failed or handed over, pilot sync restarts,
                       every subcarrier weighted at the end, no slip counted
t_mass_skew_fail       the first change of t_mass_skew with FAIL_COUNT 1 and other subcarriers
                       taking skews between 11 and 61 (minimum 2), the same checks, so the
                       reference's low interval must not take it out of the mass skew change
t_pilot_pause_acquire  a skew change restarts pilot acquisition on subcarrier 1 (minimum 2),
                       whose source pauses for 3, 7 and 12 words, and from NUM_SC = 3 on
                       subcarrier 2, whose source loses the 20 words that hold its tenth
                       pilot. Each polarization syncs at the eleventh pilot collected since
                       acquisition last started again, which is the restart, a pilot dropped
                       because the model's qualifier of its word is low, or a skipped pilot
                       that cleared a partly filled history. No slip is counted
t_pilot_noise_return   at 30 dB with a 150 kHz transmit laser and a clean local oscillator, a
                       subcarrier other than the reference carries noise with its valid and
                       pilot strobes kept for 800 to 1,600 words, once at the reset PILOT_CFG
                       and three times after PILOT_CFG 0xF1 is committed (minimum 2, the
                       subcarrier and lengths drawn from the seed). For 1,500 words from each
                       return it reports sync again, each polarization in sync gets at most 64
                       wrong decisions and no run longer than 64 symbols, no slip is counted
                       for a sync that may rest on pilots of the noise, and any other sync
                       fails at most one check from 8 words after the return. The other
                       subcarriers are held to the same limits and count no slip
t_pilot_pullin         the channel of t_pilot_noise_return with one offset of each sign between
                       50 and 100 MHz drawn from the seed, each pulled in from a datapath reset
                       of 3 clocks whose commit takes PILOT_CFG 0xF1 (and FO_LOCK_CFG
                       0x03E81000 at NUM_SC = 1). From 1,500 words after lock for 6,500 words
                       every polarization reports sync for at least half the window and gets
                       no run of wrong decisions longer than 64 symbols while it does, and
                       every slip counted ends a run of wrong decisions up to its pilot on a
                       polarization that fails the check
t_restore_pi4          the reference and another subcarrier restored with a channel phase step
                       that puts their deviation at pi/4 less 0, 8, 32 and 64 LSB (minimum 2),
                       the common phase as a 64-word mean against the channel moves at most
                       pi/32 across each restore
t_fresh_drop           loads of subcarriers 1 and 2, then the reference loses valid for 600
                       words at four points of their fresh window (minimum 3), every step of
                       the common phase within pi/32
t_fresh_reference      a load of the reference committed while every other enabled subcarrier is
                       fresh after coming back from FAILED, with PREF_REF 0 and 7 (minimum 2),
                       every step of the common phase within pi/32
t_mass_skew_ramp       the highest subcarrier turns to noise 80 to 112 words before a commit
                       that changes the skew of every other subcarrier, so that it fails 4 to 45
                       clocks before the marker with its weight still ramping out (minimum 3),
                       no lane anchored on Psi while the reference could anchor it, at least one
                       failure inside that range, every step within pi/32
t_restore_burst        a load of subcarrier 1 after a channel phase step of 128, 256 and 384 LSB,
                       with noise alone on exactly the 16 words of the window that refines its
                       offset (minimum 2), the offset after the refinement within pi/32 of the
                       step modulo a quarter turn, the common phase as a 64-word mean against
                       the channel within pi/32 of its value before the weight is applied, over
                       the four windows after it
t_load_all             four loads of every subcarrier with the identity taps already in use, 1,024
                       words apart from word 4,096, at 22 dB with 150 kHz per laser, skews 0
                       and every register at its reset value. For each load on word M the
                       circular mean of the common phase against the channel over words
                       M + 150 to M + 240 lies within 64 LSB of its mean over words M - 100 to
                       M - 10, and no hard decision of an enabled subcarrier is wrong on output
                       words M - 100 to M + 240 (see `Decisions across a load`_)
model_selftest         the model's own checks, run as one more result of ``make test``
=====================  ===========================================================================

Decisions across a load
~~~~~~~~~~~~~~~~~~~~~~~

With exact derotation at Es/N0 22 dB, 16QAM has a symbol error rate of
2.7e-8, so the 87,296 decisions in the four windows of t_load_all at
NUM_SC = 8 would see 0.002 wrong decisions from noise alone, and the test
allows none. The chain's own phase error adds to the noise, though. With
seed 1 the test sees 11 wrong decisions at NUM_SC = 8 on the 4,084 output
words from word 3,000 that lie outside the windows (about 4e-5 of the
decisions), 6 at NUM_SC = 2 and 15 at NUM_SC = 1. A window of 341 words can
therefore hold a wrong decision that no load caused. The log gives the
count from the load word on beside the count of the whole window, so that
the words before the load can be told apart.

Decisions in pilot sync
~~~~~~~~~~~~~~~~~~~~~~~

The two pilot tests judge a polarization's decisions while the model's
pilot state has it reporting sync (declared and confirmed, as SYNC_X and
SYNC_Y show it) both before and after the word's pilot. The model's state
is known for every output word, while a status read returns SYNC_X and
SYNC_Y of one subcarrier at a time, and the RTL's sync flags and every
SYNC_X, SYNC_Y and SC_SLIPS read are compared with the model in every test.
The slips are the model's slip pulses for the same reason. A check failed
where the k_c of a declared sync changed, confirmed or not. At 30 dB with one 150 kHz
laser the phase estimate turns by a few hundredths of a radian per window
against the pi/4 of a slip, so the channel makes no slip. A sync declared
from the start of the noise until 8 + SYNC_COUNT pilots after its end may
rest on pilots of the noise, and no slip may be counted for it. A sync from
before the noise steps on through it, so its first check after the return
may fail once to set the k_c that the noise left, which the specification
prescribes. That is why the check starts 8 words (the phase search window)
after the return and allows one failed check per polarization. One slip
costs at most the 64 symbols up to the next pilot, which sets both limits
on the wrong decisions in t_pilot_noise_return. After a pull-in the phase
estimate of a single subcarrier still slips now and then, so t_pilot_pullin
limits the runs alone and accepts a slip where the decisions of a
polarization that fails the check were wrong up to the pilot, which is a
quarter turn corrected. A slip of the estimate that falls exactly on the
pilot symbol leaves no wrong decision before it and would be reported.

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
                               over 64 words, taken once the zero-weight grace has passed, differs by at
                               most 64 LSB (pi/32) from its mean over the 64 words before the change,
                               and within a window that a test names, the same mean stays within 64 LSB
                               of its value at the start of the window in every word. A change in
                               which the model holds the common phase (anchor Psi and no subcarrier
                               contributing) is measured the same way. Only a hold that begins
                               while no enabled subcarrier carries signal is measured by the hold
                               rule instead, up to its release: after the release, the same mean
                               must lie within 64 LSB of the mean over the 16 words that
                               re-initialized the offset of the subcarrier that takes it up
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
common phase should not. t_random measures the step in another way,
described below.

Changes that come closer together than the 145 words from a change to the
end of its measurement window form one chain, which is measured once after
its last change against the window before its first. A chain is closed when
its measurement would end more than 512 words after its baseline. It is then
measured on the window that ends just before the change that would extend
it, and that change opens the next chain with the same window as its
baseline. Without the limit a test whose weights change every few pilot
intervals never ends a chain and measures nothing. A chain whose baseline
window is not valid takes a new baseline at its next change. Every change
is counted, and a chain that ends without a valid baseline is reported
apart.

The model tells which words held the common phase, because the rule for a
hold is its own (anchor Psi and no subcarrier contributing), and a change
that empties the weights while some subcarrier can still anchor does not
hold it. t_fresh_reference is the case: its two reference loads empty the
weights for about 21 words while the fresh subcarriers carry the common
phase, so both are measured against the window before the change. Holds are
followed from the first word with a weight in use, because the common phase
held from ``rst_n`` was never carried, and across chains, because a release
can come hundreds of words after the drop. A chain that ends while the
common phase holds, or before the hold rule below has been applied, is not
measured.

Whether a subcarrier carries signal is taken from the stimulus that the
testbench drives, not from the design. An enabled subcarrier carries signal
in an aligned word when an input word behind one of its lanes, at the
committed skew, is valid and holds channel symbols rather than noise alone.
Lost valid and the channel's noise-only state carry none. A hold is judged
by its first aligned word.

A hold that begins while some enabled subcarrier carries signal is measured
against the channel with the limit of 64 LSB, like any other change. Its
baseline is the window before the change that led to the hold, which is
kept through the hold, and it is measured on the chain that the release
opens or extends, once its last change has settled. The channel phase could
be followed there, so a common phase that stays where it was while the
channel moves is a step of the derotation. A commit that loads every
subcarrier and holds the common phase is such a case.

The hold rule of the specification's table of cases (section Restore
requests) stands in for the limit only for a hold that begins while no
enabled subcarrier carries signal, as when every input is lost or every
input is noise. It then applies up to the release, even where the inputs
return before it. The common phase has nothing to follow over such an
outage, and it holds on after the inputs return while the frequency loop
pulls in again and the subcarriers restore. Measured against the window
before the loss, the hold would give the walk of the lasers over the
outage, about 1,300 LSB rms over 1,000 words at 150 kHz per laser, and not
a step of the design.

The hold rule applies when the subcarrier that takes the common phase up
(the model's anchor in the first word R after the hold) had its offset
changed after the hold began. That offset was re-initialized against the
held value over the window of its boundary, words R - 28 to R - 13, so the
mean of the common phase against the same channel over words R to R + 63
must lie within 64 LSB of its mean over that window. The next chain to end
is counted as held and not measured again, because its baseline lies before
the hold. A hold that begins without signal and ends without such an offset
change, as in a few words without a contributor or when rule 3 anchors on
the reference as the inputs return, resumes on offsets aligned before it and
is measured like any other chain. The first chain to end after its release
outside a hold must then measure a step, unless a window that the test
names spans the whole hold. A hold that begins without signal and is
measured in none of these ways, or whose release no chain follows before
the test ends, is a step error, because the check has not run on it.

Every test reports how many holds it measured each way, and notes every
release with the way its hold began and how many of its words carried
signal.

Common phase step in t_random
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every subcarrier carries its own channel phase. The local oscillator's phase
noise is added after the skew, so subcarrier k at aligned word m carries the
oscillator phase of symbol 4m - d_k, and a change of NCO frequency by df
turns it against subcarrier j by 2 pi df (d_k - d_j) T. A skew change
therefore moves a subcarrier's own channel phase by the oscillator walk over
the skew difference (114 LSB rms for 58 symbols at 150 kHz) and by the NCO
frequency times that difference. No design can follow this on a subcarrier
whose skew it does not use for the common phase, so a comparison with one
fixed subcarrier's channel phase measures the channel whenever that
subcarrier's skew changes or it stops carrying the common phase.

What the invariant protects is the derotation of the subcarriers that the
event leaves in place. A subcarrier is in place when it is enabled, has a
weight in use that is not zero, and keeps its skew and its equalizer (no load,
no change of ADAPT_MODE) from the start of the 64-word window before the
event to the end of the measurement. For each word the testbench takes every
subcarrier's deviation, the common phase of the ports' probes against that
subcarrier's channel phase less the NCO phase of the same symbol, averaged over
the lanes modulo a quarter turn. The offsets are left out, so offset tracking
after the event cannot hide a step. The step is the mean over the subcarriers
in place, weighted by their weights in use at the start of the event, of the
change of their 64-word circular mean deviation (taken modulo a quarter turn,
because the deviation of a single word spreads by a few hundred LSB at the
lowest Es/N0), from the window before the event to
the window that ends one interval after the last ramp (as in the common phase
step check).

Within one chain the offsets stay nearly where they were, so the common
phase follows the weighted mean of the subcarriers that carry it rather than
the reference. Let r be the residual frequency, the channel frequency less
the NCO frequency word, in 2^-24 turn per symbol. Each subcarrier's phase
less its offset then moves by -r d_k per symbol of skew, the common phase by
-r d_mean, where d_mean is the skew weighted by the weights in use, and the
deviation of subcarrier k by r (d_k - d_mean). A change dr between the two
windows therefore turns subcarrier k against the common phase by

    dr (d_k - d_mean) / 4096 LSB

with d_mean taken over the weights in use in the measurement window. This
term is subtracted before the step is taken. The channel part of dr is the
configured drift times the symbols between the two windows, at 1.8 GBd
(below 1 LSB in t_random). The NCO part is the change of the mean frequency
word between the windows. An earlier version subtracted the NCO change with
the opposite sign and pivoted on the reference. Over 102 subcarrier-events
(seeds 1, 3 and 19 at NUM_SC = 8) the measured change ran against that term
with a slope of -0.80. Offset tracking pulls the pivot slowly towards the
reference, so the term overstates the turn by about a fifth.

No event is left out for the state of the frequency loop or for the size of
the term. The specification gives no lock condition for the step, and a
constant residual does not move the deviation, only a change does, which the
term covers. The earlier skip of terms beyond 128 LSB rested on the
quarter-turn ambiguity of the windows, which lies at 512 LSB, and could not
be derived, so it was dropped. A commit that changes a skew, an enable, a
load or a mode starts
an event as well, so the window before it holds no word of the new
configuration. t_random fails when its second half (from the second commit)
measures no chain, or when its first half ends a chain besides the first one
and measures none. The first chain of the run starts from no common phase
and has no baseline.

Where no subcarrier stays in place, the step is measured as follows:

=====================================  ================================================================
Case                                   Measured against
=====================================  ================================================================
Mass skew change, or a reference       the reference of the start of the event, through its own skew
whose weight alone drops               change, when it stays enabled and not failed with its equalizer
Common phase held (the model's         the subcarrier that takes the common phase up, against its own
anchor is Psi and nothing              channel, by the hold rule above
contributes), no enabled subcarrier
carrying signal over the hold
Common phase held, some enabled        every enabled subcarrier that kept its skew and enable through
subcarrier carrying signal in a word   the chain, whatever its weight or equalizer, against its own
of the hold                            channel, as the mean of their changes with equal weights
=====================================  ================================================================

An event that fits none of these is counted and reported as not measured.

Two deliberate test bugs show that the check can fail. Each is planted in a
copy of the RTL and run with ``+TEST=t_random +ONLY_STEP_ERRORS
+STOP_ON_ERROR``. ``+ONLY_STEP_ERRORS`` drops the errors of every other check,
so the scoreboard and the model comparison, which see both faults at once,
cannot stand in for this check.

==========================================  ==================================================================
Planted fault                               Behaviour it must show at the probes
==========================================  ==================================================================
Re-initialized offset off by 96 LSB         the offset probe of a subcarrier that becomes TRACKING from
                                            RESTORING changes in clock B + 5 to the specified value plus 96,
                                            modulo 4096, and the refinement and tracking rules are unchanged
Handover without the handover rule          at a boundary that changes the reference, the new reference's
                                            offset probe changes in clock B + 5 to the offset of the old
                                            reference instead of keeping its value
==========================================  ==================================================================

Both faults were planted by changing mh_wavg_sc and mh_wavg in copies of
an RTL tree that differs from this release only outside the common phase
path, and the testbench of this release was built at NUM_SC = 2 on each copy
without the RTL's own checkers, which stop at the first wrong offset. With
seed 1 both copies fail under ``+STOP_ON_ERROR``, but at aligned word 252
(412 and 404 LSB), before lock, where the unchanged design fails as well
(424 LSB). Run to the end, the first fault moves the hold-rule results of
that seed by at most 10 LSB (9 to 19 LSB at word 2,902) and the second by
up to 187 LSB (75 to 262 LSB at word 3,003), against the unchanged design's
own failures before lock. Neither run therefore shows that the check fails
on the fault alone. At NUM_SC = 8 the copies were run on seeds that pass on
this release:

=========================  ===========================================  ==============================
Copy                       Fails                                        Passes
=========================  ===========================================  ==============================
Re-initialized offset      seed 2, aligned word 8,588, 110 LSB by the   seeds 5, 18 and 20
off by 96 LSB              hold rule on subcarrier 4
Handover without its rule  seed 20, aligned word 249, 141 LSB against   seeds 2, 5, 7, 16 and 18
                           subcarrier 7
=========================  ===========================================  ==============================

The copies share an RTL base that differs from this release outside the
faults, and each passes the seed on which the other fails, so each failure
comes from its own fault.

Skew and slip results
---------------------

The table gives seed 1 at NUM_SC = 8 of the tests that change skews or count
slips, with the channel following the committed skews, from the coverage
build of ``make ci``. The largest common-phase step is the one that the
common phase step check measures.

=================  =========================================
Test               NUM_SC = 8
=================  =========================================
t_commit_skew      passes, largest step 34 LSB
t_skew_reference   passes, largest step 13 LSB
t_random           fails, largest step 477 LSB in
                   ``make random-seeds`` (see below)
t_apb              passes, largest step 22 LSB
t_slip_one         passes
=================  =========================================

The step of 91 LSB that t_random showed before came from its comparison and
its configuration, not from the design. It was traced word by word on the
model with the configuration drawn then (enables 0x36 and then 0x2f, commit
on word 8,448). The commit changed the skew of every weighted subcarrier and
was a mass skew change with subcarrier 1 as the reference, and the reference
moved to subcarrier 0 at word 8,576.

* The loop was unlocked until word 8,900, because the drawn LOCK_BAND of
  1,895 lay below the legal lower bound of 2,658 for its LOCK_COUNT of 542.
  The channel phase less the NCO phase turned by 25 to 126 LSB per word
  (3 to 14 MHz), and single words deviated by up to 400 LSB.
* The compared channel phase, that of subcarrier 1, jumped by 14 LSB beyond
  its frequency slope at its own skew change (55 to 20 symbols).
* The baseline was taken at the first weight change, 48 words after the
  commit, so its window straddled the skew change and the gap of the
  compared subcarrier.
* The design's part is the change of the derotation error of the
  subcarriers that carried the common phase through the event. The
  reference's derotation error moved from 35 to -3 LSB (-38 LSB) between the
  windows before the commit and before the handover, and that of the new
  reference moved 12 LSB from the handover to the measurement. Both are
  within pi/32. After the handover subcarrier 1 walked against the new
  reference with the unlocked loop, and the design's offset tracking moved
  its offset by -147 LSB over the next 600 words.

The measurement was therefore changed as described in `Common phase step in
t_random`_, and the test now draws every field from its legal range.
``make random-seeds`` runs it over seeds 1 to 20 at NUM_SC = 8 and 2, each
size built once, the seeds JOBS at a time, outside ``make ci``. Its table is
below. Step is the largest measured step in LSB, Events the weight changes,
handovers and commits seen, Measured the chains measured and how many of
them by the hold rule, Unmeasured the chains without a baseline, without a
rule and closed at 512 words, and Locked words the words with frequency
lock in each half.

======  ====  =======  ====  ======  ========  ==========  ===========
NUM_SC  Seed  Verdict  Step  Events  Measured  Unmeasured  Locked words
======  ====  =======  ====  ======  ========  ==========  ===========
8       1     failed   477   124     12/0      0/3/7       3095/5700
8       2     passed   30    265     19/0      1/2/17      7539/8192
8       3     failed   276   52      17/0      0/0/0       5426/8192
8       4     failed   285   12      1/0       1/1/0       7148/8192
8       5     passed   17    48      20/0      1/1/0       7978/8192
8       6     failed   294   537     30/0      0/7/30      6394/8192
8       7     passed   10    8       1/0       1/0/0       6527/8192
8       8     failed   213   10      2/0       0/0/0       7491/8192
8       9     failed   55    11      3/0       0/1/0       7253/4649
8       10    failed   412   41      5/0       0/0/1       6698/8192
8       11    failed   402   324     14/0      0/7/18      6570/8192
8       12    failed   299   450     16/0      0/4/18      6375/8192
8       13    failed   277   302     21/0      0/1/17      6687/8192
8       14    failed   498   74      23/0      0/1/1       7375/4576
8       15    failed   99    16      3/2       0/0/0       6451/8192
8       16    passed   15    7       1/0       1/0/0       5909/8192
8       17    passed   4     11      1/0       1/0/0       3434/8181
8       18    passed   10    114     20/0      1/0/1       6709/8192
8       19    failed   238   134     22/0      1/1/3       7653/8192
8       20    passed   16    10      2/0       0/0/0       7223/8192
2       1     failed   488   8       12/11     0/0/0       5580/8192
2       2     failed   30    15      3/3       1/2/0       3116/8181
2       3     passed   38    7       1/0       1/0/0       7460/8192
2       4     passed   31    54      18/0      1/1/1       7282/8192
2       5     failed   101   204     17/0      0/3/13      7436/8192
2       6     failed   332   143     23/0      0/0/4       6678/8192
2       7     failed   466   37      8/0       1/13/3      6544/7887
2       8     passed   64    129     20/0      1/1/6       7236/8192
2       9     passed   2     6       2/0       1/0/0       6364/8192
2       10    failed   296   80      20/0      0/0/0       7684/8192
2       11    failed   144   19      1/0       0/2/1       7071/4450
2       12    failed   501   10      3/2       1/1/0       6245/4179
2       13    passed   9     7       1/0       1/0/0       7025/8192
2       14    passed   1     5       1/0       1/0/0       7596/8192
2       15    failed   473   29      1/0       0/3/1       3365/7852
2       16    passed   34    3       1/0       1/0/0       5745/8192
2       17    failed   12    6       1/0       1/1/0       6921/3171
2       18    failed   485   14      3/1       0/1/0       7235/8192
2       19    failed   30    4       1/2       1/0/0       6843/8192
2       20    failed   146   45      15/0      0/0/0       7356/8192
======  ====  =======  ====  ======  ========  ==========  ===========

Seed 1 at NUM_SC = 8 measures 455, 477, 357 and 86 LSB at words 534 to
2,878, before lock (word 5,100), and 467 LSB at word 5,441, while the NCO
frequency moves by 4.3 MHz, each against subcarrier 7 alone (skew 9), which
carries nearly all of the weight. After lock it measures 4 and 50 LSB at
words 6,002 and 6,440, where the earlier term gave 107 and 100 LSB, and
the second half at most 25 LSB. The term holds only while the offsets stay
where they are. Offset tracking moves each offset other than the
reference's by 2^-TRACK_SHIFT of its error in every interval, so over an
event in which the residual frequency moves by megahertz the pivot drifts
from the weighted mean skew towards the reference's skew, and this is not
modelled. Seed 17 at NUM_SC = 2 and seed 19 at NUM_SC = 2 fail because
their second half measures no chain, and seed 19 also because the window
after one release holds too few valid words.

The second commit of seeds 1, 4, 9 and 11 at NUM_SC = 8 holds the common
phase with signal while it changes the skew or the enable of every enabled
subcarrier, so nothing is left to measure that hold against and it is
counted as not measured. Seeds 4, 9 and 11 then measure no chain in their
second half and fail for it. Holds with signal measured on the subcarriers
that kept their skew reach 160 to 338 LSB in seeds 6, 11 and 12 at
NUM_SC = 8 and 286 to 442 LSB in seed 7 at NUM_SC = 2.

t_all_fail and t_reacquire fail the step check as well, because it cannot
measure their outages. Each outage begins with every input lost or noise,
so the hold rule stands in for the limit, but the common phase is taken up
by rule 3 on the reference as the inputs return, with no offset
re-initialized, and the chains after the release have no baseline and no
subcarrier in place. At NUM_SC = 8 t_all_fail holds from aligned word 3,500
to 4,500 (no word with signal) and from the noise on every subcarrier
(word 6,172) to word 7,087 (signal in 8 words), and t_reacquire holds from
word 1,508 to 3,508 (no word with signal). Each of these three holds is a
step error, and neither test measures any step. Both tests are listed as
known failures of ``make test``. Holds of one or two words without a
re-initialized offset and without a chain after them give the same error at
the end of t_random (word 13,568), t_valid_gaps (word 16,395) and
t_fo_lock_gaps (five holds).

The other tests that hold or hand over the common phase give:

=================  ======================================  ======================================
Test               NUM_SC = 8                              NUM_SC = 2
=================  ======================================  ======================================
t_fresh_reference  5 chains measured, largest 13 LSB       4 chains measured, largest 24 LSB
t_regs             1 chain measured, 2 LSB                 1 chain measured, 6 LSB
t_handover         2 chains measured, largest 3 LSB        2 chains measured, largest 8 LSB
t_restore          5 chains measured, largest 6 LSB        5 chains measured, largest 11 LSB
t_mass_skew        1 chain measured, 2 LSB                 1 chain measured, 1 LSB
=================  ======================================  ======================================

Seed 17 at NUM_SC = 8 and seed 2 at NUM_SC = 2 failed the bit-exact
comparison in the offsets of mh_wavg after their commit (seed 2: subcarriers
0 and 1 at 296 and 3,740 against 53 and 3,516 at aligned word 8,525). The
interval positions, rephases, restore waits, decision clocks and windows of
mh_wavg matched the model clock by clock. The phases at its input did not,
from aligned word 8,467 on. The loop filter update of word 8,449 already
differed, which changed the derotation from word 8,464 and the phase search
from block 8,463. In both seeds the commit on word 8,448 raised
ACQ_KP from 7 to 8 and the update of that word set the lock flag. The
specification's rule for the gear shift (section mh_fo) loads the gear with
the ACQ_KP of that word, so word 8,449 takes the proportional shift 8. The
RTL shifted the step of word 8,449 by the gear before word 8,448's update,
so it took 7 and doubled the step. The RTL was corrected to shift by the
ACQ_KP that the update loads, and both seeds are now bit exact.

The smaller sizes are covered in `Small sizes`_.

Pilot sync results
------------------

The table gives seed 1 of the two pilot tests, each run as its own result
target (``make build/tb/t_pilot_pullin.result``, with ``NUM_SC`` and
``BUILD`` set for the smaller sizes). Every run was bit exact with the model.

=====================  ======  ==============================================================
Test                   NUM_SC  Result
=====================  ======  ==============================================================
t_pilot_noise_return   8       passes. Subcarrier 4 carries noise for 832, 1,158, 1,576 and
                               1,161 words. No sync is declared on the noise. The sync
                               carried through the noise fails one check after the returns
                               of episodes 1 to 3 (one slip each), with at most 63 wrong
                               decisions in sync after a return and runs of up to 53 symbols
t_pilot_noise_return   2       passes on subcarrier 1, one slip after the returns of
                               episodes 1 and 3, at most 36 wrong decisions in sync after a
                               return
t_pilot_pullin         8       passes. Lock at words 642 (+67 MHz) and 668 (-58 MHz), no
                               sync declared before lock, and no slip and none of 416,000
                               decisions in sync wrong in either window
t_pilot_pullin         2       passes. Lock at words 600 and 1,594, no slip and no wrong
                               decision in sync in either window
t_pilot_pullin         1       passes. At +67 MHz (lock at word 1,000) 3 slips, each ending a
                               run of wrong decisions, 196 of 49,136 decisions in sync wrong
                               and runs of up to 52 symbols. At -58 MHz (lock at word 3,494)
                               2 slips, 145 of 49,264 wrong, runs of up to 51 symbols
=====================  ======  ==============================================================

Both tests were also run on the design and model before the pilot
qualifier, to see that they can fail. At NUM_SC = 8 t_pilot_noise_return
counted 8, 90, 0 and 122 slips for syncs that may rest on the noise, and up
to 4,724 of 6,004 decisions in sync were wrong after a return, with runs of
up to 768 symbols. t_pilot_pullin counted 447 and 819 slips in its windows
with runs of up to 1,216 symbols at NUM_SC = 8, and 193 and 128 slips with
runs of up to 1,024 symbols at NUM_SC = 1.
Those runs used the first form of the tests, which judged the declared sync
and counted every slip of the pull-in window. The model of that design has
neither the reported sync nor the probes that the present form reads, so the
present form was not run on it.

Continuity, gap and frequency results
-------------------------------------

The table gives seed 1 at NUM_SC = 8 of the tests that hold the common phase
through a noisy reference, a rotated load and a reset inside a ramp, carry
pilots across valid gaps and measure the frequency loop after lock. Every run
was bit exact with the model.

=================  ==============================================  ==================================================
Test               Check                                           Result
=================  ==============================================  ==================================================
t_reference_dies   common phase held while the reference carries   passes, at most 12 LSB over 2,901 words, largest
                   noise, no slip on the others                    step at an event 5 LSB
t_restore          offset after a load that turns the taps by 20   passes, the offset moves by 208 LSB 63 words
                   degrees, within 64 LSB                          after the load word, 20 LSB off
t_resets           weight sum after a datapath reset inside a      passes, reset at word 1,506
                   ramp
t_pilot_gap        no slip across gaps of 10, 17, 40 and 400       passes, largest step at an event 6 LSB
                   words, paused and run-on sources
t_fo_wander        rms error of FO_FREQ against the offset from    passes, 0.252 MHz (mean +0.161, spread 0.194) at
                   word 4,000, at most 0.5 MHz                     +40 MHz, 0.193 MHz (mean +0.177, spread 0.075)
                                                                   at -75 MHz
t_fo_lock          lock within 9,000 words                         passes, 822, 594, 258, 754 and 646 words
unit_align_wavg    phase to mh_slice held during the reference's   passes, at most 18.8 LSB
                   gap under a 4 MHz ramp
unit_slice_gap     one slip pulse per slip, also for a slip at     passes, 9 pulses for 9 slips
                   the first pilot after a gap
t_random           common phase step at most 64 LSB                fails, 477 LSB before lock (see `Common phase
                                                                   step in t_random`_)
=================  ==============================================  ==================================================

Each of these checks was also run against the RTL of the previous release
with the model of that release, to see that it can fail. t_reference_dies
moved the common phase by 456 LSB and counted slips on every other
subcarrier, the rotated load of t_restore left the offset 226 LSB off,
t_pilot_gap counted 32 slips on the subcarrier whose source ran on,
unit_align_wavg lagged by 113.9 LSB, and t_fo_wander measured 2.98 and
2.50 MHz rms. The reset inside a ramp of t_resets passed there as well.
The same figures were measured again after the later rules for the restore
wait, the high flag and the noisy flag were merged. On the mh_slice that
counted words between pilots, t_pilot_pause_acquire at NUM_SC = 2 came to
sync at the twentieth checked pilot instead of the eleventh.

Small sizes
-----------

CI runs NUM_SC = 8. NUM_SC = 1 and 2 are run with ``make test NUM_SC=1`` and
``make test NUM_SC=2``, each into a build folder of its own, and every test
checks at those sizes what the specification's section Small sizes states
for them. A test marked with a minimum size fails at once when it is built
smaller.

Frequency wander
~~~~~~~~~~~~~~~~

The residual e in lock was measured in the fixed-point chain at 14.6 dB
with 150 kHz per laser. Its rms per word is 18.8, 26.4 and 29.0 MHz at
NUM_SC = 8, 2 and 1, consecutive words correlate by -0.03, and the means over
blocks of 4 to 1,024 words scale as for white noise. The detector alone, built
from the model's quantizer, term and CORDIC functions and fed with 16QAM
symbols at the same Es/N0 and laser noise, gives an rms within 6% of these
and a slope G (mean of e over a residual of plus or minus 2 MHz) of 0.78,
0.46 and 0.32. In lock the loop filter has the gains ``Kp = G 2^-13`` and
``Ki = G 2^-27`` per word at the reset TRK_KP and TRK_KI, the loop delay is
negligible against its time constant, and the noise bandwidth of the second
order loop is ``2 BL = (Kp + Ki / Kp) / 2 = (2 G + 1) 2^-15``, so the wander
is ``sigma_F = (sigma_e / G) sqrt(2 BL)``.

======  ========  =====  ========  =============  ==============================================
NUM_SC  sigma_e   G      sigma_F   Specification  Chain, from word 30,000
======  ========  =====  ========  =============  ==============================================
8       18.8 MHz  0.78   0.21 MHz  0.20 MHz       0.24 MHz (seed 1)
2       26.4 MHz  0.46   0.44 MHz  0.44 MHz       0.53, 0.54 and 0.42 MHz (seeds 1 to 3)
1       29.0 MHz  0.32   0.64 MHz  0.57 MHz       1.15 MHz (seed 1, from word 40,000)
======  ========  =====  ========  =============  ==============================================

The derivation agrees with the specification at NUM_SC = 8 and 2. At
NUM_SC = 1 the slope measured here is lower (0.32 against 0.37), and the
runs of the chain scatter widely because the natural period of the loop,
about 130,000 words, is longer than the window.

t_fo_wander measures from word 4,000, so its window also holds the decay of
the error at lock. The gear shift keeps gear g for 2^g included words, which
is one time constant of the loop at a slope of 1 but only G of one, so the
error at lock falls by about e^(-6 G) until the tracking gain is reached
(0.9% at NUM_SC = 8, 6% at 2, 15% at 1) and then with a time constant of
2^13 / G words (17,800 at NUM_SC = 2). In the chain at NUM_SC = 2, seed 1,
+40 MHz, lock came at word 1,211 and the mean error over each gear from 7
to 12 was 14.7, 12.4, 7.8, 4.7, 2.9 and 1.6 MHz, and 0.68 MHz over the words
at the tracking gain up to word 16,384. Its rms over the window is 1.385 MHz,
1.19 MHz of mean error and 0.71 MHz of spread, and the testbench measures
1.386 MHz. That lies inside the figure that the specification derives for
this window at two subcarriers (1.0 MHz rms over runs, 90% of runs below
1.6 MHz), so it is no fault of the design. The test keeps its limit of
0.5 MHz from NUM_SC = 3 on, and at NUM_SC = 2 and 1 it uses the
specification's 90% figures of 1.6 and 3.3 MHz. At NUM_SC = 1 the run at
-75 MHz measures 3.292 MHz, inside its limit by 0.008 MHz, and one run in
ten is expected above the limit at either small size.

Reset inside a ramp
~~~~~~~~~~~~~~~~~~~

At NUM_SC = 2 t_resets found no ramp because both weights were zero. The
chain, bit exact with the design through the run, showed why. ``presetn``
had returned the programmed taps to the identity, so the datapath resets of
one and two clocks that followed loaded the identity under the channel's
polarization rotation of 0.8 rad, and the SNR estimates fell from 5,000 to
8,000 to about 1,150. After the two-clock reset the loop locked at word 300
with F 7.0 MHz off, inside the lock band. Both intervals were then high
while locked, so both subcarriers failed by word 480. With both failed and
the loop locked no detector term was included, the out-of-band count
reached LOCK_COUNT and lock cleared. A failed subcarrier restores only on
good intervals, which need lock, and the loop, back on both subcarriers at
the acquisition gains with mixed polarizations, had not locked again by word
1,661. Every step follows the lock, inclusion and health rules of the
specification, so the frequency loop has no fault here. The test now
programs the channel taps again after ``presetn``. At NUM_SC = 1 the one
weight is never ramped, so the test resets the datapath while the weight is
whole and checks it as the specification's section Small sizes states.

Figures not claimed at one subcarrier
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The specification claims no BER and no rate of uncorrected slips at one or
two subcarriers, because the block noise of the common phase falls only as
1/sqrt(N). At NUM_SC = 1 the frequency loop adds to it: with the slope of
0.32 the gear shift leaves 15% of the error at lock, and in the chain at
18 dB the loop locked from +50 MHz at word 733 and was still 6.0 MHz off on
average from word 3,000 to 16,384 (6.6 MHz rms), against 0.07 MHz at
NUM_SC = 2 and 0.28 MHz at NUM_SC = 8. t_quadrant_start, t_auto_switch and
t_dd_offset rest on decisions or BER, so they need two subcarriers.
Before that change they failed at NUM_SC = 1 with decisions two or three
quarter turns off from output word 2,201 on, the change to DD-LMS not made by
word 4,793 and a BER of 0.24, and a BER of 0.127 at 50 MHz. t_commit_skew
counts slips only from NUM_SC = 3 and notes them at the smaller sizes (3
slips on the one subcarrier at NUM_SC = 1, none at NUM_SC = 2).

Holds of the common phase
~~~~~~~~~~~~~~~~~~~~~~~~~

The common phase holds only where the model's anchor is Psi and no
subcarrier contributes, and the specification allows that only while no
enabled subcarrier carries signal, as when every input is lost. A load of
every subcarrier and the start after ``rst_n`` are carried by the
reference, or by the lowest-numbered subcarrier that carries signal, so the
limit of pi/32 applies to them as to any other change. Such a load comes at
NUM_SC = 1 with every load and at NUM_SC = 2 when a commit loads both
subcarriers.

t_regs checks this at NUM_SC = 1 and 2, where its commit loads every
subcarrier. The common phase against the channel is measured over the two
windows of t_load_all around the commit on word M, and the two means must
lie within 64 LSB of each other modulo a quarter turn. From the first
aligned word after ``rst_n`` to the end of the run, no word may be held
while an enabled subcarrier carries signal, and no lane may be held while
the reference is live, neither noisy nor high, and its block in that lane is
valid and within OUTLIER_QUALITY and VAR_THRESHOLD. Held words and
contributions are read from the model and signal from the stimulus, as in
the common phase step check. The test fails when the load is not seen,
either window is less than half valid, or any aligned word from M - 100 to
M + 240 is not checked. At NUM_SC = 8 the commit loads two of the eight
subcarriers, the others carry the common phase, and the common phase step
check measures the change.

Run at NUM_SC = 2 against the averaging of the previous release, which held
the common phase from ``rst_n`` and across a load of every subcarrier,
t_regs fails with a step of 96 LSB across its load, 89 words held with
signal and 256 lanes held while the reference could anchor.

Results
~~~~~~~

The table gives seed 1 of ``make test`` at each size on this release, run
on the final design. Every other test and unit testbench passes at both
sizes. At NUM_SC = 2, 47 results pass, 6 fail as known issues with listed
kinds of error alone and 6 fail, four of them at once for their minimum of
3. At NUM_SC = 1, 28 pass, 6 fail as known issues and 25 fail, 21 of them
at once because they need more subcarriers. At NUM_SC = 1 a load is carried
by the one subcarrier, as described under `Holds of the common phase`_.

========================  ===========================================  ===========================================
Test                      NUM_SC = 2                                   NUM_SC = 1
========================  ===========================================  ===========================================
t_fo_wander               passes, 1.386 and 0.472 MHz rms against      passes, 2.372 and 3.292 MHz rms against
                          1.6 MHz                                      3.3 MHz
t_resets                  passes, reset inside a ramp at word 1,506    passes, weight whole again 122 clocks after
                                                                       the reset
t_regs                    passes, step of 0 LSB across the load on     passes, step of 5 LSB across the load on
                          word 6,656, no word held                     word 5,632, no word held
t_commit_skew             fails, the hold from word 7,426, begun       fails, the hold from word 3,075, begun
                          without signal, not measured                 without signal, not measured
t_skew_reference          passes, largest step 35 LSB                  fails, the hold from word 3,072, begun
                                                                       without signal, not measured
t_reference_late          passes                                       fails, 221 LSB against the window before
                                                                       the change
t_apb, t_coef_load,       pass, largest steps 1, 6 and 1 LSB           pass, largest steps 5, 9 and 32 LSB
t_coef_load_adapt
t_degenerate              passes                                       passes
t_resets_adapt            fails, steps of 84, 300 and 313 LSB          passes
t_resets_degenerate       passes                                       fails, rows YX and YY changed during the
                                                                       alignment and not derotated at its end
t_random                  fails, steps up to 493 LSB (known issue)     fails, 77 LSB against reference 0 and
                                                                       holds not measured (known issue)
t_all_fail, t_reacquire   fail, 2 and 1 holds begun without signal     fail, 2 and 1 holds begun without signal
                          not measured (known issues)                  not measured (known issues)
t_fo_lock_gaps            fails, 292 LSB by the hold rule and 5 holds  fails, 8 holds begun without signal not
                          begun without signal not measured (known     measured (known issue)
                          issue)
t_valid_gaps              fails, the hold of word 640 not measured     fails, the holds of words 212 and 356 not
                          (known issue)                                measured (known issue)
t_reseed_unlocked         passes, the loop locks at boundary 2,927     fails at once (minimum 2)
t_quadrant_start,         passes                                       fails at once (minimum 2)
t_auto_switch,
t_dd_offset
t_quadrant_disagree,      passes                                       fails at once (minimum 2)
t_sc_dies,
t_reference_dies,
t_handover,
t_restore,
t_restore_pi4,
t_fresh_reference,
t_load_max_skew,
t_mass_skew,
t_mass_skew_fail,
t_pilot_pause_acquire,
t_restore_burst
t_fresh_drop,             fails at once (minimum 3)                    fails at once (minimum 3)
t_mass_skew_ramp,
t_pilot_gap,
t_reseed_wait
========================  ===========================================  ===========================================

The new stimulus of t_resets was also run at NUM_SC = 8 on t_resets,
t_all_fail, t_sc_dies, t_restore, t_apb, t_coef_load, t_reference_dies,
t_regs and t_resets_adapt. The hold rule of the common phase step check
replaced the held count later, and its results are given under Common phase
step in t_random.

t_resets_adapt at NUM_SC = 2 is not explained. Each step comes when
subcarrier 1 enters the average or leaves it while subcarrier 0, the
reference, carries the common phase, with weights near one half. After the
datapath reset of the test the offset of subcarrier 1 moved from 112 to
1,818 LSB between words 2,000 and 8,000, and it kept swinging by up to
250 LSB between samples 192 words apart until word 10,300, although both
subcarriers had been frozen from word 7,424 and no tap moved. Its offset
error at a drop is therefore far above the tracker jitter of 6 LSB on which
the specification bases the step at NUM_SC = 2, and half of it becomes the
step. The deviation of the common phase from subcarrier 0's channel phase
has a circular spread of 230 to 340 LSB per 1,000 words up to word 10,000
and of 70 to 160 LSB from word 11,000 on. The source of the swing of
subcarrier 1's phase against subcarrier 0 with fixed taps was not traced.
The same test passes at NUM_SC = 8 with steps of at most 4 LSB, where each
weight is about one eighth, so the failure stays open.

Unit testbenches
----------------

Five testbenches in ``dv/unit`` drive a unit through its interfaces or
ports. The unit testbenches of mh_slice, mh_align with mh_wavg and
mh_eq_adapt compare every output in every clock with the model's unit entry
point. unit_csr checks mh_csr against its own model of the register port
rules, and unit_ram checks the RAM wrapper against a behavioural array in the
testbench. Each runs in ``make test`` at its own size.

=================  =======  ====================================================================
Testbench          NUM_SC   Stimulus and checks
=================  =======  ====================================================================
unit_slice         2        symbols under each of the four quadrant hypotheses, one slip, two
                            slips in one direction, a slip and its reverse, corrupted pilots
                            until sync is lost, a restart, gaps of 40 words over which the
                            source runs on or pauses; outputs, k_c, sync and slip pulses bit
                            exact, slip pulses equal the slips injected, none before word 1,000
unit_slice_gap     2        the stimulus of unit_slice and four more gaps of 40 words, run-on
                            and paused, each with a quarter-turn slip at the first pilot after
                            the gap, the same checks
unit_align_wavg    3        mh_align and mh_wavg together with skews 5, 0 and 13, a silent and
                            a noisy subcarrier, 400 words unlocked, a restore pulse, a handover
                            commit, a subcarrier disabled and enabled, then from word 16,384 a
                            phase ramp of a 4 MHz residual (36.4 LSB per word) on every
                            subcarrier with the reference's lanes invalid for 601 words;
                            phases, pilots, weights, failures, offsets, SNR and reference bit
                            exact, delayed data exact, and the phase sent to mh_slice for the
                            other subcarriers, as a 16-word mean against the ramp, within 64 LSB
                            of its value before the gap until 400 words after it
unit_csr           1        a commit request in every superframe position that accepts a write
                            and one during ``rst_n``, the marker at every boundary, writes in
                            positions 0 and 1 held until position 2, an error response as the
                            first access after each reset alone
unit_ram                    random writes and reads with read pauses at two sizes kept in flops
                            and three tiled over macros, the form chosen by each size, read data
                            against a behavioural array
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

===================  ===============================================================================
Test                 Stimulus and checks
===================  ===============================================================================
t_regs               header against the register map and the model's reset values, reset values
                     during ``rst_n``, each field alone, reserved bits, byte strobes, errors on
                     every unmapped and misaligned address, COMMIT request and load mask,
                     COUNT_CLEAR. At one and two subcarriers, where its commit loads every
                     enabled subcarrier, the common phase step across that load within
                     64 LSB and no hold while a subcarrier carries signal (see `Holds of
                     the common phase`_)
t_cma                CMA from identity taps at 30 MHz under a rotation drawn from the seed,
                     crosstalk below 0.1
t_auto_switch        automatic mode from identity taps with a 45 degree X/Y phase difference, a
                     rotation from the seed at -20 MHz and 1.2 rad at 25 MHz, DD-LMS reached, BER
                     below 1e-2 and crosstalk below 0.05 (minimum 2)
t_dd_offset          DD-LMS from the channel taps with a turning polarization, at 50 and 90 MHz from
                     the reset and at 90 MHz switched on after lock, BER below 1e-2 (minimum 2)
t_degenerate         degenerate taps loaded in automatic mode, re-seed counted in SC_RESEEDS,
                     recovery, COUNT_CLEAR, a degenerate load on one subcarrier mid-traffic
t_leakage            taps shrink under LEAK_SHIFT 6 against MU_DD 15, then DD-LMS from the
                     programmed taps with the reset steps, BER below 1e-2
t_coef_load_adapt    DD-LMS converged after lock, an unrelated commit moves the taps by at most
                     8 LSB per tap and keeps the BER, a commit with one load bit reloads only that
                     subcarrier
t_resets_adapt       each reset alone with automatic mode running, a tap read completing in the
                     first clock after ``rst_n``, a read held over ``presetn``, re-convergence,
                     degenerate taps loaded on subcarrier 1 just before ``presetn``, a re-seed
                     counted after ``presetn`` for it and for every subcarrier seen degenerate in
                     DD-LMS, none degenerate in DD-LMS for more than 8 intervals
t_resets_degenerate  a converged degenerate solution (both rows on row X of the channel's
                     inverse) loaded and frozen on subcarrier 1 before ``presetn`` alone. Its
                     taps must hold from the clock after the last update of a word before the
                     load commit to the next commit, read the same before and after
                     ``presetn``, stay degenerate and not be re-seeded. A commit after
                     ``presetn`` configures CMA on it, and it must be re-seeded at the first
                     boundary, 15 clocks after the commit word, with rows YX and YY written
                     from rows XY and XX by the rule of the specification and SC_RESEEDS one
                     higher. Rows YX and YY must adapt in the wait, hold from B + 49 to B + 79,
                     take a derotation of the specified form at the end of B + 80 and adapt
                     after it, with restores in B + 1 and B + 81 only and no further re-seed in
                     2,000 clocks of CMA. A commit of DD-LMS follows, with crosstalk below 0.05
                     and the watch of t_resets_adapt
t_adapt_delay        one valid word after silence, loop delay on the update probe exactly 24 clocks
t_reference_late     the preferred reference acquires from identity taps while the others run
                     DD-LMS, then a load on it while it is the reference, both restored before it
                     anchors the phase again. At NUM_SC = 1 there is no other subcarrier, and the
                     reference number must hold across the load
t_reseed_wait        five re-seeds of subcarrier 2 by a degenerate load in automatic mode, with
                     CMA_INTERVALS 1, 0 and 2 and the change to DD-LMS inside the wait or at the
                     re-seed (minimum 3). One re-seed counted, restores only at the load, the
                     re-seed, the change and the end of the one alignment, rows YX and YY held
                     through the alignment and derotated at its end, ``acquiring`` of the model
                     high exactly from B + 1 to B + 81, and the offset of the subcarrier held in
                     every clock from B + 3 to 5 clocks after the first decision that can clear
                     the request of the alignment's restore. Then, with DEGEN_THRESHOLD 0xFFF and
                     the other subcarriers frozen so that the subcarrier is re-seeded every 96
                     clocks, a commit of CMA 49 clocks after a re-seed (alignment running) and
                     one of frozen 17 clocks after a re-seed (alignment waiting). The CMA
                     commit must leave the alignment running, with rows YX and YY held to
                     B + 79 and derotated at the end of B + 80, restores in B + 1, B + 81 and
                     B + 97, and the next re-seed at B + 96. The frozen commit must cancel the
                     alignment with no restore after the re-seed's own and no further re-seed,
                     and the rows must hold from M + 3. SC_RESEEDS must equal the model's count.
                     A last re-seed from a load turned by 0.3 rad, with CMA_INTERVALS 7 and
                     CMA_THRESHOLD 0x1000 so that every interval in lock is good, places the change
                     to DD-LMS on D + 16 after the derotation at D = B + 80. Restores must come
                     only at the load, B + 1, D + 1 and D + 17, rows YX and YY must adapt in the
                     32 clocks after the change, and output Y must end within 10 degrees of
                     output X
t_reseed_unlocked    every subcarrier in configured CMA at +100 MHz with a polarization rotation,
                     subcarrier 1 loaded at the datapath reset with rows XX and XY the channel's
                     inverse turned by 0.3 rad and rows YX and YY copies of them (minimum 2). The
                     re-seed comes long before lock. The alignment must start at the first
                     boundary C at or after B + 48 with the model's lock flag set at C and C - 16,
                     and C must lie beyond B + 48. Restores must come only at B + 1 and C + 33,
                     and rows YX and YY must adapt in the wait, hold in C + 1 to C + 31 and be
                     derotated at the end of C + 32. One re-seed on subcarrier 1 and none on the
                     others is read. DD-LMS is committed after word 3,000, and decisions are
                     judged from 2,000 words later, because configured CMA leaves the phase of
                     each output free. BER must be below 1e-2 on every subcarrier and, on
                     subcarrier 1, at most 4 times the mean of the others plus 1e-4. Crosstalk
                     must be below 0.05 and output Y within 10 degrees of output X on every
                     subcarrier
unit_eq_adapt        mh_eq_adapt alone at NUM_SC = 2 (``dv/unit/eq_adapt``), random words on every
                     input at the clock the schedule of the specification gives for them, commits
                     with random modes, steps, thresholds, loads and degenerate taps, a lock drop
                     and a failure, every coefficient, ``acquiring``, ``restore`` and the status
                     mode, ``acquiring`` and ``tracking`` compared in every clock after its inputs
                     are applied, then zero samples with taps loaded at +100 and -100 under
                     LEAK_SHIFT 15 and 6, every mirrored pair of coefficients summing to 0 or -1
                     in every clock and decayed to 15 to 35 after 1,500 updates at LEAK_SHIFT 6.
                     The run fails unless a configured frozen mode cancels an alignment and a
                     re-seed raises ``acquiring`` beyond the CMA phase
===================  ===============================================================================

The adaptation tests at NUM_SC = 8 and seed 1, from random initial state, are
bit exact to the model on every output symbol, on the coefficient state in
every clock and on every status read. Their outcome is given below with the
wall time of each on a shared machine.

===================  ====================================================================  ======
Test                 Result at NUM_SC = 8                                                  Time
===================  ====================================================================  ======
t_regs               passes                                                                11 s
t_cma                passes, crosstalk 0.001 to 0.013 after CMA                            15 s
t_auto_switch        passes, DD-LMS reached, BER 8.1e-4 to 1.05e-3 on the first channel    7 s
                     and 1.08e-3 to 1.62e-3 on the second, crosstalk at most 0.002
t_dd_offset          passes, BER at most 7.8e-4 at 50 MHz, 4.7e-3 at 90 MHz from the       8 s
                     reset and 7.6e-4 at 90 MHz after lock
t_degenerate         passes, one re-seed per subcarrier, crosstalk at most 0.001, BER at   8 s
                     most 5.6e-4 after the second degenerate load, largest common-phase
                     step 8 LSB
t_leakage            passes, BER at most 1.0e-4 with the reset steps                       11 s
t_coef_load_adapt    passes, an unrelated commit moves the taps of a subcarrier by 60 to   7 s
                     89 LSB in all, largest common-phase step 2 LSB
t_resets_adapt       passes, largest common-phase step 4 LSB                               10 s
t_resets_degenerate  passes, frozen taps held in clocks 4,098 to 4,864 across              12 s
                     ``presetn``, re-seed in CMA at boundary 4,879, rows held in clocks
                     4,928 to 4,959 and derotated by 4,095, one re-seed, none in DD-LMS,
                     crosstalk at most 0.001, largest common-phase step 14 LSB
t_adapt_delay        passes, loop delay 24 clocks                                          6 s
t_reference_late     passes, largest common-phase step 9 LSB                               7 s
t_reseed_wait        passes, the change to DD-LMS 16 clocks after the derotation at        22 s
                     11,119 with restores in 11,010, 11,024, 11,104 and 11,120, output Y
                     1.7 degrees from output X
t_reseed_unlocked    passes, re-seed at boundary 31, first boundary in lock 831,           25 s
                     alignment from 847 with its restore in 880, BER 3.1e-4 to 4.4e-4
                     (4.4e-4 on subcarrier 1), crosstalk below 0.001, output Y at most
                     1.0 degree from output X
unit_eq_adapt        passes at NUM_SC = 2, 832,048 tap comparisons over 14,860 clocks,     1 s
                     226 restore pulses, 156,520 mirrored leak pairs, 4 alignments
                     cancelled by the configured mode, 5,939 clocks of acquiring after a
                     re-seed
===================  ====================================================================  ======

At NUM_SC = 3, t_reseed_unlocked, t_reseed_wait, t_degenerate,
t_resets_degenerate, t_resets_adapt, t_cma, t_auto_switch and t_regs pass,
and so does unit_eq_adapt at its own NUM_SC = 2. In t_reseed_unlocked the
loop locks later there, at boundary 1,327, and the alignment starts at 1,343.

Both new checks were also run at NUM_SC = 3 against the RTL of the previous
release, in which the alignment after a re-seed started at B + 48 whatever
the lock and an automatic change to DD-LMS just after a derotation started an
alignment of its own. In t_reseed_unlocked the coefficient state of
subcarrier 1 leaves the model after clock 80, when that RTL holds rows YX and
YY for an alignment started at boundary 79 before lock, and the test fails
with 564,267 errors. At seed 1 its BER and phase checks alone would not
catch the fault (BER 5.15e-4, rows 0.0 degrees apart). At seeds 3 and 6 they
do, with BER 1.05e-1 and 1.24e-1 on subcarrier 1 and its rows 29.4 and
-32.0 degrees apart, where the current RTL gives 4.53e-4 and 3.07e-4 with
the rows within 0.5 degrees. In t_reseed_wait the state leaves the model
after clock 11,120, when that RTL holds the rows for a second alignment
started at the change to DD-LMS. Output Y then ends 29.1 degrees from output
X, and the test fails with 149,896 errors.

The accuracy and slip targets with adaptation are held by the adaptation part
of `Accuracy run`_.

Run time
--------

``make ci`` runs three steps on two job slots and prints the time of each.
The first runs lint, elab and the coverage build with its tests. The coverage
build of the top-level testbench and the tests after it are the longest
chain, and lint, elab and the unit builds fill the other slot. The tests in
``LONG_TESTS`` start first, longest first, and the others follow in the order
of the test list. The second step writes the coverage report. The third runs
the formal proofs and the mutants under one ``make -j 2``, so that the proof
of align.skew, the longest single job, runs beside the mutant builds and
neither part leaves a slot idle at its end. The mutant script takes a token
of make's jobserver for each task beyond its first, so no more than two jobs
run at a time. Every testbench build compiles the Verilator runtime through
ccache, so it is compiled once per run.

The figures below are from ``.ci/run`` on a clean clone with an empty HOME,
pinned with ``taskset`` to two cores of a shared 8-core machine on which
other builds ran. Wall times vary with that load, so the processor time of
the run is given too. The previous column is the release before the changes
to the third step, the mutant scheduling and the test order.

=======================================  ================  ==================  ==================
Step                                     Previous          Scheduling change   This release
=======================================  ================  ==================  ==================
Lint, elab, coverage build and tests     712 s             745 s               676 s
Coverage report                          2 s               2 s                 3 s
Formal proofs and mutants                340 s and 776 s   551 s in one step   613 s in one step
``make ci``                              1,835 s           1,298 s             1,292 s
Processor time of ``make ci``            2,503 s           2,438 s             2,569 s
=======================================  ================  ==================  ==================

The middle column is the release's suite before the tests and properties
that this release adds (t_load_all, t_pilot_noise_return, t_pilot_pullin,
wavg.anchor and four pilot properties), and the last column is the final
design with them. The coverage build of the top-level testbench at
NUM_SC = 8, built alone without ccache, took 348 s of processor time, 58 s in
Verilator and 284 s in the C++ compiler, of which the two optimized groups
took 93 s and 122 s. The first step is therefore bound by processor time and
stays above 10 minutes on two cores. ``make mutants`` alone took 541 s and
707 s of processor time with the previous script and 374 s and 601 s with
the current one, with the same verdict on every row. A run of the
scheduling change under a heavier load on the other cores took 1,475 s.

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

A row that names a scope in the equivalence column is settled by a proof and
is never simulated. The scope is the smallest module that holds the mutated
line, with its parameters where they matter (mh_fo_detector for the
saturation of the frequency detector, mh_bps_sc for the digit function of
mh_bps_rotate, whose result feeds every test phase). The original and the
mutated scope either elaborate to the same netlist, or the Yosys equivalence
passes prove them equal: nets of the same name are matched, the identical
cells behind them are merged, and each remaining match is proved by SAT and
then by induction over all states. A proof that fails or runs past 10
minutes fails the row. At most two survivors are waived, each with its
reason in the table.

Each simulated mutant is built at the smallest subcarrier count its test
needs, with unoptimized C++ in eight groups and a compiler cache shared by
all builds of the run, two at a time, so that a mutant recompiles about one
group. The C model is compiled once per run and copied into every copy.
Every test named in the table must first pass on the unmutated copy at the
same count. Its run time there, times four plus 60 s, is the time-out of the
mutants on it. The rows of a copy start as soon as that copy has passed,
while the other slot builds the next copy or runs other rows. A row whose
copy does not build or pass is reported as having no baseline and fails the
run. ``make mutants ROWS=3,7,12`` or
``make mutants UNITS=mh_wavg`` runs part of the table.

A row leaves the table only when it does not build or its line is gone, and
a new draw only adds rows. Four rows left in this way: one on an equalizer
sum line that the three-multiply product rewrote, one on a reset value of
the alignment delay that the reset rule removed, one on a restart clear of
the pilot hit counts, and one on the line that read the cleared counts. The
restart-clear mutant survived because the restart also clears the fill
count, so no hypothesis can match before the counts are cleared again, and
the redundant clear was then removed. Each row was replaced by a new draw.

======  ===========  ======================  =========================================
Row     Unit         Test                    Result
======  ===========  ======================  =========================================
2, 3    mh_eq        (mh_eq_sum)             equivalent, same netlist
4       mh_eq        t_channel, NUM_SC = 1   killed
5       mh_fo        (mh_fo_detector)        equivalent, proved in 3 s
6, 7    mh_fo        t_fo_lock, NUM_SC = 1   killed
8, 9    mh_fo        (mh_fo_angle)           equivalent
10      mh_bps       (mh_bps_sc)             equivalent, same netlist
11      mh_bps       (mh_bps_lane)           equivalent
12, 13  mh_bps       t_channel, NUM_SC = 1   killed
14-16   mh_csr       unit_csr                killed
18, 19  mh_align     unit_align_wavg         killed
21, 22  mh_wavg      unit_align_wavg         killed
23      mh_wavg      t_channel, NUM_SC = 5   killed
24      mh_wavg      unit_align_wavg         killed
27, 28  mh_slice     unit_slice              killed
29      mh_align     unit_align_wavg         killed
30      mh_slice     unit_slice              killed
31      mh_eq_adapt  unit_eq_adapt           killed
32      mh_eq_adapt  (mh_eq_adapt_align)     equivalent
33, 34  mh_eq_adapt  unit_eq_adapt           killed
35      mh_slice     unit_slice              killed
======  ===========  ======================  =========================================

Rows 9 and 11 were waived until the proofs merged the identical cells.
Row 9 holds only because x is never negative after the quarter-turn fold,
which the induction sees because the three registered stages of mh_fo_angle
are refilled from the inputs within its four steps. Row 11 changes the level
only at exactly 128, where the inner and outer levels lie 64 away on either
side, so the error magnitude is unchanged. No row is waived. Row 23 needs five
subcarriers because the second quad sum of mh_wavg is zero up to four. unit_csr and unit_eq_adapt run to their end under
``+STOP_ON_ERROR``, which they do not read, and take a few seconds.

Formal
------

Properties are proved with SymbiYosys on single units, and the latency on the
whole block (see `Latency of the whole block`_). A harness in
``dv/formal`` instantiates the unit, resets it in the first clock and
constrains its inputs only as the rest of the block drives them. The helper
registers and the rules sit in a bound checker (mh_csr_formal,
mh_wavg_weights_formal, mh_cpr_latency_formal) that is compiled into every
top-level test as well, where each rule runs as concurrent SVA. For the proof,
the same rule is a clocked assertion of one expression over the same helper
registers. ``make formal`` runs the properties two at a time (``JOBS``), prints
one line per property and fails when one fails, stays undecided or runs longer
than 10 minutes. The whole run took 443 s on a loaded machine, most of it in
align.skew (345 s), beside which the latency properties took 65 s. The
bounded proofs use smtbmc with yices or abc bmc3.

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

The averaging and pilot properties are proved on mh_wavg at NUM_SC = 2 and on
mh_slice_pilot alone, each with every input free that the rest of the block
drives freely. Their times are from the last ``make ci`` of this release.

====================  ==================  ==========================================================  ==================  ======
Property              Unit, NUM_SC        Rule                                                        Proof               Time
====================  ==================  ==========================================================  ==================  ======
wavg.interval         mh_wavg, 2          two boundaries are at least 16 clocks apart                 unbounded, abc pdr  13 s
wavg.anchor           mh_wavg, 2          the anchor of every lane is the one that the anchor rules   unbounded, abc pdr  23 s
                                          of the specification give, taken one after another
slice_pilot.residual  mh_slice_pilot      a pilot checked in sync adds its residual to k_c modulo 4   unbounded, abc pdr  1 s
slice_pilot.slip      mh_slice_pilot      a slip pulse exactly at a failed check of a confirmed sync  unbounded, abc pdr  1 s
slice_pilot.hold      mh_slice_pilot      k_c moves only at a pilot checked in sync or at the pilot   unbounded, abc pdr  1 s
                                          that declares sync
slice_pilot.sequence  mh_slice_pilot      in sync every pilot, checked or skipped, steps the          unbounded, abc pdr  1 s
                                          sequence by one pilot
slice_pilot.drop      mh_slice_pilot      out of sync, a pilot of a word that is not qualified        unbounded, abc pdr  1 s
                                          declares no sync and keeps k_c
slice_pilot.exit      mh_slice_pilot      before confirmation, a failure right after a single pass    unbounded, abc pdr  1 s
                                          that followed a failed check ends sync
slice_pilot.keep      mh_slice_pilot      a failure after a passing check keeps sync when LOSS_COUNT  unbounded, abc pdr  2 s
                                          is 2 or more, unless it ends a young recovery
slice_pilot.report    mh_slice_pilot      sync is reported exactly while it is declared and has       unbounded, abc pdr  1 s
                                          passed 8 checks in a row
====================  ==================  ==========================================================  ==================  ======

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

Latency of the whole block
~~~~~~~~~~~~~~~~~~~~~~~~~~

The latency rule of the specification (sections Schedule and mh_align) is
proved on mh_cpr at NUM_SC = 1 by the harness mh_cpr_harness. Every input of
the block is free. ``rst_n`` is low in the first clock and free after it, and
``presetn``, the APB signals, the samples, the input valids and the pilot
strobes are free in every clock. The commit marker and the active
configuration come from mh_csr itself, so the proof covers every skew and
enable that software can program and every commit that the register port
can take, among them a commit that changes the skew of a running subcarrier
and restarts it. The widths are set by the package and are not reduced.

The checker mh_cpr_latency_formal is bound into mh_cpr. It keeps the input
valids and pilot strobes in a history of its own, maps every output word to
its source symbols by the skew-change rule of the specification, applies the
enable committed up to that output word and delays the result to the output
ports. A valid input symbol in lane l at clock t must therefore leave in clock
t + 40 + floor((l + d) / 4) in lane (l + d) mod 4, with d the skew committed
up to its word, with its own pilot flag. A symbol that the rule drops or that
belongs to a disabled subcarrier never leaves, and no lane is valid that
carries no symbol.

================  ===========================================================  ==================  ======
Property          Rule                                                         Proof               Time
================  ===========================================================  ==================  ======
latency.lanes     in every clock ``out_valid`` equals the expected lanes,      unbounded, abc pdr  35 s
                  and every valid lane carries the pilot flag of its source
                  symbol
latency.allowed   no lane is valid outside the lanes that the rule fills,      unbounded, abc pdr  11 s
                  with the read data of every RAM free
latency.start     the first clock after ``rst_n`` rises carries the commit     unbounded, abc pdr  19 s
                  marker, and no lane is valid in the 40 clocks from it, with
                  the read data of every RAM free
================  ===========================================================  ==================  ======

Modules whose outputs reach neither the lane valids and pilot flags nor the
commit marker and the skew state are read as black boxes
(``read_slang --blackboxed-module``), and their outputs are left free
(``cutpoint -blackbox``). Free outputs can only add behaviour, so a proof
with the cut also holds for the real modules.

=========================================  ==========================================  =============================================
Cut module                                 Outputs                                     Read by
=========================================  ==========================================  =============================================
mh_eq_mult, mh_eq_sum                      products, equalized symbols                 symbol data of mh_eq_sc
mh_eq_adapt_sc, mh_eq_adapt_degen          taps, mode, restore and re-seed pulses      coefficients of mh_eq, status, restore
                                                                                       requests of mh_wavg
mh_fo_derotator                            derotated symbols                           symbol data of mh_bps, mh_align and
                                                                                       mh_eq_adapt
mh_fo_detector, mh_fo_angle, mh_fo_loop    frequency, NCO phase, lock flag             derotator, status, mh_eq_adapt, mh_wavg
mh_phasor                                  phasors                                     derotation products of mh_fo and mh_slice_sc
mh_bps_rotate, mh_bps_lane, mh_bps_argmin  window sums, index, quality                 unwrap and phase path of mh_align
mh_wavg_weights (with mh_wavg_recip)       weights, SNR                                common phase, status
mh_slice_pilot                             quadrant correction, sync, slip             corrected symbols, status
=========================================  ==========================================  =============================================

The cut follows from the RTL. ``out_valid`` and ``out_pilot`` leave
mh_slice_sc from its flag pipeline, which takes only the lane flags of
mh_align_data and the enable at the check stage. mh_align_data reads the
flags from its banks, which are written from the flag pipes of mh_fo and
mh_eq_sc, under the lane map of mh_align_sc. The map depends only on the
commit marker, through the marker pipes of mh_eq, mh_fo and mh_bps, and on
the active skew. The phase path (the block valid of mh_bps_sc, the unwrap
and offset of mh_align_sc, and mh_wavg with its lane valids and restart
flags) ends in mh_slice_sc at the phasor lookup, at registers that only the
bound checker reads and at mh_slice_pilot. A restart flag restarts the pilot
sync but gates no output lane. The phase path is therefore outside the cone
of the three properties, and Yosys removes it with the rest of the logic that
reaches no assertion.

In latency.lanes the registers of the skew delay (mh_align_data with the
register-file macro models of its banks) and of the checker start at zero
(``setundef -zero -init`` on those two instances), which puts the history of
the checker and the banks in the same state. This hides no fault of a lane
that carries a symbol, because the bank word that is read depends on the skew
state only and never on the stored flags, so a wrong read is exposed by an
input word that is valid. The lanes that must stay empty are proved with the
RAM read data free in latency.allowed and latency.start.

The engine runs ABC's signal correspondence (``scorr``) before ``pdr``. The
checker keeps its history, lane map, reads and enable in the clocks of the
data path (history written 8 clocks after the ports, map 19, reads 27,
enable 32), and its history has 64 words like the two banks, so most of its
registers are proved equal to a register of the design and merged. A checker
that followed one free input word in its own time was tried first and did not
finish in 16 minutes. The history depth (``SLOT_W``) must follow the bank
depth of mh_align_data for the proof to stay this fast.

NUM_SC = 1 covers the other sizes, because every subcarrier has its own flag
pipes, lane map and banks and shares only the marker and the register port.
In every top-level test the checker runs the lanes and allowed rules on every
subcarrier and the start rule on the block as concurrent SVA.

Each latency property was seen to fail on a scratch copy of the RTL with one
change. The clocks below count from the first clock after ``rst_n`` rises.
The fault in the old lanes of a switch word needs a second commit, so its
copy also had a superframe of 64 clocks, and the same copy without the fault
passed latency.lanes in 44 s.

================  =====================================================  ====================
Property          Planted fault                                          Result
================  =====================================================  ====================
latency.lanes     one more register on the word valid of mh_eq_sc        fails in clock 40
latency.lanes     old lanes of the word that switches skew read from     fails in clock 105
                  the newest word instead of the kept one (superframe
                  of 64 clocks)
latency.allowed   words since a commit counted from 1 instead of 0 in    fails in clock 40
                  mh_align_sc
latency.start     no commit marker through reset                         fails in clock 0
================  =====================================================  ====================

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

Gate-level test
---------------

``make gls`` runs the top-level testbench on the synthesized netlist of the
whole block at NUM_SC = 1. It is not part of ``make ci``. The netlist comes
from the same module runs as ``make synth`` (see Implementation, section
Gate-level netlist), and one binary runs t_smoke and t_ports.

The gate-level build is the testbench of ``make test`` compiled with the
define ``MH_GATE_LEVEL``. The netlist keeps no internal names and has its
size built in, so this build instantiates ``mh_cpr`` without a parameter and
leaves out everything that looks inside the RTL: the bound checkers, the
probes of mh_wavg and mh_slice with the checks of every clock on them, the
cover collectors and the coefficient probe of the adaptation tests. It keeps
the scoreboard, which compares ``out_valid`` of every lane and, for valid
lanes, ``out_pilot``, ``out_i``, ``out_q`` and ``out_hard`` bit for bit with
the model in every clock, the lane predictor, the APB checks and the port
assertions of ``tb_top``. The RTL build is unchanged. Only tests that need
no probe can run in the gate-level build.

t_ports runs a channel with a 40 MHz offset, drift, 150 kHz linewidth,
programmed taps and a skew, with one status read always in flight. Every
read of STATUS and of the subcarrier registers is compared with the model
in the fields that the model predicts, and the test fails when fewer than
one read per four words is checked. On the RTL at NUM_SC = 1 it passes with
8,192 reads checked, and t_smoke passes with 131,072 symbols compared.

The standard cells are simulated as the logic of their Liberty functions,
which Yosys writes into each module of the netlist. With the PDK's Verilog
models Verilator produced about 1 kB of C++ per cell (5 MB for the 5,413
cells of mh_bps_lane), against about 0.24 kB with the Liberty models (12 MB
for the 49,269 cells of mh_eq_adapt_delay). For the 656,487 cells of the
distinct modules that is about 650 MB of C++ against about 160 MB.
Before the build, ``syn/cell_check.py`` compares the Liberty model of every
cell that the netlist uses with the PDK's model in Icarus Verilog. A
combinational cell gets every input combination. A flop gets every pair of
successive input combinations, with inputs that also change while the clock
is high, so that a flop on the wrong edge differs. A model with one gate
changed and one with a flop on the wrong edge both failed the check. The
register-file macros are simulated with the models in ``rtl/macros``.

Each synthesized module is a hierarchical block of Verilator
(``--hierarchical``), so it is verilated and compiled once however often it
is instantiated. Each block's own Verilator run still reads the testbench
and the whole netlist, because they are on its command line, so the build
needs far more memory than its largest block.

The reset check runs the simulation netlist in Icarus Verilog from x. It
holds both resets for 16 clocks with random input words, then drives random
words and back-to-back reads of random addresses for 200 clocks. It fails
when ``out_valid``, ``out_pilot``, ``pready``, ``pslverr`` or ``prdata``, or
the data of a valid lane, is x in any clock after the resets are released.
The Liberty models keep the x of a flop until it is written, as the PDK's
models do. Icarus needed about 10 kB per cell to compile a module with the
PDK's models and about 6 kB with the Liberty models.

Results
~~~~~~~

The only run of ``make gls`` so far did not reach the test. Synthesis, the
joining and the cell check passed, and the testbench build and the reset
check did not fit the memory of the machine, which was shared with layout
runs and other builds that used 9 to 17 GB of its 24 GB.

===============================  ===================================================
Step                             Result
===============================  ===================================================
Synthesis at NUM_SC = 1          22 runs in 72 min of wall time, 1,107,377 cells
Joining and port check           passed, 490 s with the simulation netlist
Cell check                       passed, 68 cells
Testbench build                  not finished (below)
t_smoke and t_ports on the       not run
netlist
Netlist with one output bit      not run. The copy has bit 5 of ``out_i`` inverted
inverted                         at the output of mh_slice.
Reset check in Icarus            not finished. The compiler was killed for lack of
                                 memory at 7.1 GB after 617 s.
===============================  ===================================================

Two builds started together, one of them on the copy with the inverted bit,
and the first pass of one was killed for lack of memory. A single build took
8.8 GB in its first pass and then started the runs of two blocks, each of
which had passed 0.95 GB while still reading the netlist when it was
stopped. A third build found the modules by name in a folder of one file
each, which did not help, because the testbench's instance of ``mh_cpr``
made every block run read the whole netlist again. Its first pass took
8.5 GB and its block runs of mh_align_sc and mh_eq_adapt_degen 2.8 and
3.0 GB, and it was stopped with no memory left on the machine. The build
needs a machine without other work, or each block built as a library of its
own from its own module only.

The gate-level build of the testbench itself was checked on the RTL with
``make gls-rtl``, which builds it with the RTL in place of the netlist and
without the bound checkers, and runs the same tests. With ``MH_GATE_LEVEL``
the testbench instantiates ``mh_cpr`` at its default size, so this check runs
at NUM_SC = 8. ``GATE_RTL_F`` names another file list, such as one with a
changed copy of a unit, and the copy with the inverted bit was run that way
(``make gls-rtl GATE_RTL_F=... GATE_TESTS=t_smoke``), which failed the
target.

===================================================  ==========================================
Run (RTL, port-only build, NUM_SC = 8)               Result
===================================================  ==========================================
t_smoke                                              passed, 1,048,576 symbols compared
t_ports                                              passed, 8,192 status reads checked
t_smoke with bit 5 of ``out_i`` inverted at the      failed with 16,384 errors, the first at
output of mh_slice, in a copy of ``mh_slice.sv``     the first valid output word (clock 46)
===================================================  ==========================================

Layout
------

Every unit is laid out and its routed netlist is checked against its RTL
as described in Implementation, section Layout.
