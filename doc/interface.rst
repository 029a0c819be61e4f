===============================
Ostrich-CAL interface reference
===============================

Ostrich-CAL corrects the 16 sub-ADC outputs of one oscilloscope channel through per-sub-ADC tables,
and computes new tables in the background from code-density histograms. This document specifies what
is seen at the ports and registers. The arithmetic of the solver and the build is in *Ostrich-CAL
numerics*, and the internal structure in *Ostrich-CAL architecture*.

Parameters
==========

The block is parameterized so that the formal proofs can run on small instances. Production values
are given below and every figure in this document assumes them unless it names a parameter.

============ ========== ===============================================
Parameter    Production Meaning
============ ========== ===============================================
LANES        16         Sub-ADCs, and samples per word
CODE_W       12         Code width
TABLES       17         LANES + 1 correction tables
BIN_W        32         Histogram bin width
ENTRY_W      16         Table entry, unsigned 12.4 fixed point
============ ========== ===============================================

The registers keep the production layout at every size. In a smaller instance the bits that belong
to sub-ADCs or codes it does not have read 0 and ignore writes: ``LANE_MASK`` holds LANES bits,
``ORDER_*``, ``MAP*`` and ``LANE_GEN*`` show LANES slots or sub-ADCs, and ``LIM_MIN_SPAN`` holds
CODE_W + 1 bits with the reset value 2^(CODE_W-4), a sixteenth of the code range. ``CMD.LANE`` keeps
its four bits, and a COMMIT to a lane of LANES or above is refused with NOT_ALLOWED. Each
``ORDER_PENDING`` field keeps its four bits, and ORDER_APPLY refuses a sub-ADC of LANES or above
with code NOT_PERMUTATION. The windows hold 2^CODE_W bins and 2^(CODE_W-1) table words, repeated
through the window's address range.

Clock and resets
================

There is one clock, ``clk``, at 575 MHz. Every input is sampled and every output changes on its
rising edge. Both resets are synchronous.

Block reset
-----------

``rst_n`` low resets every control register. While it is low, ``m_axis_tvalid`` and ``irq`` are
low, ``pready`` is low (no APB transfer completes) and ADC words are ignored. These three are gated
by ``rst_n`` after their registers, so they are low from the first cycle of the reset. The path from
``rst_n`` to them is a combinational path through the block, timed by the input and output delays of
the layout constraints. ``cal_req`` crosses into the front-end controller's clock domain and is
driven by its register alone, so it is low from the second cycle of a reset and may still be high in
the first.

The first cycle with ``rst_n`` high is init cycle 0. The init sweep then runs for 2,048 cycles
(2^(CODE_W-1) in general, cycles 0 to 2047). It writes the identity entry (code k gives k.0, that is
16k) into every word of all 17 tables and clears both histograms. The map returns to sub-ADC i on
table i, with table 16 spare in state FREE, the map generation and every lane generation to 0, and
the common curve to identity. The registers take their reset values.

During the sweep, register accesses complete at once, ADC words are ignored and window accesses wait
(``pready`` low). The first ADC word taken is the one presented in cycle 2048, so its corrected
word appears on the output in cycle 2054. A window access that is pending when the sweep ends
completes as if it had started in cycle 2048.

Calibration reset
-----------------

Writing 1 to ``CTRL.CAL_RESET`` resets the scheduler, histogram, solver and build control in the
following cycle. It aborts any accumulation, solve or build, and records RESET_ABORT in
``STATUS.RESULT`` if a round was running, a calibration that waits for its clear or for a curve pass
included, unless the reset's command cycle selects the commit word of its calibration. An eligible
word that reaches the histograms after the command cycle of a calibration reset is not counted. An
armed commit whose word has not been selected
is disarmed. The spare is then classified by its content: a build result (in BUILD, READY or ARMED)
becomes FREE, a revert returns to PREVIOUS and a host load to HOST. A commit whose word was selected
completes. A histogram clear that has started runs to its end, and so does a clear whose first
cycle is the command cycle of the calibration reset. A curve pass that has started runs
to its end, and the next calibration starts after it. The map, the tables, the correction path, the registers, the counters and the
histogram contents are otherwise untouched. A calibration reset in the cycle of the build's claim
wins, so the claim is not made and the spare keeps its state.

Ports
=====

