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

This release is the first of three: the real top level end to end with fixed
taps, the joint frequency loop and per-subcarrier phase search.

| Unit | State in this release |
|---|---|
| mh_eq | eight 2x2 butterflies, 7 T/2-spaced taps, 12-bit coefficients, look-ahead, registered products |
| mh_eq_adapt | coefficient state with per-subcarrier loads at commits and at the end of a datapath reset; adaptation not built |
| mh_fo | fourth-power differential detector, second-order loop with acquisition and tracking gains, lock detector, one NCO with four lane phasors |
| mh_bps | 16 test phases over a quarter turn, joint over both polarizations, centered 32-symbol window, arg-min and quality |
| mh_align | unwrap, symbol-granular skew of 0 to 63 symbols with restart on a skew change, per-lane phases and valids |
| mh_wavg | not built; each subcarrier is derotated by its own phase |
| mh_slice | phasor derotation, 16QAM Gray decisions, soft scaling, pilot flags, output balance to 40 clocks; pilot acquisition and slip correction not built |
| mh_csr | complete register map, shadow and active configuration, commit at superframe boundaries, both resets |

## Layout of the repository

| Folder | Contents |
|---|---|
| rtl | the design, its file lists and the checker modules in `rtl/checkers` |
| dv | the C reference model, the testbench and the mutant table |
| doc | specification, interface, verification plan and design review |
| sw | the register header |
| syn | synthesis and layout flow configuration |
| scripts | the phasor table generator and the mutant script |

## Testing

The CI command runs lint, the tests, the elaboration check and the mutants:

    make ci

Single targets are `make lint`, `make test`, `make elab`, `make mutants`,
`make synth` and `make pnr`. The tools are Verilator 5.052, slang, Yosys with
read_slang, and the OpenROAD flow scripts with ASAP7 for synthesis and layout.

## Measured results

Figures from `make test` at NUM_SC = 8 on the fixed-point chain. Every test
compares every valid output symbol bit for bit with the C reference model
over 2^16 symbols per subcarrier.

| Quantity | Target | Measured | Make target (test) |
|---|---|---|---|
| Latency at skew d = 0, 1, 2, 3, 17, 63 symbols | 40 clocks plus d symbols | 40 + floor((l + d) / 4) clocks for every input lane l, lane (l + d) mod 4 | `make test` (t_latency) |
| Frequency loop delay | at most 16 clocks | 14 clocks | `make test` (t_fo_delay) |
| Frequency lock from -100, -50, 0, +50, +100 MHz | within 9,000 clocks | 822, 594, 258, 754, 646 clocks | `make test` (t_fo_lock) |
| Relock after all subcarriers lost valid for 2,000 clocks and the offset moved by 30 MHz | within 9,000 clocks | 395 clocks | `make test` (t_reacquire) |
| Fixed-point against double-precision BER, Es/N0 14 dB, 150 kHz per laser, 0 and 30 MHz, 2^15 words | within 10% over 2^22 symbols | ratio 1.014 and 1.010 over 2^15 words of one subcarrier set | `make test` (model_selftest) |

The BER comparison above is a short run of the model's self-test and is not
the accuracy target, which needs 2^22 symbols per subcarrier with
alignment, averaging and slip correction in place. Synthesis figures are in
the known issues until a full-size run completes.

## Known issues

| Item | Reason |
|---|---|
| mh_wavg is not built | Each subcarrier is derotated by its own unwrapped phase through a 3-clock delay in its place. There is no weighted average, weight, failure, restore, reference or offset tracking, and STATUS.PHASE_VALID, REFERENCE, SC_SNR, SC_WEIGHT and SC_OFFSET read zero. |
| Pilot acquisition and slip correction are not built | The quadrant correction in mh_slice is zero, so the output keeps the quarter-turn ambiguity of the phase search. SC_SLIPS and the SYNC bits read zero. |
| Adaptation is not built | mh_eq_adapt holds and loads coefficients only. SC_STATE shows the committed mode although every subcarrier behaves as frozen, and SC_RESEEDS reads zero. |
| Accuracy and slip targets not measured | They need the averaging and slip correction above. |
| Review findings 1 (converged part), 2, 4, 7, 8, 9 and second-review cases 12, 13, 16 are not covered | Their units are not built. The rules are in the specification. |
| Coverage and formal targets are not in CI | They join once every unit runs at the top level. |
| 16 of the 30 mutants are drawn | The shares of mh_eq_adapt, mh_align, mh_wavg and mh_slice are drawn when those units are complete. |
| The testbench leaves some status reads unchecked | COMMIT_PENDING during `rst_n` and in a commit clock, SC_STATE outside reset, and adapted taps in the 8 words after a load, for which the documents give no timing. |
| Layout has run only on the phasor lookup | `make pnr` has not run over the unit list, which takes hours. |
