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
| mh_eq_adapt | CMA and decision-directed LMS per subcarrier on lane 0, leakage, frozen, CMA, DD-LMS and automatic modes, row alignment, degenerate-solution check with re-seed, per-subcarrier loads, adaptation loop delay of 24 clocks |
| mh_fo | fourth-power differential detector over every included subcarrier, second-order loop with acquisition and tracking gains, lock detector, one NCO with four lane phasors |
| mh_bps | 16 test phases over a quarter turn, joint over both polarizations, centered 32-symbol window, arg-min and quality, +t and -t rotations from shared products |
| mh_align | unwrap, symbol-granular skew of 0 to 63 symbols with restart on a skew change, per-lane phases, valids and pilot flags, offset removal |
| mh_wavg | per-lane weighted average of the resolved phases, reciprocal weights from the decision-error variance, 16-step ramp with an exact sum, failure and restore, offset trackers, reference selection and handover, SNR estimate |
| mh_slice | phasor derotation, per-polarization pilot acquisition and cycle-slip correction, 16QAM Gray decisions, soft scaling, output balance to 40 clocks |
| mh_csr | complete register map, shadow and active configuration, commit at superframe boundaries, both resets, status, slip and re-seed counters, adapted-tap readback |

## Layout of the repository

| Folder | Contents |
|---|---|
| rtl | the design, its file lists and the checker modules in `rtl/checkers` |
| dv | the C reference model, the top-level testbench, the unit testbenches, the formal harnesses and the mutant table |
| doc | specification, interface, verification plan and design review |
| sw | the register header |
| syn | synthesis and layout flow configuration |
| scripts | the generators of the two constant tables and the mutant script |

## Testing

The CI command runs lint, the tests, the elaboration check, the mutants and
the formal proofs:

    make ci

Single targets are `make lint`, `make test`, `make elab`, `make mutants`
and `make formal`. `make coverage`, `make accuracy`, `make synth` and
`make pnr` run outside CI. The tools are Verilator 5.052, slang, Yosys with
read_slang, SymbiYosys, eqy, ccache for the mutant builds, and the OpenROAD
flow scripts with ASAP7 for synthesis and layout.

## Measured results

Figures from `make test` at NUM_SC = 8 unless a row says otherwise. Every
top-level test compares every valid output symbol bit for bit with the C
reference model over 2^16 symbols per subcarrier, and the weights, common
phase, failure flags, offsets, pilot state and status reads with the model
in every clock.

| Quantity | Target | Measured | Make target (test) |
|---|---|---|---|
| Latency at skew d = 0, 1, 2, 3, 17, 63 symbols | 40 clocks plus d symbols | 40 + floor((l + d) / 4) clocks for every input lane l, lane (l + d) mod 4 | `make test` (t_latency) |
| Frequency loop delay | at most 16 clocks | 14 clocks | `make test` (t_fo_delay) |
| Adaptation loop delay | at most 24 clocks | 24 clocks | `make test` (t_adapt_delay) |
| Frequency lock from -100, -50, 0, +50, +100 MHz | within 9,000 clocks | 822, 594, 258, 754, 646 clocks | `make test` (t_fo_lock) |
| Relock after all subcarriers lost valid for 2,000 clocks and the offset moved by 30 MHz | within 9,000 clocks | 395 clocks | `make test` (t_reacquire) |
| Weight sum | active weights sum to one within one LSB | exactly 2^20 in every clock of every test, or all zero | `make test` (every test), `make formal` (wavg_weights.sum, bounded to 52 clocks) |
| Common phase step at a drop, restore or handover | at most pi/32 (64 LSB) | at most 64 LSB in every passing test, up to 393 LSB in t_random (known issue) | `make test` |
| Es/N0 for a double-precision BER of 1e-2 (150 kHz per laser, 40 MHz with drift, polarization rotation, 3 dB tilt, skews, fixed taps) | set by the search | 14.58 dB | `make accuracy` |
| Fixed-point BER against double precision, fixed taps, 2^22 symbols per subcarrier | within 10 % | +0.3 %, +0.4 %, +0.5 % (seeds 21, 22, 23) | `make accuracy` |
| Uncorrected cycle slips per 2^22 symbols per subcarrier | at most 1 | 0 in each of the three runs | `make accuracy` |
| Longest slip correction | within 64 symbols | 62, 55, 63 symbols | `make accuracy` |
| Fixed-point BER with adaptation converged from identity taps (automatic mode, same channel and Es/N0, seed 21) | within 10 % of the double-precision model | 5.81e-3 against 1e-2 with the channel's fixed taps in double precision (the double-precision model does not adapt) | `make accuracy` with the register overrides of doc/verification.rst |
| Mutants (30 rows, every unit) | each killed, proved equivalent, or one of at most two waivers | 22 killed, 6 proved equivalent, 2 waived with reasons | `make mutants` |
| Formal properties of mh_csr and the weight ramp | proved | 3 unbounded (abc pdr), 2 bounded to 52 clocks | `make formal` |
| Line and branch coverage of the RTL, NUM_SC = 2 | 90 % | lines 96.4 %, branches 73.9 % | `make coverage` |

`make accuracy` runs the C model alone for about two and a half minutes and
is not part of CI. `make coverage` takes about ten minutes and is not part
of CI either.

Synthesis runs outside CI. The figures are before placement, from the
synthesized netlist timed by hierarchy at the slow corner at 450 MHz with
data pins only: each per-subcarrier module is timed alone and written as a
timing model, and the top at NUM_SC = 8 is timed with those models.

