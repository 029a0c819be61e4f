========================
Ostrich-CAL architecture
========================

Ostrich-CAL sits between the 16 sub-ADCs of one oscilloscope channel and the acquisition memory. The
correction path looks up every sample in its sub-ADC's table. The calibration path measures one
sub-ADC at a time with two histograms, solves and builds a new table into the spare, and swaps it in
at one word. The ports and registers are specified in *Ostrich-CAL interface reference*, the
arithmetic in *Ostrich-CAL numerics*.

Units
=====

=========== =================================================================== ===================
Unit        Job                                                                 Storage
=========== =================================================================== ===================
ost_ingress Input registers, sub-ADC order, overrange handling, word index,     Flops
            reference LFSR, histogram taps, commit word selection
ost_correct Table select per slot, address and data crossbars, marker and       Flops
            generation alignment, output registers
ost_tables  17 tables, map and inverse map, armed commit, generations, spare    34 single-port macros
            state, write fence, host-copy arbitration, init sweep
ost_hist    Target and reference histograms in lockstep, read-modify-write      32 1R1W macro tiles
            pipelines with forwarding and saturation, counters, clear, reads
ost_solve   Statistics pass, cumulative streams, two-pointer matching, the      Flops
            pipelined divider
ost_build   Common curve, entries, carried-over entries, monotonic clamp,       2 single-port macros
            checks, writes into the spare
ost_seq     Scheduler, calibration handshake, spare claim, commands to the      Flops
            tables, results and events
ost_regs    APB4 slave, registers, windows, interrupt                           Flops
ost_top     Flat ports, instances, interfaces                                   None
=========== =================================================================== ===================

Units talk through SystemVerilog interfaces with modports, one file each (``ost_*_if``). Memories sit
behind ``ost_ram_sp`` (one port) and ``ost_ram_1r1w`` (one read and one write port with a bit mask),
which map a 2,048 x 39 array onto ``fakeram7_2048x39`` and a 2,048 x 64 array onto sixteen
``fakeregfile_128x64`` tiles, and build anything smaller from flops. ``ost_sync`` is the two-flop
synchronizer of ``cal_ack``. Assertions sit in checker modules (``ost_*_checker``) bound to the units.

Correction path
===============

======= =========== ==========================================================================
Stage   Unit        Work
======= =========== ==========================================================================
S1      ost_ingress Register codes, overrange bits, valid and boundary. Commit word selection.
S2      ost_ingress Overrange handling, slot order, word index, marker, taps, LFSR
S3      ost_correct Table of each slot from the map, address of each table from the inverse map
S4      ost_tables  Table read in the lane copy
S5      ost_correct Entry within the word, data crossbar
S6      ost_correct Output register
======= =========== ==========================================================================

The map register in ost_tables changes at the edge that loads the selected word into S2, so S3 sees
the new map together with the marked word. S3 registers each table's address (by the inverse map)
and each slot's table index and entry half, which travel with the word. The data crossbar is then a
17-to-1 choice per slot with no decode.

The retired table is still read by the words in S3 and S4 when a commit lands. Writes to it are held
by a fence of 4 cycles.

Tables
======

Each table is a lane copy and a host copy, each one ``fakeram7_2048x39`` holding 2,048 words of two
entries (bits 38:32 unused and written 0). A live table's lane copy is read by its sub-ADC every
cycle. Writes go to the spare only, to both copies. The host copies serve host reads, build reads of
the target's current table and writes into the spare. The host copy of the spare takes a write
first, then reads round-robin between host and build. The lane copy of the spare is written and
never read.

The init sweep after ``rst_n`` writes identity into every word of both copies of all 17 tables in
2,048 cycles.

Histograms
==========

Each histogram is 2,048 words of two bins in sixteen 128 x 64 tiles, with a write enable per bin.
Both run the same three-stage read-modify-write pipeline in lockstep:

===== ======================================================================================
Stage Work
===== ======================================================================================
H1    Read address (the word of the bin), slot arbitration
H2    Read data, forwarding of every update in H3 and in the write to the same bin
H3    Saturation check of both histograms, accept decision, add, write with the bin's mask
===== ======================================================================================

A word is accepted into both or neither. The same code on every clock counts exactly through the
forwarding. A host read runs through the same pipeline with no increment and returns the forwarded
value. The solver's reads take the port while the record is closed, except for one slot in 16 that
belongs to the host.

