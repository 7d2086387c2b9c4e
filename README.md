# Moorhen-CPR

Moorhen-CPR is an eight-subcarrier, dual-polarization 16QAM adaptive
equalizer and joint carrier-recovery engine for the DSP of a 100G coherent
pluggable. It takes eight Nyquist subcarriers at 1.8 GBd each after the
filterbank, dispersion compensation and timing recovery, and delivers
derotated soft symbols, Gray-coded hard decisions and pilot flags to the soft
demapper with a fixed latency of 40 clocks at 450 MHz.

```
 samples  +-------+  y   +-------+  z   +--------+ index,  +----------+ v, data +---------+ phase  +----------+
 -------->| mh_eq |----->| mh_fo |----->| mh_bps |-------->| mh_align |-------->| mh_wavg |------->| mh_slice |--> symbols
          +-------+      +-------+      +--------+ quality +----------+<--------+---------+        +----------+
              ^ coef        | nco phase     | index            |  z delayed by the phase path and skew    ^
          +-------------+   |               |                  +------------------------------------------+
          | mh_eq_adapt |<--+---------------+
          +-------------+
  APB4 <-> mh_csr: active configuration to every unit, status and counters from every unit
```

## Features

| Unit | Function |
|---|---|
| mh_eq | eight 2x2 butterflies, 7 T/2-spaced taps, 12-bit coefficients, three real multiplies per complex product, every product registered |
| mh_eq_adapt | CMA and decision-directed LMS per subcarrier on lane 0 with one rounded gradient per component, DD-LMS steps only while the frequency loop is locked, sign-and-magnitude leakage, frozen, CMA, DD-LMS and automatic modes, row alignment from word-by-word fourth-power cross sums over two intervals, degenerate-solution check with re-seed in CMA, DD-LMS and automatic mode, one update module per coefficient, a wait of at least two intervals and then two locked boundaries before the alignment, no second alignment in the two intervals after a derotation, an alignment cancelled by a change to frozen, per-subcarrier loads, adaptation loop delay of 24 clocks |
| mh_fo | fourth-power differential detector over every included subcarrier, one symbol apart while acquiring and four symbols apart in lock, second-order loop with acquisition and tracking gains and a gear shift of the proportional gain after lock, integral cleared when lock sets, lock detector that keeps its in-band count over words without any detector term, one NCO with four lane phasors |
| mh_bps | 16 test phases over a quarter turn, joint over both polarizations, centered 32-symbol window, arg-min and quality, +t and -t rotations from shared products |
| mh_align | unwrap, symbol-granular skew of 0 to 63 symbols with restart on a skew change, per-lane phases, valids and pilot flags, offset removal, data delay in register-file macros |
| mh_wavg | per-lane weighted average of the resolved phases against an anchor chain (reference, else the lowest weighted subcarrier that can anchor, else a subcarrier that carries signal through its own restore, and the common phase six words before only where no subcarrier carries signal), noisy and high flags that stop a subcarrier anchoring, restore requests with a wait that covers the skew, offsets re-initialized against the window's first block and refined one interval later, fresh subcarriers kept out of the average until refined, the reference chosen from settled, then healthy, then live subcarriers, the reference kept through a mass skew change, reciprocal weights from the decision-error variance, 16-step ramp with an exact sum, failure and restore, offset trackers, reference selection and handover, SNR estimate |
| mh_slice | phasor derotation, per-polarization pilot acquisition from pilots of locked, settled subcarriers only, cycle-slip correction on one pilot sequence per polarization that steps at every source strobe, also across valid gaps, an early exit for a sync that fails right after recovering before it is confirmed, sync flags and slip counts for confirmed syncs, 16QAM Gray decisions, soft scaling, output balance to 40 clocks |
| mh_csr | complete register map, shadow and active configuration, commit at superframe boundaries, both resets, status, slip and re-seed counters, adapted-tap readback |
| mh_ram_1r1w | arrays of at most 4,096 bits in flops, larger ones tiled over the ASAP7 register-file macros, with simulation models of the macros |

## Layout of the repository

