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
| Mutants of mh_eq, mh_fo, mh_bps and mh_csr (16 rows) | each killed, proved equivalent, or one of at most two waivers | 9 killed, 5 proved equivalent, 2 waived with reasons | `make mutants` |
| Fixed-point against double-precision BER, Es/N0 14 dB, 150 kHz per laser, 0 and 30 MHz | within 10% over 2^22 symbols per subcarrier | ratio 1.014 and 1.010 over 6,000 words after lock (384,000 symbols in all) | `make test` (model_selftest) |

The BER comparison above is a short run of the model's self-test and is not
the accuracy target, which needs 2^22 symbols per subcarrier with
alignment, averaging and slip correction in place.

Synthesis runs outside CI. The figures are before placement, from the
synthesized netlist timed at the slow corner at 450 MHz with data pins only.

| Run | Cells | Area | Worst setup slack | Make target |
|---|---|---|---|---|
| Full size, NUM_SC = 8 | 7,523,615 | 921,216 um2 | not measured, static timing ran out of memory | `make synth` |
| NUM_SC = 1 | 964,822 | | +478.5 ps (mh_fo detector sum), no failing path | `make synth NUM_SC=1` |
| Phasor lookup alone, placed and routed, gate-level check from X passed | 4,673 instances | | setup +623.2 ps at WC, hold +46.9 ps at BC, no DRC, no unrouted net | `make -C syn pnr-unit DESIGN=mh_phasor` with a file list of the package, table and lookup |

At NUM_SC = 8 the equalizer takes about 3.9 million cells and the phase
search about 2.0 million, far above the 2 million planned for the whole
block, because every 10 by 12 multiply maps to about 940 cells.

## Known issues

| Item | Reason |
|---|---|
| mh_wavg is not built | Each subcarrier is derotated by its own unwrapped phase through a 3-clock delay in its place. There is no weighted average, weight, failure, restore, reference or offset tracking, and STATUS.PHASE_VALID, REFERENCE, SC_SNR, SC_WEIGHT and SC_OFFSET read zero. |
| Pilot acquisition and slip correction are not built | The quadrant correction in mh_slice is zero, so the output keeps the quarter-turn ambiguity of the phase search. SC_SLIPS and the SYNC bits read zero. |
| Adaptation is not built | mh_eq_adapt holds and loads coefficients only. SC_STATE shows the committed mode although every subcarrier behaves as frozen, and SC_RESEEDS reads zero. |
| Accuracy and slip targets not measured | They need the averaging and slip correction above. |
| Review findings 1 (converged part), 2, 4, 7, 8, 9 and second-review cases 12, 13, 16 are not covered | Their units are not built. The rules are in the specification. |
| Coverage and formal targets are not in CI | They join once every unit runs at the top level. |
| 16 of the 30 mutants are drawn | The shares of mh_eq_adapt, mh_align, mh_wavg and mh_slice are drawn when those units are complete. One drawn mh_eq row did not build and left the table. |
| The testbench leaves some status reads unchecked | COMMIT_PENDING during `rst_n` and in a commit clock, SC_STATE outside reset, and adapted taps in the 8 words after a load, for which the documents give no timing. |
| Layout has run only on the phasor lookup | The unit cut that `make pnr` uses fails for every unit: the front end rejects the escaped instance names that the cut writes, and identical modules are not merged after it. |
| Full-size timing not measured | Static timing of the 7.5 million-cell netlist was killed for lack of memory. At NUM_SC = 1 no path fails. The sums over all subcarriers in mh_fo and the register read multiplexer grow with NUM_SC and are not timed at full size. |
| Cell count far above plan | 7.5 million cells at full size against about 2 million planned. |
