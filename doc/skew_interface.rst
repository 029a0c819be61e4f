===============================================
Ostrich-CAL skew calibrator interface reference
===============================================

The skew calibrator takes one word of 16 time-ordered samples a clock, corrects each sample for the
time skew, bandwidth and gain of the sub-ADC that took it, and sends the word on after a fixed
latency. In the background it measures the corrected output over blocks of words, estimates what is
left of each mismatch, and commits a new parameter set at one word for all slots. It is usable alone
and depends on no unit of the INL engine. It normally sits after the INL engine, whose output format
it takes. The arithmetic is fixed in *Ostrich-CAL skew calibrator numerics*.

Parameters
==========

============ ========== ===================================================================
Parameter    Production Meaning
============ ========== ===================================================================
SLOTS        16         Samples a word
HALF_TAPS    8          K, the half-length of the constant filters (2K+1 taps), at most 8
TUSER_W      33         Width of the input ``tuser``, passed through (33 for the INL engine)
============ ========== ===================================================================

The small configuration of the formal proofs uses SLOTS = 4 and HALF_TAPS = 2. Every figure below
is for the production values unless it names a parameter.

Clock and resets
================

There is one clock, ``clk``, nominally 575 MHz, and the APB port runs on it.

``rst_n`` is a synchronous, active-low reset of the whole block. It returns every parameter of the
live, pending and previous sets to zero (the identity), the generation to 0, the word index to 0,
every register to its reset value (so adaptation is stopped and correction is on), every counter and
status bit to zero (``STATUS`` reads 0x20, ACQUISITION alone high), and ends any block, update and
commit. While ``rst_n`` is low ``m_axis_tvalid`` is low, no input word is taken, ``pready`` and
``pslverr`` are low and no APB access is taken. Words presented in the 12 cycles before ``rst_n``
falls never leave the block. The first word presented in the first cycle with ``rst_n`` high is
taken and treated as the first word after a gap. An APB access whose setup phase is in the first
cycle with ``rst_n`` high, or that was held in its setup phase through the end of reset, is served
normally.

The restart bit ``CTRL.RESTART`` acts in the cycle after its APB access phase (the command cycle).
It ends a block in progress with DISCARDED, abandons an update in progress (DISCARDED), disarms a
commit whose word has not been selected, clears the boundary memory, and clears the loop-gain
schedule, the convergence count and CONVERGED. It leaves
the three parameter sets, the generation and every register setting unchanged. A commit whose word
was selected completes.

Ports
=====

==================== ====== ================= ======================================================
Port                 Dir    Width             Use
==================== ====== ================= ======================================================
clk                  in     1                 Clock
rst_n                in     1                 Synchronous reset, active low
s_axis_tdata         in     16 x SLOTS        Slot s in bits 16s+15 to 16s, unsigned 12.4, slot 0
                                              the earliest in time
s_axis_tuser         in     TUSER_W           Passed through untouched, and read for overrange flags
s_axis_tvalid        in     1                 Word valid. There is no tready.
acq_boundary         in     1                 Acquisition-boundary pulse from the trigger controller
m_axis_tdata         out    16 x SLOTS        Corrected samples, unsigned 12.4, same slot order
m_axis_tuser         out    TUSER_W + 17      Bits TUSER_W-1:0 the input ``tuser`` of the same word,
                                              bit TUSER_W the commit marker, bits TUSER_W+16 to
                                              TUSER_W+1 the parameter generation of the word
m_axis_tvalid        out    1                 Word valid
paddr                in     12                APB byte address
psel, penable,       in     1 each            APB4 control
pwrite
pwdata               in     32                APB write data
pstrb                in     4                 APB byte strobes, ignored (every write writes the word)
pprot                in     3                 Ignored
prdata               out    32                APB read data
pready               out    1                 APB ready
pslverr              out    1                 APB error
irq                  out    1                 Level interrupt
==================== ====== ================= ======================================================

Correction path
===============

Word in, word out
-----------------

A word presented with ``s_axis_tvalid`` high in cycle c leaves on ``m_axis_*`` in cycle c + 12
(LATENCY) with ``m_axis_tvalid`` high. ``m_axis_tvalid`` is ``s_axis_tvalid`` delayed by exactly 12
cycles, whatever the mode, the parameters or a commit, except across ``rst_n`` (above). While ``m_axis_tvalid`` is low,
``m_axis_tdata`` and ``m_axis_tuser`` have no meaning. The output never stalls.

Correction
----------

