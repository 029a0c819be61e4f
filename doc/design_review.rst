=============
Design review
=============

The plan was reviewed before design work by reading it against the requirements. Each row gives the
failing case that was shown, its severity, the fix taken into the plan (or the reason for none), and
the test or run that covers it. "None yet" means that no test of the case runs today.

First review
============

== ================================================================ ======== ================================================ ==========================================
#  Failing case                                                     Severity Fix                                              Covered by
== ================================================================ ======== ================================================ ==========================================
1  Relative results on the raw scale spliced onto the old table: a  High     Entries outside the span are the current         Top-level test ``seams``
   lane 2 LSB low gets entry(3800) = 3802 next to a kept                     table's, shifted by the change at the nearest
   entry(3801) = 3801 and is refused as NON_MONOTONIC every round.           span edge. The scale question is settled by
                                                                             the common curve (second review, case 1).
2  A host write to a READY or ARMED spare mixed a factory load into High     Host writes and claims only in FREE, PREVIOUS    Tables unit bench, host writes in every
   a build result that was then committed.                                   and HOST, PSLVERR otherwise.                     spare state. Top-level ``spare_access``
3  A host read of the spare in the cycle of a build write dropped   Medium   Writes first, then reads round-robin, bounded    Tables unit bench, reads during writes and
   one of them. A window access in the first cycle after rst_n met           wait. Window accesses wait for the init sweep.   in the first cycle after rst_n. Top-level
   the init sweep.                                                                                                            ``reset_mid_traffic``, ``reset_phases``,
                                                                                                                              ``reset_first_access``, spare reads in
                                                                                                                              ``spare_access``
4  A small unlocked sine was refused as TONE_LOCKED.                Medium   AMPLITUDE_LOW comes first and is measured on     abs_refusals: a half-scale sine gives
                                                                             the reference width.                             AMPLITUDE_LOW, a tone near fs/16
                                                                                                                              TONE_LOCKED
5  Counts overflowed at the longest record (2^32 words read as 0,   High     33-bit counters and sums, 34-bit centres,        Solve unit bench at L = 32 and the widest
   and C/N divided by zero).                                                 a common shift before the 32-bit divider.        divisor. Histogram bench with narrow bins
6  A boundary pulse that never came left the commit armed forever.  High     Selection from the candidates in one cycle, a    Ingress selection checker. Top-level
   A pulse in the arming cycle had no defined outcome.                       boundary timeout, host cancel.                   ``build_boundary``, ``host_commit``,
                                                                                                                              ``boundary_gap``
7  cal_req rose on a stale cal_ack and accumulated user-signal      High     Four-phase handshake, timeout on every wait,     abs_ack_drop, abs_ack_drop_return,
   words. An early cal_ack drop hung the scheduler.                          guard window around each edge.                   abs_ack_glitch, abs_ack_slow_fall,
                                                                                                                              abs_ack_in_clear, each against the model's
                                                                                                                              histograms; registers unit bench
8  The calibration reset could cut a commit in half, and left a     High     The armed commit and the spare state live in     Tables unit bench, calibration reset
   spare in BUILD with no owner.                                             ost_tables. A selected commit completes.         before, in and after the selection cycle
9  The spare was unguarded between record start and build, and a    High     A record starts only with no armed commit and    ``spare_busy``, registers unit bench.
   solve waiting for it broke the budget.                                    the spare free. One-cycle claim, or SPARE_BUSY.  Solve time measured in the solve unit
                                                                                                                              bench
10 The full acceptance runs fit no CI budget.                       High     A separate target runs them. Per-landing tests   make absolute-acceptance, make spurs-
                                                                             use fewer lanes and say so.                      acceptance and make spurs-margin, outside
                                                                                                                              CI
11 The 1/16 LSB agreement cannot be judged on rebuilt levels, and   Medium   Comparison on centres, widths fixed.             make absolute-acceptance (NumPy model
   no widths were given.                                                                                                      within 0.038 LSB)
12 A clear at one 32-bit word a cycle takes 4,096 cycles, not the   Medium   Histogram words of two bins with a write         Top-level test ``clear_timing``, histogram
   2,048 claimed.                                                            enable per bin.                                  unit bench
== ================================================================ ======== ================================================ ==========================================

Second review
=============

