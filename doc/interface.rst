Moorhen-CPR interface
=====================

The block has one clock, two synchronous active-low resets, a sample input
and a symbol output per subcarrier, and an APB4 register port. The stream has
no backpressure. The stream outputs are registered inside the block.
``pready``, ``pslverr`` and ``prdata`` are combinational in the clock of the
access.

Ports
-----

``NUM_SC`` is the subcarrier count (8 in the product). Arrays are packed, the
leftmost index is the outermost.

==============  =====  ==========================================  =====================================================
Port            Dir    Width                                       Description
==============  =====  ==========================================  =====================================================
clk             in     1                                           450 MHz clock
rst_n           in     1                                           datapath reset, synchronous, active low
presetn         in     1                                           register port reset, synchronous, active low
in_valid        in     [NUM_SC]                                    word valid per subcarrier
in_pilot        in     [NUM_SC][4]                                 pilot strobe, one bit per symbol lane, at most one set,
                                                                   also on invalid words
in_i, in_q      in     [NUM_SC][2][8][10]                          samples per subcarrier, polarization (0 = X) and
                                                                   sample, signed
out_valid       out    [NUM_SC][4]                                 symbol valid per subcarrier and lane
out_pilot       out    [NUM_SC][4]                                 pilot flag per subcarrier and lane, shared by both
                                                                   polarizations
out_i, out_q    out    [NUM_SC][2][4][8]                           soft symbol per subcarrier, polarization and lane,
                                                                   signed
out_hard        out    [NUM_SC][2][4][4]                           Gray-coded 16QAM decision, bits 3:2 for I
paddr           in     12                                          byte address, bits 1:0 must be zero
psel            in     1                                           APB select
penable         in     1                                           APB enable
pwrite          in     1                                           write when high
pwdata          in     32                                          write data
pstrb           in     4                                           byte strobes of a write
pprot           in     3                                           ignored
prdata          out    32                                          read data, zero outside a completing read
pready          out    1                                           transfer completes in this clock
pslverr         out    1                                           error response, valid with pready
==============  =====  ==========================================  =====================================================

Streams
-------

A word is taken from each subcarrier in every clock. With ``in_valid`` low,
the word's samples are replaced by zero and its pilot strobe is kept. Symbol
lane l of a word consists of samples 2l (center) and 2l + 1.

``in_pilot`` marks every pilot position of the source's own pilot schedule,
whether ``in_valid`` is high or low. A source that loses symbols must keep
strobing the pilot positions that fall in the gap, and a source that pauses
(a gearbox gap, for example) stops its strobes together with its data. The
block steps its pilot sequence at every strobe and checks only the pilots of
valid symbols, so a gap of either kind leaves the sequence in step with the
source. The block does not check the pilot spacing.

``out_valid`` has one bit per lane, set exactly for the symbols that were
valid at the input, belong to an enabled subcarrier and were not dropped by a
skew change. Output data and pilot flags on an invalid lane carry no symbol
and their values are not specified. A symbol at the input in clock t in lane l leaves in clock
t + 40 + floor((l + d) / 4) in lane (l + d) mod 4, where d is the
subcarrier's committed skew in symbols.

Register port
-------------

The port is an APB4 slave with zero wait states except where this section
says otherwise. ``pready`` is low while ``presetn`` is low, so no transfer
completes during a register port reset. ``pslverr`` is set for an unmapped
address, an address with bits 1:0 not zero, and a write to a read-only
register. A failed write changes nothing and a failed read returns zero.
Writes honour ``pstrb`` byte by byte. Reserved bits read as zero and ignore
writes.

A write whose access phase falls in the first two clocks of a superframe
(counter values 0 and 1) is held with ``pready`` low until counter value 2,
whether or not a commit is taken. The shadow that a commit copies is
therefore the shadow as it stood at the start of the commit clock, and a held
write belongs to the next commit. Reads are never held, and nothing is held
while ``rst_n`` is low.

Register map
------------

Global registers
~~~~~~~~~~~~~~~~

=======  ============  ====  =========  ============================================================================
Offset   Name          Type  Reset      Fields
=======  ============  ====  =========  ============================================================================
0x000    ID            RO    see text   [31:16] 0x4D48, [15:8] NUM_SC, [7:0] revision 0x01 (0x4D480801 for 8)
0x004    COMMIT        RW    0x0        [0] REQ: write 1 to request a commit, reads 1 while pending.
                                        [15:8] LOAD: coefficient load mask of the pending request,
                                        one bit per subcarrier below NUM_SC, the others read zero