============================ ====== ======================= ================================================
Port                         Dir    Width                   Meaning
============================ ====== ======================= ================================================
clk                          in     1                       Clock
rst_n                        in     1                       Block reset, active low, synchronous
adc_code                     in     LANES x CODE_W          Lane i (bits 12i+11 to 12i) from sub-ADC i
adc_overrange                in     LANES                   Overrange bit of sub-ADC i
adc_valid                    in     1                       The word on adc_code is a sample word
acq_boundary                 in     1                       Acquisition-boundary pulse from the trigger controller
m_axis_tdata                 out    LANES x 16              Slot s (bits 16s+15 to 16s) is the 12.4 sample of time slot s
m_axis_tuser                 out    17 + LANES              Bit 0 commit marker, bits 16:1 map generation, bits 17+s overrange of slot s
m_axis_tvalid                out    1                       Word valid. There is no tready.
paddr                        in     16                      APB byte address
psel, penable, pwrite        in     1 each                  APB4 control
pwdata                       in     32                      APB write data
pstrb                        in     4                       APB byte strobes
pprot                        in     3                       Ignored
prdata                       out    32                      APB read data
pready                       out    1                       APB ready
pslverr                      out    1                       APB error
cal_req                      out    1                       Request for the calibration sine
cal_ack                      in     1                       Calibration sine is switched in (asynchronous)
irq                          out    1                       Level interrupt
============================ ====== ======================= ================================================

All inputs but ``cal_ack`` are synchronous to ``clk``. ``cal_ack`` passes a two-flop synchronizer.

Correction path
===============

Word in, word out
-----------------

A word presented with ``adc_valid`` high in cycle c appears on ``m_axis_*`` with ``m_axis_tvalid``
high in cycle c+6. The latency is the same for every slot and never changes, at a commit or
otherwise. A cycle without ``adc_valid`` gives a cycle without ``m_axis_tvalid`` six cycles later.
``m_axis_tdata`` and ``m_axis_tuser`` hold their last values while ``m_axis_tvalid`` is low.

Valid words are numbered from 0 after each ``rst_n``. The number is the 48-bit word index and
wraps. The sample index of slot s of word w is 16w + s.

Sub-ADC order
-------------

``ORDER_ACTIVE`` gives, for each time slot s, the sub-ADC sampled in that slot. Slot s of the output
word carries sub-ADC ``ORDER_ACTIVE[s]`` corrected through that sub-ADC's table. Tables and
histograms belong to sub-ADCs, never to slots.

The host writes ``ORDER_PENDING`` and then ``CMD.ORDER_APPLY``. If ``ORDER_PENDING`` is a
permutation, the order changes at the first valid word presented in the command cycle or later, and
applies to every slot of that word and every later word. Otherwise the command is refused with
``CMD_STATUS`` code NOT_PERMUTATION and nothing changes. Reset order: slot s carries sub-ADC s.
``ORDER_ACTIVE`` shows the applied order from the cycle after the command cycle of ORDER_APPLY, even
before the first word it applies to.

Overrange handling
------------------

``OVR_CTRL.MODE`` 0 passes each code unchanged. Mode 1 replaces the code of a sub-ADC whose overrange
bit is set by 4095 if the code's top bit is 1 and by 0 otherwise. The handled code is both looked up
and counted in the histograms. The overrange bit itself goes to ``m_axis_tuser`` for its slot, and is
counted in ``OVERRANGE_COUNT`` for the target sub-ADC.

Output word
-----------

Slot s of ``m_axis_tdata`` is ``T[map(ORDER_ACTIVE[s])][code]`` where ``code`` is the handled code of
that sub-ADC and ``map`` is the map in force for the word. ``m_axis_tuser[0]`` is the commit marker,
high on exactly the word selected for a commit. ``m_axis_tuser[16:1]`` is the map generation in
force for the word, including the marked word's new generation. ``m_axis_tuser[17+s]`` is the
overrange bit of slot s.

Tables, map and commit
======================

Map and spare
-------------

The map gives each sub-ADC its table. It is always a permutation of 16 of the 17 tables. The remaining
table is the spare. No sub-ADC ever reads the spare and only the spare is ever written after the init
sweep. The spare has one state, shown in ``STATUS.SPARE_STATE`` by the code in parentheses:

=========== ================================================= =========================
State       Meaning                                           Who may write the spare
=========== ================================================= =========================
FREE        Content not usable (code 0)                       Nobody
PREVIOUS    Holds the table retired by the last commit of     Nobody
            sub-ADC ``SPARE_LANE``. Revert is allowed (1).
BUILD       Owned by the calibration build (2)                Build
HOST        Owned by the host (3)                             APB table window
READY       Complete, for sub-ADC ``SPARE_LANE`` (4)          Nobody
ARMED       A commit to ``SPARE_LANE`` is armed (5)           Nobody
=========== ================================================= =========================

Commit
------

A commit installs the spare as the table of sub-ADC L and makes L's old table the spare, in state
PREVIOUS with ``SPARE_LANE`` = L. The map generation increments by one (modulo 2^16) and becomes L's
lane generation. Sources of a commit:

* the scheduler, after a build is accepted (READY, from a build),
* the host command ``CMD.COMMIT`` with lane L, from HOST or from READY,
* the host command ``CMD.REVERT``, from PREVIOUS, to ``SPARE_LANE``.

A commit is first armed (state ARMED), with the policy in ``CTRL.COMMIT_POLICY`` at the arming cycle.
A host command arms in its command cycle, and the scheduler arms a build result in the cycle after
the build ends, or in absolute mode after the curve pass ends. Only one commit is armed at a time. The commit word is selected in exactly one
cycle, among the valid words presented on the ADC port in the arming cycle or later (the
candidates):

* Immediate policy: the first candidate.
* Boundary policy: the first candidate presented with ``acq_boundary`` high. A pulse of
  ``acq_boundary`` in the arming cycle or later, in a cycle without ``adc_valid``, is remembered and
  selects the next candidate. The memory is cleared by the selection, a cancel and either reset.
* Boundary timeout: with ``BOUNDARY_TIMEOUT`` = T nonzero, the first candidate presented in the
  cycle T after the arming cycle or later is selected even without a pulse. ``IRQ.BOUNDARY_TIMEOUT``
  is set when a word is selected for this reason alone. T = 0 disables the timeout. T is sampled in
  the arming cycle, so a later write of ``BOUNDARY_TIMEOUT`` applies to the next commit.

A candidate presented in cycle c is selected in cycle c+1, the selection cycle, in which the map
changes. Every register shows the commit to a read whose setup phase is c+2 or later. The selected
word is corrected with the new map and carries the marker and the new generation on the output. Every earlier word uses the old map and every later word the new one. Its word index is
stored in ``COMMIT_INDEX``. A selected commit always completes, whatever happens after the selection
cycle except ``rst_n``.

Commands and their outcome
--------------------------

A write to ``CMD`` or ``CTRL`` acts in the cycle after its APB access phase, the command cycle.
Commands arrive through ``CMD``, one bit each in [7:0]. A write with one command bit is carried out in
its command cycle or refused, with the result in ``CMD_STATUS``, and a refused command changes
nothing. During the init sweep every command but ORDER_APPLY is refused with code BUSY. A write with
several command bits is refused with code MULTIPLE, in the sweep too. A write with no command bit
does nothing. It leaves ``CMD_STATUS`` unchanged and sets no ``CMD_REFUSED``. Bytes of ``CMD``
that are not strobed count as 0, so a write with ``pstrb[0]`` low carries no command, and a COMMIT
with ``pstrb[1]`` low goes to lane 0.

================= ===================================== ============================================
Command           Allowed when                          Effect
================= ===================================== ============================================
ORDER_APPLY       ORDER_PENDING is a permutation        Order changes at the next word
COMMIT (lane L)   No commit armed, spare in HOST, or    Arms a commit of the spare to L. From READY
                  in READY with SPARE_LANE = L          the lane must match.
REVERT            No commit armed, spare in PREVIOUS    Arms a commit of the spare to SPARE_LANE
CANCEL            A commit armed and its word not yet   Disarms. A build result returns to READY,
                  selected                              a revert to PREVIOUS, a host load to HOST.
CLAIM             Spare in FREE, PREVIOUS or HOST       Spare becomes HOST
RELEASE           Spare in HOST                         Spare becomes FREE
DISCARD           Spare in READY                        Spare becomes FREE
CURVE_CLEAR       No calibration or curve pass running  Common curve becomes identity
================= ===================================== ============================================

A calibration waiting for its commit to complete ends with result CANCELLED when the host cancels it.

Where requests meet
-------------------

* A host command and the build's claim of the spare in the same cycle: the claim wins and the host
  command is refused with code BUSY.
* A host table write and a commit selection in the same cycle cannot meet, because a write needs the
  spare in FREE, PREVIOUS or HOST and a selection needs ARMED.
* A cancel in the same cycle as the selection (the cycle after the selected word was presented):
  the selection wins and the cancel is refused with code NOT_ALLOWED. A cancel whose command cycle
  is the cycle in which the word is presented disarms the commit first, so that word is not
  selected.
* A calibration reset in the same cycle as the selection: the selection wins and the commit completes.
* COMMIT, REVERT, CLAIM, RELEASE or DISCARD in the selection cycle: the spare is still ARMED, and the
  command is refused with code NOT_ALLOWED.
* A host command for the spare in the cycle in which the scheduler arms a build's commit, or frees
  the spare of a refused build, is refused with code BUSY, as against the claim.
* A write of 1 to an ``IRQ_STATUS`` bit and an event of that bit in the write's access phase: the
  event wins and the bit reads 1 after the write, so no event is lost. The write clears events of
  earlier cycles.
