========================
Ostrich-CAL verification
========================

The block is verified against one transaction-level reference model, written in C++ from the
interface reference and the numerics, without reference to the RTL. A SystemVerilog testbench drives
the flat ports of ``ost_top`` from a behavioural plant of 16 sub-ADCs and checks every output word,
register read and window read against the model. Where the design and the model disagree, the
specification decides which one is corrected. The hardest units also have benches of their own, and
every unit carries bound checkers with concurrent assertions.

Testbench and model
===================

=================== ==========================================================================
Part                Contents
=================== ==========================================================================
Plant               16 sub-ADCs with their own transition levels (bows and steps up to 3 LSB,
                    offset, gain), Gaussian noise, overrange and missing codes. Uniform,
                    multi-tone, comb, sine, constant and raw random inputs, all on seeded
                    generators. A sine can be set to a whole number of cycles in a capture.
Model               Map, spare state, commands and commit selection, word index, order,
                    overrange handling, the lookup of every slot, the LFSR and both histograms of
                    a record from ``RECORD_INDEX``, the statistics pass and its checks, matching,
                    the identity curve, carried-over entries, clamp and checks.
Testbench           ``ost_tb``: ADC and APB4 drivers, the output check slot by slot (sample,
                    marker, generation, overrange, hold while not valid), latency measurement, a
                    cycle watchdog, and named tests selected with ``+test`` and ``+seed``.
Checkers            One per unit, bound to it: handshakes held until done, bounded waits, the map
                    a permutation with one spare, no lane read of the spare, both histograms
                    incremented together, constant correction latency and others.
=================== ==========================================================================

The testbench runs in the simulator and in Verilator. Every run of ``make test`` starts the design
from a random two-state value, with assertions on. The testbench, the plant and the model follow the
top's ``LANES`` and ``CODE_W``, and a line of the test list can set them, so that a test also runs on
the small build (4 lanes, 6-bit codes, 5 tables). ``identity_commits``, ``host_commit``,
``random_commits``, ``apb_errors``, ``reset_outputs``, ``reset_first_access``, ``init_commands``,
``reg_map``, ``unaligned``, ``command_bits`` and ``irq_clear_meet`` run on it. The init sweep and the histogram clear then take one cycle a table word.
A line can also set ``BIN_W``, and ``saturation`` runs with 12-bit bins. Every window read is held
to its bound: 8 cycles for a table, 2,072 for a
histogram, and the end of the init sweep plus the bound when it meets the sweep. Tests that know no
clear is running hold histogram reads to 24 cycles.

Verilator (5.052) commits the nonblocking assignments of a process in the order of the statements,
not in the order in which they ran. When one variable takes two of them in a time step, the later
one in the source wins. In this loop ``select`` must stay high for three cycles, and under Verilator
it is high for one:

.. code-block:: systemverilog

   initial begin
     @(posedge clk);
     repeat (3) begin
       select <= 1'b1;
       @(posedge clk);
       select <= 1'b0;
     end
   end

The APB driver met this on back-to-back transfers, because the end of one transfer releases ``psel``
in the time step in which the next transfer selects it. ``psel`` stayed low while ``penable`` rose,
so the slave saw no transfer and the driver waited for ``pready`` until its limit. The driver
therefore derives ``psel`` from two counts, of transfers started and of transfers ended, each
assigned at most once a time step, and leaves ``pwrite`` unchanged at the end of a transfer. The bus
is then the same in both simulators in every cycle. ``ost_regs_checker`` also checks the master's
side of APB4 (``penable`` only with ``psel``, an access phase after every setup phase, and the
access held until ``pready``), so a driver fault of this kind fails the run in its first cycle.

Top-level tests
===============

Records are shortened so that the list runs in minutes, and each test says by how much.

====================== ===========================================================================
Test                   What it shows
====================== ===========================================================================
identity               Identity tables after reset, latency 6 on every slot, first word taken in
                       init cycle 2048 and earlier words ignored
relcal_one_lane        Relative calibration of one sub-ADC from the registers (2^17 words): built
                       table bit for bit, commit at ``COMMIT_INDEX`` with the marker, every output
                       before and after it
same_code              The same code on every clock fills one bin with 2^L and gives the predicted
                       result
order_change           ORDER_APPLY during accumulation takes effect at the command cycle's word and
                       leaves the histograms unaffected
seams                  A sub-ADC 2 LSB off the others on a partial span is accepted with continuous
                       seams
clear_timing           Reset to first output and the 2,049-cycle histogram clear
reset_mid_traffic      rst_n alone in mid-traffic and in calibrations, then a register and a window
                       access in init cycle 0
reset_phases           rst_n and the calibration reset, each alone, in CLEAR, ACCUMULATE, STATS,
                       at five cycles around the build's claim, in SOLVE, in WAIT_COMMIT at both
                       policies and from one cycle before the commit word to two after its
                       selection. Each is followed in its first cycle by a register read, a table
                       or histogram read, a command or a spare write, and checked for the result,
                       the spare's classification, the map, the tables and the histograms
reset_first_access     rst_n of 1 to 4 cycles in mid-traffic, then each access kind with its access
                       phase in init cycle 0 and in init cycle 1
reset_outputs          Outputs low and no APB transfer from the first cycle of rst_n, cal_req from
                       the second
reset_cal_req          rst_n from the cycle in which cal_req rises and while it is high: cal_req
                       high in the first reset cycle and low from the second, then a calibration
                       after the reset
host_commit            Host load of the spare, immediate and boundary commits, revert, cancel
identity_commits       Identity tables at the build's size, factory loads committed at every commit
                       mode, reverts to the previous generation and back, a new order. Runs on the
                       production and the small build
refusals               Every refusal of the statistics pass and the build, each leaving the map
                       and tables unchanged bit for bit
round, continuous      A round over four sub-ADCs, continuous rounds stopped with STOP
build_boundary         Build results committed at a boundary pulse, at the timeout, and cancelled
boundary_gap           Boundary pulses only between valid words, a pulse in the arming cycle, the
                       timeout on and off
spare_states           Cancelled build results and reverts, DISCARD, and the calibration reset of
                       armed results
spare_busy             Host claim, write, revert and commit during an accumulation give SPARE_BUSY
init_commands          Commands in the init sweep are refused with BUSY
hist_reads             Histogram window reads during accumulation, each costing one word, each
                       between the model's counts 24 cycles before it completes and at completion
random_commits         Host commits of partly loaded tables under full traffic with resets and
                       register traffic (about 40 commits a seed)
commits_200            At least 200 commits a seed (host loads, reverts, cancels with re-commit or
                       DISCARD, relative calibrations of 2^10 to 2^12 words, absolute calibrations
                       of 2^16 or 2^17 words) at every commit policy under full traffic, with
                       register traffic, window reads, rst_n pulses and calibration resets. The
                       front end answers each absolute calibration after 1 to 400 cycles, with a
                       random ack lead and release delay and, one time in three, a pause. Short
                       ACK_TIMEOUT values end some of them in the clear or in a pause, as the model
                       predicts to the cycle, and the clear left running can hold the next one's
                       record back past its timer. Latency 6 on every word
apb_errors             PSLVERR cases, byte strobes, reset values, the interrupt pin
overrange_cal          Overrange handling mode 1 in a clipping record
spare_access           Host writes to the spare in every spare state (PSLVERR and no change where
                       refused), and spare reads during a build, each the old word or the built one
spurs                  A round over the 16 sub-ADCs (2^16-word records) with sine captures
                       before and after it, every live table read back at the end. Full length in
                       ``make spurs-acceptance``.
reg_map                Every register's value after the init sweep, exactly, with reserved bits 0.
                       Each read-write register written with fixed and random values and byte
                       strobes, refused exactly when its field value after the strobes is. Writes
                       to read-only registers, and accesses to every undefined word below the
                       windows and to one word in 15 above them, end with PSLVERR. CTRL and CMD
                       bits in bytes not written are ignored, a CMD write without a command bit
                       leaves ``CMD_STATUS`` alone, and reads set up in a command cycle see only
                       its result. On the small build also the narrower fields, a COMMIT to a lane
                       past the build and the table window repeated through its range
irq_events             ``IRQ_RAW`` for one cycle, ``IRQ_STATUS`` not yet in the command cycle, irq
                       two cycles after the event and after an enable, W1C by bit and byte, and the
                       event bits of an empty round, a round cut by the calibration reset, an
                       accepted calibration and STOP in the first and in the last calibration