0x008    STATUS        RO    0x0        [0] FO_LOCK, [1] COMMIT_PENDING, [2] PHASE_VALID, [6:4] REFERENCE
0x00C    SC_ENABLE     RW    0xFF       [7:0] subcarrier enable, one bit per subcarrier below NUM_SC,
                                        reset with all those bits set
0x010    REF_CFG       RW    0x0        [2:0] PREF_REF, preferred reference subcarrier
0x014    FO_GAIN       RW    0xFDF7     [3:0] ACQ_KP, [7:4] ACQ_KI, [11:8] TRK_KP, [15:12] TRK_KI, shift amounts
0x018    FO_LOCK_CFG   RW    0x1000800  [15:0] LOCK_BAND in 2^-18 turn per symbol, [31:16] LOCK_COUNT in words
0x01C    FO_FREQ       RO    0x0        [23:0] frequency word f in use, signed, 2^-24 turn per symbol
0x020    WAVG_CFG      RW    0x20840    [7:0] OUTLIER_PHASE in units of 4 phase LSBs, [12:8] MIN_VALID,
                                        [19:16] TRACK_SHIFT
0x024    OUTLIER_QUAL  RW    0x1FFFF    [16:0] OUTLIER_QUALITY
0x028    FAIL_CFG      RW    0x332F00   [15:0] VAR_THRESHOLD, [19:16] FAIL_COUNT, [23:20] RESTORE_COUNT
0x02C    PILOT_CFG     RW    0x43       [3:0] SYNC_COUNT, [7:4] LOSS_COUNT
0x030    ADAPT_STEP    RW    0xE87      [3:0] MU_CMA, [7:4] MU_DD, [11:8] LEAK_SHIFT (leak h >>> (LEAK_SHIFT + 4),
                                        0 is no leakage)
0x034    CMA_RADIUS    RW    0x34D      [15:0] CMA_RADIUS, the 16QAM ratio E|z|^4 / E|z|^2 divided by 64
0x038    CMA_SWITCH    RW    0x801A0    [15:0] CMA_THRESHOLD, mean CMA dispersion of an interval in
                                        units of 64, [23:16] CMA_INTERVALS
0x03C    DEGEN_CFG     RW    0x400      [11:0] DEGEN_THRESHOLD in 2^-12 of the row-norm product
0x040    COUNT_CLEAR   WO    0x0        [7:0] clear slip counters, [15:8] clear re-seed counters, reads zero
=======  ============  ====  =========  ============================================================================

LEAK_SHIFT resets to a weak leak (h >>> 18), because a stronger leak lowers
the gain of converged DD-LMS taps and with it the margin of the outer 16QAM
decisions. MU_DD resets to 8, which reconverges DD-LMS within the few
thousand words that the frequency loop needs to settle after a lock from
90 MHz and still meets the accuracy target with adaptation. MU_CMA resets
to 7.

DEGEN_THRESHOLD resets to 0x400 (a quarter). The check works on row sums cut
to 1/16 of unity, so two parallel rows can show a ratio of up to about 0.13,
while separated rows show a ratio near 1.

Every field accepts every value. The legal range of each configuration
field, with its derivation and what the block does outside it, is given in
the specification, section Configuration ranges.

Subcarrier registers
~~~~~~~~~~~~~~~~~~~~

Subcarrier k (0 to NUM_SC - 1) has seven registers at 0x100 + 0x20 k, and
offset +0x1C is unmapped. Offsets
of subcarriers at or above NUM_SC are unmapped. The reset values of SC_STATE
hold while ``rst_n`` is low. Afterwards ENABLED shows the active enable and
REFERENCE is set on the subcarrier that STATUS.REFERENCE names.

=======  ============  ====  =========  ============================================================================
Offset   Name          Type  Reset      Fields
=======  ============  ====  =========  ============================================================================
+0x00    SC_CFG        RW    0x2000     [5:0] SKEW in symbols, [15:8] SOFT_SCALE, [17:16] ADAPT_MODE
                                        (0 frozen, 1 CMA, 2 DD-LMS, 3 automatic)
+0x04    SC_STATE      RO    0          [1:0] MODE in use (0 frozen, 1 CMA, 2 DD-LMS), [2] ACQUIRING (MODE is
                                        CMA), [3] TRACKING (MODE is DD-LMS), [4] FAILED, [5] ENABLED,
                                        [6] SYNC_X, [7] SYNC_Y, [8] REFERENCE
+0x08    SC_SNR        RO    0          [15:0] SNR estimate
+0x0C    SC_WEIGHT     RO    0          [16:0] weight in use, 1.0 = 65536
+0x10    SC_SLIPS      RO    0          [15:0] corrected slips, saturating
+0x14    SC_RESEEDS    RO    0          [15:0] re-seeds in CMA, DD-LMS and automatic mode, saturating
+0x18    SC_OFFSET     RO    0          [11:0] phase offset c_k
=======  ============  ====  =========  ============================================================================

