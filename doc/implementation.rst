Implementation
==============

The block is implemented with the OpenROAD flow scripts on ASAP7 at one clock
of 450 MHz (2,222 ps). Its RAMs map to the platform's register-file macros, and
the full-size design is synthesized and timed by hierarchy.

Memory macros
-------------

Every RAM of the design sits behind ``mh_ram_1r1w``, which has one write port
and one read port on one clock. The read data is registered, so it appears in
the clock after ``read_enable`` and holds until the next read. The wrapper
chooses its form from its ``WIDTH`` and ``DEPTH`` parameters alone, so no unit
depends on the form.

An array of at most 4,096 bits is kept in flops, because the flow refuses a
larger flop array. A larger array is tiled in width and depth over one of the
platform's one-read one-write register-file macros. Of the three, the wrapper
takes the one whose tiles have the least total area. The unused bits of the
last column are written as zeros and never read.

=====================  =====  =====  ==========
Macro                  Words  Bits   Area (um2)
=====================  =====  =====  ==========
fakeregfile_32x46      32     46     82.4
fakeregfile_64x64      64     64     229.3
fakeregfile_128x64     128    64     275.2
=====================  =====  =====  ==========

The macros' timing views give the read as synchronous. ``ren_in`` and
``raddr_in`` are sampled at ``rclk`` with 50 ps of setup, and ``rdata_out`` is
driven 218 ps after the edge. The views do not define the output after a clock
without a read, and the simulation models drive it to x there. The wrapper
therefore registers which tile row was read and holds the macro output in its
own register from the clock after a read, which keeps the cycle behaviour of
the flop form exactly. Where ``read_enable`` is tied high the hold register is
removed by synthesis. Both clocks of a macro are driven by ``clk``, and the
write mask is tied to ones, because every write is a whole word.

A read of the word that is written at the same edge is undefined for the
macro, and its model returns x. The checker ``mh_ram_checker`` is bound to
every instance of the wrapper and asserts that no unit does it, from the
second clock on. The first edge is skipped, because the wrapper has no reset
and the address counters of its users are not yet reset there.

===========================  =================  =================  ===============
User                         Array              Form               Macros per
                                                                   subcarrier
===========================  =================  =================  ===============
mh_align_data, two banks     32 x 216 bits      fakeregfile_32x46  10 (5 per bank)
mh_eq_adapt_delay, 3 slices  32 x 128 bits      flops              none
                             and 32 x 24 bits
===========================  =================  =================  ===============

The simulation models in ``rtl/macros`` are written from the timing views and
carry the macros' names, so the same file list serves simulation and
synthesis. Each is a thin wrapper that sets the size of one model,
``mh_regfile_model``. The flow replaces the wrappers with the platform's
views, so the model itself is never synthesized. The unit bench
``unit_ram`` (``dv/unit/ram``) runs random writes and reads, with read pauses
and without reads of the word being written, against a behavioural reference
at five sizes: two in flops, one row of 32x46 tiles in the shape of an
alignment bank, two columns of 64x64 and two rows of 128x64 at a depth of 200.
It also checks that each size takes the expected form.

Coefficient update
------------------

mh_eq_adapt_coef holds the coefficient state of one subcarrier as 28
instances of mh_eq_adapt_tap, one per complex coefficient, generated over
the output polarization P, the input polarization Q and the tap i. The
instance of tap i of row PQ reads the error e_P and sample 6 - i of the
window of polarization Q. The update flag and the leak shift are registered
once in mh_eq_adapt_coef and shared by every instance. The hold, re-seed and
rotation reach only the instances of rows YX and YY, and each of them takes
its re-seed value from the state of the mirrored tap of row XY or XX.

=========================  ========  ========================================
Register of one tap        Bits      Contents
=========================  ========  ========================================
``gradient_re``,           25 each   summed products P of the component,
``gradient_im``                      doubled and shifted right by mu
``state``                  2 x 20    coefficient state h
``coef``                   2 x 12    upper 12 bits of the next state
``pair``                   2 x 13    c.re + c.im and c.im - c.re
=========================  ========  ========================================

The gradient register keeps one bit below the rounded gradient. Its upper
24 bits are the gradient rounded down, and its low bit is the rounding half,
which the update adds as a second carry beside that of the leak. mu then
steers only the shifter at the end of the product path instead of entering
the carry chain with the rounding constant. mu drives all 28 instances, and
before placement that net has no buffer, so it arrives late when
mh_eq_adapt_coef is timed alone. For the same reason the coefficient sums are
formed for each candidate next state (update, re-seed, rotation and load) and
only then selected, so that the controls, which reach 14 or 28 instances,
drive no adder.