| Folder | Contents |
|---|---|
| rtl | the design, its file lists, the macro models in `rtl/macros` and the checker modules in `rtl/checkers` |
| dv | the C reference model, the top-level testbench with its cover points, the unit testbenches, the formal harnesses and the mutant table |
| doc | specification, interface, verification plan, implementation and design review |
| sw | the register header |
| syn | synthesis and layout flow configuration and the layout wrappers |
| scripts | the generators of the two constant tables, the mutant script and the coverage report |

## Testing

The CI command runs lint, the elaboration check, the tests in a build with
coverage, the coverage report, the formal proofs and the mutants:

    make ci

The formal proofs and the mutants run in one step that shares the two job
slots, so the long proof of align.skew runs beside the mutant builds. A test
in the known issues is listed in `dv/tb/tb.mk` with the kinds of check it
fails, and `make test` fails on any error of another kind.

Single targets are `make lint`, `make test`, `make elab`, `make coverage`,
`make mutants` and `make formal`. `make mutants ROWS=3,7,12` or
`make mutants UNITS=mh_wavg,mh_slice` runs part of the mutant table.
`make accuracy`, `make random-seeds` (t_random over seeds 1 to 20 at
NUM_SC = 8 and 2), `make synth`, `make pnr` and `make gls` (the synthesized
netlist at NUM_SC = 1 under t_smoke and t_ports, and its reset check from X)
run outside CI. `make gls-rtl` runs the same port-only testbench on the RTL.
The tools are
Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, ccache for the
testbench and mutant builds, and the OpenROAD flow scripts with ASAP7 for
synthesis and layout.

## Measured results

Figures from `make test` at NUM_SC = 8 unless a row says otherwise. Every
top-level test compares every valid output symbol bit for bit with the C
reference model over 2^16 symbols per subcarrier, and the weights, common
phase, failure flags, offsets, pilot state and status reads with the model
in every clock.