Let x(n) be the input stream centred on mid-scale, in units of 1/16 LSB (the input sample minus
32,768), with n = 16m + s for slot s of word m. Each output sample is

    y(n) = x(n) + g(s) x(n) + d(s) D(n) + b(s) E(n)

rounded to 1/16 LSB, then returned to the unsigned format and saturated to 0 and 65,535 (0.0 and
4095.9375). D is a fixed antisymmetric differentiator and E a fixed filter for the delay-free part
of a one-pole bandwidth error, each of 2K+1 taps over the interleaved stream, so the window of
sample n reaches from n - K to n + K and at most one word on each side. g, d and b are the gain,
delay and bandwidth parameters of slot s in the set that the word uses. Their formats, the
coefficients and every rounding step are given in *Ostrich-CAL skew calibrator numerics*.

============ ========================== ================================================
Parameter    Format (signed, 16 bits)   Meaning
============ ========================== ================================================
Gain g       LSB 2^-20, range +/-1/32   Relative gain correction
Delay d      LSB 2^-18 Ts, range        Correction along the derivative. A slot that
             +/-1/8 Ts                  samples late by t Ts is corrected by d = -t.
Bandwidth b  LSB 2^-17, range +/-1/4    Correction along E. A one-pole slot whose
                                        bandwidth is a fraction f above the nominal
                                        is corrected by b of about -f and d of about
                                        -0.12 f (fs / (2 pi fc)).
============ ========================== ================================================

Ts is the aggregate sample period (108.7 ps at 9.2 GS/s). The delay range covers +/-13.6 ps with a
resolution of 0.41 fs. The filters are fitted up to 0.42 fs, and the correction is specified for
content up to 0.4 fs. Strong content above that is corrected less well and biases the estimate.

Gaps
----

A cycle with ``s_axis_tvalid`` low is a gap. A word is contiguous with the word before it when that
word was presented in the cycle just before it, and the first word after ``rst_n`` is not
contiguous with anything. The D and E terms of sample n are used only when its whole window lies in
words that are contiguous with one another. So for K = 8, slots 0 to 7 of a word that is not
contiguous with the word before it, and slots 8 to 15 of a word that the next cycle does not
continue, are corrected by the gain term alone. In general slots 0 to K-1 need the word before and
slots 16-K to 15 the word after. The word leaves at its fixed latency in either case.

Bypass
------

With ``CTRL.BYPASS`` set, a word is sent unchanged (``m_axis_tdata`` equals ``s_axis_tdata``). The
bit is sampled when a word enters (the cycle it is presented), so bypass changes at one word. The
marker and the generation in ``m_axis_tuser`` are kept in bypass, so commits go on while bypassed.
Turning bypass on stops adaptation without changing ``CTRL.ADAPT``, which takes effect again when
bypass is turned off. A bypassed word never enters a block (see Blocks).

Clip flags
----------

Each input sample is flagged for the statistics when it is at or below ``CLIP_LO`` or at or above
``CLIP_HI`` (12.4 compare on the unsigned input), or, with ``OVR_CTRL.ENABLE`` set, when bit
``OVR_CTRL.POSITION + s`` of ``s_axis_tuser`` is set for slot s (17 for the INL engine). Bits at or
beyond TUSER_W read as 0. The settings are sampled when the word enters.

Parameter sets and commits
==========================

Sets and generation
-------------------

Three sets of 16 x 3 parameters are held: live (used for correction), pending (the next set) and
previous (the set that the last commit replaced). All three are zero after ``rst_n``. The 16-bit
generation counts commits modulo 2^16 and is 0 after ``rst_n``.

Arming
------

A commit is first armed, and only one can be armed at a time. Sources of an arming:

* the update, at the end of an update: the new set is written into the pending set and armed in the
  same cycle (the arming cycle),
* the host command ``CMD.COMMIT``, which arms the pending set as it stands,
* the host command ``CMD.REVERT``, which arms a commit of the previous set.

The policy (``CTRL.POLICY``) and ``BOUNDARY_TIMEOUT`` are sampled in the arming cycle. The host
command ``CMD.CANCEL`` disarms an armed commit whose word has not been selected, and leaves every set
unchanged.

Selection
---------

The commit word is selected in exactly one cycle, among the valid words presented in the arming
cycle or later (the candidates):