collisions             A commit armed against every second spare command, a spare write and a
                       record, which waits for the commit. The policy of the arming cycle, a
                       cancel in the cycle of the selected word, in the selection cycle and after
                       it, registers read two cycles after the selected word, a histogram read
                       held by a clear (records of 2^10 to 2^14 words), and a host CLAIM in each
                       cycle around the build's claim: OK before it, BUSY in it, NOT_ALLOWED after
saturation             With 12-bit bins, the same code on every clock: a 2^13-word record stops
                       the bin and ``ACCEPTED`` at 4,095, and in the longest record (2^32 words)
                       both stay there while ``ELIGIBLE`` goes on, up to a calibration reset
unaligned              Every register read at each of the three unaligned byte addresses of its
                       word, writes there to every read-write register (refused by the field value
                       as at the aligned address) and to read-only ones (PSLVERR), CTRL, CMD and
                       the IRQ_STATUS clear, table window writes and reads of the spare and a
                       refused write to a live table, histogram window reads after a record and
                       refused writes, and undefined addresses
command_bits           ``STATUS`` set up in the init sweep and in its last and first cycles after
                       it, CMD writes without a command bit or with byte 0 not strobed in the
                       sweep (after BUSY and MULTIPLE) and after it (after a refused and an
                       accepted command), leaving ``CMD_STATUS`` and ``IRQ_STATUS`` alone, and a
                       COMMIT whose lane byte is not strobed going to lane 0
irq_clear_meet         A ``CMD_REFUSED`` event cleared by a write one to three cycles after it,
                       and a ``COMMIT`` event two cycles before to two cycles after the clear's
                       access phase, set after the write from the access phase on
hist_clear_wait        Absolute rounds over three sub-ADCs with CONTINUOUS, a short
                       ``ACK_TIMEOUT`` and ``cal_ack`` held low and held high, and START in the
                       init sweep: histogram reads during the back-to-back clears each complete
                       within 2,072 cycles (and by init cycle 2,052 when waiting for the sweep),
                       and STOP ends each round with ACK_TIMEOUT
settings               ``RECORD_LOG2`` written in the calibration start and ``LANE_MASK`` after the
                       START command cycle (record lengths and lanes of the round, with
                       ``ACCEPTED`` and ``ELIGIBLE`` against the model), CONTINUOUS and the next
                       round's mask written in the last calibration of a round, and cleared in
                       the next, ROUND_DONE at each round's end, ``LIM_MIN_SPAN``, ``LIM_MIN_BIN``
                       and ``LIM_INL`` written before and after the state that takes them, and
                       ``OVR_CTRL.MODE`` written at known cycles through a record and after it
reset_clear            A calibration reset 2 to 7 and 502 cycles after the START command cycle,
                       with a record of one code in the histograms: RESET_ABORT every time, the
                       histograms and ``ACCEPTED`` either kept or cleared together, and cleared at
                       every offset after the first that clears
plan_spur              One round on exact histograms with INL scaled by sin(2 pi i/16): the spur
                       falls 41 dB with the raw reference and 14 dB with a corrected one
plan_drift             100 rounds of sampled 2^24-word records: the common curve keeps the noise of
                       one round (0.21 LSB rms) with the raw reference and wanders 5.7 LSB rms with a
                       corrected one
plan_record            One round of sampled 2^30-word records on three random plants with 0.5 LSB
                       noise: the spurs of a coherent tone fall by at least 20 dB
====================== ===========================================================================

``plan_spur``, ``plan_drift`` and ``plan_record`` compute the relative-mode arithmetic of the numerics in NumPy on
whole histograms, so they test the method at record lengths that the simulator cannot reach. The
RTL is held to the same arithmetic bit for bit by the other tests.

Beyond the seeds of the list, every test of the testbench except ``abs_acceptance`` was run once in
the simulator on seeds 11 to 30, and the six tests of the small build on the same seeds (940 runs).
The absolute tests were run again on seeds 1, 2 and 11 to 22 after the plant was corrected,
``relcal_one_lane`` and ``build_boundary`` on seeds 11 to 17 after their own corrections, and
``commits_200`` on seeds 1 to 3, 11 to 13, 20, 26 and 27 after its last one. Ten runs failed at
first, all of them faults of the checkers, the testbench or the plant. A one-cycle ``rst_n`` met a
held-request property of the histogram checker that did not sample ``rst_n``
(``reset_first_access`` seed 11 on both builds), and the same form was corrected in the build,
solve and scheduler checkers. The exactly locked tone put the target on a clipped peak, which is
refused with CLIPPING before AMPLITUDE_LOW (``abs_refusals`` seed 14). Short records drew builds
past ``LIM_INL`` (``build_boundary`` and ``relcal_one_lane`` seed 15). The calibration sine of four
runs left codes empty (``abs_one_lane`` and ``abs_budget``, seeds 15 and 17). In ``commits_200``
seed 26 an absolute calibration started while the clear of one that had ended with ACK_TIMEOUT
still ran, so its timer ran out before its record opened, which the test did not expect. After
these corrections those runs passed, and the list carries a failing seed of each. In Verilator, the
coverage build of the testbench ran 14 tests on seeds 2, 11 and 12 (18 runs). All passed except
``reset_phases`` seed 11, which shows the STATUS read that never completes, as seed 1 does.

Absolute mode
=============

Model
-----

The model carries the arithmetic of *Ostrich-CAL numerics*, section *Absolute mode*, bit for bit:
the two additions to the statistics checks, the phase quotient, the interpolated cosine table, the
endpoint gain, the signed levels, the entries with their clamp and checks, and the curve pass. Later
relative calibrations match through the curve that it writes, and CURVE_CLEAR returns the curve to
the identity.

The testbench gives the model ``cal_ack`` as seen at the port in every cycle. From
``RECORD_INDEX`` on, the model steps the LFSR on every valid word, counts a word only when
``cal_ack`` was high in the 33 cycles around it, and stops at 2^L eligible words. This gives both
histograms, the counts and the cycle of the last eligible word. The model also gives the cycle in
which the progress timer fails (restarted at the request and 18 cycles after each eligible word)
and the histograms up to that cycle. Step 1 is checked at the port, where ``cal_req`` must not rise
while the synchronized ``cal_ack`` is high.

``make model-selftest`` adds hand-computed absolute cases: cosine entries, phase quotients,
interpolation, gain, level and entry rounding, the curve level, an ideal sine through ideal levels
(the identity within one step), a target 2 LSB above the ensemble, both CLIPPING conditions and the
end-bin limit, the guard window around a glitch, the LFSR over ineligible words and the progress
timer to the cycle.

Plant and front end
-------------------

===================== ======================================================================
Part                  Contents
===================== ======================================================================
Calibration sine      Centre 2047.5 LSB, amplitude 2068 LSB (1% over full scale), frequency
                      the fractional part of m times the golden ratio in cycles per word, with
                      m drawn from 1,000 to 1,999. About one m in six lies so close to a
                      fraction of small denominator that a 2^16-word record visits only a few
                      hundred phases and leaves codes empty. Such an m is passed over for the
                      next one with a continued-fraction denominator between 2^13 and 2^16. A
                      tone of whole cycles per word with a slow drift stands for a locked tone.
Sub-ADCs              Bows and steps up to 3 LSB, offsets up to 2 LSB and gains up to 0.1%
                      either way, 0.5 LSB rms noise
Front end             ``ost_cal_responder`` answers ``cal_req`` after a set delay, switches
                      the plant to the sine and back, and raises ``cal_ack`` a set lead
                      before the first sine word. It can add a front-end latency with
                      ``cal_ack`` delayed to match or not, a one-cycle glitch, an early drop
                      with or without return, toggling, a pulse inside the clear and a slow
                      fall. For a gated record it switches the sine in only during windows
                      and gaps drawn from a generator of its own, seeded with the seed and
                      the sub-ADC, with each ``cal_ack`` edge placed anywhere the 16-cycle
                      rule allows. The sine runs on through the gaps.
===================== ======================================================================

Tests
-----

Every test below compares each built table with the model bit for bit, the commit word by word on
the output, and the counts with the model. Records are 2^16 words unless the table says otherwise.

===================== ======================================================================
Test                  What it shows
===================== ======================================================================
abs_one_lane          Absolute calibration of one sub-ADC from the registers, both
                      histograms through the window, CURVE_VALID, FRONT_END, and a second
                      calibration of the same sub-ADC