| Quantity | Target | Measured | Make target (test) |
|---|---|---|---|
| Latency at skew d = 0, 1, 2, 3, 17, 63 symbols | 40 clocks plus d symbols | 40 + floor((l + d) / 4) clocks for every input lane l, lane (l + d) mod 4, and proved for every clock at NUM_SC = 1 with skew changes, unbounded | `make test` (t_latency), `make formal` (latency.lanes, .allowed, .start) |
| Frequency loop delay | at most 16 clocks | 14 clocks | `make test` (t_fo_delay) |
| Adaptation loop delay | at most 24 clocks | 24 clocks | `make test` (t_adapt_delay) |
| Frequency lock from -100, -50, 0, +50, +100 MHz | within 9,000 clocks | 822, 594, 258, 754, 646 clocks | `make test` (t_fo_lock) |
| Frequency lock with two subcarriers enabled and a valid gap probability of 0.2 on each, +40 and -60 MHz | within 9,000 clocks | 650 and 2,930 clocks | `make test` (t_fo_lock_gaps) |
| Relock after all subcarriers lost valid for 2,000 clocks and the offset moved by 30 MHz | within 9,000 clocks | 509 clocks | `make test` (t_reacquire) |
| Frequency wander after lock, words 4,000 to 16,384 at +40 and -75 MHz | at most 0.5 MHz rms (the test's own limit) | 0.252 and 0.193 MHz rms, against 2.98 and 2.50 MHz rms with the loop of the previous release | `make test` (t_fo_wander) |
| Lock with LOCK_BAND at half its lower bound (797) at 12.78 dB, +60 MHz, then the reset band committed | no lock while the band is below the bound, then within 9,000 clocks | no lock in 12,000 words, lock 247 words after the commit | `make test` (t_lock_band_low) |
| Row alignment after a re-seed in configured CMA at +100 MHz | aligned rows at DD-LMS, BER of the subcarrier like the others' | alignment from the first two locked boundaries (lock at word 831), rows within 1.0 degree, BER 3.1e-4 to 4.4e-4 on every subcarrier | `make test` (t_reseed_unlocked) |
| Weight sum | active weights sum to one within one LSB | exactly 2^20 in every clock of every test, or all zero | `make test` (every test), `make formal` (wavg_weights.sum, bounded to 52 clocks) |
| Common phase step at a drop, restore or handover | at most pi/32 (64 LSB) | at most 34 LSB in every passing test, each change and each hold that begins while an enabled subcarrier carries signal measured against the channel, and the hold rule applied only to holds that begin without signal. Known issues: 473 LSB in t_random, 70 LSB in t_valid_gaps, 281 LSB by the hold rule before lock in t_fo_lock_gaps, and the holds after a loss of every input in t_all_fail and t_reacquire not measured | `make test` |
| Common phase across a load of every subcarrier (22 dB, 150 kHz per laser, identity taps, four loads 1,024 words apart) | within 64 LSB of the channel, no decision lost | steps of -2, 10, 5 and 6 LSB (seed 1), at most 12 LSB over seeds 1 to 6, at most 8 and 10 LSB at NUM_SC = 2 and 1. Wrong decisions about twice as frequent as away from the loads (known issue) | `make test` (t_load_all) |
| Decisions in pilot sync once the signal is back on a subcarrier that carried noise, and from 1,500 words after lock after a pull-in from +67 and -58 MHz (30 dB, 150 kHz transmit laser, SYNC_COUNT 1 and LOSS_COUNT 15) | no run of wrong decisions longer than 64 symbols, no slip counted for a sync that was never real | no sync declared on noise or before lock. At NUM_SC = 8 no slip and no wrong decision in sync after the pull-in, and after each return of the signal one failed check of the sync carried through the noise, at most 63 wrong decisions and runs of at most 53 symbols (seed 1). At NUM_SC = 1 3 and 2 slips of the phase estimate after lock, each corrected at the next pilot, runs of at most 52 symbols | `make test` (t_pilot_noise_return, t_pilot_pullin) |
| Es/N0 for a double-precision BER of 1e-2 (150 kHz per laser, 40 MHz with drift, polarization rotation, 3 dB tilt, skews, fixed taps) | set by the search | 14.58 dB (seed 21) | `make accuracy` |
| Fixed-point BER against double precision, fixed taps, 2^22 symbols per subcarrier | within 10 % | +0.27 %, +0.28 %, +0.19 % (seeds 21, 22, 23 at 14.58 dB) | `make accuracy` |
| Uncorrected cycle slips per 2^22 symbols per subcarrier, fixed taps | at most 1 | 0 in each of the three runs (16, 32 and 0 output slips, all corrected) | `make accuracy` |
| Longest slip correction, fixed taps | within 64 symbols | 46, 57 and 0 symbols | `make accuracy` |
| Es/N0 for a double-precision BER of 1e-2 with adaptation from identity taps (automatic mode on every subcarrier, both models adapting, 65,536 warm-up words) | set by the search | 12.78 dB (seed 21) | `make accuracy` |
| Fixed-point BER against double precision with adaptation, 2^22 symbols per subcarrier | within 10 % | -0.24 %, -0.28 % and -0.33 % (seeds 21, 22, 23 at 12.78 dB) | `make accuracy` |
| Uncorrected cycle slips with adaptation | at most 1 | 0 in each of the three runs (41, 32 and 20 output slips, all corrected) | `make accuracy` |
| Longest slip correction with adaptation | within 64 symbols | 62, 63 and 59 symbols | `make accuracy` |
| Mutants (30 rows, every unit) | each killed, proved equivalent, or one of at most two waivers | 22 killed, 8 proved equivalent, none waived | `make mutants` |
| Formal properties | proved | 19 properties: csr.idle, csr.wait, csr.marker, wavg.interval, wavg.anchor, slice_pilot.residual, .slip, .hold, .sequence, .drop, .exit, .keep and .report and latency.lanes, .allowed and .start unbounded (abc pdr), wavg_weights.sum and .zero bounded to 52 clocks, align.skew bounded to 72 clocks, all passing, align.skew in 231 s | `make formal` |
| Line and branch coverage of the RTL, NUM_SC = 8 | 90 % | lines 97.8 % (2,131 of 2,179), branches 96.9 % (909 of 938), 388 of 389 cover bins hit, the one at zero excluded with its reason | `make coverage` |

`make accuracy` runs the C model alone, the fixed-tap and the adaptation
parts after each other, for about 10 minutes on one core, and is not part of
CI. Its figures above are from the final model, with the averaging and pilot
rules of this release, for all three seeds. Seeds 22 and 23 were run with
`ACCURACY_ARGS="1048576 14.58 22 0 1"` for the fixed-tap part and
`ACCURACY_ARGS="1048576 12.78 22 0 2"` for the adaptation part.

### Synthesis

`make synth` synthesizes every large module as its own top with the flow
scripts on ASAP7, times it alone at the slow corner at 450 MHz and writes
its timing model, then synthesizes the top at NUM_SC = 8 with those modules
as black boxes and times it against their models. The figures are before
placement, with ideal clocks and data pins only. A module timed alone
gets a budget of 555 ps at each port.

| Unit | Cells | Worst setup slack of its modules timed alone |
|---|---|---|
| mh_eq | 3,066,197 | +621.8 ps (mh_eq_sum) |
| mh_eq_adapt | 2,674,227 | +103.9 ps (mh_eq_adapt_stats), +112.4 ps (mh_eq_adapt_coef), +295.3 ps (mh_eq_adapt_tap) |
| mh_bps | 1,546,607 | +202.6 ps (mh_bps_sc) |
| mh_fo | 695,685 | +140.0 ps (mh_fo_detector) |
| mh_slice | 444,472 | +696.8 ps (mh_slice_sc) |
| mh_wavg | 122,016 | +207.3 ps (mh_wavg_sc) |
| mh_align | 95,218 | +1,217.4 ps (mh_align_sc, data delay in 80 register-file macros) |
| mh_csr | 50,188 | timed in the top |
| mh_cpr, NUM_SC = 8 | 8,694,610 cells, 1,076,157 um2 | +184.7 ps at the top (lock flag of mh_fo_loop to the detector sum of mh_fo) |

The run on the final RTL synthesized the 19 unchanged modules from the
sources of this release and then mh_wavg_sc, mh_wavg_weights, mh_slice_sc
and the top. The anchor choice of mh_wavg, with its new rules, is at
+196.9 ps at the top (configuration to the anchor choice), and the register
read multiplexer (psel to prdata) has +756.0 ps. One endpoint is
unconstrained, the first-clock flag of mh_csr, which only the reset drives
and resets are not timed before placement.

## Known issues

| Item | Reason |
|---|---|
| `t_random` fails the step check | Seed 1 at NUM_SC = 8 steps by 245, 383, 387, 80 and 473 LSB against the subcarriers left in place, against the pi/32 limit of 64, and a one-word hold at word 13,568 ends with the test and is not measured. The steps come before lock (word 5,100) or while the NCO frequency moves by 4.3 MHz at word 5,441. The residual-frequency term of the measure assumes offsets that stay where they are over an event, while offset tracking moves them by 2^-TRACK_SHIFT of their error in every interval, which the term does not model. `make random-seeds` was last run before the averaging and pilot changes of this release (7 of 20 seeds passed at NUM_SC = 8 and at NUM_SC = 2, every failure by step errors alone). |
| `t_all_fail` and `t_reacquire` fail the step check | Every input is lost for 1,000 words or more, and the common phase rightly holds. When the inputs return the reference takes the common phase up again without a re-initialized offset, so the hold rule, which compares with the window that re-initialized an offset, has nothing to compare with, and no chain after the release has a baseline. The check counts such an unmeasured hold as a step error (two in `t_all_fail`, one in `t_reacquire`). The relock target is met (509 clocks). |
| `t_valid_gaps` and `t_fo_lock_gaps` fail the step check | The closed chains of `t_valid_gaps` measure 68, 69 and 70 LSB against the limit of 64, and a one-word hold at word 16,395 is not measured. `t_fo_lock_gaps` fails the hold rule by 281 LSB before lock in its -60 MHz part, and five short holds begun without signal are not measured. Whether the design or the windows of the check cause the 68 to 70 LSB was not settled. |
| `t_load_all` fails on wrong decisions | Across four loads of every subcarrier the common phase stays within 12 LSB of the channel (seeds 1 to 6 at NUM_SC = 8, and 8 and 10 LSB at NUM_SC = 2 and 1), but the loads about double the rate of wrong decisions, where the test allows none. Seed 1 at NUM_SC = 8 has 3, 0, 3 and 6 wrong decisions in the windows of the loads against 2, 1, 2, 3 and 3 in the equal stretches away from them, and seeds 1 to 6 have 34 in the 5,784 words from the load words on against 71 in 24,504 words away from the windows. A trace of one load in the model shows every weight at zero for 80 words with the reference anchoring alone, and no larger derotation error there. The cause was not found. |
| Load whose taps turn the anchor's phase | A load of every subcarrier in which the taps of the anchoring subcarrier turn its phase moves the common phase by that turn, and every other subcarrier is off by the difference of the turns until its offset is re-initialized (25 to 40 words at zero skew). A turn of 30 degrees gives 341 LSB against the limit of 64 (design review 52). The specification states it. Carrying the angle of a load into the offset would close it and was not done. |
| Staggered restores after a load of every subcarrier | Where one subcarrier's restore wait ends a boundary before the reference's, it settles first, becomes the reference with an offset refined against the reference alone, and the common phase moves by that offset's error (22 to 35 LSB rms as estimated in the design review, above 64 LSB in up to 7 % of such loads). No test covers it (design review 51). |
| Pilot sync limits | A slip during acquisition can give a false sync on real signal, about 3e-4 per acquisition at SYNC_COUNT 1 and 1e-4 at the reset value. Such a sync is never reported, but k_c is left wrong until the next sync. A confirmed sync whose subcarrier turns to noise counts its failed checks as slips until LOSS_COUNT failures in a row, and slips in the first 8 checks of a sync are corrected but not counted. In `t_pilot_noise_return` one episode has 63 wrong decisions in sync after the return, against the test's limit of 64, so another seed could fail. |
| Holds begun with signal and never measured | A hold that begins while a subcarrier carries signal and ends with no baseline for any chain is not an error, so the start-up hold of `t_lock_band_low` (words 96 to 100) is not measured. A chain whose baseline lies after a hold can still count as measuring that hold. |
| VAR_THRESHOLD under a 3 dB tilt | By the specification's rule that the VAR_THRESHOLD limits apply to the weakest subcarrier, no legal value exists for the 3 dB tilt of `make accuracy` (lower limit about 14,100, above the upper limit of 13,000). This was found by reading the specification and was not checked by a run. |
| Planted faults of the t_random check | The re-initialized offset off by 96 LSB fails seed 2 at NUM_SC = 8 (110 LSB by the hold rule) and the handover without its rule fails seed 20 (141 LSB). Each passes on other seeds, so the check catches them only where an event exercises them. These runs used the step measure and averaging of the previous release. |
| t_random narrower than the legal ranges | ADAPT_MODE and the adaptation fields stay at their reset values with frozen taps, so t_random does not draw them from their legal ranges, and the load and mode path of its in-place rule does not run. |
| Small sizes | CI runs NUM_SC = 8. At NUM_SC = 2 `make test` has 6 failures besides the listed tests: 4 tests that need three subcarriers, `t_resets_adapt` (steps of 84, 300 and 313 LSB when subcarrier 1 enters or leaves the average, cause not found) and `t_commit_skew` (a hold begun without signal at word 7,426 that nothing measured). At NUM_SC = 1 it has 25: 21 tests that need more subcarriers, `t_reference_late` (221 LSB), `t_resets_degenerate` (rows YX and YY changed during the alignment), and `t_commit_skew` and `t_skew_reference` (holds after a skew change of the only subcarrier that nothing measured). `t_quadrant_start` is marked to need two subcarriers. Run at NUM_SC = 1 in the previous release, it left decisions two or three quarter turns off with the loop 6 MHz off (design review 46), and it was not run at that size since. `t_pilot_pullin` passes at NUM_SC = 1 with 3 and 2 slips of the phase estimate after lock, each corrected at the next pilot. `t_fo_wander` measures 1.386 MHz rms at NUM_SC = 2 and 3.292 MHz at NUM_SC = 1, inside the specification's figures for those sizes. With the reset LOCK_BAND and LOCK_COUNT, lock within 9,000 clocks is not guaranteed at NUM_SC = 1 and 2. |
| Re-seed in configured CMA | A commit of DD-LMS after configured CMA starts no alignment, so where the channel's differential phase between the polarizations moves during CMA the rows stay up to 33 degrees apart (design review 42). Automatic mode aligns at its change to DD-LMS. With CMA_INTERVALS below its legal range two orders of re-seeds, loads and changes leave rows unaligned (design review 40 and 41). A subcarrier in configured CMA that really carries one polarization is re-seeded every 96 clocks. |
| Frequency loop limits | In lock the detector difference spans four symbols, so a frequency step of more than about 56 MHz is not followed until lock drops. Pilot acquisition needs 8 + SYNC_COUNT checked pilots of a locked, settled subcarrier, and a pilot skipped before the first 8 restarts the count, which takes thousands of words when a source that loses symbols loses a large share of its pilots. |
| Step measure during the reference's gap | The common phase is compared with the reference subcarrier's channel phase, so no step is measured while the reference has its own skew gap (`t_mass_skew_fail` measures none there). The per-word check of the common phase still runs. |
| Weight-sum proof bounded | `wavg_weights.sum` is bounded at 52 clocks. Unbounded and deeper runs gave no result within 15 minutes. |
| Mutant proofs without eqy | The rows settled by equivalence are proved with the Yosys equivalence passes (equiv_make, equiv_simple, equiv_induct) at the row's scope, the engine that eqy's sat strategy drives, rather than through eqy. Through eqy at the top scope one proof outlasted the CI time. |
| mh_align_sc control outputs unknown after reset | In the gate-level check of the unit, started from x with random inputs, `out_valid` and `out_pilot` of mh_align_sc are x for 13 clocks after reset in the RTL and the netlist alike, because a block marker within the read lag of reset lets through lanes whose register-file words were never written. At the top the marker comes from reset logic and no top-level test sees it. |
| Layout incomplete after two attempts | `make pnr` routed mh_csr (NUM_SC = 1), one complex multiply and one tap sum of mh_eq, one window sum of mh_bps, the loop filter and the angle of mh_fo, the mode control of the adaptation and one coefficient update (mh_eq_adapt_tap, 7,078 cells, +173.9 and +19.9 ps setup and hold at WC, +975.8 and +31.0 ps at BC), each with no DRC violation and a passing gate-level check. A second run gave the same figures up to global routing for mh_fo_derotator (35,491 cells, +212.9 ps setup, +45.0 ps hold) and mh_align_sc (15,023 cells and 10 register-file macros, +970.6 and +15.9 ps), both without overflow. mh_fo_derotator was stopped in the first pass of the detailed router for memory, and mh_align_sc had 522 violations left after its second pass when the run ended. mh_slice_sc (55,559 cells), mh_eq_adapt_stats (51,235), mh_eq_adapt_delay (50,424) and mh_fo_detector (48,837) are above 40,000 cells and have no size parameter, so they need their RTL split before layout. The align part of the adaptation (mh_eq_adapt_align, 17,707 cells) reached detailed routing after a global route without overflow, with +428.5 ps setup and +29.1 ps hold at WC, and was stopped there. mh_wavg at NUM_SC = 2 and the error part of the adaptation were synthesized only. The RTL of mh_wavg and mh_slice changed in this release, and neither had been laid out, so no layout was repeated. The figures are in the implementation document, section Layout. |
| Gate-level test not run | `make gls` synthesized mh_cpr at NUM_SC = 1 (1,107,377 cells, 72 minutes) and passed the joining, port and cell checks. Its Verilator build (8.8 GB in the first pass, then up to 3 GB for each block, each of which reads the whole netlist) was killed for memory twice, and the Icarus reset check was killed at 7.1 GB, on a 24 GB machine shared with other runs. t_smoke and t_ports have not run on the netlist. The port-only testbench passes on the RTL and fails with one output bit inverted (`make gls-rtl`). |
| Cell count far above plan | 8.69 million cells at full size against about 2 million planned. |
| Lint, elab and tests above 10 minutes in CI | The last `.ci/run` of this release, on a clean clone with an empty HOME, pinned to two cores of a shared 8-core machine while other runs used the rest, passed in 1,292 s and 2,569 s of processor time. Lint, elab and the tests in the coverage build took 676 s against the 10 minutes of the requirements, the coverage report 3 s, and the formal proofs and the mutants 613 s in one step. The first step is bound by processor time, about 350 s for the coverage build of the top-level testbench at NUM_SC = 8 and the rest for the tests, so it cannot reach 10 minutes on two cores with the present testbench build. |
| Release 1.0 not cut | Five tests fail the common phase step check and `t_load_all` loses decisions at a load of every subcarrier, no top-level test has run on a netlist, and the layout of the large units is not complete, so the block is not tagged as a release. |