* A write of a setting of section *Settings during a calibration*, other than ``OVR_CTRL.MODE``,
  whose access phase is the cycle in which that setting is taken: the old value is taken, and the
  new one applies from the next such cycle.
* The retired table may still be read by words in flight. Writes to it are held for 4 cycles after the
  selection cycle (the write fence).

Histograms and calibration
==========================

Record
------

For each target sub-ADC the scheduler clears both histograms (2,049 cycles, 2^(CODE_W-1) + 1 in
general), then accumulates a record of 2^L eligible words, where L is ``RECORD_LOG2``. The word
index of the record's first word is stored in ``RECORD_INDEX``. In relative mode every valid word
from the first word on is eligible until the record is full. In absolute mode a word must also meet
the guard window of the calibration sine handshake. The reset value of L is 32, the record that one
relative round needs for a 20 dB fall of the interleaving spurs on random broadband input with
margin, because shorter records leave histogram sampling noise of the same order as the residual
mismatch. A record then takes 7.5 s a sub-ADC. The record opens in the first cycle after the clear
in which no commit is armed, the spare is in FREE or PREVIOUS, no command for the spare has its
command cycle, no table window write reaches the spare and, in absolute mode, ``cal_req`` is high.
Its first word is the first valid word presented in that cycle or later. ``ACCEPTED_COUNT``,
``ELIGIBLE_COUNT`` and ``OVERRANGE_COUNT`` are cleared in the first cycle of the clear.

The first cycle of the clear (the cycle in which it is started) is the cycle after the first cycle,
from the calibration start on, in which no commit is armed, the spare is in FREE or PREVIOUS, no
COMMIT, REVERT, CANCEL, CLAIM, RELEASE or DISCARD has its command cycle, carried out or refused, no
table window write reaches the spare, and the histograms have been out of the init sweep and out of
any clear in the 4 cycles before it. When all of this already holds at the calibration start, the
clear starts in the cycle after it, two cycles after the command cycle of START.

Each eligible word gives two samples: the target sub-ADC's handled code to the target histogram, and
the handled code of the reference sub-ADC to the reference histogram. Both are raw codes, never
corrected values. A word is accepted into both histograms or into neither. It is not accepted when
its slot was given to a host histogram read, or when either increment would pass 2^BIN_W - 1.
``ACCEPTED_COUNT`` counts accepted words, ``ELIGIBLE_COUNT`` eligible words and ``OVERRANGE_COUNT``
accepted words whose target overrange bit is set. The sum of each histogram always equals
``ACCEPTED_COUNT``.

Reference LFSR
--------------

The reference sub-ADC of each word comes from a 16-bit Fibonacci LFSR with the polynomial
x^16 + x^14 + x^13 + x^11 + 1. One step is::

    next = {state[14:0], state[15] ^ state[13] ^ state[12] ^ state[10]}

The state is loaded with ``LFSR_SEED`` at the record's first word, which uses the seed itself, and
steps once after every valid word. The reference sub-ADC of the record's n-th word (n = 0, 1, ...)
is therefore taken from the seed advanced n steps. The reference sub-ADC of a word is
``state[LANE_W-1:0]`` (bits 3:0 in production). A seed of 0 is refused with PSLVERR.

Calibration sequence
--------------------

``CTRL.START`` starts a round over the sub-ADCs in ``LANE_MASK``, in increasing order. Each
calibration clears, accumulates, solves and builds, then arms the commit of its table at the
commit policy. A record starts only when no commit is armed and the spare is in FREE or PREVIOUS.
The scheduler arms a finished build in the cycle after the build ends (in absolute mode, after the
curve pass ends), and the spare goes from BUILD
to ARMED directly, so no host command can meet a finished build in READY. After the
statistics pass the build claims the spare, which succeeds only in FREE or PREVIOUS and only if the
host has not claimed, written, committed, reverted or cancelled since the record started. The
result of each calibration is written to ``STATUS.RESULT``. ``STATUS.LANE`` shows the lane of the
calibration in progress and moves to the next lane as soon as a calibration ends. A calibration
that waits for a free spare shows ``SEQ_STATE`` CLEAR until its record opens.
With ``CTRL.CONTINUOUS`` set, rounds repeat until ``CTRL.STOP``. ``CTRL.STOP`` lets the current
calibration finish and starts no new one.

Result codes, in the order that decides between them:

==== ============== ==========================================================================
Code Name           Refused when
==== ============== ==========================================================================
0    OK             Committed
1    RESET_ABORT    The calibration reset came before the calibration's commit word was selected
2    ACK_TIMEOUT    A cal_ack wait or pause passed ``ACK_TIMEOUT`` cycles (absolute mode)
3    CLIPPING       The overrange count exceeds the clipping limit, or, in absolute mode, the
                    reference's end levels are a unit or less apart