abs_curve             CURVE_VALID low during the curve pass and CURVE_CLEAR refused there,
                      then a relative calibration through the written curve and one after
                      CURVE_CLEAR (2^17 words). The design review's offset case runs on
                      exact histograms in the model, because 2^17 words leave several LSB
                      of reference sampling noise in relative mode.
abs_refusals          TONE_LOCKED (a tone at fs/16 drifting 1.5 cycles a record),
                      AMPLITUDE_LOW (a tone exactly at fs/16 held under full scale, half
                      scale, and 1.5 LSB short of full scale with noise), CLIPPING (by the overrange count and by the end levels),
                      MISSING_CODE, and the calibration reset in the accumulation (cal_req
                      low from the cycle after it) and in the build (2^17 words), each leaving
                      the map and every live table unchanged
abs_curve_reset       The calibration reset in the curve pass (2^17 words): the pass runs to
                      its end as SEQ_STATE CURVE with BUSY, the curve is valid, and a START
                      taken meanwhile waits in CLEAR and matches through the new curve
abs_round             A round of three absolute calibrations, each with its request, curve
                      pass and commit, and ROUND_DONE
abs_ack_glitch        A one-cycle low of ``cal_ack`` costs exactly 33 words
abs_ack_drop_return   An early drop for 3,000 cycles and a return within ``ACK_TIMEOUT``,
                      with 20 histogram reads in the pause that cost no word, and 7% of the
                      cycles without a valid word
abs_ack_drop          An early drop without return ends in ACK_TIMEOUT at the model's cycle,
                      histograms as the model's up to it
abs_ack_toggle        ``cal_ack`` toggling every 20 cycles lets no word through
abs_ack_in_clear      ``cal_ack`` up and down within the clear
abs_ack_slow_fall     The second calibration of a round waits in step 1 for a slow fall, and
                      fails there with a shorter ``ACK_TIMEOUT``
abs_sampled           ``ACK_TIMEOUT`` and ``CTRL.MODE`` written during a calibration apply
                      from the next one, with 10% of the cycles without a valid word
abs_latency           24 cycles of front-end latency with ``cal_ack`` delayed to match, then
                      not delayed, which lets 8 user words into the record and moves the table
abs_budget            From the last eligible word to the arming, and to a refusal, with
                      histogram reads back to back
abs_acceptance        The acceptance checks on 2 sub-ADCs with 2^20-word records
abs_review_offset     The offset case of the design review at 2^20 words: sub-ADC 0 2 LSB
                      up, absolute tables of sub-ADCs 0 and 1 within 0.1 LSB of each other
                      at equal inputs, then a relative round of sub-ADC 0 through the
                      written curve on one period of a slow sine, whose table must stay
                      within 0.5 LSB of its absolute one on average over codes 250 to 3849
abs_gated             The acceptance checks with the sine gated, and the record's words and
                      windows checked against the sine (``make absolute-acceptance-gated``
                      only)
===================== ======================================================================

abs_review_offset measured 0.042 LSB between sub-ADCs 0 and 1 at equal inputs and a mean shift of
-0.026 LSB, against 2 LSB and 1.9 LSB in the failing case. Single entries of the relative table
still differ from the absolute ones by up to 1.6 LSB, because the reference histograms of both
records sample a random sub-ADC each word. The review's limit of 0.25 LSB on every entry is
therefore checked on exact histograms in the model (abs_curve), not on the RTL.

Acceptance
----------

``make absolute-acceptance`` calibrates each of the 16 sub-ADCs of one plant with a 2^24-word
record, one simulation per sub-ADC, and passes the histograms, the built tables and the plant's
true levels to ``dv/scripts/absolute_levels.py``.

The residual INL of a sub-ADC compares its built entries with its true code centres. The true
centre of code k is the mean of the plant's true levels k and k+1 at the plant input. It is placed
on the table's scale by the straight line that takes the true levels 1 and 4095 onto the levels 1
and 4095 measured from the histograms, which removes the sub-ADC's gain and offset at its end
levels. The residual INL is the largest difference between an entry and its placed centre over
codes 82 to 4013, leaving out 2% of the codes at each end, and must be at most 0.25 LSB.

The floating-point model of the script computes the levels with exact cosines and division from
the same histograms, scaled so that the reference's levels 1 and 4095 land on 0.5 and 4094.5 LSB.
Its code centres, limited to the entry range, must lie within 1/16 LSB of every built entry.

==================================== ============= =========== =========================
Run                                  Residual INL  Model       Target
==================================== ============= =========== =========================
``make test`` (abs_acceptance, 2     0.145 LSB     0.038 LSB   0.25 LSB, 1/16 LSB
sub-ADCs, 2^20 words)
``make absolute-acceptance`` (16     0.063 LSB     0.038 LSB   0.25 LSB, 1/16 LSB
sub-ADCs, 2^24 words)
==================================== ============= =========== =========================

The figures are the worst sub-ADC of seed 1. Every table of the long run also matched the model
bit for bit, and the run takes about half an hour with two simulations at a time.

``abs_budget`` measured 11,071 cycles from the last eligible word to the arming, curve pass
included, and 6,681 cycles to an INL_LIMIT refusal, with histogram reads back to back (one every
16 cycles during the solve), against 16,384.

Gated record
------------

In the oscilloscope the calibration sine is switched in only during holdoff, so a record is
normally taken in many windows of ``cal_ack``. ``make absolute-acceptance-gated`` calibrates the
same 16 sub-ADCs with the sine gated. Each window lasts 2,000 to 6,000 cycles and each gap of user
signal 500 to 4,500 cycles, and ``cal_ack`` rises 0 to 16 cycles before a window's first sine word
and falls 0 to 15 cycles after its last. The calibration sine runs on through the gaps, as a
free-running oscillator does. A 2^24-word record then spans about 4,200 windows (4,193 to 4,266
for seed 1). The test (abs_gated) checks that the first 2^22 eligible words of each record are
sine words, which is as many as the model keeps the cycles of, that the guarded span of every
window lies within the sine, and that the record spans at least one window for every 6,000
eligible words. The script and its limits are those of the continuous run.

========================================================= ============= =========== ==================
Run                                                       Residual INL  Model       Target
========================================================= ============= =========== ==================
``make absolute-acceptance-gated`` (m = 1385, 0.977       0.407 LSB     0.040 LSB   0.25 LSB, 1/16 LSB
cycles a word, outside the sine condition of the
interface reference)
``make absolute-acceptance-gated``                        0.244 LSB     0.042 LSB   0.25 LSB, 1/16 LSB
with ``ABSOLUTE_GOLDEN_MULTIPLE=1403`` (m = 1403, 0.102
cycles a word, at the edge of that condition)
========================================================= ============= =========== ==================

Both runs cover 16 sub-ADCs at 2^24 words with the windows of seed 1, and every table matched the
model bit for bit. With the sine of seed 1 the residual INL target is missed on 3 of the 16
sub-ADCs (0.407, 0.261 and 0.257 LSB, with a median of 0.165 LSB). With the sine at 0.102 cycles a
word every sub-ADC meets it, with 0.244 LSB on the worst (sub-ADC 1) and a median of 0.114 LSB. The
first run took about an hour with two simulations at a time, the second about 25 minutes with six.

The error comes from the phase of the sine, not from the block. The eligible words of a window end
part of the way through a cycle of the sine as a sub-ADC sees it, and that part cycle adds counts
over a wide range of codes. Because the window lengths are unrelated to the sine, these part cycles
add up in the cumulative histogram as a random walk over the roughly 4,200 windows, whereas one
long window samples the phase evenly. The sine of seed 1 (m = 1385) runs at 0.977 cycles a word,
so each sub-ADC sees it at 0.023 cycles a sample and a part cycle holds up to 44 samples. The
resulting error is smooth over the codes, 0.025 to 0.244 LSB rms, and differs from one sub-ADC's
windows to the next. The guard window only shortens each window by 33 words and plays no further
part. A sine at m = 1 (0.618 cycles a word), whose phase steps fill a cycle evenly within a few
samples, gives 0.102 LSB on sub-ADC 15 and 0.095 LSB on sub-ADC 4 with the same windows
(``make build/dv/absolute-gated/lane15/levels.txt ABSOLUTE_GOLDEN_MULTIPLE=1``, and likewise
``lane4``).

Unit benches
============

======== ==================================================================================
Bench    What it covers
======== ==================================================================================
correct  Ingress and correction path with a table model: selection rules, order, LFSR,
         record, lookups, latency, resets
tables   Every operation in every spare state, cancel and calibration reset around the
         selection cycle, fence, arbitration, sweep, random sequences at 4 and 16 lanes