== ================================================================ ======== ================================================ ==========================================
#  Failing case                                                     Severity Fix                                              Covered by
== ================================================================ ======== ================================================ ==========================================
1  A reference taken after correction moves with every commit.      High     The reference takes raw codes, which no commit   ``plan_drift``: 0.21 LSB rms after 100
                                                                                                                              rounds with the raw reference, 5.7 with
                                                                                                                              the corrected one. With absolute mode:
                                                                                                                              ``abs_curve``
   With 2^24-word records each table carries about 0.7 LSB rms of            can move, and matched positions pass through
   sampling error, of which 2/17 stays in the common curve every             one stored common curve, identity until an
   round, so after 100 rounds the curve has wandered about 3.3 LSB           absolute calibration writes it.
   rms and the absolute result is lost.
2  Matching each lane to the current corrected ensemble cannot      High     Every calibration of a round matches to the      ``plan_spur``: 41.1 dB with the raw
   meet 20 dB in one round: with INL scaled by sin(2 pi i/16) the            same raw reference.                              reference, 14.4 dB with the corrected one
   lanes still differ after the round and the spur falls 14.3 dB.
3  A cancelled or reset commit left the spare in READY, which only  High     DISCARD command (READY to FREE). Cancel returns  Tables unit bench, ``spare_states``
   a commit could leave, so every later calibration ended in                 a revert to PREVIOUS and a host load to HOST.
   SPARE_BUSY.                                                               The calibration reset frees a build result.
4  A boundary pulse in a cycle without a valid word was lost, so    Medium   A pulse after arming without a valid word is     Ingress unit bench, ``boundary_gap``
   the commit stayed armed while pulses fell in gaps.                        remembered and selects the next candidate.
== ================================================================ ======== ================================================ ==========================================

Review of the changed plan
==========================

The change to a raw reference with a common curve, and the commit and spare rules that came with it,
were reviewed again in the same way.

== ================================================================ ======== ================================================ ==========================================
#  Failing case                                                     Severity Fix                                              Covered by
== ================================================================ ======== ================================================ ==========================================
1  With 2^20-word records the target and reference histograms       High     The record length that the spur target needs     make spurs-margin: at 2^32 words the worst
   carry about 2.8 LSB rms of sampling noise at mid-scale, as                (2^32 words a sub-ADC) is stated and is the      of 100 random plants falls 22.5 dB (22.4
   large as the INL, and one round gains about 2 dB.                         reset value of RECORD_LOG2.                      dB over 1,000). make spurs-acceptance on
                                                                                                                              the RTL at 2^20 words on a comb input
2  The span ran from the extreme occupied codes, so the sparse      Medium   The span leaves out a tail count LIM_TAIL of     Solve unit bench, Gaussian input with
   tails of a Gaussian-like input put hundreds of empty bins into            the record at each end.                          sparse tails and a missing code inside
   it and every lane was refused as MISSING_CODE.
3  A host DISCARD or COMMIT in the cycle the scheduler arms a       Medium   A finished build goes from BUILD to ARMED in     Tables and registers unit benches. A
   finished build could leave the scheduler waiting on nothing, or           one operation. A calibration reset in the        top-level race test: none yet
   arm two commits. A calibration reset in the claim cycle had no            claim cycle wins and no claim is made.
   defined outcome.
4  A calibration reset during a clear left a half-cleared           Medium   A started clear always runs to its end, and the  Histogram and registers unit benches
   histogram whose sum differed from the accepted count for good.            counters are zeroed when it starts.
5  m_axis_tuser bit 16 carried both generation bit 15 and the       Medium   Overrange bits at 17+s.                          Every top-level test checks tuser
   overrange bit of slot 0.
6  At RECORD_LOG2 = 32 the common shift turned a divisor of 2 into  Medium   f = floor(num 2^19 / h_r(j)), exact, with no     Solve unit bench, widest operands and
   0.                                                                        shift.                                           h_r(j) = 1 at L = 32
7  The calibration reset of a host commit taken from a READY build  Low      The calibration reset classifies the spare by    Tables unit bench
   result had two rules, FREE and HOST.                                      its content.
8  T(0) was never defined for a written curve.                      Low      The curve pass writes T(0) = T(1) - 32.          Solve unit bench (every T value),
                                                                                                                              abs_curve
9  A write of BOUNDARY_TIMEOUT while a commit was armed had no      Low      The timeout is sampled in the arming cycle.      Ingress unit bench
   defined effect.