4    AMPLITUDE_LOW  The reference histogram is narrower than ``LIM_MIN_SPAN``, or, in absolute
                    mode, bin 0 or bin 4095 of either histogram holds less than ``LIM_END`` of
                    the record
5    TONE_LOCKED    The lane-distribution distance exceeds its limit
6    MISSING_CODE   A bin inside the target's span is empty
7    LOW_BIN_COUNT  A bin inside the target's span is below ``LIM_MIN_BIN``
8    SPARE_BUSY     The build could not claim the spare
9    NON_MONOTONIC  An entry falls below its predecessor by more than ``LIM_CLAMP``
10   INL_LIMIT      An entry inside the span is further than ``LIM_INL`` from its code
11   CANCELLED      The host cancelled the armed commit
==== ============== ==========================================================================

A tone exactly at a multiple of fs/16 gives each sub-ADC one constant code. In absolute mode its end
bins are then empty and the calibration is refused with AMPLITUDE_LOW. TONE_LOCKED names a tone near
such a frequency that still sweeps the range within the record, which the sub-ADCs see with
different distributions.

A refused calibration leaves the map and every live table unchanged. A spare that the build had
claimed becomes FREE.

From the last eligible word of a record to the arming of its
commit, or to its refusal, a calibration takes at most 16,384 cycles in either mode, whatever the APB
traffic.

Settings during a calibration
-----------------------------

A calibration starts in the cycle after the command cycle of START or in the cycle after the
calibration before it ends, and ``STATUS.LANE`` shows its lane from that cycle. A
calibration that waits for a curve pass left running by a calibration reset starts in the cycle
after that pass ends. The settings below may be written at any time. Each is taken as it stands in
the cycle given, which includes every write whose access phase came earlier.

=============== ==============================================================================
Setting         Taken in
=============== ==============================================================================
CTRL.MODE       The calibration start
RECORD_LOG2     The calibration start
ACK_TIMEOUT     The calibration start
LIM_CLIP        The first cycle of the statistics pass (``SEQ_STATE`` STATS)
LIM_MIN_SPAN    The first cycle of the statistics pass (``SEQ_STATE`` STATS)
LIM_DIST        The first cycle of the statistics pass (``SEQ_STATE`` STATS)
LIM_MIN_BIN     The first cycle of the statistics pass (``SEQ_STATE`` STATS)
LIM_TAIL        The first cycle of the statistics pass (``SEQ_STATE`` STATS)
LIM_END         The first cycle of the statistics pass (``SEQ_STATE`` STATS)
LIM_INL         The first cycle of the solve (``SEQ_STATE`` SOLVE)
LIM_CLAMP       The first cycle of the solve (``SEQ_STATE`` SOLVE)
LANE_MASK       The command cycle of START, and with CONTINUOUS set the cycle in which the
                last calibration of a round ends, for the next round
CTRL.CONTINUOUS The cycle in which the last calibration of a round ends
OVR_CTRL.MODE   Each word. A write applies to every word presented in its access phase or
                later, on the output and in the histograms alike, so a write during a record
                changes the handling of the rest of the record.
=============== ==============================================================================

A write of ``LANE_MASK`` during a round therefore changes neither that round's lanes nor their order.

Absolute calibration
--------------------

In absolute mode the histograms take the calibration sine, which the front-end controller switches
in while ``cal_req`` is high, and the table comes from the sine code-density method of *Ostrich-CAL
numerics*, section *Absolute mode*. The sequence adds the handshake below, and an accepted build is
followed by the curve pass (``SEQ_STATE`` CURVE), which writes the common curve from the reference
histogram before the commit is armed. The spare stays in BUILD during the pass. A commit that is
then cancelled keeps the new curve.

The calibration sine overdrives full scale, so several percent of an absolute record is normally
overrange. The host raises ``LIM_CLIP`` for absolute rounds accordingly.

Calibration sine handshake
--------------------------

``cal_req`` and ``cal_ack`` form a four-phase handshake. Below, "ack" is ``cal_ack`` after its
synchronizer, which in every cycle is the port value of two cycles earlier and is shown in
``FRONT_END[1]``.

1. At the start of an absolute calibration (cycle s) the scheduler waits for ack low, then raises
   ``cal_req``. The histogram clear runs at the same time.
2. The record opens once the clear has ended, ``cal_req`` is high, no commit is armed and the spare
   is in FREE or PREVIOUS. It does not wait for ack.
3. A valid word presented in cycle c is eligible when the record is open and not full, and
   ``cal_ack`` was high at the port in all 33 cycles from c-16 to c+16. The 16 cycles on each side
   are the guard window, which discards the words around every edge of ``cal_ack``. While ``cal_ack``
   is low the accumulation pauses. An eligible word reaches the histograms in cycle c+18.