Synthesis and timing
--------------------

``make synth`` synthesizes and times the design at ``NUM_SC`` = 8 by
hierarchy. A flat netlist of the whole block does not fit the timer in
24 GB, and one synthesis of it runs for hours. Every large module is
therefore synthesized as its own top, flattened, with its own parameters
and with the modules listed below it as black boxes. It is timed alone at the
slow corner with the constraints of the top and written as a timing model
(``write_timing_model`` of OpenSTA). Its parent is timed with the models in
place of the black boxes, so every path that crosses a module boundary is
timed in the parent. The top ``mh_cpr`` is synthesized with all the modules
as black boxes and with its units kept as hierarchy, so the units' own logic
is reported per unit. The top's own logic contains the frequency detector
sum, the averaging sums and normalization, the weight and reference fan-out,
the register read multiplexer and the configuration and status fan-out.

===================  =====================================================
Module               Black boxes inside
===================  =====================================================
mh_eq_sc             mh_eq_mult, mh_eq_sum
mh_eq_adapt_coef     mh_eq_adapt_tap
mh_eq_adapt_sc       mh_eq_adapt_delay, mh_eq_adapt_error,
                     mh_eq_adapt_stats, mh_eq_adapt_control,
                     mh_eq_adapt_align, mh_eq_adapt_coef
mh_bps_sc            mh_bps_lane, mh_bps_argmin
mh_cpr               every other module in the list of ``syn/Makefile``
===================  =====================================================

Up to three flow runs go at a time (``SYNTH_JOBS``). The top's synthesis
needs no model, so it starts first, with the longest module runs. Each run
starts afresh when a source, the flow configuration or the constraints
change. The runs of the top and of the modules sized by ``NUM_SC``
(mh_eq_adapt_degen, mh_wavg_weights) also start afresh when ``NUM_SC``
differs from that of the last run in the same build folder.

The constraints are the same for every run. Inputs arrive and outputs are
required 555 ps into the cycle, inputs are driven by a ``BUFx2`` cell and
outputs drive 4 fF. A module timed alone is thereby given a quarter cycle on
each side of its boundary, and the path across the boundary is timed again
in the parent with the real logic on both sides. The synchronous resets
``rst_n`` and ``presetn`` reach every register through one unbuffered net
until placement, so their paths are excluded from synthesis timing. Placement
buffers them and removes the exception.

``build/synth/reports/summary.txt`` lists every module with its instances in
the top, cells and area with its black boxes expanded, worst setup slack and
path, and the number of endpoints without a timing check. It then gives the
top's cells per unit and its worst path per unit. The summary fails when a
run's report or a section of it is missing.

One endpoint of the top has no timing check: ``first_clock`` in mh_csr, whose
only input is ``rst_n`` and so lies behind the reset exception.

Results
~~~~~~~

The run of the table was made on the final RTL. The 19 modules whose sources
did not change in this release were synthesized from its sources in about 35
minutes, two at a time on a shared machine, and mh_wavg_sc, mh_wavg_weights,
mh_slice_sc and the top then took 6 minutes. The figures are before
placement, at the slow corner and 2,222 ps. Cells and area include the 80
register-file macros of mh_align.

=============  ==========  ==========  ===================================
Unit           Cells       Area (um2)  Worst setup slack (ps)
=============  ==========  ==========  ===================================
mh_eq          3,066,197   380,850     +621.8 (in mh_eq_sum, products
                                       into the adder tree)
mh_eq_adapt    2,674,227   325,109     +103.9 (in mh_eq_adapt_stats,
                                       dispersion to the settled flag)
mh_bps         1,546,607   192,007     +202.6 (in mh_bps_sc, input word
                                       into a test-phase rotation)
mh_fo          695,685     82,390      +140.0 (in mh_fo_detector, input
                                       word into the differential product)
mh_slice       444,472     55,313      +696.8 (in mh_slice_sc, phase into
                                       the phasor lookup)
mh_wavg        122,016     15,784      +196.9 (configuration into the
                                       anchor choice)
mh_align       95,218      18,315      +245.5 (quality into the anchor
                                       choice of mh_wavg)
mh_csr         50,188      6,388       +196.9 (configuration into the
                                       anchor choice of mh_wavg)
Total          8,694,610   1,076,157   +103.9, no failing path
=============  ==========  ==========  ===================================