10 A histogram read during accumulation could wait for a valid      Low      The read takes the next cycle's slot. A read     Histogram unit bench
   word for ever, and one meeting a clear broke the 24-cycle bound.          that meets a clear has a 2,072-cycle bound.
11 After a CANCEL every later calibration ran a full record and     Low      A record starts only with the spare in FREE or   ``spare_states``
   ended in SPARE_BUSY.                                                      PREVIOUS.
12 Commands written during the init sweep armed commits whose       Low      Every command but ORDER_APPLY is refused with    Tables and registers unit benches,
   candidates were never taken.                                              BUSY during the sweep.                           ``init_commands``
13 STATUS.SPARE_STATE had no encoding.                              Low      Codes given with the spare states.               Registers unit bench, ``spare_states``
== ================================================================ ======== ================================================ ==========================================

Review of absolute mode
=======================

The absolute-mode arithmetic, the calibration sine handshake and the curve pass were reviewed
before their RTL was written, with worked cases in a NumPy re-implementation of the plan.

== ================================================================ ======== ================================================ ==========================================
#  Failing case                                                     Severity Fix                                              Covered by
== ================================================================ ======== ================================================ ==========================================
1  Each target was scaled to its own end levels and the curve to    High     The target's levels use the reference's          abs_curve (tables through the written
   the ensemble's. With sub-ADC 0 at +2 LSB offset, absolute                 endpoints and gain, signed, with entries         curve); the offset case on exact
   tables of sub-ADCs 0 and 1 differ by 2 LSB at every input, and            clamped to 0 to 65535.                           histograms in the model, and on the RTL at
   a relative round then moves sub-ADC 0 by 1.9 LSB.                                                                          2^20 words for its mean shift
                                                                                                                              (abs_review_offset)
2  A sine 2 LSB short of full scale still gets noise counts into    High     AMPLITUDE_LOW when an end bin of either          abs_refusals (a sine 1.5 LSB short of full
   both end bins, passes the empty-bin check and leaves 1.9 LSB of           histogram holds less than LIM_END of the         scale with noise); solve unit bench, each
   residual INL. The reference's end bins were never checked.                record (reset value 0x0140).                     end bin at LIM_END
3  The residual INL depends on the sine: 0.07 LSB for a continuous  Medium   The interface states the sine and windows that   make absolute-acceptance (0.063 LSB worst
   incommensurate tone, 0.9 to 2.8 LSB for random phases, short              the figure is measured with. The acceptance      of 16 sub-ADCs at 2^24 words). Cut into
   windows or a tone near a small ratio.                                     test uses that sine, plus one gated case.        about 4,200 cal_ack windows, make
                                                                                                                              absolute-acceptance-gated gives 0.244 LSB
                                                                                                                              with a sine at 0.102 cycles a word and
                                                                                                                              misses with one at 0.977 (0.407 LSB), so
                                                                                                                              the interface now bounds the sine's step
                                                                                                                              for gated records.
4  The guard window assumed zero front-end latency. At 20 cycles    Medium   The interface bounds the offset between          abs_latency (24 cycles with cal_ack
   of latency every window lets user words in and leaves 3.7 LSB             cal_ack edges and the sine's words at 16         delayed to match, and not delayed)
   of error, still accepted.                                                 cycles, and a longer latency delays cal_ack.
5  No timer ran when cal_ack rose and fell during the clear, or     Medium   One progress timer while cal_req is high and     Registers unit bench to the cycle;
   toggled faster than the 33-cycle guard, so the calibration                the record not full, restarted at the request    abs_ack_toggle, abs_ack_in_clear,
   hung.                                                                     and at each eligible word.                       abs_ack_drop
6  A calibration reset in the curve pass left the identity curve,   Medium   A started curve pass runs to its end.            Registers unit bench; abs_curve_reset
   bringing back a bow that an earlier absolute round had removed.
7  Arming "in the cycle after the build ends" contradicted the      Low      Arming follows the curve pass in absolute mode,  Registers unit bench, scheduler checker;
   curve pass that comes first.                                              stated in every place.                           abs_round, abs_budget
8  The D check sat after LOW_BIN_COUNT in one document and with     Low      CLIPPING, first, names the D check.              abs_refusals (CLIPPING by the overrange
   CLIPPING in the other.                                                                                                     count and by the end levels); solve unit
                                                                                                                              bench, D around 2^20
9  ACK_TIMEOUT was not defined to the cycle, nor a write of it in   Low      Timers defined to the cycle. ACK_TIMEOUT is      Registers unit bench; abs_sampled
   a wait.                                                                   sampled at the start of each calibration.
10 Which word a histogram read costs was undefined in absolute      Low      The interface states the freedom: a word of the  abs_ack_drop_return (histogram reads in a
   mode, where words reach the histograms later.                             last 24 cycles or none, never an ineligible one. pause cost no word)
11 The accuracy budget understated the cosine term and left out     Low      Budget corrected: about 0.052 LSB worst case     make absolute-acceptance (NumPy model
   the endpoint term.                                                        against 1/16.                                    within 0.038 LSB)
== ================================================================ ======== ================================================ ==========================================

Review of the clear spacing
===========================

The spacing between histogram clears was added after a formal proof of the histogram window's bound failed. The fault and the changed plan were then reviewed against the requirements.

== ================================================================ ======== ================================================ ==========================================
#  Failing case                                                     Severity Fix                                              Covered by
== ================================================================ ======== ================================================ ==========================================
1  A window read waiting in a clear took its slot in the first      High     The scheduler starts a clear only after the      Formal task feed:clear_read; seq checker
   cycle after it and was killed by the next calibration's clear             histograms have been out of the init sweep and   clear_spaced; hist_clear_wait (cal_ack
   pulse in the cycle after that. Absolute calibrations with                 any clear for 4 cycles. A read that waited has   stuck low and high)
   ACK_TIMEOUT shorter than the clear (cal_ack stuck) start clear            answered by then.
   after clear, so with CONTINUOUS the read never completed and the
   host could not write STOP.
2  With 4 quiet cycles the read answers in the fourth and pready    Low      The interface states the slot as the first cycle Formal task feed:clear_read
   comes in the first cycle of the next clear, so the sentence that          after the sweep or clear and the answer 3 cycles
   the read completes before the next clear was wrong, and two               later, before the next clear starts. The spacing
   sections gave different slot cycles for a read waiting for the            is the minimum, not widened.
   init sweep.
3  A calibration reset whose command cycle is the first CLEAR cycle Low      The clear starts and runs to its end, and        reset_clear (calibration reset 2 to 7
   could either suppress the clear pulse or let the clear run. The           RESET_ABORT is recorded, as for any calibration  cycles after the START command cycle, the
   two leave different histograms and counts.                                shown in CLEAR.                                  first at the clear's first cycle)
== ================================================================ ======== ================================================ ==========================================

Skew calibrator
===============

The plan of the skew calibrator was reviewed before design work against the requirements, on a
NumPy model of the expected statistics and an exact one-pole plant. Its findings are S1 to S7. The
interface reference and the numerics that refined the plan were then reviewed as a changed plan
(findings F1 to F12), and the residual test of LOCKED that the top-level tests showed to be needed
was reviewed once more (R1 to R3). The skew-study cases named below run on the bit-exact model
(``make skew-study``), the other tests on the RTL against the model.

=== ================================================================ ======== ================================================ ==========================================
#   Failing case                                                     Severity Fix                                              Covered by
=== ================================================================ ======== ================================================ ==========================================
S1  The bandwidth filter followed only the even part of a one-pole   High     E follows u^2/(1 + j u), so a one-pole mismatch  skew-study pattern_bw_1 to pattern_bw_8;
    mismatch. With bandwidth mismatch alone the loop settled with             is exactly a D term plus an E term.              ``bandwidth_mismatch``, ``make skew-margin``
    b off by 0.16 and the 0.35 fs spur rose from -55 to -47.5 dBc.
S2  The signs of the gain and bandwidth sensitivities depend on the  High     Sensitivities measured in each block from the    skew-study adapt_flat05_45,
    input spectrum, so a fixed law diverged on other inputs.                  products with D and E, and the bandwidth solved  adapt_flat10_40, adapt_two_tones and the
                                                                              per slot pattern. A pattern response below       single tones, each converging or holding
                                                                              ``LIM_NARROW`` gives NARROWBAND.
S3  On a NARROWBAND block the delay statistic took a held gain as    High     The delay statistic is normalized by the two     skew-study low_frequency_sine;
    skew: 1.07 ps from a 0.1% gain difference on a 0.05 fs sine.              slots' own lag-0 powers.                         ``hold_narrowband``
S4  LOCKED on the lag-0 spread could not tell locked content from    High     LOCKED on the slot means and parity-signed       skew-study locked_*; ``hold_locked``
    the mismatch or short-block noise. A matched plant with an fs/8           means. The acceptance multitone has no pair
    tone 27 dB down settled at -41.9 dBc.                                     summing or differing by a multiple of fs/16.
S5  Gaps could not be filtered as one stream at a fixed latency.     Medium   Windows that cross a gap get no D or E terms, no ``identity``, ``commits_200``,
                                                                              product crosses a gap, and the block is cut.     ``hold_discarded``, correction unit bench
S6  Clamping before removing the mean pushed a clamped value past    Medium   Mean removed from the step, clamp last.          Update unit bench (clamps at 0, 1, 7, 300
    its limit and could wrap.                                                                                                  and random limits)
                                                                                                                               ``clamp_limits``
S7  CLIPPING counted samples at the rails, which the INL engine's    Medium   Programmable clip levels and the overrange       ``hold_clipping``, skew-study overdriven
    output never reaches.                                                     flags of ``tuser``.
F1  A COMMIT or REVERT in a selection cycle could arm, and its word  High     A commit counts as armed through its selection   Parameter unit bench (where-requests-meet
    was selected in the next cycle, outside the fence, so words in            cycle, so the command is refused with ARMED.     rows); ``commit_pending``
    flight would read a replaced set.
F2  At a tracking gain of 1/8 the loop averages about 2^20 words,    High     The study sets the reset gains from the margin   ``make skew-margin``,
    not 2^26, and the spur target is at risk.                                 run at the default settings.                     ``make skew-acceptance``
F3  Sensitivity products at slots j mod 8 alias unlocked tones at    Medium   The slot pair steps once per segment of N/8      Statistics unit bench against the model
    multiples of fs/256 into Q_k by up to 3.8 times.                          words.
F4  After bypass is cleared a block could start on bypassed words.   Medium   A bypassed word cannot be a primer and cuts a    ``bypass_mid_block``, statistics unit
                                                                              block.                                           bench
F5  A fixed relative LOCKED limit held broadband noise at short      Medium   LOCKED compares the rms spread of the means,     skew-study adapt cases at the default
    blocks.                                                                   with the limit stated for the block length.      and 2^12-word blocks
F6  The checks and the update law were not yet written.              Medium   Numerics sections Checks and Update law.         Update unit bench, every top-level test
F7  A boundary pulse on a fenced candidate was lost.                 Low      Remembered like a pulse in a gap.                Correction unit bench (pulse on a fenced
                                                                                                                               word)
F8  The reset clip levels flagged two codes at the bottom and one    Low      CLIP_LO 0x000F and CLIP_HI 0xFFF0.               ``registers``
    at the top.
F9  The delay for a bandwidth error was stated eight times too big.  Low      d of about -0.12 f.                              None (a statement of the reference)
F10 A 64-bit statistic read as two words could tear.                 Low      A low-word read latches its high word.           Parameter and register unit bench
F11 Alternating valid words gave a DISCARDED result every few        Low      A block cut before its first word is dropped     Statistics unit bench (dropped blocks)
    cycles.                                                                   without a result.
F12 The band of the correction was not stated.                       Low      Stated as 0.4 fs in the interface reference.     None (a statement of the reference)
R1  The lag-0 spread test meant to hold two equal tones at 0.1 and   High     LOCKED when the law's residual of some slot is   ``hold_locked_pair``, update unit bench
    0.4 fs missed the phases that put the pattern into lag 1, and             beyond its parameter's range.
    every delay was still driven to its clamp in one block.
R2  A DC offset weakened the lag-0 spread test.                      Medium   The residual test does not depend on it.         Update unit bench
R3  The package lacked the register of the spread test.              Low      The spread test and its register were dropped.   None needed
=== ================================================================ ======== ================================================ ==========================================

The review of the changed plan also listed fifteen rules that a model and an RTL could have read
differently. Each is now settled in the interface reference: commands in a selection or arming
cycle, a cut cause in the last word's cycle, the next primer after a cut or an abandoned update,
stopping adaptation during an update, the cycle that judges a pending write, when the settings of
an update are sampled, a pulse on a fenced word, the statistics window after an abandoned update,
when BLOCK_DONE and the counters count, the convergence count, words in flight at reset, the cycle a
read samples, the BLOCK_LOG2 range check and the unmapped offsets.

Review of the update law on noise
---------------------------------

The skew calibrator adapted on the random multitone but not on band-limited noise. The cause was
found on the bit-exact model (N1 to N3), the law was changed to a regularized bandwidth inverse with
a loop gain of its own, and the changed numerics were reviewed by one reviewer who had only the
requirements and the changed numerics (V1 to V3). The reviewer compared the old and the new law run
for run on the model.

=== ================================================================ ======== ================================================ ==========================================
#   Failing case                                                     Severity Fix                                              Covered by
=== ================================================================ ======== ================================================ ==========================================
N1  On band-limited noise from 0.02 to 0.4 fs a single block's       High     The bandwidth of pattern v through the           skew-study noise02_40 (2^26 words,
    bandwidth estimate of the weakly observed patterns was noise:             regularized inverse conj(F) / (abs(F)^2 +        converging), the other noise bands and
    the lag products scatter by about 0.002 of a pattern's                    lambda^2), ``LIM_NARROW.REGULAR``, and the        their hold cases; ``convergence.noise``;
    amplitude a block against a response of 0.005 a unit of                   bandwidth steps on ``LOOP_GAIN.MU_BW`` at every  ``make skew-acceptance SKEW_INPUT=noise``;
    mismatch. The exact inverse put up to 0.4 a block into the set            block.                                           ``make skew-margin SKEW_INPUT=noise``
    at the acquisition gain, one bandwidth reached its clamp, the
    gain residual that carried it held blocks as LOCKED, and the
    largest spur ended at -42.6 dBc against -47.3 dBc off.
N2  The study's noise input was a comb of 256 random tones. Its      Medium   Band-limited Gaussian noise in the plant, each   ``make skew-plant-check``; the comb kept
    tone pairs near a multiple of fs/16 leave a fixed slot pattern            sub-ADC taking one process through its own       as skew-study comb256_02_40
    that noise does not (a pattern-6 residual of 0.0034 repeated              response and instant.
    block after block), so the study misread the failure.
N3  The LOCKED chi-square assumed 15 equal degrees of freedom. On    Medium   ``LIM_LOCKED`` resets to 0x0500 (X above 80),   skew-study noise02_20 and
    noise from 0.02 to 0.2 fs only the 6 slot patterns whose                  with the reason in the numerics.                 hold_noise02_20, each below 1 block in
    frequencies fall in the band carry power, and 2.1% of its blocks                                                           100 held as LOCKED
    were held.
V1  Bandwidth acquisition on the multitone is far slower than with   High     None in the law. On noise the information about  skew-study pattern_bw_1 to pattern_bw_8,
    the old law (time constants of 220 to 2,200 blocks against 2):            a weak pattern arrives no faster, and averaging  mixed_101 to mixed_104 at 2^26 words;
    after 2^23 words a bandwidth pattern reached only -59.4 dBc, and          the numerator before an exact inverse leaves     ``make skew-acceptance``;
    plant 2 ended at -68.4 dBc after 2^26 words against -77.7.                the same noise at the same gain. The study runs  ``make skew-margin``
                                                                              its converging cases at the acceptance length,
                                                                              and the acceptance holds at 2^26 words.
V2  ``STATUS.CONVERGED`` rose at block 9 to 11 while 98% of a        Medium   Stated: CONVERGED reports the gain and the       Update unit bench (convergence count);
    bandwidth pattern was still there, because a bandwidth step               delay. A bandwidth criterion on the residual     ``params_update``
    at ``MU_BW`` = 2 exceeds the limit only beyond the clamp range.           would never be met on noise, where a block's
                                                                              residual is noise.
V3  The gain takes up the part of a bandwidth error that the         Medium   None in the law. The joint loop has the true     skew-study bandwidth_alone and
    regularization holds back: 578 ppm of gain error on a plant with          parameters as its fixed point, and the offset    pattern_bw_8 at 2^26 words (gain error
    bandwidth mismatch alone by block 9, 82 ppm after 2^26 words.             is what matches the lag-0 power at the current   82 ppm)
                                                                              bandwidth. Stated in the numerics.
=== ================================================================ ======== ================================================ ==========================================

The reviewer also named three rules that two engineers could implement differently, each now stated:
when ``REGULAR`` and ``MU_BW`` are sampled (with the other settings, in the cycle after the block
ends), that the normalizing right shift of D(v) truncates, and that the convergence count takes the
bandwidth step after ``MU_BW``. The reviewer found no overflow in D(v), its normalization, H or B
for any ``REGULAR``, and no effect of a setting changed while adapting that outlasts its block.