Calibration path
================

Taps
----

ost_ingress gives ost_hist one tap a word, at S2: the target's handled code and overrange bit, and the
handled code of the reference sub-ADC that the LFSR picks for the word. Both are raw codes. A
reference taken after correction follows every commit, so each calibration of a round would be
matched to a different ensemble, and the common curve would wander from round to round. The raw
reference cannot move, and the common curve maps its scale onto the corrected one.

Common curve
------------

ost_build keeps the common curve, T(j) for j = 0 to 4095, in two single-port macros: even j in one and
odd j in the other, so that T(j) and T(j+1) come in one read. The curve is identity until an accepted
absolute calibration writes it, and ``CURVE_VALID`` selects between the identity and the memory, so
the init sweep need not write it.

Solve
-----

ost_solve streams both histograms once for the statistics, at one word (two bins) per cycle from each
memory. After the spare is claimed it streams them again for matching. The target stream gives D(k)
for each code of the span, the reference stream 2C_r(j-1), 2C_r(j) and h_r(j) for each bin, both into
small FIFOs. The comparator takes both heads each cycle, pops the reference while 2C_r(j) <= D(k),
otherwise emits a match for k and pops the target. That one comparison is the loop of the unit and
closes in one cycle. Matches go through the divider, restoring stages of one quotient bit each,
and leave in code order with valid and ready. The divider is credit-controlled, so it never stalls.

Sine path
---------

In absolute mode ost_solve runs a second pipeline behind the same readers. After the statistics
pass a prepass feeds C_r(0) and C_r(4094) of the reference through the divider and the cosine
stage, checks D and feeds it through the divider for the gain. The table pass then streams the
target one code per cycle: the running sum C(k-1), the divider for q(k), the cosine table lookup
and interpolation, the subtraction of u1, the v x g product in two stages, the product with 2047 by
shift and subtract, and the level Lf(k), which leaves on the match interface in code order. The
curve pass streams the reference the same way. The cosine table is a constant ROM of 1,024 entries
of 21 bits with the difference to the next entry beside each, generated once by
``scripts/cosine_table`` and registered on both sides.

ost_build forms n(k) from each pair of consecutive levels and sends it through the clamp and checks
of relative mode, bypassing the curve lookup and the seams. In the curve pass it writes T(2m) and
T(2m+1) into the two curve memories in one cycle.

Build
-----

ost_build holds the first match until it has read the current table at the low seam, emits the
carried-over entries below the span, then the span, then the entries above it. Each entry passes the
curve lookup, the 20 x 17 product (two stages), rounding, the seam shift, the monotonic clamp and the
checks, and pairs of entries are written into the spare at most every other cycle.

Budget
------

Relative mode needs 2,048 cycles of statistics, at most 8,192 comparator steps and about 60 cycles
of pipeline, or about 10,300 cycles, against 16,384 allowed per sub-ADC. Absolute mode needs 2,048
cycles of statistics, about 150 of prepass, and 4,096 cycles each for the table and curve passes
with their pipelines, or about 10,600. The host slot costs one cycle in 16 of the solver's reads.

Scheduler
=========

ost_seq runs each calibration: CLEAR (2,049 cycles, the 2,048 bin-pair writes after a first cycle in
which the histograms take no word and no read, started no sooner than 4 cycles after the end of
the init sweep or of the previous clear, so that a window read waiting for a clear completes before
the next one), ACCUMULATE until ost_hist reports 2^L eligible
words, STATS (with the prepass in absolute mode), CLAIM (one cycle), SOLVE (matching or the table
pass, and the build), CURVE (absolute mode only) and WAIT_COMMIT until the armed commit completes. A started curve pass
is not stopped by the calibration reset, so the solver and the build ignore the reset in the pass
and the scheduler holds the next calibration until the pass ends.
In absolute mode it also runs the cal_req/cal_ack handshake and its timeouts, and gives ost_hist the
gate of each word leaving the guard delay line: the synchronized cal_ack high in the last 33 cycles. It starts a record only when no commit is armed and the spare is in FREE or PREVIOUS,
and refuses with SPARE_BUSY when the claim fails or the host touched the spare during the record. A
finished build is armed straight from BUILD in the next cycle (after the curve pass in absolute
mode), so the spare never waits in READY for
the scheduler. Host commands
other than ORDER_APPLY pass through it to ost_tables, one a cycle, with the claim taking priority.
