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
synthesis. The flow replaces them with the platform's views. The unit bench
``unit_ram`` (``dv/unit/ram``) runs random writes and reads, with read pauses
and without reads of the word being written, against a behavioural reference
at five sizes: two in flops, one row of 32x46 tiles in the shape of an
alignment bank, two columns of 64x64 and two rows of 128x64 at a depth of 200.
It also checks that each size takes the expected form.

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
mh_eq_adapt_sc       mh_eq_adapt_delay, mh_eq_adapt_error,
                     mh_eq_adapt_stats, mh_eq_adapt_control,
                     mh_eq_adapt_align, mh_eq_adapt_coef
mh_bps_sc            mh_bps_lane, mh_bps_argmin
mh_cpr               every other module in the list of ``syn/Makefile``
===================  =====================================================

Up to three flow runs go at a time (``SYNTH_JOBS``). The top's synthesis
needs no model, so it starts first, with the longest module runs. Each run
starts afresh when a source, the flow configuration or the constraints
change.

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

The run of the table took 66 minutes of wall time with three runs at a time on a
shared machine of 8 cores, and no synthesis run needed more than 0.8 GB. The
figures are before placement, at the slow corner and 2,222 ps. Cells and area
include the 80 register-file macros of mh_align.

=============  ==========  ==========  ===================================
Unit           Cells       Area (um2)  Worst setup slack (ps)
=============  ==========  ==========  ===================================
mh_eq          3,066,205   380,850     +621.8 (in mh_eq_sum, products
                                       into the adder tree)
mh_eq_adapt    2,462,337   303,229     +109.4 (in mh_eq_adapt_coef, error
                                       into the gradient products)
mh_bps         1,544,855   192,117     +230.9 (in mh_bps_sc, input word
                                       into a test-phase rotation)
mh_fo          690,154     81,587      +122.4 (in mh_fo_detector), +204.3
                                       for the detector sum at the top
mh_slice       442,064     55,015      +600.2
mh_wavg        112,680     14,720      +246.1 (failed flag of mh_wavg_sc
                                       to the detector sum)
mh_align       95,202      18,311      +811.8
mh_csr         50,187      6,391       +730.6 (psel to prdata)
Total          8,463,684   1,052,219   +109.4, no failing path
=============  ==========  ==========  ===================================

The slack of a unit is the worst of its own modules timed alone and of its
paths at the top. The cells of the adaptation unit are mostly the gradient
products and coefficient update (160,515 cells per subcarrier in
mh_eq_adapt_coef). The summary of ``make synth`` gives every module and path.