Coefficient registers
~~~~~~~~~~~~~~~~~~~~~

Tap n (0 to 6) of row r (0 XX, 1 XY, 2 YX, 3 YY) of subcarrier k is at
0x400 + 0x80 k + 0x20 r + 4 n for the programmed value and at 0x800 plus the
same offset for the adapted value in use. Bits [11:0] hold the real part and
[27:16] the imaginary part, both signed with 1.0 = 1024. Offsets with n = 7
are unmapped. The programmed taps reset to the identity (0x400 on tap 3 of
rows XX and YY, zero elsewhere) and the adapted taps read the values in use.

Resets
------

``rst_n`` resets the datapath, the active configuration and the status,
counters included. While it is low the input is ignored, ``out_valid`` is low
from the second clock of the reset and APB accesses complete: status registers
read their reset values, and a commit request stays pending. COMMIT.REQ and
STATUS.COMMIT_PENDING still show a pending request, and the adapted taps read
the identity. ``presetn`` resets the register port, the shadow registers and
any pending commit request. While it is low no APB transfer completes, and
traffic continues on the active configuration.

When both are low the whole block is in reset. When ``rst_n`` rises, the
first clock after it is word 0 and a commit clock with every load bit set:
the active configuration is copied from the shadow and every subcarrier's
coefficients load from the programmed taps, so the datapath restarts with
what software programmed. A request pending at that moment is taken by this
commit and clears. The superframe counter starts at zero in that clock.

Commit
------

COMMIT.LOAD is an ordinary byte-strobed field while no request is pending.
Writing 1 to COMMIT.REQ sets the request, and writing 0 never clears it. The
commit that takes the request clears both REQ and LOAD, and ``presetn``
clears both as well.

A superframe is 256 clocks. The superframe boundaries are the clocks in which
the superframe counter is zero, that is words 0, 256, 512 and so on. A
request set by a write that completes before a boundary is taken at that
boundary, which becomes a commit clock. A boundary without a pending request
is not a commit clock and raises no marker. The active configuration is copied from the shadow at the end of the
commit clock, and the commit marker enters the pipeline with the input word of
that clock. Every unit switches to the new configuration for the word that
carries the marker, so a commit in the clock of word M applies to words M
onward in every unit. Coefficients load for the subcarriers whose bit is set
in LOAD.

A register port reset in a commit clock resets the programmed taps before
mh_eq_adapt loads them in the next clock, so software must not assert
``presetn`` around a commit that loads coefficients.

A skew change restarts that subcarrier's delay line as the specification
describes under mh_align: no symbol is delivered twice, the lanes of the gap
are invalid, and pilot sync restarts.

Pilot sync is acquired only on qualified pilots and reported only once it
is confirmed, as the specification describes under mh_slice. SYNC_X and
SYNC_Y therefore stay clear while the frequency loop is unlocked or the
subcarrier is not settled, and set no earlier than 16 + SYNC_COUNT checked
pilots after both hold. A polarization in sync keeps checking its pilots
whatever the qualifier, so its slips are corrected, and SC_SLIPS counts
those of confirmed syncs.

Meeting points
--------------

================================================  ===============================================================
Requests that meet                                Outcome
================================================  ===============================================================
Shadow write and commit in one clock              The write is held two clocks and belongs to the next commit
Write of COMMIT.LOAD while a request is pending   The written mask is ORed into the pending one, whatever REQ
Write of COMMIT.REQ in a commit clock             Held as any write, so it requests the next commit
Commit request during ``rst_n``                   Stays pending and is taken by the commit at the end of reset
``presetn`` with a request pending                The request is dropped
Coefficient load and adaptation update            The load wins and the update is discarded
Coefficient load and re-seed                      The load wins and the re-seed is not counted
Commit of ADAPT_MODE frozen while the alignment   The alignment is cancelled, and no derotation and no
after a re-seed waits or runs                     restore follow
Commit of ADAPT_MODE CMA, DD-LMS or automatic     The alignment goes on and ends with its derotation and
while the alignment after a re-seed waits or      restore
runs
Counter increment and clear in one clock          The counter becomes the increment of that clock, 0 or 1
Failure, weight update and handover at one        Failure first, then the reference is chosen among the
interval boundary                                 remaining healthy subcarriers, then the new weight vector is
                                                  computed with the failed subcarrier at zero
Datapath reset and register read in one clock     The read completes with the status reset value
================================================  ===============================================================