The anchor choice of mh_wavg picks the lowest-numbered candidate of each
rule through a tree of pairs rather than a chain, so the added rules leave
its paths shorter than before. The worst path of the top is the lock flag of
the loop filter into the detector sum of mh_fo (+184.7 ps). One endpoint is
unconstrained, the first-clock flag of mh_csr, which only the reset drives.

The slack of a unit is the worst of its own modules timed alone and of its
paths at the top. The cells of the adaptation unit are mostly the gradient
products and coefficient update. The summary of ``make synth`` gives every
module and path.

The coefficient update is split into mh_eq_adapt_tap. The figures below come
from ``make synth`` with ``SYNTH_MODULES`` limited to the modules of
mh_eq_adapt_sc. The cells of mh_eq_adapt_coef
count the tap as synthesized alone, 28 times, so they include the re-seed and
rotation logic that rows XX and XY tie off.

================  ==============  ========  ==========  ========================
Module            Instances per   Cells     Area (um2)  Worst setup slack (ps)
                  subcarrier
================  ==============  ========  ==========  ========================
mh_eq_adapt_tap   28              6,732     782.9       +295.3 (sample into the
                                                        gradient register)
mh_eq_adapt_coef  1               188,506   21,922.3    +112.4 (error port into
                                                        the taps)
mh_eq_adapt_sc    1               329,771   40,132.2    +103.9 (in
                                                        mh_eq_adapt_stats),
                                                        +132.0 for its own paths
================  ==============  ========  ==========  ========================

Before the split, mh_eq_adapt_coef was synthesized flat at 160,515 cells,
and timed alone its gradient registers behind the ``window`` input missed the
boundary budget by 88.4 ps. With the same budget that path now has +268 ps.
Two earlier forms of the split missed because a control or step input drove
the start of a carry chain in every tap without a buffer: ``mu`` by 186.8 ps
in mh_eq_adapt_coef, while the rounding constant was added before the
shifter, and ``reseed`` by 183.1 ps in mh_eq_adapt_sc (from ``load`` through
mh_eq_adapt_control), while the sums were formed after the selection. Inside
mh_eq_adapt_sc the inputs of mh_eq_adapt_coef now have at least +469 ps.

Gate-level netlist
~~~~~~~~~~~~~~~~~~

``make gls`` builds a netlist of the whole block at NUM_SC = 1 from the
flow's synthesis and runs the top-level test on it (see Verification,
section Gate-level test). It runs the module netlists of ``make synth`` at
that size into ``build/gls/flow``, without their timing, and joins them with
the top into one hierarchical file, ``build/gls/mh_cpr_gate.v``. The modules
with a NUM_SC parameter (``SYNTH_SIZED``) are synthesized at NUM_SC = 1 like
the top. The netlists of the other modules do not depend on NUM_SC, so
those of ``make gls`` serve ``make synth`` as they are.

A black box of the top keeps the parameters of its RTL instance in the
netlist, which the module's own netlist does not have, so they are removed
when the files are joined. Yosys then reads the joined file with the cells
and macros as black boxes and stops when a module that the top instantiates
has no netlist, or when its ports differ in width from the instance
(``Resizing cell port``). The ports of both sized modules depend on NUM_SC,
so a sized module synthesized at another size fails there. The same run
counts the cells with every instance expanded and writes the simulation
netlist, in which every cell is replaced by the logic of its Liberty
function and the modules are kept.

=====================================  ==========================================
Figure                                 Value
=====================================  ==========================================
Cells of mh_cpr at NUM_SC = 1          1,107,377, with 10 register-file macros
Cells of the distinct modules          656,487
Largest module                         mh_eq_adapt_coef, 162,943 cells
Synthesis, 22 runs                     72 min wall, 81 min of processor time
Longest run                            mh_eq_adapt_coef, 64 min wall
Joining, checks, simulation netlist    490 s
=====================================  ==========================================

The runs were made on a shared machine of 8 cores at a load average of
about 21, with two to eight runs at a time, and each run got about a third
of a core. The largest run needed 0.7 GB. The Yosys step of joining and
checking needed about 7 GB.

Layout
------

``make pnr`` takes every unit through the stock OpenROAD flow on ASAP7, from
synthesis to the routed and extracted database, and then checks its netlist
against its RTL. The whole block is far above the 30,000 cells that route in
about an hour on these machines, and a run of 60,000 cells needs about
18 GB, so each unit is synthesized as its own top with its own parameters
and laid out alone. Every unit shares ``syn/config.mk`` and
``syn/constraint.sdc``. A unit with interface ports gets a thin wrapper in
``syn/units`` that instantiates its interfaces at its own NUM_SC and brings
every signal out to a flat port, because the top of a layout cannot carry an
interface port and an interface at the top would keep its default width.