4. When the record is full, ``cal_req`` falls within 32 cycles of the cycle in which the record's last
   eligible word was presented. The scheduler does not wait for ack to fall. The next absolute
   calibration does, in step 1.

The front-end controller must raise ``cal_ack`` no earlier than 16 cycles before the first word of
the sine is presented on ``adc_code``, and drop it no later than 16 cycles after the last. A front
end with more latency than that delays its ``cal_ack`` to match.

Two timers apply, and an ``ACK_TIMEOUT`` of 0 disables both:

* Step 1 fails when ack is still high in cycle s + ``ACK_TIMEOUT``.
* While ``cal_req`` is high and the record is not full, a progress timer runs. The calibration fails
  in cycle r + ``ACK_TIMEOUT``, r being the later of the first cycle with ``cal_req`` high and the
  cycle in which the last eligible word reached the histograms. This bounds the wait for ack after
  the request, every pause, and a ``cal_ack`` that toggles too fast to let any word through the
  guard window.

A calibration that fails either way ends with ACK_TIMEOUT, and ``cal_req`` falls in the next cycle.
A histogram clear that is running then runs on to its end. ``cal_req`` rises in the cycle after the
first cycle from s on with ack low, and no word is eligible before the record opens, so the first
eligible word reaches the histograms about 2,090 cycles after the rise (the clear and the guard
delay) even with a front end that answers at once. A calibration that starts while the clear of the
one before it still runs (after an ACK_TIMEOUT) first waits for that clear, which can add up to
2,052 cycles. An ``ACK_TIMEOUT`` below these figures plus the front end's response time ends the
calibration with ACK_TIMEOUT.
``cal_req`` is low in relative mode, from the second cycle of a block reset, and from the cycle after
a calibration reset, and ``cal_ack`` is ignored outside absolute calibrations.

The calibration sine must not be locked to the word rate. A sine locked near a ratio of small
integers leaves the code density uneven and is caught only in part by TONE_LOCKED. A record taken
in many windows of ``cal_ack`` also needs the sine to advance by at least 0.1 cycle from one word to
the next, counted to the nearest whole cycle (between 0.1 and 0.9 cycles a word, modulo 1), and
windows of at least 2,000 words. Each window ends part of the way through a cycle of the sine as a
sub-ADC sees it, and a slower apparent sine makes these part cycles longer, so their sum over the
windows moves the levels. The residual INL figures of *Ostrich-CAL verification* are measured with
sines whose frequency in cycles per word is the fractional part of the golden ratio times a whole
number, in one window and in about 4,200 windows.

Host access
===========

APB timing
----------

The slave follows APB4. Register accesses complete in the access phase (``pready`` high at once).
``pready`` is formed from ``psel`` and ``penable`` in the access cycle, and ``pslverr`` from these and
``pwrite``, so these inputs, like ``rst_n``, have combinational paths through the block to those two
outputs.
Window accesses hold ``pready`` low for wait states and every wait is bounded as given below.
``pprot`` is ignored. A transfer whose access phase meets ``rst_n`` low is abandoned, and the master
starts it again after the reset. A setup phase in the last cycle of ``rst_n`` primes the access
phase in init cycle 0. A setup phase held for more than one cycle, which APB4 does not allow, is
taken as a setup phase in its last cycle, in ``rst_n`` too. ``pslverr`` is high only with ``pready`` and is given for:

* an address outside every register and window,
* a write to a read-only register or to the histogram window,
* a write that sets a field to a value this document calls refused,
* a table window write to a table that is not the spare, or to the spare in BUILD, READY or ARMED,
* a table window write with ``pstrb`` other than 4'b1111.

``paddr[1:0]`` is ignored. An address that is not a multiple of 4 is no error in itself, and the
access acts on the word at ``paddr & 0xFFFC`` with the outcome of that address.

A register write honours ``pstrb`` byte by byte. A write ending with PSLVERR changes nothing.
Whether a field value is refused is decided from the setup phase, except for START, which is
refused by the scheduler's state in the access phase.
A register read returns the register as it stands in the setup phase. A read whose setup phase is a
command cycle sees that command's result in ``CMD_STATUS`` and ``STATUS.BUSY`` only. A window access
completes (``pready`` high) in the cycle after the unit behind the window answers. Accesses refused
for their address, a read-only target, the histogram window or partial strobes complete in the
access phase. A table window write completes within 8 cycles of its access phase outside the init
sweep. It is judged against the spare as it stands in its first access cycle, or in the next cycle if
the scheduler claims, frees or arms the spare in that one.