hist     Forwarding, same code on every clock, host and solver reads, clear timing,
         saturation with 8-bit bins, sums against the accepted count
solve    Statistics, matching, divider, build and checks bit for bit against a reference of
         the numerics, budget measured with the host slot
regs     Registers, strobes, refusals, commands, windows and the scheduler with stand-ins
======== ==================================================================================

Coverage
========

``make coverage`` measures line and branch coverage of the RTL in Verilator. It builds the top-level
testbench, with the C++ plant and model, and every unit bench with coverage, runs the first seed of
every top-level test and every unit bench once, and merges the results. The top-level runs start from
a random state, and the unit benches from zeros, because the solve bench checks its divider before
reset. ``commits_200``, ``abs_acceptance``, ``abs_review_offset`` and the NumPy tests are left
out, the first three because they take five to fifteen minutes a seed under coverage, and so is
``saturation``, because its line sets 12-bit bins and coverage builds the production size only. The
target fails unless every run passes, at least 90% of the RTL's lines and
90% of its branches are covered, every exclusion matches exactly one line and every cover point below
is hit.

Lines are those of the statement blocks that Verilator counts, and branches are both arms of every
``if`` and of every ``?:``. A line or branch is covered when any instance of its module reaches it.
The testbench, the checkers, the macro models and the cover modules are outside the measure.
Uncovered lines and branches are listed in ``build/coverage/missed.txt``, and annotated sources are
written to ``build/coverage/annotated/``.

Cover points
------------

The cover points are covergroups and cover properties in ``dv/tb/cover/``, bound into the units and
compiled with the testbench in both simulators. Verilator's ``get_coverage()`` returns 0, so
``make coverage`` reads the bin counts from its coverage data. ``dv/coverage/cover_points.txt`` lists
every bin and property that must be hit.

================================= ============================ =====================================
Cover point                       Covergroup, property         Hit when
================================= ============================ =====================================
Same code on every clock          ``hist_cg.one_code``,        A record completes whose eligible
                                  ``same_code_record``         words all carry one code
Commit with a second pending      ``pending_cg.second``,       A host commit or revert reaches the
                                  ``commit_pending``           tables while a commit is armed
Order change in accumulation      ``order_cg.order``,          ORDER_APPLY in a record that has
                                  ``order_change_in_record``   started
Live table read while streaming   ``read_cg.live_read``,       A window read of a live table in a
                                  ``live_table_read``          cycle with lane lookups
Saturation at the longest record  ``hist_cg.saturation``,      A bin saturates in a record of at
                                  ``saturation_long_record``   least 2^BIN_W words
Spare states                      ``spare_cg.state``           The spare is in each of its six states
Commit policies                   ``commit_cg.policy_source``  A commit is selected under each policy
                                                               for each source (build, host, revert)
Command outcomes                  ``command_cg.outcome``       CMD_STATUS takes each of its five codes
Result codes                      ``result_cg.result``         A calibration ends with each of the
                                                               twelve result codes
================================= ============================ =====================================

The longest record (2^32 words) cannot be simulated at 32-bit bins, and the histogram window cannot
be written, so the saturation point is met by ``saturation`` at 12-bit bins and in the hist bench,
whose narrow bins saturate within a 2^14-word record.

Exclusions
----------

``dv/coverage/exclusions.txt`` lists each excluded line by its file and its code, with the reason.
A line that opens a block excludes the whole block.

================== ================================================================================
Unit               Excluded, and why
================== ================================================================================
``ost_hist``       The ``default`` arm of the host state machine. The register is reset and every
                   assignment names one of its states, so no other code is entered.
``ost_solve``      The ``default`` arm of the solver state machine, for the same reason
``ost_regs``       The lane range check of the order, because a 4-bit slot field cannot hold a lane
                   of 16 or more
``ost_regs``       The field checks of the MAP and LANE_GEN reads, always true at 16 lanes
``ost_solve_sine`` The ``default`` arm of the prepass state machine, for the same reason
``ost_cosine_rom`` The 1,024 constant entries of the cosine table, which Verilator counts as one line
                   each. They are data, checked through the solver's bit-exact comparison with
                   the reference.
================== ================================================================================

Results
-------

``make coverage`` gives these figures, every cover point hit, in the final run of ``.ci/run``.
``dv/coverage/known_failures.txt`` lists the runs that fail under Verilator alone, with their
reasons. They are reported and still count towards the figures, but do not fail the target. The list
is empty, and every run passed.

=========== ================== ==================
Unit        Lines              Branches
=========== ================== ==================
build       363 of 365 (99.5%) 104 of 104 (100%)
correct     69 of 69 (100%)    22 of 22 (100%)
cosine      2 of 2 (100%)      none
hist        187 of 187 (100%)  48 of 48 (100%)
ingress     89 of 90 (98.9%)   31 of 32 (96.9%)
ram         14 of 14 (100%)    10 of 10 (100%)
regs        326 of 326 (100%)  54 of 54 (100%)
seq         284 of 286 (99.3%) 108 of 110 (98.2%)
solve       557 of 557 (100%)  209 of 210 (99.5%)
sync        5 of 5 (100%)      2 of 2 (100%)
tables      179 of 179 (100%)  46 of 46 (100%)
Total       2075 of 2080       634 of 638
            (99.8%)            (99.4%)
=========== ================== ==================

The lines and branches left uncovered are the carry of the word index into its upper half
(``ost_ingress``, after 2^24 words), the SPARE_BUSY end of a calibration whose arming is refused
(``ost_seq``, met only by a calibration reset in the arming cycle, which then reports RESET_ABORT),
the seam clamp of an entry above 65535 (``ost_build_entry``) and a drain that waits for busy
readers (``ost_solve``).

Mutants
=======

``dv/mutants/mutants.tsv`` holds 30 deliberate one-line test bugs, drawn once with ``shuf`` across
the units, half in control logic. Each row takes one operator from a fixed list: invert a condition,
swap ``==`` and ``!=``, swap ``&&`` and ``||``, swap ``+`` and ``-``, drop a term, add one to a constant,
or hold a register at its reset value. ``make mutants-draw`` made the table, and later draws only add
rows.

``make mutants`` runs every row. It copies the tree under ``build/mutants/``, finds the row's line in
the copy by its old text (the occurrence nearest the recorded line number where the text repeats),
replaces it with the new text and runs the tests of the row until one fails. Every test first passes
on the unchanged tree, and three times its run time plus one minute is its wall-clock limit. A failed
test kills the mutant, and the testbench's cycle watchdog is a failure like any other. A build error,
a wall-clock time-out, a survivor and a row whose old text is gone each fail the run. A row leaves the
table only if it does not build or its line is gone.

A row listed in ``dv/mutants/equivalent.txt`` is proven equal to the unchanged design by eqy instead
of being run against its tests. Row 18 sets the reset value of ``overrange_h3`` in ``ost_hist`` to 1.
The register is read only as ``accept && overrange_h3``, and ``accept`` is low in the first cycle
after reset because ``word_h3`` is reset. The proof compares the whole of ``ost_hist`` at production
size. Both designs start from their state after one reset cycle, ``rst_n`` stays a free input, the
macros are cut at their pins, and ``overrange_h3``, ``word_h3`` and ``accept`` are compared through
the logic they drive. The same proof fails when ``overrange_h3`` is held at 1 outside reset instead,
which shows that it can fail. No row is waived.

``make mutants`` kills 29 rows and proves row 18 equivalent, in about three minutes at ``JOBS=2``.

Formal
======

``make formal`` proves the correction path, the histograms, the scheduler and the feed from the ADC
port into the histograms at the small size: 4 lanes and so 5 tables, 6-bit codes (32 words a
table) and, for the histograms, 3-bit bins. The proofs run in SymbiYosys on the SystemVerilog
frontend of Yosys. Each is an sby task in ``dv/formal/``, and the target fails unless every task
reports PASS, so a failed, undecided or timed-out proof (1,800 s each) fails it. A task listed in
``dv/formal/known_failures.txt`` is still run and reported with its reason, but does not fail the
target. Results go to ``build/formal/summary.txt``. The whole target took 439 s on 2 cores of a
shared machine, of which the scheduler's progress task took 437 s and the feed's clear_read task
140 s. Before the scheduler spaced its clears the progress task took 140 to 180 s and the target
about 190 s. Since then the progress task has taken from 194 s to 437 s with its helpers, and up to
586 s without them, which is why the limit is 1,800 s.

Harnesses
---------