| Run | Cells | Area | Worst setup slack | Make target |
|---|---|---|---|---|
| Full size, NUM_SC = 8, RTL of the first release | 7,576,279 | 928,305 um2 | +263.8 ps (mh_fo detector sum over the eight subcarriers), no failing path | `make synth` |

| Unit of the first-release run | Cells |
|---|---|
| mh_eq | 3,858,252 (896 complex multiplies of 3,760 cells) |
| mh_bps | about 1.98 million |
| mh_fo | 713,446 |
| mh_slice_sc | 58,309 per subcarrier |
| mh_align_sc | 49,021 per subcarrier |
| mh_eq_adapt_sc | 12,965 per subcarrier |
| mh_csr | 48,843 |

| Full-size path, first-release run | Worst setup slack |
|---|---|
| register read multiplexer (psel to prdata) | +789.2 ps |
| configuration fan-out (mh_csr to soft scale in mh_slice_sc) | +923.0 ps |
| register write | +1,000.6 ps |
| mh_eq to mh_fo | +970.3 ps |

The three-multiply equalizer and the shared phase-search products were
measured on single stages only, outside a make target: the equalizer's
complex multiply shrank from 252.9 to 204.2 um2 of logic and the +t and -t
rotations of the phase search by about 14 %.

## Known issues

| Item | Reason |
|---|---|
| `t_random` fails | After a configuration that changes nearly every subcarrier's skew in one commit, every subcarrier restarts at once and the common phase moves 393 LSB against the pi/32 limit of 64 (seed 1). |
| `t_auto_switch` fails | After the automatic switch to DD-LMS on the second channel (a 1.2 rad polarization angle after a datapath reset) the BER of four subcarriers is 1.4e-2 to 1.3e-1 against the test's limit of 1e-2, with the outputs well separated, which points at a phase offset between the rows after the alignment. |
| `t_dd_offset` fails | DD-LMS at 90 MHz from reset ends at BER 1.01e-2 and 1.11e-2 on two subcarriers against the limit of 1e-2 with the reset steps. At 50 MHz and at 90 MHz after lock it passes. |
| `t_degenerate` fails | The first forced degenerate solution is detected, re-seeded, counted and recovered, but after the second the BER of four subcarriers is 9.3e-2 to 1.5e-1, and two restores move the common phase by 84 and 118 LSB. Review finding 20 can explain the first part and finding 18 the second. |
| `t_resets_adapt` fails | After `presetn` in mid-traffic one subcarrier stays in a degenerate solution (crosstalk 0.997) and is never re-seeded, and restores move the common phase by up to 429 LSB. |
| `t_leakage` fails | While the taps decay, the restores that follow move the common phase by up to 446 LSB. The error rates meet their limits. |
| Review findings 17 to 22 are not fixed | A review of this release's changes found a noisy reference that stays the anchor, a restore whose offset is re-initialized from words before the change, a fallback anchor that lags under a frequency residual, a row alignment after a re-seed measured on degenerate rows, a floored leak that drifts positive, and a datapath reset that is not said to clear the weights. Each has its proposed fix and test in the design review. |
| Adaptation reset steps trade one case for another | ADAPT_STEP resets to 0xE97 because it meets the accuracy target with adaptation (5.81e-3 against 4.46e-2 at 0xB97), but DD-LMS at 90 MHz from reset and the automatic switch on a rotated second channel then miss their error limits. |
| Frequency loop wander | The loop wanders by 1 to 2 MHz rms after lock in both the fixed-point and double-precision chains, and the 14 MHz lock band lets it switch to the tracking gains far from zero. The tests judge decisions only from word 3,000. |
| The pi/32 invariant at one and two subcarriers | With one or two subcarriers a restart or a tap load moves the common phase by half the difference of two noisy estimates or more, so t_commit_skew, t_slip_one and t_apb fail at NUM_SC = 2 (t_apb also at NUM_SC = 1) while they pass at NUM_SC = 8, the size CI runs. The mutant rows of mh_csr therefore use t_regs at NUM_SC = 1. |
| Coverage below target and outside CI | Branch coverage is 73.9 % against 90 %, because 417 of the missed branches are the constant digit branches of the phase-search rotator, for which no exclusion is written yet. The run takes about ten minutes, so it is not in CI. |
| Skew-restart proof not written | `make formal` proves mh_csr and the weight ramp only. The proof that a skew change delivers no symbol twice is not written. |
| Synthesis of this release not finished | `make synth` on the RTL of this release, with the equalizer and phase-search changes and every new unit, needs over an hour for synthesis alone and had not finished when this release was cut, so the cells per unit after the changes and the full-size slack of this release are not measured. A first attempt stopped on the flow's memory limit (below). |
| mh_ram_1r1w has no macro mapping | Arrays become flops. The flow refuses an array over 4,096 bits, so the synthesis of this release runs with SYNTH_MEMORY_MAX_BITS raised to 9,000 for the 6,912-bit alignment delay banks. |
| Layout has run only on the phasor lookup | The unit cut that `make pnr` uses fails for every unit: the front end rejects the escaped instance names that the cut writes, and identical modules are not merged after it. |
| Cell count far above plan | 7.6 million cells at full size against about 2 million planned in the first-release run. |
| Pilots lost in a valid gap | A valid gap is taken as a pause of the pilot sequence. If the transmitter runs on during the gap, the missed pilots count as slips until sync is lost and reacquired. |
