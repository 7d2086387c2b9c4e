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
                     10-bit quantization, fixed taps from the channel
Fixed-point chain    the bit-exact form of every unit and of the chain, stepped one word per
                     clock with the exact feedback delays of the specification
Double precision     the same algorithms without quantization, for the accuracy targets
===================  ===========================================================================

The model's own self-test (part of ``make test``) checks error-free
decisions without impairments, frequency lock from every offset of the test
plan, agreement of the fixed-point and double-precision BER, and spot values
of the phasor table, the CORDIC and the phase-search window.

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

Tests
-----

Each test runs 2^16 symbols per subcarrier unless the table says otherwise.

=================  ===============================================================================
Test               Stimulus and checks
=================  ===============================================================================
t_smoke            noise only, identity taps, bit exact
t_channel          every channel impairment with matching skews and fixed taps, bit exact
t_random           random enables, skews, soft scales and gains from the seed, valid gaps
t_valid_gaps       random valid gaps with a skew that is not a multiple of 4, lane valids exact
t_latency          latency at skews 0, 1, 2, 3, 17 and 63 measured on the outputs
t_commit_skew      skew increases and decreases committed mid-traffic, also on subcarrier 0
t_coef_load        an unrelated commit keeps the taps, a commit with one load bit reloads one
t_fo_lock          lock from -100, -50, 0, 50 and 100 MHz within 9,000 clocks, status bit exact
t_fo_delay         probe of the frequency loop delay on the applied NCO phase
t_reacquire        all subcarriers invalid for 2,000 clocks, offset moved by 30 MHz, relock
t_resets           each reset alone in mid-traffic, an access in the first clock after each
t_apb              every register, reset values, strobes, error responses, held writes
model_selftest     the model's own checks, run as one more result of ``make test``
=================  ===============================================================================

Planned tests
-------------

The following tests wait for the averaging, pilot and adaptation units. The
rules they check are already in the specification.

=====================  ==========================================================================
Test                   Stimulus and checks
=====================  ==========================================================================
t_quadrant_start       start-up at 50 MHz residual offset, every word's quadrant checked against
                       the pilots, so no interleaved word settles in another quadrant
t_reference_late       the preferred reference leaves CMA after the others, and a coefficient
                       load on a running reference, both restored before they anchor the phase
t_restore_45           a subcarrier restored with a true deviation of 45 degrees plus or minus 2,
                       offset re-initialized within one quarter turn of the truth
t_sc_dies              a subcarrier loses valid, and turns to noise, in mid-traffic
t_quadrant_disagree    all subcarriers but the reference start in other quadrants
t_phase_wrap           the averaged phase wraps through plus or minus pi
t_slip_one             a slip on one subcarrier, two slips in one direction, a slip and its reverse
t_max_skew_tilt        skew 63 with a 6 dB power tilt
t_reference_dies       the reference loses valid, and a handover to another pilot phase
t_all_fail             every subcarrier fails and recovers
t_cma, t_dd_offset     CMA from identity taps under polarization rotation, DD-LMS at 50 MHz
t_degenerate           a forced degenerate solution is re-seeded, counted and recovered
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
``dv/mutants/mutants.tsv`` with the old text, the new text and the test that
must catch them. The lines were drawn with ``shuf`` by ``scripts/mutants.py``
and each fault taken from its fixed operator list, half of them in control
logic. A mutant is killed when its test fails, the testbench's cycle watchdog
included. A build error or a wall-clock time-out is no kill. A mutant that
survives its test and names a module in the table's equivalence column is
proved equivalent to the original module in the same run, either because
both elaborate to the same netlist or by eqy, and counts as a survivor if the
proof fails or takes longer than 20 minutes. At most two survivors are waived,
each with its reason in the table. The mutants run at NUM_SC = 2, where every
unit is still a full per-subcarrier instance, so that the 16 builds fit the
CI time, and every test named in the table must first pass on the unmutated
copy.
