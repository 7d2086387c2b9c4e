Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan, and a second set of cases was later found by
reading the plan and the requirements. The changes made to the architecture
while the averaging, pilot and adaptation units were built were reviewed in
the same way, from the requirements and the specification only. Each row
gives the failing case, its severity, the fix, and the test or run that
covers it. Test names are tests of ``make test`` unless stated otherwise. A
covering test that still fails is listed in the known issues of the README.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Every commit copied all shadow coefficients into the equalizer, so an
       unrelated change reset every converged equalizer.
     - High
     - Coefficients load only for subcarriers whose load bit is set in the
       commit. Adapted coefficients are readable as status.
     - ``t_coef_load`` (fixed taps) and ``t_coef_load_adapt`` (converged
       adaptation, an unrelated commit and a commit with one load bit).
   * - 2
     - The adaptation derotated z, which already carries the NCO phasor, by
       the NCO phase again, so DD-LMS diverged at 50 MHz offset.
     - High
     - Derotate by the BPS phase only and rotate the error back by the BPS
       phase plus the NCO phase applied to that symbol, which mh_fo carries
       with the word.
     - ``t_dd_offset`` (DD-LMS at 50 and 90 MHz, bit exact, BER checked) and
       ``unit_eq_adapt``.
   * - 3
     - The latency pad delayed the data but not the phase, so each block was
       derotated with the phase of a block 44 symbols later.
     - High
     - mh_align delays the data by the phase path only, and the balance to
       40 clocks is an output delay after mh_slice.
     - ``t_channel`` (bit exact under laser phase noise) and the bound
       assertion in mh_slice's checker that the data and phase tags of every
       valid lane are equal.
   * - 4
     - Slip correction re-counted a held slip at every pilot, or set instead
       of accumulating the correction.
     - High
     - Each pilot is compared after the held correction, and a non-zero
       residual is added modulo 4 and counted once.
     - ``unit_slice`` (two slips in one direction, a slip and its reverse)
       and ``t_slip_one`` (slip counter against the injected slips).
   * - 5
     - A skew change at a commit made old and new words collide or left
       holes and repeats marked valid.
     - High
     - A skew change restarts the subcarrier's delay line with the position
       rule of the specification. No symbol is delivered twice and the gap
       is invalid.
     - ``t_commit_skew`` (increases and decreases on a normal subcarrier and
       on subcarrier 0, pilot sync restarts, no slip counted),
       ``t_skew_reference`` (skew changes on the reference) and mh_align's
       checker.
   * - 6
     - Failed subcarriers were removed from the frequency detector before
       lock, so the loop never locked from 100 MHz.
     - High
     - Failed subcarriers leave the detector only while the loop is locked,
       and failure decisions are suspended while it is unlocked.
     - ``t_fo_lock`` (lock from -100, -50, 0, 50 and 100 MHz with default
       thresholds) and ``t_all_fail`` (every subcarrier fails and recovers).
   * - 7
     - CMA leaves the two output rows at unrelated phases, so the joint phase
       search fits neither and the switch to DD-LMS never happens.
     - High
     - The second row is rotated onto the first modulo a quarter turn at the
       switch and after every re-seed.
     - ``t_auto_switch`` (45 degree X/Y phase difference, automatic switch
       to DD-LMS) and ``t_degenerate`` (forced degenerate solution, re-seed
       and realignment).
   * - 8
     - Pilot intervals came from the reference's pilot flag, so a dead
       reference stopped every per-interval action and a handover could
       shorten an interval.
     - High
     - A free-running 16-clock interval counter, phased to a healthy
       reference by stretching only.
     - ``t_reference_dies``, ``t_handover`` (handover to another pilot
       phase), the weight-sum check in every test and the bound proof of
       the weight sum in ``make formal``.
   * - 9
     - A subcarrier that lost its valid accumulated zero variance and took
       almost all the weight.
     - High
     - Only valid blocks are accumulated, the variance is normalized and
       floored, and too few valid blocks give weight zero.
     - ``t_sc_dies`` (a subcarrier loses valid, and turns to noise).
   * - 10
     - Layout of one subcarrier exceeds what these machines can route.
     - Medium
     - Layout runs unit by unit at reduced sizes from one configuration.
     - ``make pnr``, run so far on the phasor lookup only (see the README).

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 11
     - After a long interruption of every subcarrier the loop stayed locked
       with nothing in the detector, so failed subcarriers were never
       readmitted and a moved offset was never corrected.
     - High
     - A word without any included detector term counts as out of band, so
       the lock drops after the lock count and every enabled subcarrier is
       readmitted with the acquisition gains.
     - ``t_reacquire`` (all subcarriers invalid for 2,000 clocks, offset
       moved by 30 MHz, lock again within 9,000 clocks).
   * - 12
     - With a common-phase feedback delay of several clocks, interleaved
       words could settle in different quadrants and stay there.
     - High
     - The average is formed modulo a quarter turn and unwrapped against the
       previous word in a one-clock recurrence, so one quadrant state exists.
     - ``t_quadrant_start`` (start-up at 50 MHz residual offset, the
       quadrant of every output word checked against the transmitted
       symbols).
   * - 13
     - A reference leaving CMA late, or a coefficient load on a running
       reference, could stay wrongly derotated because its offset is frozen
       and its blocks are outliers.
     - High
     - After CMA, a load or a re-seed the subcarrier is treated as restored
       and is not eligible as reference until its offset is re-initialized.
     - ``t_reference_late`` (the preferred reference leaves CMA after the
       others, then a load on the running reference).
   * - 14
     - One output valid per subcarrier could not describe words that a skew
       mixes from valid and invalid input words.
     - High
     - ``out_valid`` has one bit per lane and lane validity is carried from
       mh_align to the output.
     - ``t_valid_gaps`` (random gaps with a skew that is not a multiple of 4,
       exactly the valid input symbols marked valid).
   * - 15
     - A datapath reset alone left the equalizer at its reset taps instead
       of the programmed ones.
     - High
     - The end of a datapath reset is a commit with every load bit set, and
       the coefficient registers reset to the identity.
     - ``t_resets`` (non-identity taps, ``rst_n`` alone in mid-traffic, bit
       exact afterwards).
   * - 16
     - Offset re-initialization averaged deviations resolved block by block,
       so a true deviation near 45 degrees averaged to zero.
     - High
     - The deviation for c_k is accumulated on the unwrapped phase with the
       quarter turn chosen at the interval's first block and reduced only at
       the end.
     - ``t_restore`` (restore after a true phase step of 45 degrees, offset
       within a quarter turn of the truth).

