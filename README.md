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

Filled in from the runs of this release.

## Known issues

Filled in from the runs of this release.