Units
~~~~~

The units are listed in ``PNR_UNITS`` of ``syn/pnr.mk`` as entries of the
form top:NUM_SC, with ``-`` for a top without the parameter. ``make pnr``
runs every entry, and ``make pnr PNR_UNITS=mh_slice_sc:-`` runs one.

====================  ======  ========  ==============================================
Top                   NUM_SC  Cells     Contents and reason for the size
====================  ======  ========  ==============================================
mh_csr_layout         1       6,777     mh_csr whole, at its smallest size
mh_eq_mult                    2,866     one complex multiply of the equalizer
mh_eq_sum                     7,367     the tap sum of one butterfly output
mh_bps_lane                   5,413     the window sum of one test phase
mh_fo_loop                    4,722     the loop filter and NCO of mh_fo
mh_fo_angle                   5,133     the angle of the summed detector output
mh_eq_adapt_delay             50,424    the sample window delay of one subcarrier
mh_eq_adapt_error             23,737    the error and step of one subcarrier
mh_eq_adapt_stats             51,235    the cross sums of one subcarrier
mh_eq_adapt_control           206       the mode control of one subcarrier
mh_eq_adapt_align             17,707    the row alignment of one subcarrier
mh_eq_adapt_tap               6,732     the update of one coefficient of one
                                        subcarrier
mh_fo_derotator               35,491    the derotation of one subcarrier
mh_fo_detector                48,837    the fourth-power detector of one
                                        subcarrier
mh_wavg_layout        2       36,295    mh_wavg whole, the smallest size with a
                                        reference handover
mh_slice_sc                   56,265    one subcarrier of the slicer, whole
mh_align_sc                   15,023    one subcarrier of the alignment, whole,
                                        with its 10 register-file macros
====================  ======  ========  ==============================================

Cells are counted after synthesis. A unit that is instantiated once per
subcarrier is laid out as one instance, which is one subcarrier's share of
the block. mh_slice_sc and mh_align_sc are laid out whole. mh_wavg and
mh_csr are shared by all subcarriers and are laid out at the smallest size
that still exercises their logic. The equalizer, the phase search and the
frequency loop are laid out as their parts. One butterfly output of mh_eq_sc
is 14 complex multiplies and their sum, and one subcarrier of mh_bps_sc is
16 window sums with 64 rotators and the arg-min. mh_fo contains one
fourth-power detector per subcarrier, so mh_fo_detector needs no wrapper to
be laid out as one subcarrier's share.

One subcarrier of the adaptation (mh_eq_adapt_sc) is about 304,000 cells,
the sum of its parts, which does not fit the memory of these machines, so
the adaptation is laid out as its parts. Its coefficient update
(mh_eq_adapt_coef) is 28 instances of mh_eq_adapt_tap and a few shared
registers, so it is laid out as one mh_eq_adapt_tap.

Constraints and pass criteria
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit is laid out with the clock and boundary constraints of synthesis.
For hold, inputs also have a minimum input delay of 50 ps and outputs a
minimum output delay of 0 ps. The reset exception is removed before
placement, as in synthesis. Timing is checked at the slow corner (``WC``)
and the fast corner (``BC``) on the extracted parasitics of the routed
design.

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

Outputs that are read from a memory without reset (``out_tag`` and
``out_data`` of mh_align_sc, ``window`` of mh_eq_adapt_delay) are listed in
``syn/pnr.mk``. They are still compared bit for bit, x included, but may be
x until the word behind them has been written, and must be known in the last
clock of the check. ``make -C syn pnr-gate BUILD=... DESIGN=...`` repeats the
check of a routed unit.

A copy of the synthesized mh_csr netlist in which one ``AND2x2`` cell was
replaced by an ``OR2x2`` failed the check at four of six positions tried.
The other two were not reached by random APB traffic within 2,000 clocks,
because random addresses seldom decode to a register.

Results
~~~~~~~

Slack is in ps after detailed routing on the extracted parasitics. Cells
count every placed instance except fillers, and utilization is their area
over the core area. Every unit in the table has every net routed and no
negative slack at either corner, so its total negative slack is zero.