``ost_path_formal`` instantiates ost_ingress, ost_correct and ost_tables as in ``ost_top``.
``ost_hist_formal`` and ``ost_hist_sum_formal`` instantiate ost_hist. Every other port is a free
input: ADC words, boundary pulses, timeouts, overrange handling, order commands, any table
operation in any cycle, calibration resets, ``rst_n`` in any cycle after the first, host window
requests, build reads and writes, histogram taps, clears, record controls and solver reads.
The environment is held to these assumptions only:

* ``rst_n`` is low in the first cycle.
* ``order_apply`` comes with a permutation.
* A window request is held, with its command, until done and dropped in the cycle after.
* A build read is held, with its table and address, until ready, and a build write until ready.

``ost_seq_formal`` instantiates ost_seq, and ost_regs as well in the command tasks, where every
command and setting comes from free APB transfers. In the other tasks the commands and settings are
free inputs, one command a cycle as the registers give them. The tables, histograms, solver and build
are replaced by small models whose outputs are free within their handshakes:

* A table operation is accepted only when one is given. One commit is armed at a time, and it ends
  with ``commit_done``, an accepted cancel or a calibration reset. A cancel is accepted only while
  a commit is armed and not in its selection cycle.
* The clear ends only while running, and the init sweeps end once after ``rst_n``.
* An eligible word comes only while the record is open, not full, not halted by a calibration
  reset and outside a clear. It does not need the gate, which only widens what the scheduler meets.
  The record is full after a free number of words (1 or 2), and ``record_done`` follows 2 cycles
  later.
* The statistics, the build and each curve pass answer only after their start. A calibration
  reset ends the statistics and the build, but not a curve pass. Results are the ones each unit can
  give.
* ``ACK_TIMEOUT`` is at most 8 at each calibration start. ``cal_ack`` after its synchronizer is free.
* An APB access phase follows its setup phase and keeps its controls until ``pready``.

The progress task, and the cover task, add bounds on the answers: the init sweeps and a clear end
within 4 cycles, the statistics and the build answer within 3 cycles of their start and a curve
pass within 4, an armed commit ends within 4 cycles of the arming, an eligible word comes within 4
cycles of the previous one or of the record's opening, and while a calibration waits in CLEAR the
spare is free of host commands, host writes and armed commits at least once in every 4 cycles.
``ACK_TIMEOUT`` is nonzero at the start of an absolute calibration.

``ost_feed_formal`` instantiates ost_sync, ost_ingress, ost_hist and ost_seq, connected as in
``ost_top``, so that a word can be followed from the ADC port and ``cal_ack`` into the histograms
under the scheduler's own record, gate and clears. ``cal_ack`` is free in every cycle, so the proofs
include glitches, drops and returns, and so are ``rst_n`` after the first cycle, the commands
(calibration reset among them), the settings, ADC words, solver reads and histogram window reads.
No commit is armed and the slot order stays at reset, which the histograms do not see. The tables,
solver and build are free within the handshakes listed above for the scheduler proofs, without the
answer bounds, and both harnesses take these stand-ins from one file
(``dv/formal/ost_seq_units_env.svh``). Further assumptions:

* A histogram window request is held, with its bin, until done and dropped in the cycle after.
* While a window request is up, no command arrives and no setting changes, because APB carries one
  transfer at a time.
* ``RECORD_LOG2`` is 10 to 32 and ``LFSR_SEED`` is nonzero, as the registers allow.

The memories are abstracted. ``dv/formal/ram/`` holds stand-ins for ``ost_ram_sp`` and
``ost_ram_1r1w`` that keep one word, at an address that the solver chooses freely in the first
cycle and that is the same in every memory of a harness. A read of that word returns what was
written to it, with the old data on a read of the word being written, as in the macro models. Any
other read returns a free value. A property about the watched word therefore holds for every word.
The sum proof keeps every word instead (``dv/formal/ram_image/``), so that it can add them up.
The feed proofs use no memory content.

Properties
----------

Each property below is an immediate assertion in a harness and is also written as a concurrent
assertion in the bound checker of its unit, which runs in every simulation. The progress bounds are
the exception, because they hold only for the bounded models of the harness.

========== ====================================================================== ================
Task       Property                                                               Checker
========== ====================================================================== ================
lookup     Every output sample equals the entry of table map(lane, t) at the      correct
           sample's code, with the map and the table content of the cycle t in
           which the word left ingress. Output valid, marker and generation
           follow the word by 4 cycles.
commit     The map (both directions, live tables, spare, generations) and         correct, tables,
           ``commit_index`` change only at the edge that loads the marked word,   ingress
           the marked word always changes them, and ``commit_index`` is that
           word's index. A selection is made only while armed, at most once per
           arming, always completes (``commit_done``, no cancel accepted, the
           spare in PREVIOUS after it), and a commit is armed only when none is.
select     The commit word is the one that the selection rule of *Ostrich-CAL      ingress
           interface reference*, section *Commit*, names: the first candidate
           under the immediate policy, or under the boundary policy the first
           candidate with ``acq_boundary``, after a pulse without a word since
           the arming cycle, or presented T or more cycles after the arming
           cycle. ``select_timeout`` is set when the timeout alone selects.
spare      The map is a permutation with exactly one spare, which is not live.    correct, tables
           No lane read goes to a table that was the spare in the cycle the read
           was issued. Outside the init sweep a table write goes to the spare
           only, never to a live table nor to a table being read by a lane (the
           write fence).
reads      Once the init sweep has passed a word, the lane copy and the host copy  tables
           of every table hold the same value there. A host read and a build
           read return the word of their table as it stood in the cycle the
           read was granted, and 0 for a table index past the last table.
waits      Host read answered within 5 cycles of its first waiting cycle outside  tables
           the init sweep, host write within 5 cycles in a stretch without a
           scheduler operation, build read accepted within 3 cycles.
count      For the watched bin of each histogram, the bin with the write in       hist
           flight applied equals the number of accepted words of that bin since
           the clear, every accepted word has a taken word behind it, and the
           accepted count counts each accept once. A host read returns the bin
           with every increment accepted before its slot. With every accept
           going to exactly one bin, the sum of each histogram equals its
           accepted count.
wait       A histogram window read is answered within 19 cycles of its first      hist
           waiting cycle outside a clear. A read is never answered while a
           clear is busy (count task), so one that meets a clear returns the
           bin as counted since that clear, or, when its slot came first, as
           it stood before it.
sum        Outside a clear, the sum of all bins of each histogram, with the       hist
           write in flight applied, equals the accepted count. At 4-bit codes,
           because 6-bit codes were not decided within 400 s.
handshake  ``cal_req`` is low from the second cycle of ``rst_n`` (in the first it seq
           shows the value its register took at the edge before it), from the
           cycle after a calibration reset, outside absolute calibrations and
           outside CLEAR and ACCUMULATE. It rises only in the cycle after step 1
           saw ack low, and always does, including in a calibration that starts
           in PREPARE right after one that ended there. With T = ``ACK_TIMEOUT``
           sampled at the start s, the calibration ends with ACK_TIMEOUT exactly
           when ack is still high in step 1 at s + T, or when ``cal_req`` is high
           with the record not full T cycles after the later of its rise and the
           last eligible word. ``cal_req`` is low in the next cycle. The
           calibration start seen at the ports is the scheduler's own, and the
           mode that gates the histograms is ``CTRL.MODE`` at that start.
guard      A word reaches the histograms only 18 cycles after it was presented    seq, hist
           at the port, with no ``rst_n`` since, and only inside its record.
           While the calibration is absolute it does so only if ``cal_ack``
           was high at the port in all 33 cycles from 16 before it to 16 after
           it, and from the 35th cycle after ``rst_n`` the gate is exactly that
           window. In relative mode the gate is open. A word is accepted into
           the histograms only from such a slot.