Table window
------------

The table window (byte addresses 0x8000 to 0x9FFC) holds word m of table ``TABLE_SEL`` at
0x8000 + 4m, with entry 2m in bits 15:0 and entry 2m+1 in bits 31:16. Reads are allowed on every
table at any time. A write goes to the spare only, in FREE, PREVIOUS or HOST. The first write in FREE
or PREVIOUS makes the spare HOST. Each table has a lane copy and a host copy. Writes go to both,
host reads come from the host copy, which the build also reads and writes. On the host copy, writes
go first and reads are served round-robin. A read completes within 8 cycles of its access phase
outside the init sweep.

Histogram window
----------------

The histogram window (byte addresses 0x4000 to 0x7FFC) holds bin b of the histogram chosen by
``HIST_SEL`` at 0x4000 + 4b. It is read-only. A read returns the bin including every increment
accepted before the read's slot. During an accumulation the read takes the slot of the next cycle,
and the word in that slot, if any, is not accepted. Which word that is, is not specified beyond
this: it is one of the words presented within the 24 cycles before the read completes, or none,
and in absolute mode a word that was not eligible costs nothing. During a solve it takes one slot in every 16
cycles. A read completes within 24 cycles of its access phase, unless it meets the init sweep or a
histogram clear. A read that meets a clear waits for its end and completes within 2,072 cycles of
its access phase. A read waiting for the init sweep or a clear takes its slot in the first cycle
after it and has answered 3 cycles later. The scheduler starts a clear only after the histograms
have been out of the init sweep and out of any clear for 4 cycles, so that such a read has answered
before the next clear starts. Without this spacing, absolute calibrations that time out during
their clears (``cal_ack`` stuck) would start clear after clear and hold the read without bound.

Register map
============

Offsets are byte addresses. Undefined bits read 0 and ignore writes. Access: RW read-write, RO
read-only, W1 write one to act (reads 0), W1C write one to clear.

======= ================== ====== ========== =====================================================
Offset  Name               Access Reset      Fields
======= ================== ====== ========== =====================================================
0x000   ID                 RO     0x4F535443 Block identifier
0x004   PARAMS             RO     see text   [7:0] LANES, [15:8] CODE_W, [23:16] TABLES, [29:24] BIN_W
0x008   CTRL               RW/W1  0          [0] START W1, [1] STOP W1, [2] CONTINUOUS, [3] CAL_RESET W1,
                                             [4] MODE (0 relative, 1 absolute), [8] COMMIT_POLICY
                                             (0 immediate, 1 boundary)
0x00C   LANE_MASK          RW     0xFFFF     [15:0] one bit per sub-ADC
0x010   RECORD_LOG2        RW     32         [5:0] L, 10 to 32, other values refused
0x014   LFSR_SEED          RW     0xACE1     [15:0] nonzero
0x018   ORDER_PENDING0     RW     0x76543210 [4s+3:4s] sub-ADC of slot s, slots 0 to 7
0x01C   ORDER_PENDING1     RW     0xFEDCBA98 Slots 8 to 15
0x020   ORDER_ACTIVE0      RO     0x76543210 Order in force, slots 0 to 7
0x024   ORDER_ACTIVE1      RO     0xFEDCBA98 Slots 8 to 15
0x028   OVR_CTRL           RW     0          [0] MODE
0x02C   BOUNDARY_TIMEOUT   RW     0          [31:0] cycles, 0 disables
0x030   ACK_TIMEOUT        RW     0x01000000 [31:0] cycles, 0 disables
0x040   LIM_CLIP           RW     0x0010     [15:0] overrange fraction limit, units of 2^-16
0x044   LIM_MIN_SPAN       RW     256        [12:0] minimum reference width in codes
0x048   LIM_DIST           RW     0x0800     [15:0] distance limit, units of 2^-16 of N
0x04C   LIM_MIN_BIN        RW     1          [31:0] minimum count of a bin inside the span
0x050   LIM_INL            RW     0x0080     [15:0] maximum distance of an entry from 16k, 12.4
0x054   LIM_CLAMP          RW     0x0004     [15:0] largest step down that is clamped, 12.4
0x058   LIM_TAIL           RW     0x0040     [15:0] count left out at each end of the span,
                                             units of 2^-16 of N
0x05C   LIM_END            RW     0x0140     [15:0] least count of each end bin in absolute
                                             mode, units of 2^-16 of N
0x060   CMD                W1     0          [0] ORDER_APPLY, [1] COMMIT, [2] REVERT, [3] CANCEL,
                                             [4] CLAIM, [5] RELEASE, [6] DISCARD, [7] CURVE_CLEAR,
                                             [11:8] LANE for COMMIT