====================  ========  =======  ========  =======  ========  =====  =====  ===  ==========
Unit                  Setup WC  Hold WC  Setup BC  Hold BC  Area um2  Util   Cells  DRC  Gate check
====================  ========  =======  ========  =======  ========  =====  =====  ===  ==========
mh_csr_layout         391.8     31.8     793.2     27.5     1,139     47.6   9,039  0    pass
mh_eq_mult            665.3     51.3     1,215.1   45.2     358       41.8   3,176  0    pass
mh_eq_sum             671.8     30.6     1,220.3   29.9     1,119     44.5   8,905  0    pass
mh_bps_lane           1,073.2   26.3     1,435.7   32.0     747       43.1   6,172  0    pass
mh_fo_loop            500.5     19.2     1,147.9   27.5     570       40.9   4,795  0    pass
mh_fo_angle           310.0     37.2     1,054.5   40.0     583       40.4   5,073  0    pass
mh_eq_adapt_control   689.9     34.7     921.5     42.7     29        47.0   281    0    pass
mh_eq_adapt_tap       173.9     19.9     975.8     31.0     796       40.9   7,078  0    pass
====================  ========  =======  ========  =======  ========  =====  =====  ===  ==========

The layout of mh_eq_adapt_tap took 42 minutes on two cores of a shared
machine and needed at most 2.5 GB.

The other units have no routed result. On a machine shared with other
builds the runs went at a fraction of the usual 30,000 cells an hour, so
only some of them reached routing. The table gives the last stage each run
finished and its best figure, taken from the flow's report of that stage
at the slow corner. Both runs of mh_fo_derotator and mh_align_sc gave the
same figures up to global routing.

=====================  =====================  ========  =======  ==========
Unit                   Last stage finished    Setup WC  Hold WC  Run time
=====================  =====================  ========  =======  ==========
mh_fo_derotator        global route           212.9     45.0     1 h 16 min
mh_align_sc            global route           970.6     15.9     40 min
mh_slice_sc            detailed placement     485.7
mh_wavg_layout         synthesis
mh_eq_adapt_align      global route           428.5     29.1     about 40 min
mh_eq_adapt_error      synthesis
mh_eq_adapt_delay      synthesis
mh_eq_adapt_stats      synthesis
mh_fo_detector         synthesis
=====================  =====================  ========  =======  ==========

Run time is wall time from synthesis to the end of global routing. Global
routing left no overflow in any of the three units. mh_eq_adapt_align ran on two
cores and was stopped in detailed routing. Global routing left no overflow in the other two units, with 11.5 % of the routing
resources of mh_fo_derotator in use and 19.1 % of those of mh_align_sc.
In the second run of mh_fo_derotator the first pass of the detailed router
stood at 854 violations after 30 % of the design, and the run was stopped
there, because beside mh_align_sc the two detailed routers needed 14 GB
(7.8 and 6.4 GB). The first pass over mh_align_sc took 50 minutes and left
4,822 violations for the passes that follow. In the first run the first
pass left 5,191 violations in mh_fo_derotator, and mh_slice_sc was stopped
in clock tree synthesis. An earlier run of mh_slice_sc, before the single
pilot sequence and at 58,513 cells, finished global routing without
overflow and without a setup or hold violation, with 207.6 ps of setup
slack and 10.1 ps of hold slack at the slow corner after clock tree
synthesis. mh_align_sc places its 10 macros with their halos of 2 um. A
hold figure is reported from clock tree synthesis on.

The gate-level check of mh_align_sc was run on its synthesized netlist,
because the routed one is not yet there. The netlist and the RTL agree in
every clock, but ``out_valid`` and ``out_pilot`` are x in both for
13 clocks after reset. The check drives ``block_marker`` and ``skew`` at
random, and a marker that arrives within the read lag of reset allows
lanes whose words were never written to the banks, so their ``valid`` bit is
read as x. The check therefore fails for mh_align_sc until the lane mask
excludes words from before reset.

Four units are above 40,000 cells after synthesis: mh_slice_sc (56,265),
mh_eq_adapt_stats (51,235), mh_eq_adapt_delay (50,424) and mh_fo_detector
(48,837). None of them has a size parameter. mh_eq_adapt_stats and
mh_fo_detector contain no submodule, and the parts of mh_slice_sc
(mh_phasor and mh_slice_pilot) hold only a small share of its cells, so
these three can be laid out below 40,000 cells only after a split of their
RTL. Most cells of mh_eq_adapt_delay are in its three flop arrays of
mh_ram_1r1w, and one 32 x 128 bit array with its own wrapper would be the
part to lay out.