taps       Every word that reaches the histograms carries the handled code of     ingress, hist
           the target sub-ADC of the word as it was presented, and, from the
           record's first word on, the handled code of the reference sub-ADC
           ``state[1:0]`` of the LFSR (x^16 + x^14 + x^13 + x^11 + 1, the seed
           at the record's first word, one step after every valid word).
           Overrange handling follows ``OVR_CTRL.MODE``. An eligible word
           gives exactly one sample to each histogram, at those codes, unless
           its slot went to a host read, and an accepted word adds one to
           ``OVERRANGE_COUNT`` exactly when the target's overrange bit is set.
clear_read A histogram window read is answered within 2^(CODE_W-1) + 23 cycles    hist
           of its first waiting cycle outside the init sweep, clears included,
           so within the clear plus 24 cycles of its access phase. At 4-bit
           codes, where the bound is 31 cycles.
progress   Every calibration ends (CAL_DONE or CAL_REFUSED, the result written    (none)
           in the next cycle) at most 40 cycles after its first busy cycle.
           SEQ_STATE CURVE lasts at most 4 cycles, and an accepted build is
           armed at most 5 cycles after the build ends, unless a calibration
           reset comes first. These are the bounds of the models above.
order      The scheduler's own record of running curve passes agrees with the     seq
           units. No histogram clear starts while a curve pass runs. An accepted
           build is armed at most once, and a calibration that owes the arming
           does not end without it unless a calibration reset ends it.
commands   Every write of ``CMD`` with a command bit gets exactly one result in   seq, regs
           its command cycle, from the registers or from the scheduler, and no
           other cycle gets one. The table operation of a cycle is the
           scheduler's or the command's. A table command reports OK exactly
           when its operation reached ost_tables and was accepted, BUSY only
           against a scheduler operation or the init sweep, and CURVE_CLEAR
           reports OK exactly when it clears the curve.
========== ====================================================================== ================

The checkers add full-size counterparts of ``reads`` and ``count``. ``ost_tables_checker`` keeps an
image of every table from the bank writes and checks every lane, host and build read against it,
which ties the lookup proof to the table content in simulation. ``ost_hist_checker`` keeps an image
of each histogram memory from its write port and the accepted words of every bin, and asserts that
the image sum plus the write in flight equals the accepted count, that every bin written holds
exactly its accepted words, and that a window read returns them.

The count proof needs no record length. It holds for every ``record_log2``, so for the longest
record of 2^32 words too, and with 3-bit bins it includes saturation: a word whose bin is full in
either histogram is accepted into neither, and a full bin stays at 7.

The register window adds one cycle between the unit's answer and ``pready``, so the proven bounds
give 6 cycles for a table read and 20 for a histogram read from the access phase, inside the 8 and
24 of *Ostrich-CAL interface reference*, section *Host access*.

Engines and depths
------------------

=========== ================= =====================================================================
Task        Engine            Depth
=========== ================= =====================================================================
lookup      smtbmc, yices     k-induction of length 8, unbounded
count       smtbmc, yices     k-induction of length 12, unbounded
sum         smtbmc, bitwuzla  k-induction of length 4, unbounded
select      smtbmc, yices     k-induction of length 4, unbounded
reads       smtbmc, yices     k-induction of length 6, unbounded
commit      abc pdr           Unbounded
spare       abc pdr           Unbounded
waits       abc pdr           Unbounded
wait        abc pdr           Unbounded
handshake   abc pdr           Unbounded
progress    abc pdr           Unbounded
order       abc pdr           Unbounded
commands    abc pdr           Unbounded
guard       abc pdr           Unbounded
taps        smtbmc, yices     k-induction of length 4, unbounded
clear_read  abc pdr           Unbounded, at 4-bit codes (6-bit codes were not decided within
                              600 s)
cover       smtbmc, yices     Bounded, 48 steps (path), 72 steps (histograms), 40 steps (scheduler),
                              24 steps (scheduler with registers) and 80 steps (feed, at 4-bit
                              codes, so that a clear takes 9 cycles)
=========== ================= =====================================================================

The lookup task assumes the spare properties, which the spare task proves on the same harness
without that assumption. The count task carries helper assertions that the induction needs: the
pipeline tags of host and record ops agree with the stages of both pipelines, the clear has zeroed
the watched word once it has passed it, and every op on the watched word in h2, h3 and the two write
stages holds the word as the ops before it left it (``ost_hist_pipe_formal``, bound to
``ost_hist_pipe``). The sum task carries the same helpers for every word
(``ost_hist_pipe_image_formal``), and the select task relates the timeout count and the boundary
memory of ost_ingress to the rule. The handshake task carries helper assertions that tie the
scheduler's one timer to the reference: its count, its match flag and its sampled ``ACK_TIMEOUT``
against the cycles since s, since the rise of ``cal_req`` or since the last eligible word. The
progress task carries two on the clear spacing: the scheduler's count of quiet cycles is at most 4,
and 0 once a clear has been busy for a cycle. Run alone, abc pdr took 496 s without them and 194 s
with them. The guard task carries helper assertions that tie the stage-1, tap and guard delay line
valid bits to the words taken at the port, the synchronizer and the scheduler's count of ack cycles
to the port history of ``cal_ack``, and bound that count by 32. With them abc pdr decides in
seconds, without them in about 90 s. The taps task follows one word, picked freely at the port,
through stage 1, the taps, every stage of the guard delay line and h2 to h3, and relates the
harness's own LFSR to that of ost_ingress once the record has begun. The cover tasks show that the
assumptions leave the interesting cases reachable: a marked word with a watched entry after a
commit, a write into the retired table as the fence ends, a bin filled to saturation and then
refusing a word, a window read of a counted bin, selections by the timeout and by a remembered
pulse, and each wait at its bound. For the scheduler they reach an ACK_TIMEOUT in step 1 and one
after an eligible word, a rise of ``cal_req`` with T above 4, a rise of ``cal_req`` at the edge
into ``rst_n``, the fall of ``cal_req`` at a full
record, an absolute calibration that is armed after its curve pass and ends with CAL_DONE, a clear
after a wait for a curve pass, and command results from the registers, from the scheduler with OK,
with BUSY outside the init sweep and for CURVE_CLEAR. For the feed they reach an eligible word in
each mode, a word refused by the guard window in an open absolute record, an eligible word after ack
dropped and returned within one record, an accepted overrange word of mode 1 whose reference sub-ADC
is not the target, and a window read answered after waiting longer than a clear.

Each proof was seen to fail on a fault planted in a copy of the RTL: the entry half taken from the
wrong code bit, the table address taken from the wrong code bits, the marker taken from the
candidate instead of the selection, a remembered pulse ignored, a timeout one cycle short, no fence
after a commit, the retired table left live, no write forwarding from the second write stage, no
forwarding of the op ahead in h3, the saturation check on the wrong bin, an accept that ignores the
reference histogram, a host read given the build's address or the build's table, a host read granted
against a write, and host-copy writes that never yield to a waiting read. In the scheduler: no start
pulse after an ACK_TIMEOUT in PREPARE (the fault found by the handshake task, which the progress
task also shows as a calibration that never ends), a timer match one cycle early, ``cal_req`` raised
without ack low, no timer restart at an eligible word, ``cal_req`` kept through a calibration reset,
a start that skips the wait for a curve pass, the arming repeated in WAIT_COMMIT, a curve pass that
is never seen to end, a statistics start that waits for a done in its own start cycle, a table
command reported OK against a scheduler operation, and a result from the scheduler for ORDER_APPLY.
In the feed: a guard window of 31 cycles instead of 32, a guard delay line one stage short, a gate
that takes ``CTRL.MODE`` as it stands instead of the calibration's mode, an ack count that is
neither cleared by ack low nor by ``rst_n`` (each shown with a trace by the guard task), the LFSR's
last tap on bit 11 instead of 10, the reference sub-ADC from LFSR bits 2:1, the seed ignored at the
record's first word, overrange codes replaced by all ones whatever their top bit, and the target's
overrange bit taken from the reference sub-ADC (each shown by the taps task as undecided, and the
LFSR tap also with a trace by a 40-step bounded search). An LFSR that steps only while the record is
open still passes, because only words of the record use it and the seed is loaded at the first. The
k-induction tasks report such a fault as undecided rather than with a trace, because their base case
is shorter than reset and init sweep, and that fails the target too. A fence of one cycle instead of
4 still passes, because the last word that reads the retired table is issued in the selection cycle,
so the fence of 4 has 3 cycles of margin.

The clear_read task found a fault in the scheduler as it stood: an absolute calibration that ended
with ACK_TIMEOUT inside its own clear left the next one waiting in PREPARE, which issued its clear
pulse in the cycle after the clear ended and so cancelled a window read that had just taken its
slot. With ``ACK_TIMEOUT`` below the clear length this repeats for every calibration of a round, and
the read, with the APB port, waited without bound. The scheduler now keeps 4 quiet cycles between
clears, and with a spacing of 1 in a copy a bounded search of the same property finds a 42-step
trace again (a spacing of 2 is the least that holds to 48 steps).

What the proofs leave out
-------------------------

* Production sizes (16 lanes, 12-bit codes, 32-bit bins) and the macros themselves. The direct
  sum of every bin is proven at 4-bit codes only, and at 6-bit codes through the bin proof.
* The content of the tables against the model. The lookup proof ties each sample to the lane copy
  of its table, the reads proof ties the lane copy to the host copy, and simulation ties both to
  the model's table.
* ost_solve and ost_build, and the window reads of ost_regs. In the path and histogram harnesses
  scheduler operations and window requests are free inputs, and the register stage around the
  window is added by hand above.
* In the scheduler proofs, the units behind the scheduler are the models above. The spare's state
  is free apart from ARMED, so the claim and the arming may be refused in any state. Records are 1
  or 2 words long and ``ACK_TIMEOUT`` is at most 8, so the timer's count above 9 is not reached.
  The guard window and the gate are proven in the feed harness, where the record and the timers
  are the real ones.
* The progress bounds hold for the assumed answer bounds only. With the production clear of 2,049
  cycles, records of 2^L words and a host that may hold the spare, a calibration can wait much
  longer or, in relative mode with the spare held, without end. Those bounds are not checked in
  simulation.
* Slot order, overrange handling on the output path and the output overrange bits. The feed
  proofs cover overrange handling and the LFSR as far as the histograms see them, with the slot
  order at reset.
* Solver reads of the histograms.
* The 2,072-cycle bound of a window read that meets a clear at 6-bit codes and above. It is
  proven at 4-bit codes, where the clear is 8 words long.
* Table window writes while the scheduler issues an operation in every cycle, which can hold them
  back without a bound.

Spur acceptance
===============

Two runs measure the spur figure of relative mode. Neither is in ``make test``.

``make spurs-acceptance`` runs the ``spurs`` test on ``ost_top`` with 2^20-word records. Each of the
16 sub-ADCs has its own bow, second-order term and three steps, clipped to 3 LSB, and the noise is
0.5 LSB rms. A sine of 1,950 LSB amplitude about mid-scale, with exactly 6,007 cycles in 65,536
samples, is captured through the correction path before the round and after it. The histograms are
the RTL's own, every output word of the run is checked against the model, and every live table is
read back at the end. ``dv/scripts/spurs.py`` takes an unwindowed NumPy FFT of each capture, so each
spur at k fs/16 +/- fin falls in one bin. The run fails unless both the largest of these spurs and
their summed power fall by at least 20 dB relative to the carrier.

The round runs on a deterministic input rather than on random broadband input, because random
input cannot reach the figure at a record that the simulator can run. The reference histogram takes
one of the 16 samples of each word, chosen by the LFSR, so any input that moves within a word fills
it as a random input would. Its cumulative counts then carry a binomial error of about sqrt(N)/2
counts at mid-scale, which is 2 LSB at 2^20 words and larger than the INL being corrected. The
simulator runs about 140,000 cycles a second, so 2 hours reach 2^25-word records, and on random
input the median plant of ``make spurs-margin`` still falls short of 20 dB at 2^26 words. The model
also keeps every word of the run (72 bytes each), which limits the simulated record to 2^20 words.
The input is therefore the sum of two combs of eight odd harmonics with Schroeder phases. The
first has a peak of 1,998 LSB about mid-scale and about 16 periods a record (its top harmonic is
near 1.5e-5 fs at 2^20 words), so it moves little within a word and covers the codes evenly. The
second has a peak of 2 LSB and harmonics from 0.03 fs to 0.45 fs. No tone lies on a multiple of
fs/16. ``SPUR_INPUT=uniform`` runs the same round on random broadband input (uniform over codes 50
to 4045), and ``SPUR_SEED`` chooses the plant.

``make spurs-margin`` runs the round of the requirements at the default record of 2^32 words on the
model alone, on 100 random plants of the same kind, under random broadband input. The driver
(``dv/model/ost_margin.cpp``) draws each histogram from the plant's code probabilities instead of
sample by sample. The words whose reference is the target itself put one sample into both
histograms, so that share is drawn once and added to both. The captures and the measurement are
those of the acceptance run, and the run fails if the worst plant falls short of 20 dB on either
figure.

Outside the continuous-integration run
======================================

The full-length acceptance runs (``make absolute-acceptance``, ``make absolute-acceptance-gated``,
``make spurs-acceptance`` and ``make spurs-margin``) and the layout sign-off (``make pnr``) take from
minutes to an hour each and run outside the continuous-integration run.

Skew calibrator
===============

The skew calibrator is verified the same way, against a transaction-level model of its top
(``dv/skew/model/ost_skew_model.cpp``) written from its interface reference and numerics without
reference to the RTL. The model takes the bit-exact arithmetic of the correction, the statistics,
the checks and the update law from ``dv/skew/model/ost_skew_arith.cpp``, which the numerics study
also runs, and the plant from ``ost_skew_plant.cpp``. The testbench (``dv/skew/tb/``) checks every
output word, ``tuser`` included, every register and window read, and the latency of every word.

================================= ================================================================
Target                            What it ran, and what it did not
================================= ================================================================
``make test`` (``skew-unit-*``)   Unit benches of the correction path, the statistics, the update
                                  and the parameter sets with the registers, each against the
                                  arithmetic model or a bench model written from the interface
                                  reference, from a random two-state start
``make test`` (``skew-test-*``)   The top-level list ``dv/skew/tests/list.txt`` at production size
                                  and, for nine runs, at 4 slots and 5 taps, and the chained test
                                  behind the INL engine. Blocks and runs are shortened, and each
                                  test says by how much. The 2^24-word block is started and cut
                                  (``make skew-longest`` below runs it whole).
``make mutants``                  The 30 rows of ``dv/skew/mutants/mutants.tsv`` against the unit
                                  benches, with row 19 waived in ``dv/skew/mutants/waived.txt``
``make skew-study``               The closed-loop cases of *Ostrich-CAL skew calibrator numerics*
                                  on the model alone, without gaps
``make skew-margin``              Random acceptance plants on the model for 2^26 words each, with
                                  the spurs measured by ``dv/skew/scripts/skew_spurs.py``, on the
                                  multitone or, with ``SKEW_INPUT=noise``, on band-limited Gaussian
                                  noise from 0.02 to 0.4 fs
``make skew-acceptance``          The acceptance on the RTL for one plant (seed 1), every word
                                  against the model, then the same spur measurement, on either
                                  input (``SKEW_INPUT``)
``make skew-plant-check``         The plant's band-limited noise against its request: rms and
                                  kurtosis on five bands, the spectrum in and out of band, the
                                  products of neighbouring lanes, a lane 10 ps late, seeding
``make skew-vtest-NAME``          One top-level test built in Verilator, at production size
``make coverage-skew``            Line and branch coverage of the RTL in Verilator, with the cover
                                  points of the test plan (below)
================================= ================================================================

``make skew-longest`` runs the ``longest_block`` test outside the continuous-integration run. One
whole block of 2^24 words (``BLOCK_LOG2`` = 24) reaches the update. The input is a sine at
0.4087 fs, 0.3 dB over full scale, on an offset of -1,024 LSB, through lanes that differ in skew
alone, because clipped lanes of unequal gain or bandwidth would have unequal slot means, which
LOCKED holds. A third of the samples sit on the lower rail, where a lag product reaches 2^22. The
reset clip levels flag them, and ``LIM_CLIP`` is raised to 0x6000 to let the block be used. Every
output word is checked against the model, and the whole statistics window, ``STATUS.LAST_CODE`` and
the live, pending and previous sets are read back and compared bit for bit with the model. The test
also fails unless every lag-0 sum reaches 2^44, every slot sum falls below -2^33, one sensitivity
sum reaches 2^46 and the clip count reaches 2^26, so that a weaker input cannot pass unnoticed.
Each of these checks was seen to fail on a fault planted in a copy of the testbench. On seed 1 the
block was UPDATED with a clip count of 91,088,780, and the run took 108 s of wall-clock time.

``make coverage-skew`` measures line and branch coverage of the skew calibrator's RTL in Verilator,
and ``make coverage`` runs it after the INL engine's and fails if either fails. It builds the
top-level testbench, with the plant and the model, and the four unit benches with coverage, runs
every production-size line of ``dv/skew/tests/list.txt`` and every unit bench once, and merges the
results. No run is shortened. The lines at 4 slots and 5 taps are left out, because coverage builds
the production size only, and so is ``convergence.noise``, because it needs its 2^24 words to meet
the spur limit (about half an hour under coverage). The cover properties in
``dv/skew/coverage/cover/`` are bound into the units, and ``dv/skew/coverage/cover_points.txt``
lists the 22 that must be hit. They are every check code recorded, an immediate commit, a boundary
commit by pulse with the timeout off and on, a boundary commit by timeout, a revert, a cancel and a
restart that disarms a commit, gaps of one and of many words, a clamp at each of the three limits,
NARROWBAND with a delay step that is not zero, bypass turned on in a block and off under an adapting
stream, and a restart in a block. The target fails unless every run passes, at least 90% of the
lines and of the branches are covered, every exclusion matches exactly one line and every cover
point is hit. ``dv/skew/coverage/exclusions.txt`` holds 14 exclusions, each with its reason. They
are the constant functions that only size localparams, adder-tree branches that only a smaller size
takes, the clamps of the sensitivity operands, which the production coefficients cannot reach, and
the default of the update engine's state.

==================== ================== ================== ============
Target               Lines              Branches           Cover points
==================== ================== ================== ============
make coverage-skew   1685 of 1700       290 of 294         22 of 22
                     (99.1%)            (98.6%)
==================== ================== ================== ============

Every run passed, and ``dv/skew/coverage/known_failures.txt`` is empty. At 4 jobs the target took
361 s of wall-clock time and 1,229 s of CPU time, of which the build of the benches took about
100 s of wall-clock time. The branches left uncovered are the carry of the commit word index into
its upper half (after 2^24 words), the saturation of the used-block count, one stall of the update
engine's dot product and the clamp of the output operand at the upper rail. That clamp runs in
``rail_blocks``, as the simulator shows, but Verilator 5.052 never counts an arm of a function that
ends in ``return`` (a reduced case shows the same). This also leaves the opcode arms of the update
package uncounted. Two lines of each constant function of ``ost_skew_fir`` stay in the measure as
well, because each occurs twice in the file and the exclusion format cannot name it.

``make pnr-skew`` ran on the final RTL of this version, and the README gives its figures. The
whole block was laid out at full size with every signal net routed, no router violation and no
negative slack at WC or BC, the paths from input to output ports included. The synthesized and the
routed netlists were proven equivalent to the RTL, the identity test passed on
the synthesized netlist from unknown register values, and the control outputs were low in the
fourth reset cycle and known for the 16 idle cycles after it. The equivalence job lets an unknown
value of the reference take any value, because two array reads of the RTL (the statistics' operand
pick and one read of the update engine) can index past an array's end, so the proof says nothing
where the RTL holds x.

Formal proofs
-------------

The control of the skew calibrator is proven in SymbiYosys at the small size (4 slots, K = 2), and
the statistics accumulators at their production widths. Each proof is an sby task in
``dv/skew/formal/``, run by the ``formal-skew`` target of ``dv/skew/formal/formal.mk``. The
top-level Makefile does not include that fragment, so ``make formal`` runs the target after the INL
engine's proofs through a second make (``make -f Makefile -f dv/skew/formal/formal.mk
formal-skew``) and fails if either set fails. The continuous-integration run runs ``make formal``
and with it these proofs. The target fails unless every task reports PASS, so a
failed, undecided or timed-out proof (900 s each) fails it, and a task listed in
``dv/skew/formal/known_failures.txt`` is still run and reported with its reason. That list is
empty.