0x064   CMD_STATUS         RO     0          [3:0] code of the last command (0 OK, 1 NOT_ALLOWED,
                                             2 BUSY, 3 NOT_PERMUTATION, 4 MULTIPLE), [8] last refused
0x070   STATUS             RO     see text   [3:0] SEQ_STATE, [7:4] LANE, [11:8] RESULT,
                                             [14:12] SPARE_STATE, [20:16] SPARE_TABLE,
                                             [27:24] SPARE_LANE, [28] ARMED, [29] CURVE_VALID,
                                             [30] INIT_BUSY, [31] BUSY
0x074   FRONT_END          RO     0          [0] cal_req, [1] cal_ack after the synchronizer
0x080   MAP0..MAP3         RO     identity   Four registers. [8j+4:8j] table of sub-ADC 4r+j in MAPr
0x090   GENERATION         RO     0          [15:0] map generation
0x0A0   LANE_GEN0..7       RO     0          Eight registers. [15:0] sub-ADC 2r, [31:16] sub-ADC 2r+1
0x0C0   COMMIT_INDEX_LO    RO     0          [31:0] word index of the last commit
0x0C4   COMMIT_INDEX_HI    RO     0          [15:0] bits 47:32
0x0C8   WORD_INDEX_LO      RO     0          [31:0] index of the next valid word. A read latches
                                             the high half.
0x0CC   WORD_INDEX_HI      RO     0          [15:0] latched bits 47:32
0x0D0   RECORD_INDEX_LO    RO     0          [31:0] word index of the record's first word
0x0D4   RECORD_INDEX_HI    RO     0          [15:0] bits 47:32
0x0D8   ACCEPTED_LO/HI     RO     0          0x0D8 bits 31:0, 0x0DC bit 32
0x0E0   ELIGIBLE_LO/HI     RO     0          0x0E0 bits 31:0, 0x0E4 bit 32
0x0E8   OVERRANGE_LO/HI    RO     0          0x0E8 bits 31:0, 0x0EC bit 32
0x0F0   IRQ_STATUS         W1C    0          [0] CAL_DONE, [1] CAL_REFUSED, [2] COMMIT,
                                             [3] BOUNDARY_TIMEOUT, [4] CMD_REFUSED, [5] ROUND_DONE
0x0F4   IRQ_ENABLE         RW     0          Same bits
0x0F8   IRQ_RAW            RO     0          Events of the last cycle, same bits
0x100   HIST_SEL           RW     0          [0] 0 target, 1 reference
0x104   TABLE_SEL          RW     0          [4:0] table 0 to TABLES-1, other values refused
0x4000  HIST window        RO                4,096 bins
0x8000  TABLE window       RW                2,048 words of two entries
======= ================== ====== ========== =====================================================

``irq`` is the OR of ``IRQ_STATUS & IRQ_ENABLE`` and is registered, so it rises the cycle after the
status bit is set. The events are:

================ ================================================================================
Bit              Set when
================ ================================================================================
CAL_DONE         A calibration ends with result OK
CAL_REFUSED      A calibration ends with any other result, RESET_ABORT and CANCELLED included
COMMIT           Any commit takes effect (its selection cycle)
BOUNDARY_TIMEOUT A commit word was selected by the boundary timeout alone
CMD_REFUSED      A command is refused
ROUND_DONE       The last calibration of the round's mask ends, after a STOP taken during it
                 too, and with CONTINUOUS set at the end of every round. START with an empty
                 mask sets it at once. A round that STOP ends before its last lane, or that the
                 calibration reset ends, sets no ROUND_DONE, even when the reset's command cycle
                 selects the commit word of its last calibration, which still sets CAL_DONE.
================ ================================================================================

``SEQ_STATE`` encodes 0 IDLE, 1 CLEAR, 2 ACCUMULATE, 3 STATS, 4 CLAIM, 5 SOLVE,
6 WAIT_COMMIT, 7 CURVE. ``SEQ_STATE`` shows the step in progress in the read's setup cycle, so the
claim cycle reads CLAIM and the arming cycle WAIT_COMMIT, while the spare's state changes from the
next cycle. ``STATUS.BUSY`` is high while a round runs (from the command cycle of START
to the end of its last calibration) and while a curve pass runs. A curve pass that runs on after a
calibration reset shows SEQ_STATE CURVE until it ends, unless a START has been taken meanwhile, whose
calibration shows CLEAR while it waits for the pass. INIT_BUSY is high during the init sweep.
``STATUS`` reads 0x40100000 during the init sweep and 0x00100000 at its end, with SPARE_TABLE 16
(TABLES-1 in a smaller instance). A write to ``CTRL`` with START while a calibration runs, or with
CAL_RESET and START together, is refused with PSLVERR.