Review of the changes
---------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - A reference that turns to full-power noise with valid high stays the
       anchor until it fails three intervals later. Every other subcarrier
       is then an outlier against it in about half the words, so the common
       phase follows the noise and often settles a quarter turn off.
     - High
     - A subcarrier anchors a lane only while its block quality is at most
       VAR_THRESHOLD, no block of it has exceeded VAR_THRESHOLD since its
       last interval that was not high, and no high interval holds it back
       (see 24). A noisy reference therefore stops anchoring with its first noisy block
       and the next weighted subcarrier anchors instead.
     - ``t_reference_dies`` with the reference turned to noise, no slip
       counted on the others.
   * - 18
     - A restored subcarrier's offset is re-initialized from an interval
       whose words were mostly equalized before the load, re-seed, alignment
       or skew restart that caused the restore. A load that rotates the taps
       by 20 degrees leaves the offset near zero and moves the common phase
       by about 114 LSB.
     - High
     - A restore request is taken only by a decision at least 32 clocks
       after it was set, and a change while RESTORING keeps the subcarrier
       RESTORING, so the offset is re-initialized from an interval of words
       after the change only.
     - ``t_restore`` with a load that rotates the taps by 20 degrees.
   * - 19
     - When the reference's lane cannot be used, the deviations fall back to
       the common phase of six words before without renormalizing the
       weights, so with a frequency residual of 2 MHz the common phase lags
       by about 110 LSB and jumps back when the reference's weight reaches
       zero.
     - Medium
     - When the reference cannot anchor a lane, or has no weight yet, the
       lowest-numbered other subcarrier that can and has weight in use
       anchors it, and Psi only when no subcarrier can.
     - ``unit_align_wavg`` (phase ramp of a 4 MHz residual with the
       reference's lanes invalid, phase against the ramp).
   * - 20
     - The row alignment after a re-seed is measured on an interval of which
       10 of 16 words came from the degenerate rows, so the rotation angle is
       wrong.
     - Medium
     - The alignment after a re-seed starts at the third boundary after it
       and measures the two intervals that end at the second and third, which
       hold only words of the re-seeded rows. The angle comes from the fourth
       powers of the two polarizations multiplied word by word, because
       interval sums lost their angle to the frequency residual after lock.
       The end of every alignment raises a restore.
     - ``t_degenerate`` (both re-seeds, error rate after the second),
       ``t_auto_switch`` and the bound assertions of mh_eq_adapt's checker on
       the wait and the restore.
   * - 21
     - The leak term is floored, so positive taps below 0.125 never leak
       while negative ones rise by one LSB per update, and idle taps drift
       positive.
     - Low
     - The leak keeps the sign and shifts the magnitude, so taps of either
       sign leak alike. The two gradient products of a component are summed
       and rounded once, because their floors biased every tap by about one
       LSB per update.
     - ``unit_eq_adapt`` (zero samples, taps loaded at +100 and -100, every
       mirrored pair of coefficients checked in every clock) and the accuracy
       run with adaptation.
   * - 22
     - The specification does not say whether a datapath reset clears the
       weights in use, the ramp step and the weight slots, so a reset inside
       a ramp can leave weights that no longer sum exactly.
     - Low
     - The datapath reset zeroes the weights in use, ends the ramp and drops
       the boundary slots, so the weights are all zero until the first
       vector after the reset is applied whole.
     - ``t_resets`` with the reset inside a ramp, and the weight-sum
       assertion of mh_wavg's checker.
   * - 23
     - The restore wait of 31 clocks holds only at zero skew. Lane 0 of a
       subcarrier at skew 63 carries blocks 16 words older, so the interval
       that re-initializes its offset after a load held words from before
       the change, and a 228 LSB rotation moved the offset by only 47 to
       243 LSB.
     - High
     - A restore pulse from mh_eq_adapt loads the wait with
       31 + ceil(d / 4), with d the subcarrier's skew in the active
       configuration. A restart flag keeps 31, because it is raised in
       output-word time. A new request never shortens a wait that is
       running.
     - ``t_load_max_skew`` (loads that turn the taps of a subcarrier at
       skew 63 by 20 degrees and back, each offset change within pi/32 of
       the turn), the bound assertions of mh_wavg_sc's checker on the
       request and its wait, and every chain test bit exact with the model.
   * - 24
     - In a mass skew increase of 33 symbols or more the reference's own
       invalid lanes make one interval low, its failure count becomes 1 and
       it stops anchoring for 16 words while every other subcarrier is
       excluded, so the anchor falls to Psi and the common phase moved by
       up to 168 LSB.
     - High
     - A subcarrier is held back from anchoring by its high flag, which only
       a decision that counts a high interval as a failure sets and which
       clears with the failure count. A low interval no longer stops it.
     - ``t_mass_skew`` (every skew from 0 to 63 with a low interval of the
       reference, the common phase within pi/32 in every word),
       ``t_mass_skew_fail`` (the same with FAIL_COUNT 1, which fails),
       ``t_commit_skew``, ``t_random`` and ``t_skew_reference`` bit exact
       with the model, and the high-flag assertion of mh_wavg_sc's checker.
   * - 25
     - A new restore request and a decision's clear in the same clock had no
       stated order, and the automatic change to DD-LMS meets it at the end
       of the alignment.
     - Medium
     - The new request wins. It stays pending with its own wait, so the
       offset is re-initialized from words after the rotation.
     - ``t_degenerate`` and ``t_resets_adapt`` bit exact with the model, and
       the request assertion of mh_wavg_sc's checker.
   * - 26
     - The noisy flag could be cleared by a decision whose interval ended
       before the noise, so a reference turning to noise anchored again for
       a few words.
     - Low
     - A decision clears the noisy flag only when no noisy block of the
       subcarrier came in the nine clocks from the word after the window's
       last one to the decision clock.
     - ``t_reference_dies`` bit exact with the model, and the noisy-flag
       assertion of mh_wavg_sc's checker.
   * - 27
     - A quarter-turn slip at the first pilot after a gap in sync, with the
       false candidate's residual zero by chance (one case in four), makes
       the tracker keep the false candidate with the old correction. The
       slip is neither corrected nor counted, and the later failed checks
       end sync, so the output stays rotated for about 1,000 symbols.
     - Medium
     - The source's pilot strobe marks every pilot position of its own
       schedule, also on invalid words, and stops only while the source
       pauses. The pilot sequence steps at every strobe and only a valid one
       is checked, so each polarization keeps one sequence state and the
       candidates are gone. A slip at the first pilot after a gap is an
       ordinary slip, corrected at that pilot and counted once.
     - ``unit_slice_gap`` (slips at the first pilot after a run-on and a
       paused gap, nine slips counted as nine), ``t_pilot_gap``,
       ``t_valid_gaps`` and the pilot proofs of ``make formal``.
   * - 28
     - The gap table says that a gap over no pilot position has no effect,
       but a source that pauses over it misses the position 16 words after
       its last pilot, which clears F_A during acquisition and restarts it.
     - Low
     - The block no longer counts words between pilots. Only a strobe steps
       the sequence, so a gap without a strobe has no effect in acquisition
       or in sync, and the gap table states this.
     - ``unit_slice_gap`` (paused gaps in sync, bit exact with the model).
       ``t_pilot_pause_acquire`` (paused gaps of 3, 7 and 12 words and a
       lost pilot during acquisition, sync at the eleventh pilot collected
       since acquisition last restarted).
   * - 29
     - With CMA_INTERVALS at 0 or 1, an automatic change to DD-LMS inside
       the wait after a re-seed starts the row alignment early, on cross
       sums that still hold words of the degenerate rows.
     - Low
     - The alignment after a re-seed starts at B + 48 whatever CMA_INTERVALS
       is. An automatic change to DD-LMS at the re-seed boundary or inside
       the wait makes its own restore but starts no alignment.
     - ``t_reseed_wait`` (CMA_INTERVALS 0, 1 and 2, with and without a
       dropped word, restore pulses and held rows checked against the
       specification) and the alignment assertions of mh_eq_adapt's checker.

Review of the restore, re-seed and pilot rules
----------------------------------------------

The rules that replaced the offset re-initialization, the reference choice
after a restore, the re-seed modes and the pilot candidates were reviewed
from the requirements and the specification only. No fault was found in
the pilot rules. The cases worked there were gaps of a source that loses
symbols and of one that pauses, in acquisition and in sync, a slip at the
first pilot after each kind of gap on one and on both polarizations, a
strobe on an invalid word at a skew restart in both directions, a datapath
reset, a subcarrier disabled and enabled again, and a mass skew change.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 30
     - The only settled subcarrier, the reference, dies while the others
       are fresh after a load. They stay excluded because a subcarrier was
       settled at the latest decision, so the anchor falls to Psi with
       nothing contributing, and the common phase held for up to 59 words
       and stepped by up to 458 LSB at the release.
     - High
     - A fresh subcarrier is excluded only in the three clocks after a
       decision that moves its offset, and it never enters the average.
       A new anchor rule before Psi takes the lowest-numbered subcarrier
       that can anchor the lane.
     - ``t_fresh_drop`` (the reference loses valid at four points of the
       fresh window) and the anchor assertion of mh_wavg's checker (Psi
       never anchors a lane that some subcarrier can anchor).
   * - 31
     - A restoring preferred reference is chosen over fresh subcarriers,
       because a restoring subcarrier is live. The common phase held until
       the fresh ones settled, 29 to 45 words, with steps up to 440 LSB.
     - High
     - The reference is chosen from the settled subcarriers, then the
       healthy ones, then the live ones, the preferred reference first in
       each group.
     - ``t_fresh_reference`` (PREF_REF 0 and 7) and the reference assertion
       of mh_wavg's checker.
   * - 32
     - A fresh reference was excluded for three clocks after each of the
       two decisions that follow its re-initialization, although neither
       moves its offset. With nothing else to anchor, the common phase held
       twice more after every restore, with steps up to 128 LSB.
     - Medium
     - The exclusion after a decision applies only when that decision
       re-initializes or refines the offset.
     - ``t_regs`` at NUM_SC 1 and 2 (no lane anchored on Psi while the
       reference can anchor it) and the exclusion assertion of mh_wavg_sc's
       checker.
   * - 33
     - A failed subcarrier whose weight is still ramping out counted as one
       that keeps its skew, so a commit that changes every other skew was
       not a mass skew change and the common phase held for about 60 words.
     - Medium
     - Only a subcarrier that could carry the common phase (live, not
       noisy, high flag clear, weighted, not excluded, settled and left
       enabled) keeps a commit from being a mass skew change.
     - ``t_mass_skew_ramp`` and the mass skew assertion of mh_wavg's
       checker.
   * - 34
     - The refinement of a re-initialized offset took the full mean of a
       noisy interval and moved the offset by up to 324 LSB.
     - Medium
     - An offset is refined only from an interval that is not bad, the
       test that a re-initialization uses. Otherwise the subcarrier stays
       fresh until such an interval. Requiring a good interval instead
       would keep every subcarrier fresh until the frequency loop locks.
     - ``t_restore_burst`` (noise on exactly the refining window) and the
       refinement assertions of mh_wavg_sc's checker.
   * - 35
     - A subcarrier configured to frozen or CMA after a re-seed still had
       rows YX and YY derotated by the waiting alignment.
     - Low
     - A configured mode of frozen or CMA cancels a waiting or running
       alignment at the end of the clock, with no derotation and no restore
       pulse.
     - ``unit_eq_adapt`` (cancels while waiting and while running). No
       top-level test, because a commit comes at least 241 clocks after the
       re-seed that a load causes. Since configured CMA is re-seeded as well,
       only a configured frozen mode cancels (see the review of the re-seed
       in configured CMA).
   * - 36
     - After a re-seed the offset was re-initialized from words of the
       unaligned rows 1 to 16 clocks before the alignment rotated them, and
       then again after it.
     - Low
     - ``acquiring`` stays raised from the re-seed to the clock of the
       alignment's restore pulse, so the subcarrier stays RESTORING and
       excluded and is re-initialized once, from aligned words.
     - ``t_reseed_wait`` and the acquiring assertions of mh_eq_adapt's
       checker and unit bench.