* Immediate policy: the first candidate.
* Boundary policy: the first candidate presented with ``acq_boundary`` high. A pulse of
  ``acq_boundary`` in the arming cycle or later, in a cycle without ``s_axis_tvalid`` or with a
  candidate that the fence passes over, is remembered and selects the next candidate that the
  fence allows. The memory is cleared by the selection, a cancel, a restart and ``rst_n``.
* Boundary timeout: with ``BOUNDARY_TIMEOUT`` = T nonzero, the first candidate presented in cycle
  a + T or later, where a is the arming cycle, is selected even without a pulse, and
  ``IRQ.BOUNDARY_TIMEOUT`` is set when a word is selected for this reason alone. T = 0 disables the
  timeout. With the immediate policy the timeout has no effect.
* Fence: a candidate presented in the COMMIT_FENCE (8) cycles that follow a selection cycle is
  passed over. This can delay only a commit armed within those cycles. A commit counts as armed up
  to and including its selection cycle, so no other commit can arm before the cycle after it.

A candidate presented in cycle c is selected in cycle c + 1, the selection cycle. At the end of the
selection cycle the previous set takes the live set, the live set takes the committed set (the
pending set, or for a revert the previous set, so that two reverts in a row restore the newer set),
the generation increments and ``COMMIT_INDEX`` takes the word index of the selected word. Every
register shows the commit to a read whose setup phase is in cycle c + 1 or later (see APB timing). The selected word
is the first word corrected with the new set, it carries the marker (``m_axis_tuser`` bit TUSER_W)
and the new generation, every earlier word uses the old set with the old generation and every later
word the new set. No word is ever corrected with a mix of sets. Once selected, a commit always
completes, whatever happens after the selection cycle except ``rst_n``.

The word index counts valid input words from 0 after ``rst_n`` (48 bits).

Commands
--------

A write to ``CMD`` acts in the command cycle. A write with exactly one command bit set is carried out
or refused. A write with several bits is refused with MULTIPLE, and one with none does nothing.

============ ========================================== ===============================
Command      Carried out when                           Otherwise refused with
============ ========================================== ===============================
COMMIT       No commit is armed                         ARMED
REVERT       No commit is armed                         ARMED
CANCEL       A commit is armed (armed before the        NOT_ARMED
             command cycle) and the command cycle is
             not its selection cycle
============ ========================================== ===============================

A refused command changes nothing else, sets ``STATUS.CMD_CODE`` and ``IRQ.CMD_REFUSED``. A carried
out command sets ``STATUS.CMD_CODE`` to OK. A command that arms while an update is in progress, its
result cycle included, abandons the update, whose block is recorded DISCARDED. A CANCEL in the
arming cycle of an update is refused with NOT_ARMED, because the commit is armed only from the
cycle after.

Host load of the pending set
----------------------------

The host writes the pending set through its window. A write is taken only while ``CTRL.ADAPT`` is
clear, no commit is armed and no update is in progress, all judged in its last access cycle (the
cycle with ``pready`` high). Otherwise it ends with ``pslverr`` and changes nothing. Writes to the live and previous windows always end with ``pslverr``.

Estimation
==========

Blocks
------

Adaptation runs while ``CTRL.ADAPT`` is set and ``CTRL.BYPASS`` is clear. A block is measured on the
output words. It starts when adaptation runs, no commit is armed and no update is in progress, on
the first valid output word that was not bypassed and whose generation is the current generation,
the primer. The block then accumulates the N = 2^``BLOCK_LOG2`` output words that follow the primer,
each in the cycle after the one before it. The primer only supplies the earlier samples of the
first accumulated word's lag products. ``BLOCK_LOG2`` is sampled at the primer.

A block is cut when one of these happens in a cycle after its primer, up to and including the cycle
of its last word:

* a gap (a cycle without ``m_axis_tvalid``) or a bypassed output word,
* a restart in its command cycle, or ``CTRL.ADAPT`` cleared or ``CTRL.BYPASS`` set, in the first
  cycle that holds the new value (the cycle after the write's last access cycle),
* a commit armed, by any source (its arming cycle).

A cycle that holds a cut cause holds no primer. A block cut before its first word is accumulated is
dropped without a result, and the next cycle may hold the next primer. A block cut later is recorded DISCARDED in the cycle after the cut, and the
next primer may come in the cycle after that. A cut block leaves the statistics window unchanged.
After a commit the next block starts at the commit word itself, because its generation is the new
one.

Statistics, checks and update
-----------------------------

Let t be the cycle in which the last word of a whole block is on ``m_axis_tdata``. The block's
result is recorded in cycle t + 4,096 (UPDATE_LATENCY), whatever the result, and a used block
arms its new set in that cycle, which is its arming cycle. The update is in progress
(``STATUS.UPDATE_BUSY``) from cycle t + 1 to the result cycle, and the next primer can come in
the cycle after it. The statistics window takes the block's statistics at the end of cycle t + 7
(STATS_LATENCY), including those of a block whose update is later abandoned. The limits, loop gains
(``MU_BW`` included), the regularization ``LIM_NARROW.REGULAR``, the clamps and the convergence
settings are sampled in cycle t + 1.

An update in progress is abandoned, and its block recorded DISCARDED in the cycle after the cause,
by a restart, by ``CTRL.ADAPT`` cleared or ``CTRL.BYPASS`` set (the cause being in the first cycle
that holds the new value), and by a commit armed from another
source (a host COMMIT or REVERT in any cycle up to and including the result cycle). An abandoned
update arms nothing, and the next primer may come in the cycle after its result.

The checks run in this order. The first that fails names the result and the block is not used. Every threshold
and formula is in *Ostrich-CAL skew calibrator numerics*.

============= ====================================================================
Result        Block not used when
============= ====================================================================
DISCARDED     The block was cut (above), or an update was abandoned
CLIPPING      The fraction of clip-flagged input samples exceeds ``LIM_CLIP``
LOW_ACTIVITY  The mean output power about the mean of all slots is below
              ``LIM_ACTIVITY`` (small amplitude or DC)
LOCKED        The spread over the slots of the slot means, or of the slot means
              signed by word parity, exceeds ``LIM_LOCKED`` relative to the rms
              output, or the residual that the update law finds for some slot is
              beyond the range of its parameter, or the lag-0 power of a slot is
              further than 1/8 from the mean, which no sub-ADC within the ranges
              can cause
============= ====================================================================

A block that passes all four is used. If the sensitivities measured in the block fail the test
against ``LIM_NARROW.LIMIT`` the result is NARROWBAND, the delay is updated and the gain and bandwidth
steps are zero. Otherwise the result is UPDATED and all three are updated. A used block computes a
step for every parameter, scales it by the loop gain, removes its mean over the slots, adds it to
the live set and clamps each parameter to plus or minus its ``CLAMP_*`` limit, last. A clamped
parameter is used clamped and sets the sticky ``STATUS.CLAMPED``. The new set is written to the
pending set and armed under the policy in ``CTRL.POLICY``. A block that is not used leaves every set
unchanged bit for bit and arms nothing.

The loop gain of the gain and delay steps is ``LOOP_GAIN.MU_ACQ`` / 256 for the first
``ACQ_BLOCKS`` used blocks after ``rst_n`` or a restart, then ``LOOP_GAIN.MU_TRACK`` / 256.
``STATUS.ACQUISITION`` is high while the acquisition gain applies. The bandwidth steps always use
``LOOP_GAIN.MU_BW`` / 256, and the bandwidth of each slot pattern is estimated through an inverse
regularized by ``LIM_NARROW.REGULAR``, because on noise-like input a single block's estimate of a
weakly observed pattern is dominated by the noise of its lag products. A used block whose largest step, over all 48 parameters each in its own
LSB, after the loop gain and the mean removal and before the clamp, is at most
``LIM_CONVERGED.LIMIT`` counts towards convergence. ``LIM_CONVERGED.BLOCKS`` such blocks in a row,
counted over used blocks only, set ``STATUS.CONVERGED``. A used block with a larger step clears it
and the count. A restart and ``rst_n`` clear both. The bandwidth steps count as well, but at the
reset ``MU_BW`` they exceed the reset limit only for a bandwidth residual beyond the clamp range, so
in practice ``STATUS.CONVERGED`` reports the gain and the delay. A bandwidth of a weakly observed
pattern can still be converging when it rises.

Limits of blind estimation
--------------------------

The estimate relies on the input being statistically the same in every slot. Content whose second-
order statistics are locked to the sub-ADC rate without any locked tone, such as two unlocked tones
whose difference or sum is a multiple of fs/16 (0.1 fs and 0.4 fs, for example), looks to the
estimate exactly like a fixed mismatch. When such content is strong, the residuals it implies lie
beyond the parameter ranges, and the residual test of LOCKED holds the block. Weaker content of this
kind is not detected and biases the estimate. Gain and bandwidth cannot be told apart on narrowband input, which NARROWBAND holds.

Host access
===========

APB timing
----------

Every access takes exactly one wait state: ``pready`` is low in the first cycle of the access phase
and high in the second. ``pready`` and ``pslverr`` are gated by ``psel``, ``penable`` and ``rst_n``
in that cycle, and ``m_axis_tvalid`` and ``irq`` by ``rst_n``, so these are combinational paths from
input to output ports, timed by the port delays of the layout constraints. A read returns the value
held in its first access cycle (the cycle after its setup phase). ``pslverr`` is high with ``pready`` only for the refusals given here: a
write to a read-only register, to the live or previous window, a refused pending write, a write of
``BLOCK_LOG2`` outside 12 to 24, and any access outside the mapped addresses. A refused write
changes nothing. ``pstrb`` and ``pprot`` are ignored, and so are ``paddr[1:0]``, so an unaligned
address reaches the word that contains it. A ``BLOCK_LOG2`` write is judged on the whole 32-bit
value. ``irq`` is low while ``rst_n`` is low.

A register write takes effect at the end of its last access cycle, so a word presented in the next
cycle sees it. ``CTRL.RESTART`` and ``CMD`` act in the cycle after the access (the command cycle).

Windows
-------

Each set window holds the gain of slot s at offset 4s, the delay at offset 0x40 + 4s and the
bandwidth at 0x80 + 4s, as a 16-bit value sign-extended to 32 bits on reads. A pending write takes
bits 15:0. With fewer than 16 slots the offsets past the last slot of each group read as 0, and a
pending write there changes nothing but is otherwise judged as any pending write. Offsets 0xC0 to
0xFC of a set window are unmapped.

The statistics window holds the statistics of the last whole block, frozen at its end. Each
statistic is a signed 64-bit value in two words, low word first, sign-extended. A read of a low word
also latches its high word, and a read of a high word returns the value latched by the last read of
any low word of the window, so a statistic read low word first is never torn. ``COMMIT_INDEX_LO``
and ``COMMIT_INDEX_HI`` work the same way with a latch of their own. Offsets from 0x2D0 up are unmapped.

============== ==============================================================
Offset         Statistic (s the slot, k the sensitivity kind)
============== ==============================================================
0x000 + 8s     Lag-0 product sum r0(s)
0x080 + 8s     Lag-1 product sum r1(s)
0x100 + 8s     Lag-2 product sum r2(s)
0x180 + 8s     Slot sum S(s)
0x200 + 8s     Parity-signed slot sum P(s)
0x280 + 8k     Sensitivity sum Q_k, k = 0 to 7
0x2C0          Clip count (unsigned)
0x2C8          Word count of the block (unsigned)
============== ==============================================================

Where requests meet
===================

============================================ ==================================================
Requests in one cycle                        Outcome
============================================ ==================================================
Update ends and host COMMIT or REVERT in     The host command arms and the update is
the same cycle                               abandoned whatever the checks found. A used
                                             block's set is not taken, a held block records
                                             no code in that cycle, and the block is recorded
                                             DISCARDED in the next cycle
Candidate selected and CANCEL in its         The selection wins, the commit completes, CANCEL
selection cycle                              is refused with NOT_ARMED
Candidate selected and COMMIT or REVERT in   The selection wins, the command is refused with
its selection cycle                          ARMED
Update ends and CANCEL in the same cycle     The update arms, CANCEL is refused with NOT_ARMED
Restart and a selection in one cycle         The selection wins and completes
Restart and an update's end in one cycle     The update is abandoned (DISCARDED)
A block's last word and a cut cause in one   The block is cut (DISCARDED)
cycle
Pending write completing and an update       The write is refused with ``pslverr``
ending, or a commit arming
Boundary pulse in the arming cycle           Counts for that commit
IRQ_STATUS clear and an event on the same    The event wins and the bit stays set
bit in one cycle
============================================ ==================================================

Register map
============

======= ================== ====== ============ ==================================================
Offset  Name               Access Reset        Fields
======= ================== ====== ============ ==================================================
0x000   ID                 RO     0x4F534B57   Block identification
0x004   CTRL               RW     0            [0] ADAPT, [1] BYPASS, [2] RESTART (W1, reads 0),
                                               [8] POLICY (0 immediate, 1 boundary)
0x008   BOUNDARY_TIMEOUT   RW     0            [31:0] cycles, 0 disables
0x00C   BLOCK_LOG2         RW     16           [4:0] 12 to 24, other values refused
0x010   LOOP_GAIN          RW     0x00020280   [7:0] MU_ACQ, [15:8] MU_TRACK, [23:16] MU_BW,
                                               units of 1/256
0x014   ACQ_BLOCKS         RW     64           [15:0] used blocks at the acquisition gain
0x018   CLIP_LEVELS        RW     0xFFF0000F   [15:0] CLIP_LO, [31:16] CLIP_HI, 12.4
0x01C   OVR_CTRL           RW     0            [7:0] POSITION, [8] ENABLE
0x020   LIM_CLIP           RW     0x0010       [15:0] clip fraction, units of 2^-16
0x024   LIM_ACTIVITY       RW     256          [31:0] mean power, LSB squared
0x028   LIM_LOCKED         RW     0x0500       [15:0] locked-content statistic
0x02C   LIM_NARROW         RW     0x051F0100   [15:0] LIMIT, sensitivity test, [31:16] REGULAR,
                                               regularization of the bandwidth inverse, both
                                               units of 2^-16
0x030   LIM_CONVERGED      RW     0x00080100   [15:0] LIMIT, [23:16] BLOCKS
0x034   CLAMP_GAIN         RW     0x7FFF       [15:0] largest magnitude of a gain
0x038   CLAMP_DELAY        RW     0x7FFF       [15:0] largest magnitude of a delay
0x03C   CLAMP_BW           RW     0x7FFF       [15:0] largest magnitude of a bandwidth
0x040   CMD                W      0            [0] COMMIT, [1] REVERT, [2] CANCEL, reads 0
0x044   STATUS             RO     0x20         [0] ADAPTING, [1] ARMED, [2] UPDATE_BUSY,
                                               [3] CONVERGED, [4] CLAMPED (sticky),
                                               [5] ACQUISITION, [10:8] LAST_CODE,
                                               [13:12] CMD_CODE
0x048   GENERATION         RO     0            [15:0]
0x050   COMMIT_INDEX_LO    RO     0            Word index of the last commit word, bits 31:0
0x054   COMMIT_INDEX_HI    RO     0            Bits 47:32
0x058   BLOCK_COUNT        RO     0            Blocks ended, whole or cut
0x05C   UPDATE_COUNT       RO     0            Used blocks (UPDATED and NARROWBAND)
0x060   DISCARD_COUNT      RO     0            Blocks DISCARDED
0x064   HOLD_COUNT         RO     0            Blocks held by CLIPPING, LOW_ACTIVITY or LOCKED
0x070   IRQ_STATUS         W1C    0            [0] BLOCK_DONE, [1] UPDATE, [2] COMMIT,
                                               [3] BOUNDARY_TIMEOUT, [4] CMD_REFUSED, [5] HOLD,
                                               [6] CONVERGED, [7] CLAMP
0x074   IRQ_ENABLE         RW     0            Same bits
0x078   IRQ_RAW            RO     0            Events of the last cycle, same bits
0x400   LIVE window        RO                  Live set
0x500   PENDING window     RW                  Pending set
0x600   PREVIOUS window    RO                  Previous set
0x800   STATS window       RO                  Statistics of the last whole block
======= ================== ====== ============ ==================================================

``STATUS.ADAPTING`` is ``CTRL.ADAPT`` and not ``CTRL.BYPASS``. ``LAST_CODE`` is the result of the
last block: 0 none, 1 UPDATED, 2 NARROWBAND, 3 DISCARDED, 4 CLIPPING, 5 LOW_ACTIVITY, 6 LOCKED.
``BLOCK_COUNT`` and the other counters count in the result cycle. The exact formulas of
``LIM_LOCKED`` and ``LIM_NARROW`` are in the numerics.
``CMD_CODE`` is that of the last command: 0 OK, 1 ARMED, 2 NOT_ARMED, 3 MULTIPLE. The counters are
32 bits and wrap.

``irq`` is the OR of ``IRQ_STATUS & IRQ_ENABLE`` and is registered, so it rises the cycle after the
status bit is set. The events are:

================ ================================================================================
Event            Set when
================ ================================================================================
BLOCK_DONE       A block's result is recorded in ``LAST_CODE`` (its result cycle), whole or cut
UPDATE           A used block arms its new set
COMMIT           A commit word is selected (the selection cycle)
BOUNDARY_TIMEOUT A commit word was selected by the boundary timeout alone
CMD_REFUSED      A command is refused
HOLD             A block ends with CLIPPING, LOW_ACTIVITY or LOCKED
CONVERGED        ``STATUS.CONVERGED`` rises
CLAMP            An update clamps a parameter
================ ================================================================================
