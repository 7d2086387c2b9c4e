Design review
=============

The architecture was reviewed before design work by reviewers who had only
the requirements and the plan, and a second set of cases was later found by
reading the plan and the requirements. Each row gives the failing case, its
severity, the fix, and the test or run that covers it. Test names are
top-level tests of ``make test`` unless stated otherwise.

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
     - ``t_coef_load`` covers the load rule with fixed taps. The part with
       converged adaptation is not covered yet, because adaptation is not
       built.
   * - 2
     - The adaptation derotated z, which already carries the NCO phasor, by
       the NCO phase again, so DD-LMS diverged at 50 MHz offset.
     - High
     - Derotate by the BPS phase only and rotate the error back by the BPS
       phase plus the NCO phase applied to that symbol, which mh_fo carries
       with the word.
     - Not covered yet, because adaptation is not built. The applied NCO
       phase is already carried on the NCO interface.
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
     - Not covered yet, because pilot acquisition and slip correction are
       not built.
   * - 5
     - A skew change at a commit made old and new words collide or left
       holes and repeats marked valid.
     - High
     - A skew change restarts the subcarrier's delay line with the position
       rule of the specification. No symbol is delivered twice and the gap
       is invalid.
     - ``t_commit_skew`` (increases and decreases on a normal subcarrier and
       on subcarrier 0) and mh_align's checker. The pilot-sync side waits for
       pilot acquisition.
   * - 6
     - Failed subcarriers were removed from the frequency detector before
       lock, so the loop never locked from 100 MHz.
     - High
     - Failed subcarriers leave the detector only while the loop is locked,
       and failure decisions are suspended while it is unlocked.
     - ``t_fo_lock`` (lock from -100, -50, 0, 50 and 100 MHz with default
       thresholds). The failure side is not covered yet, because mh_wavg is
       not built.
   * - 7
     - CMA leaves the two output rows at unrelated phases, so the joint phase
       search fits neither and the switch to DD-LMS never happens.
     - High
     - The second row is rotated onto the first modulo a quarter turn at the
       switch and after every re-seed.
     - Not covered yet, because adaptation is not built.
   * - 8
     - Pilot intervals came from the reference's pilot flag, so a dead
       reference stopped every per-interval action and a handover could
       shorten an interval.
     - High
     - A free-running 16-clock interval counter, phased to a healthy
       reference by stretching only.
     - Not covered yet, because mh_wavg is not built.
   * - 9
     - A subcarrier that lost its valid accumulated zero variance and took
       almost all the weight.
     - High
     - Only valid blocks are accumulated, the variance is normalized and
       floored, and too few valid blocks give weight zero.
     - Not covered yet, because mh_wavg is not built.
   * - 10
     - Layout of one subcarrier exceeds what these machines can route.
     - Medium
     - Layout runs unit by unit at reduced sizes from one configuration.
     - Not run yet.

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
     - Rule in the specification (mh_wavg). Not covered yet, because mh_wavg
       is not built. Planned test: start-up at 50 MHz residual offset with
       every word's quadrant checked against the pilots.
   * - 13
     - A reference leaving CMA late, or a coefficient load on a running
       reference, could stay wrongly derotated because its offset is frozen
       and its blocks are outliers.
     - High
     - After CMA, a load or a re-seed the subcarrier is treated as restored
       and is not eligible as reference until its offset is re-initialized.
     - Rule in the specification (mh_eq_adapt, mh_wavg). Not covered yet,
       because adaptation and mh_wavg are not built.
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
     - Rule in the specification (mh_wavg). Not covered yet, because mh_wavg
       is not built. Planned test: restore with a deviation of 45 degrees
       plus or minus 2.