Found in verification
---------------------

A model run of a failing random test, worked one factor at a time, showed
a fault in the lock rule of the frequency loop. The changed rule was read
against the requirements by a verifier who wrote none of it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 37
     - A word without any included detector term counted as out of band and
       cleared the in-band count. With two contributing subcarriers and a
       valid gap probability of 0.2 on each, about 4 % of the words have no
       term, the longest in-band run was 153 words against a LOCK_COUNT of
       256, and lock never set. The loop stayed at the acquisition gains,
       1 to 4 MHz off on average, and the symbol error rate reached 20 to
       40 %. The same happens at NUM_SC 1.
     - High
     - A word without terms increments the out-of-band count and leaves the
       in-band count as it is. The in-band count is cleared by an
       out-of-band word that has terms, or when the out-of-band count
       reaches LOCK_COUNT, so a loop that loses every input still drops
       lock after LOCK_COUNT words. Item 11 of the second review is
       superseded.
     - ``t_fo_lock_gaps`` (two subcarriers enabled with gaps of both kinds,
       lock within 9,000 words at +40 and -60 MHz, fails on the old rule),
       the model self-test, and the lock assertions of mh_fo's checker.

Review of the re-seed in configured CMA
---------------------------------------

A degenerate subcarrier configured to CMA is now checked and re-seeded as in
automatic mode, and only a configured frozen mode cancels an alignment. The
new rules were read against the requirements by a reviewer who wrote none of
them and who worked the cases through the fixed-point model. The fixes of
rows 38 and 39 were then read in the same way by a second reviewer, who
found rows 40 to 42.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 38
     - Every subcarrier in configured CMA at +100 MHz, subcarrier 1 loaded
       with degenerate rows at the datapath reset. The re-seed at boundary
       31 was aligned from the intervals ending at 63 and 79 while the
       frequency loop was still 40 to 67 MHz off. Over 100 seeds the rows
       were left 17.7 degrees apart rms (43.7 at most), CMA kept the error,
       and the later commit of DD-LMS started no alignment, so the
       subcarrier ran at a symbol error rate of 0.12 against 4e-3 on the
       others.
     - High
     - The wait after a re-seed at B ends at the first boundary C at or
       after B + 48 at which the lock flag is set in clock C and in clock
       C - 16, so both measured intervals are in lock. The subcarrier stays
       acquiring, and so RESTORING with weight zero, until the restore of
       the alignment. A load or a configured frozen mode still cancels the
       wait.
     - ``t_reseed_unlocked`` (fails on the previous rules with 564,267
       mismatches at seed 1 and a symbol error rate of 0.105 and 0.124 at
       seeds 3 and 6), ``unit_eq_adapt``, and the assertions
       ``a_reseed_alignment_locked`` and ``a_alignment_after_reseed_wait``.
   * - 39
     - Automatic mode, re-seed at B, automatic change to DD-LMS at B + 96.
       The alignment that the change started measured the interval ending
       at B + 80, equalized with the rows held before the derotation, and
       the one ending at B + 96, of which 10 words were also older. It
       applied the old angle a second time and left the rows 43.8 degrees
       apart (symbol error rate 0.116). The fault was already in the rules
       before the re-seed in configured CMA, which opened a second way to
       reach it.
     - High
     - An automatic change to DD-LMS at the first or second boundary after
       a derotation (D + 16 or D + 32) starts no alignment, because the rows
       were just aligned. A load ends this rule.
     - The case after a derotation in ``t_reseed_wait`` (fails on the
       previous rules with 149,896 mismatches, rows 29.1 degrees apart) and
       the assertion ``a_no_alignment_after_derotation``. A change at D + 32
       is caught by the assertion only.
   * - 40
     - CMA_INTERVALS of 0 or 1. A re-seed at D + 16 after a derotation D,
       its wait cancelled by a commit of frozen, then automatic mode and a
       change to DD-LMS at D + 32. The skip rule of row 39 starts no
       alignment, so the re-seeded rows enter DD-LMS unaligned. A change at
       the first boundary after such a cancelled wait also aligns on
       intervals that hold words of the degenerate rows.
     - Low
     - None. Both need CMA_INTERVALS below its legal range of 4 to 64
       (specification, section Configuration ranges). Listed in the known
       issues of the README.
     - The skip assertion of mh_eq_adapt's checker. No test drives
       CMA_INTERVALS below 4 into this order of events.
   * - 41
     - CMA_INTERVALS of 1 or 2. A load at L with rows aligned 30 degrees
       apart before it, and an automatic change to DD-LMS at L + 16 or
       L + 32. The change aligns on intervals that hold words of the taps
       from before the load and turns the loaded rows by up to 30 degrees.
     - Low
     - None. It needs CMA_INTERVALS below its legal range. Listed in the
       known issues of the README.
     - No test.
   * - 42
     - Configured CMA, then a commit of DD-LMS, while the channel's
       differential phase between the polarizations moves (0.3 rad over
       words 20,000 to 60,000 in a changed copy of the model's channel).
       CMA does not pull the output phases, so the rows end 29 to 36
       degrees apart, and the commit of DD-LMS, which starts no alignment,
       leaves them 26 to 33 degrees apart. Under DD-LMS from the start they
       stay within 2.6 degrees. This path never aligned, also before the
       re-seed in configured CMA.
     - Medium
     - None yet. The proposed fix is a locked two-interval alignment
       started by a commit that changes configured CMA to DD-LMS. Until
       then the specification's claim is limited to a fixed differential
       phase, automatic mode is the configuration that aligns at the change
       to DD-LMS, and the case is listed in the known issues of the README.
     - No test, because the channel model has no event that moves the
       differential phase.

Review of the common phase step measures
----------------------------------------

The measure of the common phase step in t_random, the hold rule of the
step check and the checks of the small sizes were changed to measure what
the specification protects. A reviewer who wrote none of them read them
against the requirements and the specification and ran the testbench on the
cases below. These rows are faults of the testbench, not of the design.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 43
     - The correction for a change of the NCO frequency had the wrong sign
       and took the reference's skew as its pivot, while over one event the
       common phase follows the weighted mean of the subcarriers. In seed 1
       at NUM_SC 8 the corrections alone made the 107 and 100 LSB steps
       (raw changes of -33 and 0 LSB), and a real step of 150 LSB beside a
       correction of 100 LSB would have passed.
     - High
     - The correction is the change of the residual frequency (the
       channel's offset and drift less the NCO frequency) times the skew
       less the weighted mean skew, with the sign of the model's
       derotation. The skip of events with the loop unlocked and of changes
       beyond 128 LSB was removed, because neither has a basis in the
       specification.
     - ``t_random`` (seed 1 now measures 4 and 50 LSB at the events after
       lock, and fails before lock, see the known issues of the README) and
       ``make random-seeds``.
   * - 44
     - A change in which every weight in use reaches zero was counted as
       held and not measured, although the reference or the lowest
       subcarrier that can anchor carries the common phase then. Both
       reference loads of ``t_fresh_reference`` lost their measurement.
     - High
     - A word counts as held only when the model's anchor is Psi and
       nothing contributes. A held event is checked by the hold rule of the
       specification's table of cases instead of being skipped.
     - ``t_fresh_reference`` (13 LSB at NUM_SC 8, 24 LSB at NUM_SC 2),
       ``t_regs``, and ``t_all_fail``, which now fails on the hold rule
       (known issue).
   * - 45
     - ``t_random`` could pass without measuring any event. Seed 12 at
       NUM_SC 8 changed weights every 15 to 30 words, each change pushed
       the measurement on by 145 words and the first baseline was invalid,
       so the run reported no measured event and passed.
     - High
     - An event chain is closed 512 words after its baseline, every change
       is counted, a chain without a baseline takes one at its next change,
       and t_random fails when its second half measures no chain.
     - ``t_random`` and ``make random-seeds``.
   * - 46
     - At NUM_SC 1 ``t_quadrant_start`` left decisions two or three
       quarter turns off from word 2,201 with the loop 6 MHz off, which the
       specification's Small sizes table does not allow (slips corrected
       within 64 symbols at every size). Marking the test as needing two
       subcarriers hid this.
     - Medium
     - None yet. Listed in the known issues of the README.
     - ``t_quadrant_start`` at NUM_SC 1, outside CI.
   * - 47
     - t_random draws ADAPT_MODE and the adaptation fields at their reset
       values with frozen taps, narrower than every field from its legal
       range, so the load and mode path of the in-place rule never runs.
     - Low
     - None yet. Listed in the known issues of the README.
     - No test.

Review of the signal anchor and the pilot qualifier
---------------------------------------------------

A load of every subcarrier held the common phase for about 50 words, and
pilot sync could be declared on pilots that carried no signal. The anchor
chain of mh_wavg gained rules that keep the common phase on a subcarrier
that carries signal, and pilot acquisition in mh_slice was limited to
pilots of locked, settled subcarriers. Both sets of rules were read against
the requirements by a reviewer who wrote none of them and who worked the
cases by hand and with a small numerical model of the phase search. The
rows below were found on the first draft of the rules and fixed before the
RTL was final, except where the fix says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 48
     - A healthy block above VAR_THRESHOLD (about 2.3e-4 of the blocks at
       12.78 dB) made its subcarrier noisy, and the first draft of the
       qualifier then dropped pilot sync for about 12 pilots. About 4 % of
       the slips, and 86 % on the weak edge of a 3 dB tilt, would have been
       corrected later than 64 symbols.
     - High
     - The qualifier is the lock flag and the settled flag and gates
       acquisition only. A polarization in sync checks every pilot.
     - ``t_pilot_noise_return``, ``t_slip_one``, ``t_restore``,
       ``make formal`` (slice_pilot.drop and .residual).
   * - 49
     - A load of taps turned by 60 degrees left the subcarrier's decisions a
       quarter turn off for 180 to 200 words after its offset was
       re-initialized, because its pilots were dropped until the next sync.
     - High
     - As row 48. The pilots of a polarization in sync are checked whatever
       the qualifier, so the quarter turn is taken into k_c at the first
       pilot.
     - ``t_restore`` (a quarter turn after a failed subcarrier returns,
       taken at its first pilot) and ``make formal`` (slice_pilot.hold).
       The turned load itself has no test.
   * - 50
     - A slip and its reverse two checked pilots apart ended a real sync
       through the recovery flag, and a third slip during the re-acquisition
       stayed up to 704 symbols.
     - Low
     - The recovery exit acts only until a sync has passed 8 checks in a
       row, and a skipped pilot clears the failure flag it rests on. An
       established sync leaves only after LOSS_COUNT failures in a row.
     - ``make formal`` (slice_pilot.exit and .keep). The case of two real
       slips two pilots apart has no simulation test.
   * - 51
     - In a load of every subcarrier whose reference cleared its request one
       boundary after another subcarrier, the reference passed to the fresh
       subcarrier and back, so the common phase stepped twice by the error of
       a re-initialized offset (22 to 35 LSB rms).
     - Medium
     - The reference anchors by signal alone ahead of rule 4, and a live
       reference is kept through its own restore. A subcarrier that settles
       one boundary before the reference still takes the reference with an
       offset refined against the reference alone, which the table of cases
       under Restore requests states. Not closed.
     - ``t_load_all`` (equal skews only), ``unit_align_wavg``, ``make
       formal`` (wavg.anchor). The staggered case has no test.
   * - 52
     - A load of every subcarrier whose taps turn the reference by 30 degrees
       moves the common phase by 341 LSB, and every other subcarrier is that
       far off until its offset is re-initialized (25 to 40 words).
     - Medium
     - None. Carrying the angle of a load from mh_eq_adapt into the offset
       would close it and is a new feature. The specification states the
       step, and it is listed in the known issues of the README.
     - No test.
   * - 53
     - A noisy subcarrier with weight that kept its skew in a mass skew
       change stopped the signal anchor, so the lanes that the reference left
       invalid took Psi, six words old.
     - Low
     - A subcarrier could contribute only where it also carries signal in
       the lane.
     - ``make formal`` (wavg.anchor) and the averaging checker's assertion
       that a contribution carries signal, in every test.