The harnesses instantiate the units with their interfaces and cut what the properties do not need.
The constant filters, the slot arithmetic and the update engine (the checks and the update law) are
replaced by modules in ``dv/skew/formal/cut/`` whose outputs are free in every cycle. The registers
are replaced by free inputs, so every setting can change in any cycle and a command can come in any
cycle. The environment is held to these assumptions only:

* ``rst_n`` is low in the first cycle.
* At most one of COMMIT, REVERT and CANCEL comes in a cycle.
* In the commit tasks, where the update is cut, a new set is loaded only while no commit is armed.
* In the statistics tasks ``BLOCK_LOG2`` lies in 12 to 24, as the registers allow.
* In the register task the APB master holds each access phase, with its controls, until ``pready``.
* In the accumulator tasks an input lies within the range that the statistics task proves for it,
  and at most 2^24 inputs follow a first one.

Every task is unbounded. The k-induction tasks carry helper assertions on the units' internal state,
which are proven with the rest. The times below are those of one run of the target on 2 cores of a
shared machine (110 s in all).

================ ===================================================== ========== ============= ======
Task             Proves                                                Size       Engine        Time
================ ===================================================== ========== ============= ======
commit:switch    Every word meets, at the slot inputs, the set of its  4 slots,   k-induction,  9 s
                 generation for all slots, and the output generation   K = 2      depth 14
                 steps by one exactly at the word with the marker
commit:complete  A selected word leaves LATENCY - 1 cycles later with  4 slots,   abc pdr       11 s
                 the marker and the next generation, the live set      K = 2
                 takes the committed set, the commit disarms, and no
                 commit is selected twice without a new arming, with
                 CANCEL, REVERT and restart in any cycle
commit:timeout   The first candidate outside the fence is selected at  4 slots,   k-induction,  1 s
                 once under the immediate policy, and under the        K = 2      depth 4
                 boundary policy once presented in cycle a + T or
                 later, a selection by the timeout comes only then,
                 and no word of the fence is selected (32-bit T)
block:overlap    A primer is a valid, corrected word of the current    4 slots,   k-induction,  2 s
                 generation with no commit armed, no primer comes      K = 2      depth 4
                 during an update, no update starts or goes on while
                 a commit is armed, and no used block saw a commit
                 armed or selected from its primer to its result
block:latency    A result other than DISCARDED, and a new set, come    4 slots,   k-induction,  1 s
                 exactly UPDATE_LATENCY cycles after the last word,    K = 2      depth 4
                 any result comes by then or, after a restart,
                 ADAPT cleared, BYPASS set or a host COMMIT or REVERT
                 in that cycle, a cycle later as DISCARDED, and the
                 update is busy until its result
stats:words      The word count of a whole block equals the words its  4 slots    k-induction,  2 s
                 sums took, 2^BLOCK_LOG2 as sampled at the primer,                depth 10
                 every sum restarts at the first word of a block and
                 at no other, and no block sums more than 2^24 words
stats:bounds     The operands of the lag products lie in -2,048 to     4 slots    k-induction,  2 s
                 2,047, the parity sum's inputs in -2,048 to 2,047 on             depth 6
                 words of even index and -2,047 to 2,048 on odd ones,
                 the sensitivity operands within 8,191, and the clip
                 count of a word within the slot count
acc:lag          The accumulator holds the exact sum of its inputs     48 bits,   k-induction,  3 s
                 since the first one, whole once no add is in flight,  3 parts    depth 6
                 and the sum stays within its signed range
acc:sum          The same for the slot sums                            36 bits    k-induction,  1 s
acc:parity       The same for the parity-signed slot sums              36 bits    k-induction,  7 s
acc:sens         The same for the sensitivity sums                     52 bits    k-induction,  108 s
acc:clip         The same for the clip count                           32 bits    k-induction,  1 s
regs:apb         Every access has exactly one wait state, and a set    4 slots    k-induction,  3 s
                 or statistics window read returns the value held in              depth 4
                 its first access cycle, a high word the one latched
                 by the last low-word read
================ ===================================================== ========== ============= ======

The accumulator tasks all run at depth 6 and the clip task takes the input width of 16 slots. The
argument against overflow is split in two. The statistics tasks prove the range of every input and
that a block sums at most 2^24 words, and the accumulator tasks prove, under those ranges, that the
sum is bounded by the count times the largest input (2,048^2 a word for a lag sum, 2,047 or 2,048
a word by sign for a slot sum, twice 8,191^2 for a sensitivity sum). At 2^24 words this keeps a lag sum within
2^46, a slot or parity sum within 2^35 and a sensitivity sum within 2^51, inside 48, 36 and 52 bits.
The products themselves are not proven. A lag product is bounded by the width of its 12-bit
operands, and a sensitivity product by the proven operand range.

Each property is also written as concurrent assertions in a checker bound to the unit that owns its
state, so that it runs in every simulation: ``ost_skew_commit_checker`` (correction path),
``ost_skew_block_checker`` (update), ``ost_skew_words_checker`` (statistics), ``ost_skew_acc_checker``
(every accumulator) and the set window reads in ``ost_skew_regs_checker``. The boundary timeout is
held exact in ``ost_skew_params_checker``, and the commit checker holds the selection to it.

The proofs leave out the arithmetic of the correction and of the update. That every word is
corrected right is left to the testbench, and that the update engine finishes within
UPDATE_LATENCY is checked in simulation only, by ``ost_skew_update_checker``.
